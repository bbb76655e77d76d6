// Bound assertions of cit_fmcu: shadow loading, op changes, P code sums and fixed result latency.
// The checker takes whole payloads and reads only some of their fields.
/* verilator lint_off UNUSEDSIGNAL */
module cit_fmcu_checker
  import cit_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sas_fmcu_load_valid,
    input fmcu_load_t   sas_fmcu_load,
    input logic         sas_fmcu_beat_valid,
    input fmcu_beat_t   sas_fmcu_beat,
    input logic         fmcu_rfu_result_valid,
    input fmcu_result_t fmcu_rfu_result
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // SHADOW LOADS SINCE THE LAST SWAP
  logic [NUM_DPUS-1:0] loaded_q;
  logic [NUM_DPUS-1:0] load_now;
  logic                swap_now;

  assign swap_now = sas_fmcu_beat_valid && sas_fmcu_beat.swap;

  always_comb begin
    load_now = '0;
    if (sas_fmcu_load_valid) begin
      load_now[sas_fmcu_load.dpu] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (swap_now) begin
      loaded_q <= load_now;
    end else begin
      loaded_q <= loaded_q | load_now;
    end
  end

  a_swap_after_full_load :
  assert property (@(posedge clk) disable iff (!rst_n) swap_now |-> &loaded_q)
  else $error("swap before all eight shadow rows were loaded");

  // OP CHANGES ONLY ON A SWAP
  // The operand flops keep the stationary row as the narrow or the wide operand from its swap
  // on, so a beat without a swap must repeat the op of the beat before it.
  logic    op_known_q;
  mac_op_e op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_known_q <= 1'b0;
      op_q       <= OP_QK;
    end else if (sas_fmcu_beat_valid) begin
      op_known_q <= 1'b1;
      op_q       <= sas_fmcu_beat.side.op;
    end
  end

  a_op_held_between_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
    sas_fmcu_beat_valid && !sas_fmcu_beat.swap |-> op_known_q && (sas_fmcu_beat.side.op == op_q))
  else $error("op changed on a beat without a swap");

  // P CODE SUMS
  // Key group 0 of a row half holds at most 64 codes of 255 and key group 1 at most 32.
  localparam logic [P_CODE_SUM_W-1:0] WIDE_SUM_MAX = P_CODE_SUM_W'(64 * 255);
  localparam logic [P_CODE_SUM_W-1:0] NARROW_SUM_MAX = P_CODE_SUM_W'(32 * 255);

  a_pv_sums_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sas_fmcu_load_valid && (sas_fmcu_load.op == OP_PV) |->
    (sas_fmcu_load.sums[0] <= WIDE_SUM_MAX) && (sas_fmcu_load.sums[2] <= WIDE_SUM_MAX) &&
    (sas_fmcu_load.sums[1] <= NARROW_SUM_MAX) && (sas_fmcu_load.sums[3] <= NARROW_SUM_MAX))
  else $error("P code sum of a PV row above its key group's largest");

  // FIXED LATENCY
  // The property is the fourteen-cycle history itself, so its cost is accepted.
  /* verilator lint_off TICKCOUNT */
  a_result_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    sas_fmcu_beat_valid |-> ##FMCU_LATENCY fmcu_rfu_result_valid)
  else $error("no result FMCU_LATENCY cycles after a beat");

  a_result_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fmcu_rfu_result_valid |-> $past(
      sas_fmcu_beat_valid, FMCU_LATENCY
  ))
  else $error("result without a beat FMCU_LATENCY cycles earlier");

  a_side_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    fmcu_rfu_result_valid |-> fmcu_rfu_result.side == $past(
      sas_fmcu_beat.side, FMCU_LATENCY
  ))
  else $error("side band changed on its way through");

  /* verilator lint_on TICKCOUNT */

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sas_fmcu_load_valid, sas_fmcu_beat_valid, fmcu_rfu_result_valid}
  ))
  else $error("FMCU valid is unknown");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_fmcu cit_fmcu_checker u_cit_fmcu_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sas_fmcu_load_valid(sas_fmcu_load_valid),
    .sas_fmcu_load(sas_fmcu_load),
    .sas_fmcu_beat_valid(sas_fmcu_beat_valid),
    .sas_fmcu_beat(sas_fmcu_beat),
    .fmcu_rfu_result_valid(fmcu_rfu_result_valid),
    .fmcu_rfu_result(fmcu_rfu_result)
);
/* verilator lint_on UNUSEDSIGNAL */
