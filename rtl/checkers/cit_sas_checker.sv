// Handshake, buffer ownership and credit checks of the core scheduler.
module cit_sas_checker
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    // The checks read only some fields of each stream.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input logic         stmu_core_post_valid,
    input core_post_t   stmu_core_post,
    input logic         core_stmu_post_ready,
    input logic         core_gbuf_rd_valid,
    input gbuf_rd_req_t core_gbuf_rd_req,
    input logic         gbuf_core_rd_ready,
    input logic         gbuf_core_rdata_valid,
    input logic         core_gbuf_dec_valid,
    input slot_ref_t    core_gbuf_dec,
    input logic         gbuf_core_dec_ready,
    input logic         sas_post_block_valid,
    input post_block_t  sas_post_block,
    input logic         post_sas_block_ready,

    input logic       intake_buf_q_wr_valid,
    input logic       intake_buf_kv_wr_valid,
    input logic       intake_buf_wr_select,
    input slot_word_t intake_buf_wr_offset,

    input buf_state_e  [1:0]                 flow_q_state,
    input buf_state_e  [1:0]                 flow_k_state,
    input buf_state_e  [1:0]                 flow_v_state,
    input tile_tag_t   [1:0]                 flow_k_tag,
    input tile_tag_t   [1:0]                 flow_v_tag,
    input logic        [1:0]                 flow_p_owned,
    input tile_tag_t   [1:0]                 flow_p_tag,
    input logic        [1:0][RG_COUNT_W-1:0] flow_dispatch_p_row_groups,
    input logic                              flow_dispatch_score_avail,
    input logic                              flow_dispatch_post_avail,
    input logic                              dispatch_flow_score_take,
    input logic                              dispatch_flow_post_take,
    input logic                              flow_score_full,
    input logic                              flow_post_full,
    input logic                              rfu_sas_score_credit,
    input logic                              post_sas_credit,
    input logic                              pquant_sas_row_valid,
    input pquant_row_t                       pquant_sas_row,

    input logic       issue_load_valid_s0,
    input sas_op_t    issue_load_op_s0,
    input logic       issue_beat_valid_s0,
    input sas_op_t    issue_beat_op_s0,
    input logic       issue_beat_parity_s1,
    input logic       sas_fmcu_beat_valid,
    input fmcu_beat_t sas_fmcu_beat,

    input logic      acc_read_valid,
    input acc_addr_t acc_read_addr,
    input logic      acc_read_first_tile,
    input logic      acc_write,
    input logic      rfu_sas_o_valid,
    input rfu_o_t    rfu_sas_o,

    input logic            entry_dispatch_valid,
    input sas_entry_t      entry_dispatch_entry,
    input logic            dispatch_pick_qk,
    input logic [RG_W-1:0] dispatch_qk_row_group,
    input logic            dispatch_qk_last_row_group,
    input logic            dispatch_pick_pv,
    input logic [RG_W-1:0] dispatch_pv_row_group,
    input logic [1:0]      dispatch_pv_serve,
    input logic            dispatch_pv_last_tile,
    input logic            dispatch_issue_op_valid,
    input sas_op_t         dispatch_issue_op,
    input job_tag_t        dispatch_pv_job,

    input logic [NUM_JOB_TAGS-1:0]                cmd_unit_drain,
    input logic [NUM_JOB_TAGS-1:0]                sas_core_holds,
    input logic                                   intake_dispatch_entry_valid,
    input logic                                   dispatch_intake_entry_ready,
    input sas_entry_t                             intake_dispatch_entry,
    input logic                                   rfu_post_o_valid,
    input rfu_o_t                                 rfu_post_o,
    input job_tag_t [NUM_TILE_TAGS-1:0]           flow_tile_job,
    input logic [NUM_TILE_TAGS-1:0][3:0]          flow_tile_ops,
    input logic [3:0]                             flow_ops_count,
    input logic [3:0]                             flow_p_pending,
    input logic                                   dispatch_flow_p_claim_valid,
    input tile_tag_t                              dispatch_flow_p_claim_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH($bits(core_post_t))
  ) u_post_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_core_post_valid),
      .ready  (core_stmu_post_ready),
      .payload(stmu_core_post)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_rd_req_t))
  ) u_gbuf_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (core_gbuf_rd_valid),
      .ready  (gbuf_core_rd_ready),
      .payload(core_gbuf_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_ref_t))
  ) u_gbuf_dec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (core_gbuf_dec_valid),
      .ready  (gbuf_core_dec_ready),
      .payload(core_gbuf_dec)
  );

  cit_hs_checker #(
      .WIDTH($bits(post_block_t))
  ) u_post_block_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sas_post_block_valid),
      .ready  (post_sas_block_ready),
      .payload(sas_post_block)
  );

  a_read_return_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_core_rdata_valid == (intake_buf_q_wr_valid || intake_buf_kv_wr_valid))
  else $error("global buffer read data off its expected cycle");

  // BUFFER FILLS
  // A local buffer is written only between its claim and the end of its copy.
  logic wr_k_area;

  assign wr_k_area = !intake_buf_wr_offset[8] ||
      ((intake_buf_wr_offset[8:7] == 2'b11) && (intake_buf_wr_offset[5:4] == 2'b00));

  a_q_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_buf_q_wr_valid |-> flow_q_state[intake_buf_wr_select] == BUF_FILL)
  else $error("Q buffer bank written while in use");

  a_k_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_buf_kv_wr_valid && wr_k_area |-> flow_k_state[intake_buf_wr_select] == BUF_FILL)
  else $error("K buffer written while its tile is in use");

  a_v_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_buf_kv_wr_valid && !wr_k_area |-> flow_v_state[intake_buf_wr_select] == BUF_FILL)
  else $error("V buffer written while its tile is in use");

  // The K and V arrays take each word one cycle after its return, so the tile is still filling
  // in that cycle and no read of it can meet the write.
  a_k_fill_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_buf_kv_wr_valid && wr_k_area |=>
      flow_k_state[$past(intake_buf_wr_select)] == BUF_FILL)
  else $error("K word lands after its tile turned ready");

  a_v_fill_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_buf_kv_wr_valid && !wr_k_area |=>
      flow_v_state[$past(intake_buf_wr_select)] == BUF_FILL)
  else $error("V word lands after its tile turned ready");

  a_p_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pquant_sas_row_valid |-> flow_p_owned[pquant_sas_row.tag[0]] &&
      (flow_p_tag[pquant_sas_row.tag[0]] == pquant_sas_row.tag) &&
      (flow_dispatch_p_row_groups[pquant_sas_row.tag[0]] == RG_COUNT_W'(pquant_sas_row.row_group)))
  else $error("P row written into a buffer of another tile or a row group already released");

  // OPERAND READS
  // Every load and beat reads the buffers that hold its own tile, scales included.
  a_q_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_load_valid_s0 && (issue_load_op_s0.op == OP_QK) |->
      flow_q_state[issue_load_op_s0.bank] == BUF_READY)
  else $error("Q row loaded from a bank that is not ready");

  a_p_load_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_load_valid_s0 && (issue_load_op_s0.op == OP_PV) |->
      flow_p_owned[issue_load_op_s0.tag[0]] &&
      (flow_p_tag[issue_load_op_s0.tag[0]] == issue_load_op_s0.tag) &&
      (flow_dispatch_p_row_groups[issue_load_op_s0.tag[0]] >
       RG_COUNT_W'(issue_load_op_s0.row_group)))
  else $error("P rows loaded before they are complete or from another tile");

  a_k_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_beat_valid_s0 && (issue_beat_op_s0.op == OP_QK) |->
      (flow_k_state[issue_beat_op_s0.tag[0]] == BUF_READY) &&
      (flow_k_tag[issue_beat_op_s0.tag[0]] == issue_beat_op_s0.tag))
  else $error("QK beat reads K or K scales of another tile");

  a_v_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_beat_valid_s0 && (issue_beat_op_s0.op == OP_PV) |->
      (flow_v_state[issue_beat_op_s0.tag[0]] == BUF_READY) &&
      (flow_v_tag[issue_beat_op_s0.tag[0]] == issue_beat_op_s0.tag))
  else $error("PV beat reads V or V scales of another tile");

  a_beat_scale_parity :
  assert property (@(posedge clk) disable iff (!rst_n) sas_fmcu_beat_valid |-> $past(
      issue_beat_parity_s1
  ) == sas_fmcu_beat.side.tag[0])
  else $error("beat carries scales read for another tag");

  // CREDITS
  a_score_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_flow_score_take |-> flow_dispatch_score_avail)
  else $error("QK row group dispatched without an RFU score credit");

  a_post_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_flow_post_take |-> flow_dispatch_post_avail)
  else $error("last-tile PV row group dispatched without a Post credit");

  a_score_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfu_sas_score_credit && !dispatch_flow_score_take |-> !flow_score_full)
  else $error("RFU returned more score credits than it holds buffers");

  a_post_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_sas_credit && !dispatch_flow_post_take |-> !flow_post_full)
  else $error("Post returned more credits than it holds row-group buffers");

  // ACCUMULATOR
  a_acc_not_first_tile :
  assert property (@(posedge clk) disable iff (!rst_n) acc_read_valid |-> !acc_read_first_tile)
  else $error("accumulator read on a first tile");

  a_acc_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_read_valid && rfu_sas_o_valid |-> acc_read_addr != {rfu_sas_o.row_group, rfu_sas_o.lane})
  else $error("accumulator word read while it is being written");

  // QUERY HALVES
  // Model of the windows of the current block: a half is open from its first served tile to its
  // last, and each QK row group must carry the first flag of its half exactly when the half has
  // not been served yet in this block.
  localparam int unsigned FINAL_DEPTH = 8;
  localparam int unsigned FINAL_PTR_W = $clog2(FINAL_DEPTH);

  logic block_pop;
  logic tile_pop;
  logic job_end_pop;
  logic [1:0] block_qhalf_q;
  logic [1:0] served_q;  // halves served by a tile of the block so far
  logic [1:0] closed_q;  // halves whose last tile has been dispatched
  logic block_seen_q;
  job_tag_t block_tag_q;
  logic block_hit_q;  // the block's tag drained, so its tiles may have been dropped
  logic [1:0] tile_serve;
  logic [1:0] tile_first;
  logic [1:0] tile_last;

  assign block_pop = sas_post_block_valid && post_sas_block_ready && !sas_post_block.job_end;
  assign job_end_pop = sas_post_block_valid && post_sas_block_ready && sas_post_block.job_end;
  assign tile_pop = dispatch_pick_qk && dispatch_qk_last_row_group;
  assign tile_serve = entry_dispatch_entry.serve;
  assign tile_first = entry_dispatch_entry.first;
  assign tile_last = entry_dispatch_entry.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_qhalf_q <= '0;
      served_q      <= '0;
      closed_q      <= '0;
      block_seen_q  <= 1'b0;
      block_tag_q   <= '0;
      block_hit_q   <= 1'b0;
    end else if (block_pop) begin
      block_qhalf_q <= sas_post_block.qhalf_valid;
      served_q      <= '0;
      closed_q      <= '0;
      block_seen_q  <= 1'b1;
      block_tag_q   <= sas_post_block.tag;
      block_hit_q   <= cmd_unit_drain[sas_post_block.tag];
    end else begin
      if (tile_pop) begin
        served_q <= served_q | tile_serve;
        closed_q <= closed_q | (tile_serve & tile_last);
      end
      if (cmd_unit_drain[block_tag_q]) begin
        block_hit_q <= 1'b1;
      end
    end
  end

  a_block_has_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_pop |-> sas_post_block.qhalf_valid != 2'b00)
  else $error("query block with no query half");

  a_serve_some_half :
  assert property (@(posedge clk) disable iff (!rst_n) tile_pop |-> tile_serve != 2'b00)
  else $error("KV tile that serves no query half");

  a_serve_valid_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_pop |-> (tile_serve & ~block_qhalf_q) == 2'b00)
  else $error("KV tile serves an empty query half");

  a_serve_open_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_pop |-> (tile_serve & closed_q) == 2'b00)
  else $error("KV tile serves a query half after its last tile");

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_pop |-> (tile_serve & tile_first) == (tile_serve & ~served_q))
  else $error("first flag not on exactly the first served tile of a query half");

  a_block_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (block_pop || job_end_pop) && block_seen_q && !block_hit_q &&
      !cmd_unit_drain[block_tag_q] |-> closed_q == block_qhalf_q)
  else $error("query block left before every query half reached its last tile");

  a_qk_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_qk |-> tile_serve[dispatch_qk_row_group[RG_W-1]])
  else $error("QK row group issued for a query half the tile does not serve");

  a_pv_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_pv |-> dispatch_pv_serve[dispatch_pv_row_group[RG_W-1]])
  else $error("PV row group issued for a query half the tile does not serve");

  a_qk_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_qk |-> (dispatch_issue_op.op == OP_QK) &&
      (dispatch_issue_op.first_tile == !served_q[dispatch_qk_row_group[RG_W-1]]))
  else $error("QK row group first flag differs from its query half's window");

  a_qk_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_qk |->
      dispatch_issue_op.last_tile == tile_last[dispatch_qk_row_group[RG_W-1]])
  else $error("QK row group last flag differs from its query half's window");

  // Final row groups: each valid half of each block goes to Post once, its row groups in order.
  logic [FINAL_DEPTH-1:0][1:0] final_qhalf_q;
  job_tag_t [FINAL_DEPTH-1:0] final_tag_q;
  logic final_purge;  // blocks of a draining tag get no further final row groups
  logic [FINAL_PTR_W-1:0] final_write_q;
  logic [FINAL_PTR_W-1:0] final_read_q;
  logic [FINAL_PTR_W:0] final_count_q;
  logic [NUM_ROW_GROUPS-1:0] final_sent_q;
  logic [NUM_ROW_GROUPS-1:0] final_expect;
  logic [NUM_ROW_GROUPS-1:0] final_sent_next;
  logic final_issue;
  logic final_block_done;
  logic [RG_W-1:0] final_row_group;

  assign final_purge = (final_count_q != '0) && cmd_unit_drain[final_tag_q[final_read_q]];
  assign final_issue = dispatch_pick_pv && dispatch_pv_last_tile && !final_purge;
  assign final_row_group = dispatch_pv_row_group;
  assign final_expect = {{(NUM_ROW_GROUPS / 2) {final_qhalf_q[final_read_q][1]}},
                         {(NUM_ROW_GROUPS / 2) {final_qhalf_q[final_read_q][0]}}};
  assign final_sent_next = final_sent_q | (NUM_ROW_GROUPS'(1) << final_row_group);
  assign final_block_done = (final_issue && (final_sent_next == final_expect)) || final_purge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_write_q <= '0;
      final_read_q  <= '0;
      final_count_q <= '0;
      final_sent_q  <= '0;
    end else begin
      if (block_pop) begin
        final_write_q <= final_write_q + FINAL_PTR_W'(1);
      end
      if (final_block_done) begin
        final_read_q <= final_read_q + FINAL_PTR_W'(1);
      end
      final_count_q <= final_count_q + (FINAL_PTR_W + 1)'(block_pop) -
          (FINAL_PTR_W + 1)'(final_block_done);
      if (final_issue || final_purge) begin
        final_sent_q <= final_block_done ? '0 : final_sent_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_pop) begin
      final_qhalf_q[final_write_q] <= sas_post_block.qhalf_valid;
      final_tag_q[final_write_q]   <= sas_post_block.tag;
    end
  end

  a_final_has_block :
  assert property (@(posedge clk) disable iff (!rst_n) final_issue |-> final_count_q != '0)
  else $error("final row group with no query block at Post");

  a_final_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_issue |-> !final_sent_q[final_row_group] && final_expect[final_row_group])
  else $error("final row group sent twice or for an empty query half");

  a_final_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_issue && (final_row_group[RG_W-2:0] != '0) |-> final_sent_q[final_row_group-RG_W'(1)])
  else $error("final row groups of a query half out of order");

  a_final_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_count_q < (FINAL_PTR_W + 1)'(FINAL_DEPTH))
  else $error("query blocks at Post without their final row groups");

  a_job_end_after_finals :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_end_pop |-> (final_count_q == '0) || final_purge)
  else $error("job end sent to Post ahead of a block's final row groups");

  // ABORT DRAIN
  // Once the scheduler has held nothing of a draining tag, nothing of that tag leaves it again.
  logic [NUM_JOB_TAGS-1:0] drained_q;
  logic intake_push;
  logic update_valid;

  assign intake_push = intake_dispatch_entry_valid && dispatch_intake_entry_ready;
  assign update_valid = rfu_sas_o_valid || rfu_post_o_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= '0;
    end else begin
      drained_q <= cmd_unit_drain & (drained_q | ~sas_core_holds);
    end
  end

  a_no_qk_of_draining_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_qk |-> !cmd_unit_drain[entry_dispatch_entry.job_tag])
  else $error("QK row group issued for a draining tag");

  a_no_pv_of_draining_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pick_pv |-> !cmd_unit_drain[dispatch_pv_job])
  else $error("PV row group issued for a draining tag");

  a_drained_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_push |-> !drained_q[intake_dispatch_entry.job_tag])
  else $error("post of a drained tag taken into the scheduler");

  a_drained_no_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      sas_post_block_valid |-> !drained_q[sas_post_block.tag])
  else $error("block or job end of a drained tag offered to Post");

  a_drained_no_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> !drained_q[flow_tile_job[rfu_post_o_valid ? rfu_post_o.tag : rfu_sas_o.tag]])
  else $error("output update of a drained tag");

  a_drained_no_acc_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfu_sas_o_valid |-> !cmd_unit_drain[flow_tile_job[rfu_sas_o.tag]] || !acc_write)
  else $error("accumulator written for a draining tag");

  a_tile_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_flow_p_claim_valid |-> flow_tile_ops[dispatch_flow_p_claim_tag] == '0)
  else $error("tile tag reused while its operations are in flight");

  a_ops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flow_ops_count != 4'hF) && (flow_p_pending != 4'hF))
  else $error("pipeline occupancy counter at its limit");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_sas cit_sas_checker u_sas_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .stmu_core_post_valid      (stmu_core_post_valid),
    .stmu_core_post            (stmu_core_post),
    .core_stmu_post_ready      (core_stmu_post_ready),
    .core_gbuf_rd_valid        (core_gbuf_rd_valid),
    .core_gbuf_rd_req          (core_gbuf_rd_req),
    .gbuf_core_rd_ready        (gbuf_core_rd_ready),
    .gbuf_core_rdata_valid     (gbuf_core_rdata_valid),
    .core_gbuf_dec_valid       (core_gbuf_dec_valid),
    .core_gbuf_dec             (core_gbuf_dec),
    .gbuf_core_dec_ready       (gbuf_core_dec_ready),
    .sas_post_block_valid      (sas_post_block_valid),
    .sas_post_block            (sas_post_block),
    .post_sas_block_ready      (post_sas_block_ready),
    .intake_buf_q_wr_valid     (intake_buf_q_wr_valid),
    .intake_buf_kv_wr_valid    (intake_buf_kv_wr_valid),
    .intake_buf_wr_select      (intake_buf_wr_select),
    .intake_buf_wr_offset      (intake_buf_wr_offset),
    .flow_q_state              (flow_q_state),
    .flow_k_state              (flow_k_state),
    .flow_v_state              (flow_v_state),
    .flow_k_tag                (flow_k_tag),
    .flow_v_tag                (flow_v_tag),
    .flow_p_owned              (flow_p_owned),
    .flow_p_tag                (flow_p_tag),
    .flow_dispatch_p_row_groups(flow_dispatch_p_row_groups),
    .flow_dispatch_score_avail (flow_dispatch_score_avail),
    .flow_dispatch_post_avail  (flow_dispatch_post_avail),
    .dispatch_flow_score_take  (dispatch_flow_score_take),
    .dispatch_flow_post_take   (dispatch_flow_post_take),
    .flow_score_full           (flow_score_full),
    .flow_post_full            (flow_post_full),
    .rfu_sas_score_credit      (rfu_sas_score_credit),
    .post_sas_credit           (post_sas_credit),
    .pquant_sas_row_valid      (pquant_sas_row_valid),
    .pquant_sas_row            (pquant_sas_row),
    .issue_load_valid_s0       (issue_load_valid_s0),
    .issue_load_op_s0          (issue_load_op_s0),
    .issue_beat_valid_s0       (issue_beat_valid_s0),
    .issue_beat_op_s0          (issue_beat_op_s0),
    .issue_beat_parity_s1      (issue_beat_parity_s1),
    .sas_fmcu_beat_valid       (sas_fmcu_beat_valid),
    .sas_fmcu_beat             (sas_fmcu_beat),
    .acc_read_valid            (acc_read_valid),
    .acc_read_addr             (acc_read_addr),
    .acc_read_first_tile       (acc_read_first_tile),
    .rfu_sas_o_valid           (rfu_sas_o_valid),
    .rfu_sas_o                 (rfu_sas_o),
    .entry_dispatch_valid      (entry_dispatch_valid),
    .entry_dispatch_entry      (entry_dispatch_entry),
    .dispatch_pick_qk          (u_dispatch.pick_qk),
    .dispatch_qk_row_group     (u_dispatch.qk_row_group),
    .dispatch_qk_last_row_group(u_dispatch.qk_last_row_group),
    .dispatch_pick_pv          (u_dispatch.pick_pv),
    .dispatch_pv_row_group     (u_dispatch.pv_row_group),
    .dispatch_pv_serve         (u_dispatch.pv_head.serve),
    .dispatch_pv_last_tile     (u_dispatch.pv_last_tile),
    .dispatch_issue_op_valid   (dispatch_issue_op_valid),
    .dispatch_issue_op         (dispatch_issue_op),
    .dispatch_pv_job           (u_dispatch.pv_head.job_tag),
    .cmd_unit_drain            (cmd_unit_drain),
    .sas_core_holds            (sas_core_holds),
    .intake_dispatch_entry_valid(intake_dispatch_entry_valid),
    .dispatch_intake_entry_ready(dispatch_intake_entry_ready),
    .intake_dispatch_entry     (intake_dispatch_entry),
    .rfu_post_o_valid          (rfu_post_o_valid),
    .rfu_post_o                (rfu_post_o),
    .flow_tile_job             (u_flow.tile_job_q),
    .flow_tile_ops             (u_flow.tile_ops_q),
    .flow_ops_count            (u_flow.ops_count_q),
    .flow_p_pending            (u_flow.p_pending_q),
    .dispatch_flow_p_claim_valid(dispatch_flow_p_claim_valid),
    .dispatch_flow_p_claim_tag (dispatch_flow_p_claim_tag),
    .acc_write                 (u_acc.acc_write)
);
