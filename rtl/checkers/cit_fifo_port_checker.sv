// Port checks shared by the FIFO checkers: occupancy, order and push_ready.
module cit_fifo_port_checker #(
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
    input logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> count < COUNT_W'(DEPTH))
  else $error("push into a full FIFO");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count != '0)
  else $error("pop from an empty FIFO");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("count above depth");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push_fire
  )) - COUNT_W'($past(
      pop_fire
  )))
  else $error("count does not follow the handshakes");

  a_pop_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0))
  else $error("pop_valid disagrees with count");

  // SCOREBOARD
  // A shadow copy of every pushed word is compared with the word popped, and a count of its
  // own is kept from reset. They mirror the sequence numbers of the formal harness.
  logic [COUNT_W-1:0] held_q;
  logic [  PTR_W-1:0] shadow_write_q;
  logic [  PTR_W-1:0] shadow_read_q;
  logic [  WIDTH-1:0] shadow_q       [DEPTH];
  logic               full_q;
  logic               out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      full_q         <= 1'b1;
      out_of_reset_q <= 1'b0;
    end else begin
      held_q <= held_q + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
      if (push_fire) begin
        shadow_write_q <= (shadow_write_q == LAST_ENTRY) ? '0 : shadow_write_q + PTR_W'(1);
      end
      if (pop_fire) begin
        shadow_read_q <= (shadow_read_q == LAST_ENTRY) ? '0 : shadow_read_q + PTR_W'(1);
      end
      full_q         <= held_q == COUNT_W'(DEPTH);
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      shadow_q[shadow_write_q] <= push_data;
    end
  end

  a_count_matches_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) count == held_q)
  else $error("count differs from pushes minus pops since reset");

  a_pop_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_data == shadow_q[shadow_read_q])
  else $error("popped word is not the oldest word pushed");

  // READY
  a_ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready |-> count < COUNT_W'(DEPTH))
  else $error("push_ready high while full");

  a_ready_after_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_ready || full_q || count == COUNT_W'(DEPTH))
  else $error("push_ready low although the FIFO was not full in this cycle or the last");

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> push_ready == (count != COUNT_W'(DEPTH)))
  else $error("push_ready does not follow the count");

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH(WIDTH)
  ) u_push_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (push_valid),
      .ready  (push_ready),
      .payload(push_data)
  );

  cit_hs_checker #(
      .WIDTH(WIDTH)
  ) u_pop_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pop_valid),
      .ready  (pop_ready),
      .payload(pop_data)
  );

  /* verilator lint_on SYNCASYNCNET */

endmodule
