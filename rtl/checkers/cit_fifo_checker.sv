// Port and pointer checks of cit_fifo.
module cit_fifo_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // PORTS
  cit_fifo_port_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // POINTERS
  // The write pointer leads the read pointer by the count, modulo DEPTH.
  logic [  PTR_W:0] ptr_sum;
  logic [PTR_W-1:0] write_expected;

  always_comb begin
    ptr_sum = (PTR_W + 1)'(read_ptr) + (PTR_W + 1)'(count);
    if (ptr_sum >= (PTR_W + 1)'(DEPTH)) begin
      ptr_sum = ptr_sum - (PTR_W + 1)'(DEPTH);
    end
    write_expected = PTR_W'(ptr_sum);
  end

  a_pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n) write_ptr == write_expected)
  else $error("write pointer does not lead the read pointer by the count");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_fifo cit_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .write_ptr (write_ptr),
    .read_ptr  (read_ptr)
);
