// Formal harness for the write trackers and tag counts of cit_dma_wr.
module cit_dma_wr_formal
  import cit_pkg::*;
  import cit_dma_pkg::*;
(
    input logic                         clk,
    input logic         [NUM_CORES-1:0] core_dma_wr_valid,
    input dma_wr_beat_t [NUM_CORES-1:0] core_dma_wr_beat,
    input logic                         cmd_dma_wr_valid,
    input dma_wr_beat_t                 cmd_dma_wr_beat,
    input logic                         m_axi_awready,
    input logic                         m_axi_wready,
    input logic                         m_axi_bvalid,
    input logic         [ AXI_ID_W-1:0] m_axi_bid,
    input logic         [          1:0] m_axi_bresp
);

  localparam int unsigned IDS = DMA_WR_TRACKERS;
  localparam int unsigned COUNT_W = WR_ID_W + 1;

  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [COUNT_W-1:0] id_count_t;
  typedef logic [WR_TAG_COUNT_W-1:0] tag_count_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  logic       [      NUM_CORES-1:0] dma_core_wr_ready;
  logic                             dma_cmd_wr_ready;
  logic                             m_axi_awvalid;
  logic       [       AXI_ID_W-1:0] m_axi_awid;
  logic       [     AXI_ADDR_W-1:0] m_axi_awaddr;
  logic       [                7:0] m_axi_awlen;
  logic                             m_axi_wvalid;
  logic       [     AXI_DATA_W-1:0] m_axi_wdata;
  logic                             m_axi_wlast;
  logic                             m_axi_bready;
  logic                             dma_cmd_bresp_valid;
  logic                             dma_cmd_bresp_error;
  logic       [   NUM_JOB_TAGS-1:0] wr_idle;
  tag_count_t [   NUM_JOB_TAGS-1:0] wr_tag_count;
  logic       [   NUM_JOB_TAGS-1:0] wr_tag_dec;
  logic                             wr_err_valid;
  job_tag_t                         wr_err_tag;
  logic                             wr_beat;
  logic       [DMA_WR_TRACKERS-1:0] wr_entry_valid;

  cit_dma_wr u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .core_dma_wr_valid  (core_dma_wr_valid),
      .core_dma_wr_beat   (core_dma_wr_beat),
      .dma_core_wr_ready  (dma_core_wr_ready),
      .cmd_dma_wr_valid   (cmd_dma_wr_valid),
      .cmd_dma_wr_beat    (cmd_dma_wr_beat),
      .dma_cmd_wr_ready   (dma_cmd_wr_ready),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .dma_cmd_bresp_valid(dma_cmd_bresp_valid),
      .dma_cmd_bresp_error(dma_cmd_bresp_error),
      .wr_idle            (wr_idle),
      .wr_tag_count       (wr_tag_count),
      .wr_tag_dec         (wr_tag_dec),
      .wr_err_valid       (wr_err_valid),
      .wr_err_tag         (wr_err_tag),
      .wr_beat            (wr_beat),
      .wr_entry_valid     (wr_entry_valid)
  );

  // INTERNAL EVENTS
  dma_wr_beat_t [NUM_WR_CLIENTS-1:0] client_beat;
  logic                              alloc;
  wr_id_t                            alloc_id;
  logic                              grant_is_cmd;
  job_tag_t                          grant_tag;
  logic                              aw_fire;
  logic                              b_fire;
  wr_id_t                            aw_id;
  wr_id_t                            b_id;

  assign client_beat  = {cmd_dma_wr_beat, core_dma_wr_beat};
  assign alloc        = u_dut.first_take;
  assign alloc_id     = u_dut.id_alloc;
  assign grant_is_cmd = u_dut.grant_q == WR_CLIENT_W'(CMD_WR_CLIENT);
  assign grant_tag    = client_beat[u_dut.grant_q].tag;
  assign aw_fire      = m_axi_awvalid && m_axi_awready;
  assign b_fire       = m_axi_bvalid && m_axi_bready;
  assign aw_id        = wr_id_t'(m_axi_awid);
  assign b_id         = wr_id_t'(m_axi_bid);

  // AXI SUBORDINATE MODEL
  logic [IDS-1:0] slave_busy_q;  // AW taken, B not yet sent

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_busy_q <= '0;
    end else begin
      if (b_fire) begin
        slave_busy_q[b_id] <= 1'b0;
      end
      if (aw_fire) begin
        slave_busy_q[aw_id] <= 1'b1;
      end
    end
  end

  // OWNER OF EVERY TRACKER
  logic     [IDS-1:0] owner_cmd_q;
  job_tag_t [IDS-1:0] owner_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_cmd_q <= '0;
      owner_tag_q <= '0;
    end else if (alloc) begin
      owner_cmd_q[alloc_id] <= grant_is_cmd;
      owner_tag_q[alloc_id] <= grant_tag;
    end
  end

  // COUNTS
  id_count_t                     in_use;
  id_count_t                     cmd_in_use;
  tag_count_t [NUM_JOB_TAGS-1:0] tag_in_use;
  id_count_t  [         IDS-1:0] pool_hits;

  always_comb begin
    in_use     = '0;
    cmd_in_use = '0;
    tag_in_use = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      in_use     = in_use + id_count_t'(wr_entry_valid[id]);
      cmd_in_use = cmd_in_use + id_count_t'(wr_entry_valid[id] && owner_cmd_q[id]);
      if (wr_entry_valid[id] && !owner_cmd_q[id]) begin
        tag_in_use[owner_tag_q[id]] = tag_in_use[owner_tag_q[id]] + tag_count_t'(1);
      end
    end
  end

  always_comb begin
    for (int unsigned id = 0; id < IDS; id++) begin
      pool_hits[id] = '0;
      for (int unsigned position = 0; position < IDS; position++) begin
        if (id_count_t'(position) < u_dut.id_free_count &&
            u_dut.u_id_pool.entries[u_dut.u_id_pool.head_ptr + wr_id_t'(position)] ==
            wr_id_t'(id)) begin
          pool_hits[id] = pool_hits[id] + id_count_t'(1);
        end
      end
    end
  end

  // ENVIRONMENT
  // B is allowed for any ID whose AW was taken, which is looser than AXI and so covers it.
  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || m_axi_bid[AXI_ID_W-1:WR_ID_W] == '0);
      assume (!m_axi_bvalid || slave_busy_q[b_id]);
    end
  end

  // PROPERTIES
  logic   past_b_fire_q = 1'b0;
  wr_id_t past_b_id_q;
  logic   past_alloc_q = 1'b0;
  wr_id_t past_alloc_id_q;

  always_ff @(posedge clk) begin
    past_b_fire_q   <= rst_n && b_fire;
    past_b_id_q     <= b_id;
    past_alloc_q    <= rst_n && alloc;
    past_alloc_id_q <= alloc_id;
  end

  always_comb begin
    if (rst_n) begin
      // ownership
      // a_wr_alloc_from_pool
      assert (!alloc || (u_dut.id_alloc_valid && !wr_entry_valid[alloc_id]));
      assert (!b_fire || wr_entry_valid[b_id]);  // a_b_id_busy of cit_dma_checker
      // a_wr_aw_id_free
      assert (!aw_fire || (m_axi_awid[AXI_ID_W-1:WR_ID_W] == '0 && !slave_busy_q[aw_id]));
      assert (cmd_in_use <= id_count_t'(1));  // a_wr_one_cmd_write

      // conservation
      assert (u_dut.id_free_count + in_use == id_count_t'(IDS));  // a_wr_pool_conserved
      for (int unsigned id = 0; id < IDS; id++) begin
        // a_wr_id_owned_once
        assert (pool_hits[id] + id_count_t'(wr_entry_valid[id]) == id_count_t'(1));
      end

      // tag counts
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        // a_wr_count_no_underflow of cit_dma_checker
        assert (!wr_tag_dec[tag] || wr_tag_count[tag] != '0);
        assert (wr_tag_count[tag] == tag_in_use[tag]);  // a_wr_tag_count
        assert (wr_idle[tag] == (tag_in_use[tag] == '0));  // a_wr_idle_matches
      end

      // progress
      assert (m_axi_bready || !u_dut.ports_enabled_q);  // a_wr_bready
      // a_wr_b_frees
      assert (!past_b_fire_q || !wr_entry_valid[past_b_id_q] ||
              (past_alloc_q && past_alloc_id_q == past_b_id_q));
    end
  end

  // INDUCTION INVARIANTS
  // Every tracker in use waits in the AW queue or at the subordinate, exactly once.
  wr_aw_t    [    1:0] aw_slot;
  logic      [    1:0] aw_slot_valid;
  id_count_t [IDS-1:0] aw_hits;

  always_comb begin
    for (int unsigned position = 0; position < 2; position++) begin
      aw_slot[position] = u_dut.u_aw_queue.entries[u_dut.u_aw_queue.read_ptr+1'(position)];
      aw_slot_valid[position] = position < 32'(u_dut.u_aw_queue.count);
    end
    for (int unsigned id = 0; id < IDS; id++) begin
      aw_hits[id] = '0;
      for (int unsigned position = 0; position < 2; position++) begin
        if (aw_slot_valid[position] && aw_slot[position].id == wr_id_t'(id)) begin
          aw_hits[id] = aw_hits[id] + id_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        // a_wr_tracker_located
        assert (aw_hits[id] + id_count_t'(slave_busy_q[id]) == id_count_t'(wr_entry_valid[id]));
        // a_wr_entry_owner
        assert (!wr_entry_valid[id] || (u_dut.entries_q[id].is_cmd == owner_cmd_q[id] &&
                                        u_dut.entries_q[id].tag == owner_tag_q[id]));
      end
      assert (u_dut.cmd_busy_q == (cmd_in_use != '0));  // a_wr_cmd_busy_matches
      // a_wr_cmd_grant_idle
      assert (!(u_dut.grant_valid_q && grant_is_cmd && !u_dut.in_burst_q) || !u_dut.cmd_busy_q);
      // a_wr_pool_pointers
      assert (u_dut.u_id_pool.tail_ptr ==
              u_dut.u_id_pool.head_ptr + wr_id_t'(u_dut.u_id_pool.count));
      // queues: a_count_bound, a_ready_matches_count and a_pointers_match_count of cit_fifo_checker
      assert (u_dut.u_aw_queue.count <= 2'd2);
      assert (u_dut.u_aw_queue.push_ready == (u_dut.u_aw_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_aw_queue.write_ptr == u_dut.u_aw_queue.read_ptr + 1'(u_dut.u_aw_queue.count));
      assert (u_dut.u_w_queue.count <= 2'd2);
      assert (u_dut.u_w_queue.push_ready == (u_dut.u_w_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_w_queue.write_ptr == u_dut.u_w_queue.read_ptr + 1'(u_dut.u_w_queue.count));
    end
  end

`ifdef FORMAL_BEATS
  // BURST LENGTHS IN TAKE ORDER
  // AW and W each replay the lengths of the bursts in the order their first beats were taken.
  localparam int unsigned LEN_DEPTH = IDS;
  localparam int unsigned QUEUE_DEPTH = 2;  // AW and W queues of cit_dma_wr

  typedef logic [WR_ID_W-1:0] len_ptr_t;
  typedef logic [WR_ID_W:0] len_count_t;

  beat_index_t [LEN_DEPTH-1:0] aw_len_q;
  beat_index_t [LEN_DEPTH-1:0] w_len_q;
  len_ptr_t                    aw_len_write_q;
  len_ptr_t                    aw_len_read_q;
  len_count_t                  aw_len_count_q;
  len_ptr_t                    w_len_write_q;
  len_ptr_t                    w_len_read_q;
  len_count_t                  w_len_count_q;
  logic        [          7:0] w_beat_q;
  logic                        w_fire;

  assign w_fire = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_write_q <= '0;
      aw_len_read_q  <= '0;
      aw_len_count_q <= '0;
      w_len_write_q  <= '0;
      w_len_read_q   <= '0;
      w_len_count_q  <= '0;
      w_beat_q       <= '0;
    end else begin
      if (alloc) begin
        aw_len_write_q <= aw_len_write_q + len_ptr_t'(1);
        w_len_write_q  <= w_len_write_q + len_ptr_t'(1);
      end
      if (aw_fire) begin
        aw_len_read_q <= aw_len_read_q + len_ptr_t'(1);
      end
      if (w_fire && m_axi_wlast) begin
        w_len_read_q <= w_len_read_q + len_ptr_t'(1);
      end
      aw_len_count_q <= aw_len_count_q + len_count_t'(alloc) - len_count_t'(aw_fire);
      w_len_count_q  <= w_len_count_q + len_count_t'(alloc) - len_count_t'(w_fire && m_axi_wlast);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      aw_len_q[aw_len_write_q] <= u_dut.burst_len;
      w_len_q[w_len_write_q]   <= u_dut.burst_len;
    end
  end

  always_comb begin
    if (rst_n) begin
      // a_take_order_bound
      assert (aw_len_count_q <= len_count_t'(LEN_DEPTH) && w_len_count_q <= len_count_t'(LEN_DEPTH));
      // a_aw_len_in_take_order
      assert (!aw_fire || (aw_len_count_q != '0 && m_axi_awlen == 8'(aw_len_q[aw_len_read_q])));
      assert (!w_fire || w_len_count_q != '0);  // a_w_beat_has_burst
      // a_w_last_in_take_order
      assert (!w_fire || m_axi_wlast == (w_beat_q == 8'(w_len_q[w_len_read_q])));
      // a_w_lead_bound
      assert (32'(aw_len_count_q) <= 32'(w_len_count_q) + QUEUE_DEPTH);
    end
  end

  // W BURSTS PER AW
  // The n-th W burst belongs to the n-th AW, whichever channel is accepted first. The lengths of
  // the channel that leads wait in its own queue, so at most one of the two queues holds entries.
  logic       [LEN_DEPTH-1:0][7:0] aw_lead_len_q;  // awlen of AWs ahead of their W
  len_ptr_t                        aw_lead_write_q;
  len_ptr_t                        aw_lead_read_q;
  len_count_t                      aw_lead_count_q;
  logic       [LEN_DEPTH-1:0][7:0] w_lead_len_q;  // beats minus one of W ahead of AW
  len_ptr_t                        w_lead_write_q;
  len_ptr_t                        w_lead_read_q;
  len_count_t                      w_lead_count_q;
  logic                            w_final;
  logic                            w_aw_known;
  logic       [          7:0]      w_aw_len;
  logic                            aw_lead_push;
  logic                            aw_lead_pop;
  logic                            w_lead_push;
  logic                            w_lead_pop;

  assign w_final = w_fire && m_axi_wlast;

  // AW of the open W burst, from the queue or from this edge
  assign w_aw_known = aw_lead_count_q != '0 || (w_lead_count_q == '0 && aw_fire);
  assign w_aw_len = aw_lead_count_q != '0 ? aw_lead_len_q[aw_lead_read_q] : m_axi_awlen;

  // queue moves
  assign w_lead_pop = aw_fire && w_lead_count_q != '0;
  assign w_lead_push = w_final && !w_aw_known;
  assign aw_lead_pop = w_final && aw_lead_count_q != '0;
  assign aw_lead_push = aw_fire && w_lead_count_q == '0 && !(w_final && aw_lead_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lead_write_q <= '0;
      aw_lead_read_q  <= '0;
      aw_lead_count_q <= '0;
      w_lead_write_q  <= '0;
      w_lead_read_q   <= '0;
      w_lead_count_q  <= '0;
    end else begin
      if (aw_lead_push) begin
        aw_lead_write_q <= aw_lead_write_q + len_ptr_t'(1);
      end
      if (aw_lead_pop) begin
        aw_lead_read_q <= aw_lead_read_q + len_ptr_t'(1);
      end
      aw_lead_count_q <= aw_lead_count_q + len_count_t'(aw_lead_push) - len_count_t'(aw_lead_pop);
      if (w_lead_push) begin
        w_lead_write_q <= w_lead_write_q + len_ptr_t'(1);
      end
      if (w_lead_pop) begin
        w_lead_read_q <= w_lead_read_q + len_ptr_t'(1);
      end
      w_lead_count_q <= w_lead_count_q + len_count_t'(w_lead_push) - len_count_t'(w_lead_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_lead_push) begin
      aw_lead_len_q[aw_lead_write_q] <= m_axi_awlen;
    end
    if (w_lead_push) begin
      w_lead_len_q[w_lead_write_q] <= w_beat_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      // a_lead_queue_bound of cit_dma_checker, at this harness's depth
      assert (aw_lead_count_q <= len_count_t'(LEN_DEPTH) &&
              w_lead_count_q <= len_count_t'(LEN_DEPTH));
      // a_w_burst_beats of cit_dma_checker
      assert (!w_fire || w_beat_q < 8'(MAX_BURST_BEATS));
      // a_w_last_matches_len of cit_dma_checker
      assert (!(w_fire && w_aw_known) ||
              (w_beat_q <= w_aw_len && m_axi_wlast == (w_beat_q == w_aw_len)));
      // a_aw_len_matches_w of cit_dma_checker
      assert (!aw_fire || (w_lead_count_q != '0 ? m_axi_awlen == w_lead_len_q[w_lead_read_q] :
                           (aw_lead_count_q != '0 || w_beat_q <= m_axi_awlen)));
    end
  end
`endif

`ifdef FORMAL_COVER
  // REACHABILITY
  // Channel order: AWs accepted minus W bursts finished, and whether a W burst is open.
  logic signed [3:0] aw_minus_w_q;
  logic              w_open_q;
  logic              w_fire;

  assign w_fire = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_minus_w_q <= '0;
      w_open_q     <= 1'b0;
    end else begin
      aw_minus_w_q <= aw_minus_w_q + 4'(aw_fire) - 4'(w_fire && m_axi_wlast);
      if (w_fire) begin
        w_open_q <= !m_axi_wlast;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (aw_fire && w_fire && !w_open_q && aw_minus_w_q == '0);
      cover (w_fire && m_axi_wlast && !aw_fire && aw_minus_w_q == '0);
      cover (aw_minus_w_q == -4'sd2);
      cover (wr_entry_valid == '1);
      cover (alloc && b_fire);
      cover (cmd_in_use == id_count_t'(1) && wr_tag_count[1] == tag_count_t'(2));
      cover (wr_tag_dec[2] && wr_tag_count[2] == tag_count_t'(1));
    end
  end
`endif

endmodule
