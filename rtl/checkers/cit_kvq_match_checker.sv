// Bound assertions for the scale queue of the row max-abs path.
module cit_kvq_match_checker (
    input logic clk,
    input logic rst_n,
    input logic scale_push_valid,
    input logic scale_push_ready
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // SCALE QUEUE ROOM
  a_scale_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) scale_push_valid |-> scale_push_ready)
  else $error("scale pushed into a full scale queue");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_kvq_match cit_kvq_match_checker u_kvq_match_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .scale_push_valid(scale_push_valid),
    .scale_push_ready(scale_push_ready)
);
