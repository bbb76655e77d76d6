// Per-core scheduler: local buffers, tile tags, flow control and dispatch to the FMCU.
module cit_sas
  import cit_pkg::*;
  import cit_sas_pkg::*;
#(
    parameter bit OUT_OF_ORDER = 1'b1  // 0 dispatches strictly in tile order
) (
    input logic clk,
    input logic rst_n,

    input  logic       stmu_core_post_valid,
    input  core_post_t stmu_core_post,
    output logic       core_stmu_post_ready,

    output logic         core_gbuf_rd_valid,
    output gbuf_rd_req_t core_gbuf_rd_req,
    input  logic         gbuf_core_rd_ready,
    input  logic         gbuf_core_rdata_valid,
    input  gbuf_word_t   gbuf_core_rdata,

    output logic      core_gbuf_dec_valid,
    output slot_ref_t core_gbuf_dec,
    input  logic      gbuf_core_dec_ready,

    output logic core_cmd_mac_active,

    // The zero threshold is the RFU's; it reaches the scheduler only through the shared port list.
    /* verilator lint_off UNUSEDSIGNAL */
    input fp32_t cmd_core_zero_threshold,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       sas_fmcu_load_valid,
    output fmcu_load_t sas_fmcu_load,
    output logic       sas_fmcu_beat_valid,
    output fmcu_beat_t sas_fmcu_beat,

    output logic                             sas_rfu_oprev_valid,
    output logic   [NUM_DPUS-1:0][1:0][31:0] sas_rfu_oprev,
    input  logic                             rfu_sas_score_credit,
    input  logic                             rfu_sas_o_valid,
    input  rfu_o_t                           rfu_sas_o,

    input logic        pquant_sas_row_valid,
    input pquant_row_t pquant_sas_row,

    output logic        sas_post_block_valid,
    output post_block_t sas_post_block,
    input  logic        post_sas_block_ready,
    input  logic        post_sas_credit,

    // Abort drain
    input  logic                     rfu_post_o_valid,
    input  rfu_o_t                   rfu_post_o,
    input  logic [NUM_JOB_TAGS-1:0]  cmd_unit_drain,
    input  logic                     core_sas_post_refund,
    output logic [NUM_TILE_TAGS-1:0] sas_core_tile_drop,
    output logic [NUM_JOB_TAGS-1:0]  sas_core_holds
);

  localparam int unsigned ENTRY_QUEUE_DEPTH = 2;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_QUEUE_DEPTH + 1);

  // INTAKE
  logic intake_dispatch_entry_valid;
  sas_entry_t intake_dispatch_entry;
  logic dispatch_intake_entry_ready;
  logic [1:0] flow_intake_q_free;
  logic [1:0] flow_intake_k_free;
  logic [1:0] flow_intake_v_free;
  logic intake_flow_q_claim_valid;
  logic intake_flow_k_claim_valid;
  logic intake_flow_v_claim_valid;
  logic intake_flow_q_loaded_valid;
  logic intake_flow_kv_loaded_valid;
  logic intake_flow_bank;
  tile_tag_t intake_flow_tile_tag;
  logic [NUM_JOB_TAGS-1:0] intake_sas_holds;
  logic intake_buf_q_wr_valid;
  logic intake_buf_kv_wr_valid;
  logic intake_buf_wr_select;
  slot_word_t intake_buf_wr_offset;
  gbuf_word_t intake_buf_wr_data;

  cit_sas_intake u_intake (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .stmu_core_post_valid       (stmu_core_post_valid),
      .stmu_core_post             (stmu_core_post),
      .core_stmu_post_ready       (core_stmu_post_ready),
      .core_gbuf_rd_valid         (core_gbuf_rd_valid),
      .core_gbuf_rd_req           (core_gbuf_rd_req),
      .gbuf_core_rd_ready         (gbuf_core_rd_ready),
      .gbuf_core_rdata_valid      (gbuf_core_rdata_valid),
      .gbuf_core_rdata            (gbuf_core_rdata),
      .core_gbuf_dec_valid        (core_gbuf_dec_valid),
      .core_gbuf_dec              (core_gbuf_dec),
      .gbuf_core_dec_ready        (gbuf_core_dec_ready),
      .intake_dispatch_entry_valid(intake_dispatch_entry_valid),
      .intake_dispatch_entry      (intake_dispatch_entry),
      .dispatch_intake_entry_ready(dispatch_intake_entry_ready),
      .flow_intake_q_free         (flow_intake_q_free),
      .flow_intake_k_free         (flow_intake_k_free),
      .flow_intake_v_free         (flow_intake_v_free),
      .intake_flow_q_claim_valid  (intake_flow_q_claim_valid),
      .intake_flow_k_claim_valid  (intake_flow_k_claim_valid),
      .intake_flow_v_claim_valid  (intake_flow_v_claim_valid),
      .intake_flow_q_loaded_valid (intake_flow_q_loaded_valid),
      .intake_flow_kv_loaded_valid(intake_flow_kv_loaded_valid),
      .intake_flow_bank           (intake_flow_bank),
      .intake_flow_tile_tag       (intake_flow_tile_tag),
      .cmd_unit_drain             (cmd_unit_drain),
      .intake_sas_holds           (intake_sas_holds),
      .intake_buf_q_wr_valid      (intake_buf_q_wr_valid),
      .intake_buf_kv_wr_valid     (intake_buf_kv_wr_valid),
      .intake_buf_wr_select       (intake_buf_wr_select),
      .intake_buf_wr_offset       (intake_buf_wr_offset),
      .intake_buf_wr_data         (intake_buf_wr_data)
  );

  // ENTRY QUEUE
  logic entry_dispatch_valid;
  sas_entry_t entry_dispatch_entry;
  logic dispatch_entry_ready;
  logic [ENTRY_COUNT_W-1:0] entry_count;

  cit_fifo #(
      .WIDTH($bits(sas_entry_t)),
      .DEPTH(ENTRY_QUEUE_DEPTH)
  ) u_entry_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(intake_dispatch_entry_valid),
      .push_ready(dispatch_intake_entry_ready),
      .push_data (intake_dispatch_entry),
      .pop_valid (entry_dispatch_valid),
      .pop_ready (dispatch_entry_ready),
      .pop_data  (entry_dispatch_entry),
      .count     (entry_count)
  );

  // Occupancy is not needed beyond push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRY_COUNT_W-1:0] entry_count_unused;
  assign entry_count_unused = entry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job tags in the entry queue
  logic [NUM_JOB_TAGS-1:0][ENTRY_COUNT_W-1:0] entry_tag_count_q;
  logic [NUM_JOB_TAGS-1:0] entry_holds;

  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_entry_tag
    logic push_tag;
    logic pop_tag;

    assign push_tag = intake_dispatch_entry_valid && dispatch_intake_entry_ready &&
        (intake_dispatch_entry.job_tag == job_tag_t'(tag));
    assign pop_tag = entry_dispatch_valid && dispatch_entry_ready &&
        (entry_dispatch_entry.job_tag == job_tag_t'(tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_tag_count_q[tag] <= '0;
      end else if (push_tag || pop_tag) begin
        entry_tag_count_q[tag] <= entry_tag_count_q[tag] + ENTRY_COUNT_W'(push_tag) -
            ENTRY_COUNT_W'(pop_tag);
      end
    end

    assign entry_holds[tag] = entry_tag_count_q[tag] != '0;
  end

  // FLOW CONTROL
  logic flow_dispatch_score_avail;
  logic flow_dispatch_post_avail;
  logic dispatch_flow_score_take;
  logic dispatch_flow_post_take;
  logic dispatch_flow_p_claim_valid;
  tile_tag_t dispatch_flow_p_claim_tag;
  logic [1:0] flow_dispatch_p_free;
  logic [1:0][RG_COUNT_W-1:0] flow_dispatch_p_row_groups;
  // Buffer state and the read-side view below are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  buf_state_e [1:0] flow_q_state;
  buf_state_e [1:0] flow_k_state;
  buf_state_e [1:0] flow_v_state;
  tile_tag_t [1:0] flow_k_tag;
  tile_tag_t [1:0] flow_v_tag;
  logic [1:0] flow_p_owned;
  tile_tag_t [1:0] flow_p_tag;
  logic flow_score_full;
  logic flow_post_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RG_W-1:0] dispatch_flow_p_claim_row_group;
  job_tag_t dispatch_flow_p_claim_job;
  logic flow_dispatch_quiet;
  logic dispatch_flow_op_fire;
  logic dispatch_flow_qk_fire;
  logic dispatch_flow_free_q_valid;
  logic dispatch_flow_free_q_bank;
  logic dispatch_flow_free_k_valid;
  logic dispatch_flow_free_v_valid;
  logic dispatch_flow_free_p_valid;
  logic dispatch_flow_free_parity;
  logic [NUM_JOB_TAGS-1:0] dispatch_sas_holds;
  logic [NUM_JOB_TAGS-1:0] flow_sas_holds;
  logic issue_flow_tile_end;
  logic issue_flow_block_end;
  // DISPATCH
  logic dispatch_issue_op_valid;
  sas_op_t dispatch_issue_op;
  logic issue_dispatch_op_ready;

  cit_sas_flow u_flow (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rfu_sas_score_credit       (rfu_sas_score_credit),
      .post_sas_credit            (post_sas_credit),
      .core_sas_post_refund       (core_sas_post_refund),
      .dispatch_flow_score_take   (dispatch_flow_score_take),
      .dispatch_flow_post_take    (dispatch_flow_post_take),
      .flow_dispatch_score_avail  (flow_dispatch_score_avail),
      .flow_dispatch_post_avail   (flow_dispatch_post_avail),
      .intake_flow_q_claim_valid  (intake_flow_q_claim_valid),
      .intake_flow_k_claim_valid  (intake_flow_k_claim_valid),
      .intake_flow_v_claim_valid  (intake_flow_v_claim_valid),
      .intake_flow_q_loaded_valid (intake_flow_q_loaded_valid),
      .intake_flow_kv_loaded_valid(intake_flow_kv_loaded_valid),
      .intake_flow_bank           (intake_flow_bank),
      .intake_flow_tile_tag       (intake_flow_tile_tag),
      .flow_intake_q_free         (flow_intake_q_free),
      .flow_intake_k_free         (flow_intake_k_free),
      .flow_intake_v_free         (flow_intake_v_free),
      .dispatch_flow_p_claim_valid(dispatch_flow_p_claim_valid),
      .dispatch_flow_p_claim_tag  (dispatch_flow_p_claim_tag),
      .dispatch_flow_p_claim_row_group(dispatch_flow_p_claim_row_group),
      .dispatch_flow_p_claim_job  (dispatch_flow_p_claim_job),
      .dispatch_flow_op_fire      (dispatch_flow_op_fire),
      .dispatch_flow_op_tag       (dispatch_issue_op.tag),
      .dispatch_flow_qk_fire      (dispatch_flow_qk_fire),
      .dispatch_flow_free_q_valid (dispatch_flow_free_q_valid),
      .dispatch_flow_free_q_bank  (dispatch_flow_free_q_bank),
      .dispatch_flow_free_k_valid (dispatch_flow_free_k_valid),
      .dispatch_flow_free_v_valid (dispatch_flow_free_v_valid),
      .dispatch_flow_free_p_valid (dispatch_flow_free_p_valid),
      .dispatch_flow_free_parity  (dispatch_flow_free_parity),
      .flow_dispatch_quiet        (flow_dispatch_quiet),
      .cmd_unit_drain             (cmd_unit_drain),
      .rfu_sas_o_valid            (rfu_sas_o_valid),
      .rfu_sas_o                  (rfu_sas_o),
      .rfu_post_o_valid           (rfu_post_o_valid),
      .rfu_post_o                 (rfu_post_o),
      .flow_sas_holds             (flow_sas_holds),
      .flow_sas_tile_drop         (sas_core_tile_drop),
      .pquant_sas_row_valid       (pquant_sas_row_valid),
      .pquant_sas_row             (pquant_sas_row),
      .flow_dispatch_p_free       (flow_dispatch_p_free),
      .flow_dispatch_p_row_groups (flow_dispatch_p_row_groups),
      .sas_fmcu_beat_valid        (sas_fmcu_beat_valid),
      .sas_fmcu_beat              (sas_fmcu_beat),
      .issue_flow_tile_end        (issue_flow_tile_end),
      .issue_flow_block_end       (issue_flow_block_end),
      .flow_q_state               (flow_q_state),
      .flow_k_state               (flow_k_state),
      .flow_v_state               (flow_v_state),
      .flow_k_tag                 (flow_k_tag),
      .flow_v_tag                 (flow_v_tag),
      .flow_p_owned               (flow_p_owned),
      .flow_p_tag                 (flow_p_tag),
      .flow_score_full            (flow_score_full),
      .flow_post_full             (flow_post_full)
  );

  cit_sas_dispatch #(
      .OUT_OF_ORDER(OUT_OF_ORDER)
  ) u_dispatch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .entry_dispatch_valid       (entry_dispatch_valid),
      .entry_dispatch_entry       (entry_dispatch_entry),
      .dispatch_entry_ready       (dispatch_entry_ready),
      .flow_dispatch_score_avail  (flow_dispatch_score_avail),
      .flow_dispatch_post_avail   (flow_dispatch_post_avail),
      .flow_dispatch_p_free       (flow_dispatch_p_free),
      .flow_dispatch_p_row_groups (flow_dispatch_p_row_groups),
      .dispatch_flow_score_take   (dispatch_flow_score_take),
      .dispatch_flow_post_take    (dispatch_flow_post_take),
      .dispatch_flow_p_claim_valid(dispatch_flow_p_claim_valid),
      .dispatch_flow_p_claim_tag  (dispatch_flow_p_claim_tag),
      .dispatch_flow_p_claim_row_group(dispatch_flow_p_claim_row_group),
      .dispatch_flow_p_claim_job  (dispatch_flow_p_claim_job),
      .cmd_unit_drain             (cmd_unit_drain),
      .flow_dispatch_quiet        (flow_dispatch_quiet),
      .dispatch_flow_op_fire      (dispatch_flow_op_fire),
      .dispatch_flow_qk_fire      (dispatch_flow_qk_fire),
      .dispatch_flow_free_q_valid (dispatch_flow_free_q_valid),
      .dispatch_flow_free_q_bank  (dispatch_flow_free_q_bank),
      .dispatch_flow_free_k_valid (dispatch_flow_free_k_valid),
      .dispatch_flow_free_v_valid (dispatch_flow_free_v_valid),
      .dispatch_flow_free_p_valid (dispatch_flow_free_p_valid),
      .dispatch_flow_free_parity  (dispatch_flow_free_parity),
      .dispatch_sas_holds         (dispatch_sas_holds),
      .dispatch_issue_op_valid    (dispatch_issue_op_valid),
      .dispatch_issue_op          (dispatch_issue_op),
      .issue_dispatch_op_ready    (issue_dispatch_op_ready),
      .sas_post_block_valid       (sas_post_block_valid),
      .sas_post_block             (sas_post_block),
      .post_sas_block_ready       (post_sas_block_ready)
  );

  // ISSUE
  logic issue_qbuf_rd_valid;
  logic issue_qbuf_rd_bank;
  logic [ROW_W-1:0] issue_qbuf_rd_row;
  logic [511:0] qbuf_issue_row;
  logic [3:0][15:0] qbuf_issue_scales;
  logic issue_pbuf_rd_valid;
  logic issue_pbuf_rd_parity;
  logic [RG_W-1:0] issue_pbuf_rd_row_group;
  logic [DPU_W-1:0] issue_pbuf_rd_row;
  logic [1:0][P_WORD_W-1:0] pbuf_issue_words;
  logic issue_kbuf_rd_valid;
  logic issue_kbuf_rd_parity;
  logic [KEY_W-1:0] issue_kbuf_rd_key;
  logic [1023:0] kbuf_issue_row;
  logic [3:0][15:0] kbuf_issue_scales;
  logic issue_vbuf_rd_valid;
  logic issue_vbuf_rd_parity;
  logic [KEY_W-1:0] issue_vbuf_rd_lane;
  logic [511:0] vbuf_issue_lanes;
  logic [3:0][15:0] vbuf_issue_scales;
  logic [3:0][15:0] vbuf_issue_mids;
  /* verilator lint_off UNUSEDSIGNAL */
  logic issue_load_valid_s0;
  sas_op_t issue_load_op_s0;
  logic issue_beat_valid_s0;
  sas_op_t issue_beat_op_s0;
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
      .qbuf_issue_row         (qbuf_issue_row),
      .qbuf_issue_scales      (qbuf_issue_scales),
      .issue_pbuf_rd_valid    (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity   (issue_pbuf_rd_parity),
      .issue_pbuf_rd_row_group(issue_pbuf_rd_row_group),
      .issue_pbuf_rd_row      (issue_pbuf_rd_row),
      .pbuf_issue_words       (pbuf_issue_words),
      .issue_kbuf_rd_valid    (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity   (issue_kbuf_rd_parity),
      .issue_kbuf_rd_key      (issue_kbuf_rd_key),
      .kbuf_issue_row         (kbuf_issue_row),
      .kbuf_issue_scales      (kbuf_issue_scales),
      .issue_vbuf_rd_valid    (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity   (issue_vbuf_rd_parity),
      .issue_vbuf_rd_lane     (issue_vbuf_rd_lane),
      .vbuf_issue_lanes       (vbuf_issue_lanes),
      .vbuf_issue_scales      (vbuf_issue_scales),
      .vbuf_issue_mids        (vbuf_issue_mids),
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

  // LOCAL BUFFERS
  cit_sas_qbuf u_qbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .intake_buf_q_wr_valid(intake_buf_q_wr_valid),
      .intake_buf_wr_select (intake_buf_wr_select),
      .intake_buf_wr_offset (intake_buf_wr_offset),
      .intake_buf_wr_data   (intake_buf_wr_data),
      .issue_qbuf_rd_valid  (issue_qbuf_rd_valid),
      .issue_qbuf_rd_bank   (issue_qbuf_rd_bank),
      .issue_qbuf_rd_row    (issue_qbuf_rd_row),
      .qbuf_issue_row       (qbuf_issue_row),
      .qbuf_issue_scales    (qbuf_issue_scales)
  );

  cit_sas_kvbuf u_kvbuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .intake_buf_kv_wr_valid(intake_buf_kv_wr_valid),
      .intake_buf_wr_select  (intake_buf_wr_select),
      .intake_buf_wr_offset  (intake_buf_wr_offset),
      .intake_buf_wr_data    (intake_buf_wr_data),
      .issue_kbuf_rd_valid   (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity  (issue_kbuf_rd_parity),
      .issue_kbuf_rd_key     (issue_kbuf_rd_key),
      .kbuf_issue_row        (kbuf_issue_row),
      .kbuf_issue_scales     (kbuf_issue_scales),
      .issue_vbuf_rd_valid   (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity  (issue_vbuf_rd_parity),
      .issue_vbuf_rd_lane    (issue_vbuf_rd_lane),
      .vbuf_issue_lanes      (vbuf_issue_lanes),
      .vbuf_issue_scales     (vbuf_issue_scales),
      .vbuf_issue_mids       (vbuf_issue_mids)
  );

  cit_sas_pbuf u_pbuf (
      .clk                    (clk),
      .pquant_sas_row_valid   (pquant_sas_row_valid),
      .pquant_sas_row         (pquant_sas_row),
      .issue_pbuf_rd_valid    (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity   (issue_pbuf_rd_parity),
      .issue_pbuf_rd_row_group(issue_pbuf_rd_row_group),
      .issue_pbuf_rd_row      (issue_pbuf_rd_row),
      .pbuf_issue_words       (pbuf_issue_words)
  );

  // HELD TAGS
  assign sas_core_holds = intake_sas_holds | entry_holds | dispatch_sas_holds | flow_sas_holds;

  // ACCUMULATOR
  /* verilator lint_off UNUSEDSIGNAL */
  logic acc_read_valid;
  acc_addr_t acc_read_addr;
  logic acc_read_first_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_sas_acc u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .sas_fmcu_beat_valid(sas_fmcu_beat_valid),
      .sas_fmcu_beat      (sas_fmcu_beat),
      .rfu_sas_o_valid    (rfu_sas_o_valid),
      .rfu_sas_o          (rfu_sas_o),
      .flow_acc_tile_drop (sas_core_tile_drop),
      .sas_rfu_oprev_valid(sas_rfu_oprev_valid),
      .sas_rfu_oprev      (sas_rfu_oprev),
      .acc_read_valid     (acc_read_valid),
      .acc_read_addr      (acc_read_addr),
      .acc_read_first_tile(acc_read_first_tile)
  );

endmodule
