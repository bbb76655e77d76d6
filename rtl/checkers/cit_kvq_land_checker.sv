// Bound assertions for the quantizer's landing snoop.
module cit_kvq_land_checker
  import cit_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter int unsigned COUNT_W = KVQ_BEAT_COUNT_W,
    parameter int unsigned BOUND_W = 2 * STAGE_ROW_WORDS * KVQ_BLOCK_LANES * $bits(kvq_bound_t)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [NUM_STAGE_SLOTS-1:0][COUNT_W-1:0] landed_count,
    input logic [NUM_STAGE_SLOTS-1:0][BOUND_W-1:0] lane_bound_q
);

  localparam int unsigned BOUNDS = BOUND_W / $bits(kvq_bound_t);
  localparam logic [BOUND_W-1:0] SLOT_CLEAR = {BOUNDS{KVQ_BOUND_HI_CLEAR, KVQ_BOUND_LO_CLEAR}};

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // A slot's bounds change only with a counted beat and are cleared with its count, so a slot
  // without beats holds no bound of an earlier tile.
  for (genvar slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin : g_slot
    a_bounds_cleared_with_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        landed_count[slot] == '0 |-> lane_bound_q[slot] == SLOT_CLEAR)
    else $error("staging slot without landed beats holds V bounds");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_kvq_land cit_kvq_land_checker #(.COUNT_W(BEAT_COUNT_W)) u_kvq_land_checker (.*);
