// Two-port RAM wrapper, one read and one write port, with a one-cycle read.
module cit_ram_1r1w #(
    parameter  int unsigned DEPTH         = 64,
    parameter  int unsigned WIDTH         = 64,
    // Only the layout flow reads the flop limit.
    /* verilator lint_off UNUSEDPARAM */
    parameter  int unsigned FLOP_MAX_BITS = 4096,  // largest array left to flops
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W        = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef CIT_FAKERAM
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // STORAGE
  if (!USE_MACROS) begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    // The macros return undefined data for a read of the address being written, so X is returned.
    always_ff @(posedge clk) begin
      if (re) begin
        if (we && (waddr == raddr)) begin
          rdata <= 'x;
        end else begin
          rdata <= memory[raddr];
        end
      end
    end
  end

  // Only the layout flow defines CIT_FAKERAM, because simulation, lint and elaboration have
  // no view of the macros.
`ifdef CIT_FAKERAM
  if (USE_MACROS) begin : g_macros
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    typedef logic [COLUMNS*MACRO_WIDTH-1:0] padded_word_t;

    padded_word_t                    macro_wdata;
    padded_word_t [        ROWS-1:0] macro_rdata;
    logic         [MACRO_ADDR_W-1:0] macro_raddr;
    logic         [MACRO_ADDR_W-1:0] macro_waddr;
    logic         [       ROW_W-1:0] read_row;
    logic         [       ROW_W-1:0] write_row;
    logic         [       ROW_W-1:0] read_row_q;  // row whose output drives rdata

    assign macro_wdata = padded_word_t'(wdata);
    assign macro_raddr = MACRO_ADDR_W'(raddr);
    assign macro_waddr = MACRO_ADDR_W'(waddr);

    if (ROWS > 1) begin : g_row_select
      assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Only the mux select is held here, so it carries no reset, like the array data.
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = WIDTH'(macro_rdata[read_row_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read  = re && (read_row == ROW_W'(row));
      assign row_write = we && (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_shallow
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end
`endif

endmodule
