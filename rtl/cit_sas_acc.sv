// FP32 output accumulator, read in step with the PV results and written by the update stream.
module cit_sas_acc
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       sas_fmcu_beat_valid,
    input fmcu_beat_t sas_fmcu_beat,

    input logic   rfu_sas_o_valid,
    input rfu_o_t rfu_sas_o,
    input logic [NUM_TILE_TAGS-1:0] flow_acc_tile_drop,  // tiles of a draining job

    output logic      sas_rfu_oprev_valid,
    output acc_word_t sas_rfu_oprev,

    output logic      acc_read_valid,      // for the bound checker
    output acc_addr_t acc_read_addr,
    output logic      acc_read_first_tile
);

  // Old O must meet the FMCU result of its beat; the read and the output flop take the last two cycles.
  localparam int unsigned READ_DELAY = FMCU_LATENCY - 2;

  typedef struct packed {
    logic      valid;
    logic      first_tile;
    acc_addr_t addr;
  } acc_read_t;

  acc_read_t [READ_DELAY-1:0] read_q;
  acc_read_t read_s0;
  acc_word_t read_data_s1;
  logic read_valid_s1;

  // READ SCHEDULE
  assign read_s0.valid = sas_fmcu_beat_valid && (sas_fmcu_beat.side.op == OP_PV);
  assign read_s0.first_tile = sas_fmcu_beat.side.first_tile;
  assign read_s0.addr = {sas_fmcu_beat.side.row_group, sas_fmcu_beat.side.index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[READ_DELAY-2:0], read_s0};
    end
  end

  assign acc_read_valid = read_q[READ_DELAY-1].valid && !read_q[READ_DELAY-1].first_tile;
  assign acc_read_addr = read_q[READ_DELAY-1].addr;
  assign acc_read_first_tile = read_q[READ_DELAY-1].first_tile;

  // ARRAY
  // Updates of a draining job are not written; the row group's next block starts from a first tile.
  logic acc_write;

  assign acc_write = rfu_sas_o_valid && !flow_acc_tile_drop[rfu_sas_o.tag];

  cit_ram_1r1w #(
      .DEPTH(ACC_WORDS),
      .WIDTH(ACC_WORD_W)
  ) u_acc (
      .clk  (clk),
      .re   (acc_read_valid),
      .raddr(acc_read_addr),
      .rdata(read_data_s1),
      .we   (acc_write),
      .waddr({rfu_sas_o.row_group, rfu_sas_o.lane}),
      .wdata(rfu_sas_o.o)
  );

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= acc_read_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sas_rfu_oprev_valid <= 1'b0;
    end else begin
      sas_rfu_oprev_valid <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      sas_rfu_oprev <= read_data_s1;
    end
  end

  // Only the address and the payload of the update stream are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{rfu_sas_o.last_tile, rfu_sas_o.bank, rfu_sas_o.last_beat,
      sas_fmcu_beat.swap, sas_fmcu_beat.head_dim_128, sas_fmcu_beat.data, sas_fmcu_beat.scales,
      sas_fmcu_beat.mids};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
