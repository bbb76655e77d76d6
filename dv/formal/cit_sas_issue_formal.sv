// Formal harness for beat order and stationary-row binding of the scheduler's issue stage.
module cit_sas_issue_formal
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic    clk,
    input logic    dispatch_issue_op_valid,
    input sas_op_t dispatch_issue_op
);

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  // The operation stream is free, so the result holds for any dispatcher. Buffer contents do not
  // steer the issue stage and are tied off.
  logic issue_dispatch_op_ready;
  logic issue_qbuf_rd_valid;
  logic issue_qbuf_rd_bank;
  logic issue_pbuf_rd_valid;
  logic issue_pbuf_rd_parity;
  logic issue_kbuf_rd_valid;
  logic issue_kbuf_rd_parity;
  logic issue_vbuf_rd_valid;
  logic issue_vbuf_rd_parity;
  logic sas_fmcu_load_valid;
  fmcu_load_t sas_fmcu_load;
  logic sas_fmcu_beat_valid;
  fmcu_beat_t sas_fmcu_beat;
  logic issue_load_valid_s0;
  sas_op_t issue_load_op_s0;
  sas_op_t issue_beat_op_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_W-1:0] issue_qbuf_rd_row;
  logic [RG_W-1:0] issue_pbuf_rd_row_group;
  logic [DPU_W-1:0] issue_pbuf_rd_row;
  logic [KEY_W-1:0] issue_kbuf_rd_key;
  logic [KEY_W-1:0] issue_vbuf_rd_lane;
  logic core_cmd_mac_active;
  logic issue_flow_tile_end;
  logic issue_flow_block_end;
  logic issue_beat_valid_s0;
  logic issue_beat_parity_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_sas_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dispatch_issue_op_valid(dispatch_issue_op_valid),
      .dispatch_issue_op      (dispatch_issue_op),
      .issue_dispatch_op_ready(issue_dispatch_op_ready),
      .issue_qbuf_rd_valid    (issue_qbuf_rd_valid),
      .issue_qbuf_rd_bank     (issue_qbuf_rd_bank),
      .issue_qbuf_rd_row      (issue_qbuf_rd_row),
      .qbuf_issue_row         ('0),
      .qbuf_issue_scales      ('0),
      .issue_pbuf_rd_valid    (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity   (issue_pbuf_rd_parity),
      .issue_pbuf_rd_row_group(issue_pbuf_rd_row_group),
      .issue_pbuf_rd_row      (issue_pbuf_rd_row),
      .pbuf_issue_words       ('0),
      .issue_kbuf_rd_valid    (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity   (issue_kbuf_rd_parity),
      .issue_kbuf_rd_key      (issue_kbuf_rd_key),
      .kbuf_issue_row         ('0),
      .kbuf_issue_scales      ('0),
      .issue_vbuf_rd_valid    (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity   (issue_vbuf_rd_parity),
      .issue_vbuf_rd_lane     (issue_vbuf_rd_lane),
      .vbuf_issue_lanes       ('0),
      .vbuf_issue_scales      ('0),
      .vbuf_issue_mids        ('0),
      .sas_fmcu_load_valid    (sas_fmcu_load_valid),
      .sas_fmcu_load          (sas_fmcu_load),
      .sas_fmcu_beat_valid    (sas_fmcu_beat_valid),
      .sas_fmcu_beat          (sas_fmcu_beat),
      .core_cmd_mac_active    (core_cmd_mac_active),
      .issue_flow_tile_end    (issue_flow_tile_end),
      .issue_flow_block_end   (issue_flow_block_end),
      .issue_load_valid_s0    (issue_load_valid_s0),
      .issue_load_op_s0       (issue_load_op_s0),
      .issue_beat_valid_s0    (issue_beat_valid_s0),
      .issue_beat_op_s0       (issue_beat_op_s0),
      .issue_beat_parity_s1   (issue_beat_parity_s1)
  );

  // PROPERTIES
  // The task keeps only the beat-order and stationary-row assertions of the checker. The others
  // need the flow and the dispatcher and are proved in the scheduler harness.
  cit_sas_order_checker u_checker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .intake_dispatch_entry_valid(1'b0),
      .dispatch_intake_entry_ready(1'b0),
      .intake_dispatch_entry      ('0),
      .entry_dispatch_valid       (1'b0),
      .dispatch_entry_ready       (1'b0),
      .entry_dispatch_entry       ('0),
      .dispatch_issue_op_valid    (dispatch_issue_op_valid),
      .issue_dispatch_op_ready    (issue_dispatch_op_ready),
      .dispatch_issue_op          (dispatch_issue_op),
      .dispatch_flow_p_claim_valid(1'b0),
      .dispatch_flow_p_claim_tag  ('0),
      .dispatch_flow_free_q_valid (1'b0),
      .dispatch_flow_free_q_bank  (1'b0),
      .dispatch_flow_free_k_valid (1'b0),
      .dispatch_flow_free_v_valid (1'b0),
      .dispatch_flow_free_p_valid (1'b0),
      .dispatch_flow_free_parity  (1'b0),
      .cmd_unit_drain             ('0),
      .issue_load_valid_s0        (issue_load_valid_s0),
      .issue_load_op_s0           (issue_load_op_s0),
      .issue_beat_op_s0           (issue_beat_op_s0),
      .issue_qbuf_rd_valid        (issue_qbuf_rd_valid),
      .issue_qbuf_rd_bank         (issue_qbuf_rd_bank),
      .issue_pbuf_rd_valid        (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity       (issue_pbuf_rd_parity),
      .issue_kbuf_rd_valid        (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity       (issue_kbuf_rd_parity),
      .issue_vbuf_rd_valid        (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity       (issue_vbuf_rd_parity),
      .sas_fmcu_load_valid        (sas_fmcu_load_valid),
      .sas_fmcu_load              (sas_fmcu_load),
      .sas_fmcu_beat_valid        (sas_fmcu_beat_valid),
      .sas_fmcu_beat              (sas_fmcu_beat),
      .flow_q_state               ('0),
      .flow_k_state               ('0),
      .flow_v_state               ('0),
      .flow_k_tag                 ('0),
      .flow_v_tag                 ('0),
      .flow_p_owned               ('0),
      .flow_p_tag                 ('0),
      .flow_dispatch_p_row_groups ('0),
      .flow_intake_q_free         ('0),
      .flow_intake_k_free         ('0),
      .flow_intake_v_free         ('0),
      .flow_dispatch_p_free       ('0),
      .entry_queue_count          ('0),
      .entry_queue_read_ptr       ('0),
      .entry_queue_write_ptr      ('0),
      .entry_queue_entries        ('{default: '0}),
      .dispatch_qk_active         (1'b0),
      .dispatch_qk_next           ('0),
      .dispatch_pv_active         (1'b0),
      .dispatch_pv_next           ('0),
      .dispatch_block_pending     ('0),
      .dispatch_block_bank        (1'b0),
      .dispatch_block_job         ('0),
      .dispatch_block_shown       (1'b0),
      .pv_queue_count             ('0),
      .pv_queue_read_ptr          ('0),
      .pv_queue_write_ptr         ('0),
      .pv_queue_push_ready        (1'b0),
      .pv_queue_entries           ('{default: '0}),
      .issue_next_valid           (1'b0),
      .issue_next_op              ('0),
      .issue_beat_valid_s0        (1'b0),
      .issue_beat_index_s0        ('0),
      .issue_beat_valid_s1        (1'b0),
      .issue_beat_side_s1         ('0),
      .issue_beat_tile_end_s1     (1'b0),
      .issue_beat_block_end_s1    (1'b0),
      .issue_flow_tile_end        (1'b0),
      .issue_flow_block_end       (1'b0),
      .flow_ops_count             ('0),
      .flow_op_end                ('0),
      .flow_retire                ('0)
  );

endmodule
