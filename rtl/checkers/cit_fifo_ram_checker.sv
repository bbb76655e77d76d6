// Port, head register and RAM access checks of cit_fifo_ram.
module cit_fifo_ram_checker #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned RAM_DEPTH  = 2,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH),
    localparam int unsigned STORED_W   = $clog2(RAM_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [   COUNT_W-1:0] count,
    input logic [           1:0] head_count_q,
    input logic [  STORED_W-1:0] stored_q,
    input logic                  read_pending_q,
    input logic                  ram_read,
    input logic                  ram_write,
    input logic                  bypass,
    input logic [RAM_ADDR_W-1:0] ram_read_ptr_q,
    input logic [RAM_ADDR_W-1:0] ram_write_ptr_q,
    input logic [     WIDTH-1:0] ram_rdata
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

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

  // OCCUPANCY
  a_count_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(head_count_q) + 32'(read_pending_q) + 32'(stored_q))
  else $error("count differs from the words in the head, in flight and in the RAM");

  // HEAD
  a_head_filled_first :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> head_count_q != '0)
  else $error("words held but the head register is empty");

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_count_q <= 2'd2)
  else $error("more than two head words");

  a_head_full_behind_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q != '0 |-> 32'(head_count_q) + 32'(read_pending_q) >= 2)
  else $error("RAM holds words while a head register is free");

  a_landing_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending_q |-> 32'(head_count_q) - 32'(pop_fire) <= 1)
  else $error("RAM word lands with both head registers kept");

  // RAM ACCESS
  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> ram_read_ptr_q != ram_write_ptr_q)
  else $error("RAM read of the word written in the same cycle");

  a_read_of_stored_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> stored_q != '0)
  else $error("RAM read with no stored word");

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_q) <= RAM_DEPTH)
  else $error("RAM holds more words than its depth");

  a_push_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bypass || ram_write) == push_fire) && !(bypass && ram_write))
  else $error("push not routed to exactly one of head and RAM");

  a_landing_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> !$isunknown(ram_rdata))
  else $error("RAM word landing in the head is unknown");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_fifo_ram cit_fifo_ram_checker #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .RAM_DEPTH(RAM_DEPTH)
) u_fifo_ram_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .push_data      (push_data),
    .pop_valid      (pop_valid),
    .pop_ready      (pop_ready),
    .pop_data       (pop_data),
    .count          (count),
    .head_count_q   (head_count_q),
    .stored_q       (stored_q),
    .read_pending_q (read_pending_q),
    .ram_read       (ram_read),
    .ram_write      (ram_write),
    .bypass         (bypass),
    .ram_read_ptr_q (ram_read_ptr_q),
    .ram_write_ptr_q(ram_write_ptr_q),
    .ram_rdata      (ram_rdata)
);
