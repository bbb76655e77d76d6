// Word queue of the quantizer: RAM storage with a two-entry head buffer.
module cit_kvq_wordq #(
    parameter  int unsigned WIDTH         = 256,
    parameter  int unsigned DEPTH         = 48,
    parameter  int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 3)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,  // never above the free space, by credit
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count        // everything held, RAM and head buffer
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned STORE_W = $clog2(DEPTH + 1);

  // RAM POINTERS
  logic [ADDR_W-1:0] write_ptr_q;
  logic [ADDR_W-1:0] read_ptr_q;
  logic [STORE_W-1:0] stored_q;  // written and not yet read out
  logic ram_read;
  logic ram_write;
  logic read_pending_q;
  logic [WIDTH-1:0] ram_data;

  // HEAD BUFFER
  // The RAM answers a cycle after the read, so two head entries keep one
  // word per cycle flowing.
  logic [1:0][WIDTH-1:0] head_q;
  logic [1:0] head_count_q;
  logic pop;
  logic head_room;

  assign pop = pop_valid && pop_ready;
  assign pop_valid = head_count_q != '0;
  assign pop_data = head_q[0];
  assign head_room = (32'(head_count_q) + 32'(read_pending_q) - 32'(pop)) < 2;
  assign ram_read = (stored_q != '0) && head_room;
  assign ram_write = push_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= (write_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= (read_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + STORE_W'(ram_write) - STORE_W'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  cit_ram_1r1w #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr_q),
      .rdata(ram_data),
      .we   (ram_write),
      .waddr(write_ptr_q),
      .wdata(push_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
    end else begin
      head_count_q <= head_count_q + 2'(read_pending_q) - 2'(pop);
    end
  end

  // Entry 0 is the head; a pop shifts entry 1 down while a new word lands behind it.
  always_ff @(posedge clk) begin
    if (pop) begin
      head_q[0] <= head_q[1];
    end
    if (read_pending_q) begin
      if (head_count_q == 2'd0 || (head_count_q == 2'd1 && pop)) begin
        head_q[0] <= ram_data;
      end else if (head_count_q == 2'd1 || (head_count_q == 2'd2 && pop)) begin
        head_q[1] <= ram_data;
      end
    end
  end

  assign count = COUNT_W'(stored_q) + COUNT_W'(read_pending_q) + COUNT_W'(head_count_q);

endmodule
