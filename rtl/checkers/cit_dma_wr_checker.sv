// Tracker, ID pool, tag count and burst order checks of cit_dma_wr.
module cit_dma_wr_checker
  import cit_pkg::*;
  import cit_dma_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 2,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned QUEUE_PTR_W   = $clog2(QUEUE_DEPTH)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    // AXI write channels
    input logic                                                  m_axi_awvalid,
    input logic                                                  m_axi_awready,
    input logic        [       AXI_ID_W-1:0]                     m_axi_awid,
    input logic        [                7:0]                     m_axi_awlen,
    input logic                                                  m_axi_wvalid,
    input logic                                                  m_axi_wready,
    input logic                                                  m_axi_wlast,
    input logic                                                  m_axi_bvalid,
    input logic                                                  m_axi_bready,
    // The upper ID bits are checked by cit_dma_checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [       AXI_ID_W-1:0]                     m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    // grant and allocation
    input logic                                                  alloc,
    input logic                                                  alloc_valid,
    input logic        [        WR_ID_W-1:0]                     alloc_id,
    input beat_index_t                                           alloc_len,
    input logic                                                  grant_valid,
    input logic                                                  grant_is_cmd,
    input job_tag_t                                              grant_tag,
    input logic                                                  in_burst,
    input logic                                                  cmd_busy,
    // trackers and ID pool
    input logic        [DMA_WR_TRACKERS-1:0]                     wr_entry_valid,
    input wr_entry_t                                             entries       [DMA_WR_TRACKERS],
    input logic        [          WR_ID_W:0]                     free_count,
    input logic        [        WR_ID_W-1:0]                     pool_entries  [DMA_WR_TRACKERS],
    input logic        [        WR_ID_W-1:0]                     pool_head,
    input logic        [        WR_ID_W-1:0]                     pool_tail,
    input logic        [ $bits(wr_aw_t)-1:0]                     aw_slots      [    QUEUE_DEPTH],
    input logic        [    QUEUE_PTR_W-1:0]                     aw_read_ptr,
    input logic        [  QUEUE_COUNT_W-1:0]                     aw_count,
    // tag counts
    input logic        [   NUM_JOB_TAGS-1:0][WR_TAG_COUNT_W-1:0] wr_tag_count,
    input logic        [   NUM_JOB_TAGS-1:0]                     wr_idle
);

  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [WR_ID_W:0] id_count_t;
  typedef logic [WR_TAG_COUNT_W-1:0] tag_count_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // SUBORDINATE AND OWNERS
  // Per tracker: whether the subordinate took its AW and has not answered, and the client
  // that took it.
  logic                           aw_fire;
  logic                           w_fire;
  logic                           b_fire;
  wr_id_t                         aw_id;
  wr_id_t                         b_id;
  logic     [DMA_WR_TRACKERS-1:0] slave_busy_q;
  logic     [DMA_WR_TRACKERS-1:0] owner_cmd_q;
  job_tag_t [DMA_WR_TRACKERS-1:0] owner_tag_q;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign aw_id   = wr_id_t'(m_axi_awid);
  assign b_id    = wr_id_t'(m_axi_bid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_busy_q <= '0;
      owner_cmd_q  <= '0;
      owner_tag_q  <= '0;
    end else begin
      if (b_fire) begin
        slave_busy_q[b_id] <= 1'b0;
      end
      if (aw_fire) begin
        slave_busy_q[aw_id] <= 1'b1;
      end
      if (alloc) begin
        owner_cmd_q[alloc_id] <= grant_is_cmd;
        owner_tag_q[alloc_id] <= grant_tag;
      end
    end
  end

  // COUNTS
  id_count_t                        in_use;
  id_count_t                        cmd_in_use;
  tag_count_t [   NUM_JOB_TAGS-1:0] tag_in_use;
  id_count_t  [DMA_WR_TRACKERS-1:0] pool_hits;
  id_count_t  [DMA_WR_TRACKERS-1:0] aw_hits;
  wr_aw_t     [    QUEUE_DEPTH-1:0] aw_slot;

  always_comb begin
    in_use     = id_count_t'($countones(wr_entry_valid));
    cmd_in_use = id_count_t'($countones(wr_entry_valid & owner_cmd_q));
    tag_in_use = '0;
    for (int unsigned id = 0; id < DMA_WR_TRACKERS; id++) begin
      if (wr_entry_valid[id] && !owner_cmd_q[id]) begin
        tag_in_use[owner_tag_q[id]] = tag_in_use[owner_tag_q[id]] + tag_count_t'(1);
      end
    end
    pool_hits = '0;
    for (int unsigned position = 0; position < DMA_WR_TRACKERS; position++) begin
      if (id_count_t'(position) < free_count) begin
        pool_hits[pool_entries[pool_head+wr_id_t'(position)]] =
            pool_hits[pool_entries[pool_head+wr_id_t'(position)]] + id_count_t'(1);
      end
    end
    aw_hits = '0;
    for (int unsigned position = 0; position < QUEUE_DEPTH; position++) begin
      aw_slot[position] = aw_slots[aw_read_ptr+QUEUE_PTR_W'(position)];
      if (QUEUE_COUNT_W'(position) < aw_count) begin
        aw_hits[aw_slot[position].id] = aw_hits[aw_slot[position].id] + id_count_t'(1);
      end
    end
  end

  // OWNERSHIP
  a_wr_alloc_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |->
      alloc_valid && !wr_entry_valid[alloc_id])
  else $error("write tracker allocated from an empty pool or while in use");

  a_wr_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |->
      m_axi_awid[AXI_ID_W-1:WR_ID_W] == '0 && !slave_busy_q[aw_id])
  else $error("AW carries an ID that is still awaiting its response");

  a_wr_one_cmd_write :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_in_use <= id_count_t'(1))
  else $error("more than one cit_cmd write in flight");

  a_wr_cmd_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy == (cmd_in_use != '0))
  else $error("cit_cmd write busy flag disagrees with the trackers in use");

  a_wr_cmd_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && grant_is_cmd && !in_burst |-> !cmd_busy)
  else $error("cit_cmd write granted while its previous write is in flight");

  // ID POOL
  a_wr_pool_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count + in_use == id_count_t'(DMA_WR_TRACKERS))
  else $error("free write IDs and trackers in use do not add up to the tracker count");

  a_wr_pool_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_tail == pool_head + wr_id_t'(free_count))
  else $error("write ID pool pointers disagree with its count");

  for (genvar id = 0; id < DMA_WR_TRACKERS; id++) begin : g_id
    a_wr_id_owned_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_hits[id] + id_count_t'(wr_entry_valid[id]) == id_count_t'(1))
    else $error("write ID missing from the pool or held twice");

    a_wr_tracker_located :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_hits[id] + id_count_t'(slave_busy_q[id]) == id_count_t'(wr_entry_valid[id]))
    else $error("write tracker is not in the AW queue or at the subordinate exactly once");

    a_wr_entry_owner :
    assert property (@(posedge clk) disable iff (!rst_n) wr_entry_valid[id] |->
        entries[id].is_cmd == owner_cmd_q[id] && entries[id].tag == owner_tag_q[id])
    else $error("write tracker lost its owner");
  end

  // COUNTS PER TAG
  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag
    a_wr_tag_count :
    assert property (@(posedge clk) disable iff (!rst_n) wr_tag_count[tag] == tag_in_use[tag])
    else $error("write count of a job tag differs from its trackers in use");

    a_wr_idle_matches :
    assert property (@(posedge clk) disable iff (!rst_n) wr_idle[tag] == (tag_in_use[tag] == '0))
    else $error("write idle flag disagrees with the trackers in use");
  end

  // RESPONSES
  logic   out_of_reset_q;
  logic   b_fire_q;
  wr_id_t b_id_q;
  logic   alloc_q;
  wr_id_t alloc_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      b_fire_q       <= 1'b0;
      b_id_q         <= '0;
      alloc_q        <= 1'b0;
      alloc_id_q     <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      b_fire_q       <= b_fire;
      b_id_q         <= b_id;
      alloc_q        <= alloc;
      alloc_id_q     <= alloc_id;
    end
  end

  a_wr_bready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> m_axi_bready)
  else $error("bready low after reset");

  a_wr_b_frees :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire_q |->
      !wr_entry_valid[b_id_q] || (alloc_q && alloc_id_q == b_id_q))
  else $error("B response did not free its write tracker in the next cycle");

  // BURST LENGTHS IN TAKE ORDER
  // AW and W each replay the lengths of the bursts in the order their first beats were taken.
  // Each channel is held to the take order on its own, because the AW and W queues pop
  // independently and W can lead its AW or be accepted on the same edge.
  typedef logic [WR_ID_W-1:0] take_ptr_t;
  typedef logic [WR_ID_W:0] take_count_t;

  beat_index_t [DMA_WR_TRACKERS-1:0] aw_len_q;
  beat_index_t [DMA_WR_TRACKERS-1:0] w_len_q;
  take_ptr_t                         len_write_q;
  take_ptr_t                         aw_len_read_q;
  take_ptr_t                         w_len_read_q;
  take_count_t                       aw_len_count_q;
  take_count_t                       w_len_count_q;
  logic        [                7:0] w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_write_q    <= '0;
      aw_len_read_q  <= '0;
      w_len_read_q   <= '0;
      aw_len_count_q <= '0;
      w_len_count_q  <= '0;
      w_beat_q       <= '0;
    end else begin
      if (alloc) begin
        len_write_q <= len_write_q + take_ptr_t'(1);
      end
      if (aw_fire) begin
        aw_len_read_q <= aw_len_read_q + take_ptr_t'(1);
      end
      if (w_fire && m_axi_wlast) begin
        w_len_read_q <= w_len_read_q + take_ptr_t'(1);
      end
      aw_len_count_q <= aw_len_count_q + take_count_t'(alloc) - take_count_t'(aw_fire);
      w_len_count_q  <= w_len_count_q + take_count_t'(alloc) - take_count_t'(w_fire && m_axi_wlast);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      aw_len_q[len_write_q] <= alloc_len;
      w_len_q[len_write_q]  <= alloc_len;
    end
  end

  a_take_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_len_count_q <= take_count_t'(DMA_WR_TRACKERS) &&
      w_len_count_q <= take_count_t'(DMA_WR_TRACKERS))
  else $error("more bursts taken than write trackers");

  a_aw_len_in_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |->
      aw_len_count_q != '0 && m_axi_awlen == 8'(aw_len_q[aw_len_read_q]))
  else $error("AW length differs from the burst taken in its turn");

  a_w_beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_len_count_q != '0)
  else $error("W beat sent without a taken burst");

  a_w_last_in_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |->
      m_axi_wlast == (w_beat_q == 8'(w_len_q[w_len_read_q])))
  else $error("wlast differs from the length of the burst taken in its turn");

  // A burst taken and not yet accepted on AW waits in the AW queue, so W finishes at most
  // QUEUE_DEPTH bursts ahead of AW.
  a_w_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(aw_len_count_q) <= 32'(w_len_count_q) + QUEUE_DEPTH)
  else $error("W more bursts ahead of AW than the AW queue holds");

  a_w_last_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_wvalid |-> !m_axi_wlast)
  else $error("wlast asserted without wvalid");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_dma_wr cit_dma_wr_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_wr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .alloc         (first_take),
    .alloc_valid   (id_alloc_valid),
    .alloc_id      (id_alloc),
    .alloc_len     (burst_len),
    .grant_valid   (grant_valid_q),
    .grant_is_cmd  (grant_is_cmd),
    .grant_tag     (grant_beat.tag),
    .in_burst      (in_burst_q),
    .cmd_busy      (cmd_busy_q),
    .wr_entry_valid(wr_entry_valid),
    .entries       (entries_q),
    .free_count    (id_free_count),
    .pool_entries  (u_id_pool.entries),
    .pool_head     (u_id_pool.head_ptr),
    .pool_tail     (u_id_pool.tail_ptr),
    .aw_slots      (u_aw_queue.entries),
    .aw_read_ptr   (u_aw_queue.read_ptr),
    .aw_count      (aw_count),
    .wr_tag_count  (wr_tag_count),
    .wr_idle       (wr_idle)
);
