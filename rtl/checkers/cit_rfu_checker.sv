// Bound assertions of cit_rfu: softmax invariants, tag use and score buffer ownership.
// The checker takes whole payloads and reads only some of their fields.
/* verilator lint_off UNUSEDSIGNAL */
module cit_rfu_checker
  import cit_pkg::*;
  import cit_fp_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             qk_beat,
    input logic                             pv_beat,
    input mac_side_t                        side,
    input logic                             fill_buf_q,
    input logic      [           1:0]       full_q,
    input logic                             score_read,
    input logic                             score_read_buf,
    input logic                             score_lower_write,
    input logic                             score_upper_write,
    input logic                             score_write_buf,
    input logic                             rfu_sas_score_credit,
    input logic                             m_write,
    input logic      [NUM_DPUS*2-1:0][31:0] m_wdata,
    input logic      [NUM_DPUS*2-1:0][31:0] start_m_old,
    input logic                             rescale_issue,
    input fp32_t                            rescale_m_new,
    input logic                             r_done_valid,
    input fp32_t                            r_done_value,
    input logic                             r_done_slot,
    input logic      [           3:0]       r_done_entry,
    input logic                             r_write,
    input logic      [           5:0]       r_waddr,
    input logic                             start_now,
    input logic                             start_slot,
    input logic                             sum_valid,
    input logic      [           5:0]       sum_context,
    input logic                             run_begin,
    input logic                             state_read,
    input logic      [           4:0]       state_raddr,
    input logic      [           1:0]       slot_busy_q,
    input logic                             prep_buf_q,
    input logic                             prep_pick_q,
    input mac_side_t                        slot_side_0,
    input mac_side_t                        slot_side_1,
    input logic                             rfu_post_l_valid,
    input rfu_l_t                           rfu_post_l,
    input logic                             rfu_post_o_valid,
    input rfu_o_t                           rfu_post_o
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ENTRIES = NUM_DPUS * 2;
  localparam int unsigned R_WORDS = (1 << TILE_TAG_W) * NUM_ROW_GROUPS;

  // RUNNING MAX NEVER FALLS
  logic [ENTRIES-1:0] max_fell;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      max_fell[entry] = fp32_lt(m_wdata[entry], start_m_old[entry]);
    end
  end

  a_max_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) m_write |-> max_fell == '0)
  else $error("running max fell");

  logic [ENTRIES-1:0] max_rose;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      max_rose[entry] = fp32_lt(start_m_old[entry], m_wdata[entry]);
    end
  end

  max_rises_c :
  cover property (@(posedge clk) disable iff (!rst_n) m_write && (max_rose != '0));

  // RESCALE FACTOR AT MOST ONE
  logic [RFE_LATENCY-1:0] rescale_valid_q;
  logic [RFE_LATENCY-1:0] rescale_nan_max_q;
  logic                   r_bounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rescale_valid_q   <= '0;
      rescale_nan_max_q <= '0;
    end else begin
      rescale_valid_q <= {rescale_valid_q[RFE_LATENCY-2:0], rescale_issue};
      rescale_nan_max_q <= {
        rescale_nan_max_q[RFE_LATENCY-2:0], rescale_issue && fp32_is_nan(rescale_m_new)
      };
    end
  end

  assign r_bounded = !fp32_is_nan(r_done_value) && !fp32_lt(FP32_ONE, r_done_value);

  a_rescale_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_done_valid == rescale_valid_q[RFE_LATENCY-1])
  else $error("rescale factor out of step with its issue");

  // A NaN maximum (overflowed scores) makes m_old - m_new NaN, so those rows are left out.
  a_rescale_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_done_valid && !rescale_nan_max_q[RFE_LATENCY-1] |-> r_bounded)
  else $error("rescale factor above 1.0 or NaN");

  // E never returns a negative value, so r stays in [0, 1] and the update cannot flip a sign.
  a_rescale_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_done_valid && !rescale_nan_max_q[RFE_LATENCY-1] |-> !r_done_value[31])
  else $error("rescale factor negative");

  rescale_below_one_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_done_valid && !rescale_nan_max_q[RFE_LATENCY-1] && fp32_lt(r_done_value, FP32_ONE));

  // TAG MATCH: a PV beat reads a rescale word written by its own tile's QK
  // A drain can drop the PV pass of a tile whose QK has written its words, which then stay marked
  // until the tile tag comes back. The first QK result of the row group clears its word, so the
  // tile that reuses the tag finds only the words its own QK writes.
  logic [R_WORDS-1:0] r_written_q;
  logic [$clog2(R_WORDS)-1:0] pv_word;

  assign pv_word = {side.tag, side.row_group};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_written_q <= '0;
    end else begin
      if ((pv_beat && side.last_beat) || (qk_beat && (side.index == '0))) begin
        r_written_q[pv_word] <= 1'b0;
      end
      if (r_write) begin
        r_written_q[r_waddr] <= 1'b1;
      end
    end
  end

  a_pv_tag_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    pv_beat && !side.first_tile |-> r_written_q[pv_word])
  else $error("PV beat uses a rescale factor its tile's QK has not written");

  // SCORE BUFFERS
  logic [1:0] credits_out_q;

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) qk_beat |-> !full_q[fill_buf_q])
  else $error("QK scores written into a score buffer that is not yet free");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_out_q <= '0;
    end else begin
      credits_out_q <= credits_out_q + 2'(qk_beat && side.last_beat) - 2'(rfu_sas_score_credit);
    end
  end

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) rfu_sas_score_credit |-> credits_out_q != '0)
  else $error("score credit returned for a buffer that was not filled");

  // Score RAM words pair an even key with the odd key after it.
  logic       even_key_held_q;
  logic [5:0] even_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_key_held_q <= 1'b0;
      even_key_q      <= '0;
    end else if (qk_beat) begin
      even_key_held_q <= !side.index[0];
      even_key_q      <= side.index;
    end
  end

  a_key_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    qk_beat |-> (side.index[0] == even_key_held_q) &&
                (!side.index[0] || (side.index == even_key_q + 6'd1)))
  else $error("QK keys do not arrive as even and odd pairs");

  a_score_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(score_lower_write && score_upper_write))
  else $error("two score RAM writes in one cycle");

  // The RAM read of a word being written is undefined, so a read never meets a write of its
  // own buffer.
  a_score_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_read && (score_lower_write || score_upper_write) |-> score_read_buf != score_write_buf)
  else $error("score RAM read of the buffer being written");

  a_active_half :
  assert property (@(posedge clk) disable iff (!rst_n) qk_beat |-> side.half_valid != '0)
  else $error("QK row group with no active head half");

  // RESCALE READY BEFORE THE ROW-SUM UPDATE
  logic [1:0][ENTRIES-1:0] r_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_seen_q <= '0;
    end else begin
      if (start_now) begin
        r_seen_q[start_slot] <= '0;
      end
      if (r_done_valid) begin
        r_seen_q[r_done_slot][r_done_entry] <= 1'b1;
      end
    end
  end

  a_rescale_before_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_valid |-> r_seen_q[sum_context[5]][sum_context[4:1]])
  else $error("row-sum update ahead of its rescale factor");

  // A ROW GROUP STARTS WHILE ITS PREVIOUS TILE IS STILL IN FLIGHT
  logic [1:0] same_row_group;

  assign same_row_group[0] = slot_busy_q[0] &&
      ({slot_side_0.bank, slot_side_0.row_group} == state_raddr);
  assign same_row_group[1] = slot_busy_q[1] &&
      ({slot_side_1.bank, slot_side_1.row_group} == state_raddr);

  a_row_state_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_begin && state_read |-> same_row_group == '0)
  else $error("row group restarted before its previous row sum was written");

  // ROW SUM REACHES POST BEFORE THE FINAL UPDATES
  logic [2*NUM_ROW_GROUPS-1:0] l_sent_q;
  logic [$clog2(2*NUM_ROW_GROUPS)-1:0] post_o_word;

  assign post_o_word = {rfu_post_o.bank, rfu_post_o.row_group};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_sent_q <= '0;
    end else begin
      if (rfu_post_o_valid && rfu_post_o.last_beat) begin
        l_sent_q[post_o_word] <= 1'b0;
      end
      if (rfu_post_l_valid) begin
        l_sent_q[{rfu_post_l.bank, rfu_post_l.row_group}] <= 1'b1;
      end
    end
  end

  // The preparation control keeps its own copy of the buffer select.
  a_prep_pick_copy :
  assert property (@(posedge clk) disable iff (!rst_n) prep_pick_q == prep_buf_q)
  else $error("preparation select copies differ");

  a_l_before_final_o :
  assert property (@(posedge clk) disable iff (!rst_n) rfu_post_o_valid |-> l_sent_q[post_o_word])
  else $error("final update reached Post before its row sum");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_rfu cit_rfu_checker u_cit_rfu_checker (
    .clk(clk),
    .rst_n(rst_n),
    .qk_beat(qk_beat),
    .pv_beat(pv_beat),
    .side(side),
    .fill_buf_q(u_scores.fill_buf_q),
    .full_q(full),
    .score_read(chunk_read),
    .score_read_buf(run_buf_q),
    .score_lower_write(u_scores.u_pairs.lower_write),
    .score_upper_write(u_scores.u_pairs.upper_write_q),
    .score_write_buf(u_scores.u_pairs.write_group[2]),  // buffer bit of {buffer, chunk}
    .rfu_sas_score_credit(rfu_sas_score_credit),
    .m_write(m_write),
    .m_wdata(m_wdata),
    .start_m_old(start_m_old),
    .rescale_issue(rescale_issue),
    .rescale_m_new(u_rescale.issue_m_new),
    .r_done_valid(r_done_valid),
    .r_done_value(r_done_value),
    .r_done_slot(r_done_slot),
    .r_done_entry(r_done_entry),
    .r_write(r_write),
    .r_waddr(r_waddr),
    .start_now(start_now),
    .start_slot(start_slot),
    .sum_valid(sum_valid),
    .sum_context(sum_context),
    .run_begin(prep_begin),
    .state_read(state_read),
    .state_raddr(state_raddr),
    .slot_busy_q(slot_busy_q),
    .prep_buf_q(prep_buf_q),
    .prep_pick_q(prep_pick_q),
    .slot_side_0(slot_side_q[0]),
    .slot_side_1(slot_side_q[1]),
    .rfu_post_l_valid(rfu_post_l_valid),
    .rfu_post_l(rfu_post_l),
    .rfu_post_o_valid(rfu_post_o_valid),
    .rfu_post_o(rfu_post_o)
);
/* verilator lint_on UNUSEDSIGNAL */
