// Protocol, tracker and accounting checks of cit_dma.
module cit_dma_checker
  import cit_pkg::*;
  import cit_dma_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       m_axi_awvalid,
    input logic                                                       m_axi_awready,
    input logic             [       AXI_ID_W-1:0]                     m_axi_awid,
    input logic             [     AXI_ADDR_W-1:0]                     m_axi_awaddr,
    input logic             [                7:0]                     m_axi_awlen,
    input logic             [                2:0]                     m_axi_awsize,
    input logic             [                1:0]                     m_axi_awburst,
    input logic             [                3:0]                     m_axi_awcache,
    input logic             [                2:0]                     m_axi_awprot,
    input logic                                                       m_axi_wvalid,
    input logic                                                       m_axi_wready,
    input logic             [     AXI_DATA_W-1:0]                     m_axi_wdata,
    input logic             [     AXI_STRB_W-1:0]                     m_axi_wstrb,
    input logic                                                       m_axi_wlast,
    input logic                                                       m_axi_bvalid,
    input logic                                                       m_axi_bready,
    input logic             [       AXI_ID_W-1:0]                     m_axi_bid,
    input logic             [                1:0]                     m_axi_bresp,
    input logic                                                       m_axi_arvalid,
    input logic                                                       m_axi_arready,
    input logic             [       AXI_ID_W-1:0]                     m_axi_arid,
    input logic             [     AXI_ADDR_W-1:0]                     m_axi_araddr,
    input logic             [                7:0]                     m_axi_arlen,
    input logic             [                2:0]                     m_axi_arsize,
    input logic             [                1:0]                     m_axi_arburst,
    input logic             [                3:0]                     m_axi_arcache,
    input logic             [                2:0]                     m_axi_arprot,
    input logic                                                       m_axi_rvalid,
    input logic                                                       m_axi_rready,
    input logic             [       AXI_ID_W-1:0]                     m_axi_rid,
    input logic             [     AXI_DATA_W-1:0]                     m_axi_rdata,
    input logic             [                1:0]                     m_axi_rresp,
    input logic                                                       m_axi_rlast,
    input logic                                                       stmu_dma_rd_valid,
    input dma_rd_req_t                                                stmu_dma_rd_req,
    input logic                                                       dma_stmu_rd_ready,
    input logic                                                       cmd_dma_rd_valid,
    input dma_cmd_rd_req_t                                            cmd_dma_rd_req,
    input logic                                                       dma_cmd_rd_ready,
    input logic                                                       dma_cmd_rdata_valid,
    input dma_cmd_rd_data_t                                           dma_cmd_rdata,
    input logic                                                       cmd_dma_rdata_ready,
    input logic                                                       dma_gbuf_wr_valid,
    input gbuf_wr_req_t                                               dma_gbuf_wr_req,
    input logic                                                       gbuf_dma_wr_ready,
    input logic             [      NUM_CORES-1:0]                     core_dma_wr_valid,
    input dma_wr_beat_t     [      NUM_CORES-1:0]                     core_dma_wr_beat,
    input logic             [      NUM_CORES-1:0]                     dma_core_wr_ready,
    input logic                                                       cmd_dma_wr_valid,
    input dma_wr_beat_t                                               cmd_dma_wr_beat,
    input logic                                                       dma_cmd_wr_ready,
    input logic             [DMA_RD_TRACKERS-1:0]                     rd_entry_valid,
    input logic             [DMA_WR_TRACKERS-1:0]                     wr_entry_valid,
    input logic             [   NUM_JOB_TAGS-1:0][WR_TAG_COUNT_W-1:0] wr_tag_count,
    input logic             [   NUM_JOB_TAGS-1:0]                     wr_tag_dec,
    input logic             [   NUM_JOB_TAGS-1:0]                     cmd_unit_drain,
    input logic             [   NUM_JOB_TAGS-1:0]                     dma_cmd_rd_idle,
    input logic             [   NUM_JOB_TAGS-1:0]                     dma_cmd_wr_idle,
    input logic                                                       rd_alloc,
    input logic                                                       rd_alloc_to_cmd,
    input job_tag_t                                                   rd_alloc_tag,
    input job_tag_t                                                   land_tag
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned LEFT_W = 9;
  localparam int unsigned OUTSTANDING_W = AXI_ID_W + 1;
  localparam int unsigned PAGE_END_W = 13;

  typedef logic [LEFT_W-1:0] beats_left_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 4 + 3)
  ) u_ar_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .payload({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      })
  );

  cit_hs_checker #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 4 + 3)
  ) u_aw_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .payload({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      })
  );

  cit_hs_checker #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_wvalid),
      .ready  (m_axi_wready),
      .payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  cit_hs_checker #(
      .WIDTH(AXI_ID_W + AXI_DATA_W + 2 + 1)
  ) u_r_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_rvalid),
      .ready  (m_axi_rready),
      .payload({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast})
  );

  cit_hs_checker #(
      .WIDTH(AXI_ID_W + 2)
  ) u_b_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_bvalid),
      .ready  (m_axi_bready),
      .payload({m_axi_bid, m_axi_bresp})
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_rd_req_t))
  ) u_stmu_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_dma_rd_valid),
      .ready  (dma_stmu_rd_ready),
      .payload(stmu_dma_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_cmd_rd_req_t))
  ) u_cmd_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_dma_rd_valid),
      .ready  (dma_cmd_rd_ready),
      .payload(cmd_dma_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_cmd_rd_data_t))
  ) u_cmd_rdata_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_cmd_rdata_valid),
      .ready  (cmd_dma_rdata_ready),
      .payload(dma_cmd_rdata)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_wr_req_t))
  ) u_land_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_gbuf_wr_valid),
      .ready  (gbuf_dma_wr_ready),
      .payload(dma_gbuf_wr_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_wr_beat_t))
  ) u_cmd_wr_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_dma_wr_valid),
      .ready  (dma_cmd_wr_ready),
      .payload(cmd_dma_wr_beat)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_wr_hs
    cit_hs_checker #(
        .WIDTH($bits(dma_wr_beat_t))
    ) u_core_wr_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (core_dma_wr_valid[core]),
        .ready  (dma_core_wr_ready[core]),
        .payload(core_dma_wr_beat[core])
    );
  end

  // REQUEST RULES
  a_stmu_request_shape :
  assert property (@(posedge clk) disable iff (!rst_n) stmu_dma_rd_valid |->
      stmu_dma_rd_req.elem_beats inside {[4'd1 : 4'd8]} && stmu_dma_rd_req.count0 != '0 &&
      stmu_dma_rd_req.count1 != '0 && stmu_dma_rd_req.count2 != '0 &&
      stmu_dma_rd_req.addr[BEAT_SHIFT-1:0] == '0)
  else $error("malformed staging read request");

  a_cmd_fetch_shape :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_rd_valid |->
      cmd_dma_rd_req.beats inside {[4'd1 : 4'd8]} && cmd_dma_rd_req.addr[BEAT_SHIFT-1:0] == '0 &&
      PAGE_END_W'(cmd_dma_rd_req.addr[11:0]) + PAGE_END_W'({cmd_dma_rd_req.beats, 5'b0}) <=
      PAGE_END_W'(PAGE_BYTES))
  else $error("descriptor fetch is not one burst inside a 4 KB page");

  a_cmd_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_wr_valid |->
      cmd_dma_wr_beat.beats inside {[4'd1 : 4'd8]} && cmd_dma_wr_beat.addr[BEAT_SHIFT-1:0] == '0 &&
      PAGE_END_W'(cmd_dma_wr_beat.addr[11:0]) + PAGE_END_W'({cmd_dma_wr_beat.beats, 5'b0}) <=
      PAGE_END_W'(PAGE_BYTES))
  else $error("cmd write burst is malformed or crosses 4 KB");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_wr_shape
    a_core_write_shape :
    assert property (@(posedge clk) disable iff (!rst_n) core_dma_wr_valid[core] |->
        core_dma_wr_beat[core].beats inside {[4'd1 : 4'd8]} &&
        core_dma_wr_beat[core].addr[BEAT_SHIFT-1:0] == '0 &&
        PAGE_END_W'(core_dma_wr_beat[core].addr[11:0]) +
        PAGE_END_W'({core_dma_wr_beat[core].beats, 5'b0}) <= PAGE_END_W'(PAGE_BYTES))
    else $error("core write burst is malformed or crosses 4 KB");
  end

  // Client bursts mark their final beat with last and keep their header on every beat.
  localparam int unsigned NUM_WR_STREAMS = NUM_CORES + 1;

  logic         [NUM_WR_STREAMS-1:0]      client_valid;
  logic         [NUM_WR_STREAMS-1:0]      client_ready;
  dma_wr_beat_t [NUM_WR_STREAMS-1:0]      client_beat;
  logic         [NUM_WR_STREAMS-1:0][3:0] client_count_q;
  dma_wr_beat_t [NUM_WR_STREAMS-1:0]      client_first_q;

  assign client_valid = {cmd_dma_wr_valid, core_dma_wr_valid};
  assign client_ready = {dma_cmd_wr_ready, dma_core_wr_ready};
  assign client_beat  = {cmd_dma_wr_beat, core_dma_wr_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_count_q <= '0;
    end else begin
      for (int unsigned client = 0; client < NUM_WR_STREAMS; client++) begin
        if (client_valid[client] && client_ready[client]) begin
          client_count_q[client] <= client_beat[client].last ? 4'd0 : client_count_q[client] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < NUM_WR_STREAMS; client++) begin
      if (client_valid[client] && client_ready[client] && client_count_q[client] == '0) begin
        client_first_q[client] <= client_beat[client];
      end
    end
  end

  for (genvar client = 0; client < NUM_WR_STREAMS; client++) begin : g_client_burst
    a_client_last_on_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] && client_ready[client] |->
        client_beat[client].last == (client_count_q[client] + 4'd1 == client_beat[client].beats))
    else $error("write client last flag does not match its beat count");

    a_client_header_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[client] && client_ready[client] && client_count_q[client] != '0 |->
        client_beat[client].addr == client_first_q[client].addr &&
        client_beat[client].beats == client_first_q[client].beats &&
        client_beat[client].tag == client_first_q[client].tag)
    else $error("write client changed the burst header inside a burst");
  end

  // AXI BURST RULES
  a_ar_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arlen < 8'(MAX_BURST_BEATS) && m_axi_arsize == AXI_SIZE_BEAT &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_araddr[BEAT_SHIFT-1:0] == '0)
  else $error("AR burst is not INCR, size 5, up to 8 beats");

  a_ar_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      PAGE_END_W'(m_axi_araddr[11:0]) + PAGE_END_W'({m_axi_arlen + 8'd1, 5'b0}) <=
      PAGE_END_W'(PAGE_BYTES))
  else $error("AR burst crosses 4 KB");

  a_aw_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awlen < 8'(MAX_BURST_BEATS) && m_axi_awsize == AXI_SIZE_BEAT &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awaddr[BEAT_SHIFT-1:0] == '0)
  else $error("AW burst is not INCR, size 5, up to 8 beats");

  a_aw_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      PAGE_END_W'(m_axi_awaddr[11:0]) + PAGE_END_W'({m_axi_awlen + 8'd1, 5'b0}) <=
      PAGE_END_W'(PAGE_BYTES))
  else $error("AW burst crosses 4 KB");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("write strobes not all ones");

  // READ TRACKER CONSERVATION
  logic         [NUM_IDS-1:0] rd_busy_q;
  beats_left_t                rd_left_q        [NUM_IDS];
  outstanding_t               rd_outstanding_q;
  logic                       ar_fire;
  logic                       r_fire;
  logic                       r_final;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign r_final = r_fire && rd_left_q[m_axi_rid] == beats_left_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q        <= '0;
      rd_outstanding_q <= '0;
    end else begin
      if (r_final) begin
        rd_busy_q[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        rd_busy_q[m_axi_arid] <= 1'b1;
      end
      rd_outstanding_q <= rd_outstanding_q + outstanding_t'(ar_fire) - outstanding_t'(r_final);
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      rd_left_q[m_axi_rid] <= rd_left_q[m_axi_rid] - beats_left_t'(1);
    end
    if (ar_fire) begin
      rd_left_q[m_axi_arid] <= beats_left_t'(m_axi_arlen) + beats_left_t'(1);
    end
  end

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_busy_q[m_axi_arid])
  else $error("AR reuses an ID that is still outstanding");

  a_r_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |->
      rd_busy_q[m_axi_rid] && rd_entry_valid[m_axi_rid[RD_ID_W-1:0]] &&
      m_axi_rid[AXI_ID_W-1:RD_ID_W] == '0)
  else $error("R beat for a free tracker entry");

  a_r_last_on_final :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |->
      m_axi_rlast == (rd_left_q[m_axi_rid] == beats_left_t'(1)))
  else $error("rlast does not mark the final beat of the burst");

  a_rd_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_outstanding_q <= outstanding_t'(DMA_RD_TRACKERS))
  else $error("more than 32 reads outstanding");

  a_rd_entries_cover_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_t'($countones(
      rd_entry_valid
  )) >= rd_outstanding_q)
  else $error("an outstanding read has no tracker entry");

  // WRITE TRACKER CONSERVATION
  logic         [NUM_IDS-1:0] wr_busy_q;
  outstanding_t               wr_outstanding_q;
  logic                       aw_fire;
  logic                       b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q        <= '0;
      wr_outstanding_q <= '0;
    end else begin
      if (b_fire) begin
        wr_busy_q[m_axi_bid] <= 1'b0;
      end
      if (aw_fire) begin
        wr_busy_q[m_axi_awid] <= 1'b1;
      end
      wr_outstanding_q <= wr_outstanding_q + outstanding_t'(aw_fire) - outstanding_t'(b_fire);
    end
  end

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_busy_q[m_axi_awid])
  else $error("AW reuses an ID that is still outstanding");

  a_b_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |->
      wr_busy_q[m_axi_bid] && wr_entry_valid[m_axi_bid[WR_ID_W-1:0]] &&
      m_axi_bid[AXI_ID_W-1:WR_ID_W] == '0)
  else $error("B response for a free write tracker entry");

  a_wr_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_outstanding_q <= outstanding_t'(DMA_WR_TRACKERS))
  else $error("more than 16 writes outstanding");

  // W BURSTS PER AW
  // The n-th W burst belongs to the n-th AW, whichever channel is accepted first. The lengths of
  // the channel that leads wait in its own queue, so at most one of the two queues holds entries.
  localparam int unsigned LEAD_DEPTH = 32;
  localparam int unsigned LEAD_PTR_W = $clog2(LEAD_DEPTH);

  typedef logic [LEAD_PTR_W-1:0] lead_ptr_t;
  typedef logic [LEAD_PTR_W:0] lead_count_t;

  logic        [7:0] aw_lead_len_q   [LEAD_DEPTH];  // awlen of AWs ahead of their W
  lead_ptr_t         aw_lead_write_q;
  lead_ptr_t         aw_lead_read_q;
  lead_count_t       aw_lead_count_q;
  logic        [7:0] w_lead_len_q    [LEAD_DEPTH];  // beats minus one of W ahead of AW
  lead_ptr_t         w_lead_write_q;
  lead_ptr_t         w_lead_read_q;
  lead_count_t       w_lead_count_q;
  logic        [7:0] w_beat_q;
  logic              w_fire;
  logic              w_final;
  logic              w_aw_known;
  logic        [7:0] w_aw_len;
  logic              aw_lead_push;
  logic              aw_lead_pop;
  logic              w_lead_push;
  logic              w_lead_pop;

  assign w_fire = m_axi_wvalid && m_axi_wready;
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
      w_beat_q        <= '0;
    end else begin
      if (aw_lead_push) begin
        aw_lead_write_q <= aw_lead_write_q + lead_ptr_t'(1);
      end
      if (aw_lead_pop) begin
        aw_lead_read_q <= aw_lead_read_q + lead_ptr_t'(1);
      end
      aw_lead_count_q <= aw_lead_count_q + lead_count_t'(aw_lead_push) - lead_count_t'(aw_lead_pop);
      if (w_lead_push) begin
        w_lead_write_q <= w_lead_write_q + lead_ptr_t'(1);
      end
      if (w_lead_pop) begin
        w_lead_read_q <= w_lead_read_q + lead_ptr_t'(1);
      end
      w_lead_count_q <= w_lead_count_q + lead_count_t'(w_lead_push) - lead_count_t'(w_lead_pop);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 8'd1;
      end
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

  a_lead_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_lead_count_q <= lead_count_t'(LEAD_DEPTH) && w_lead_count_q <= lead_count_t'(LEAD_DEPTH))
  else $error("AW and W channels more than 32 bursts apart");

  a_w_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_beat_q < 8'(MAX_BURST_BEATS))
  else $error("W burst runs past 8 beats");

  a_w_last_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_aw_known |->
      w_beat_q <= w_aw_len && m_axi_wlast == (w_beat_q == w_aw_len))
  else $error("wlast does not match awlen");

  a_aw_len_matches_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |->
      (w_lead_count_q != '0) ? m_axi_awlen == w_lead_len_q[w_lead_read_q] :
      (aw_lead_count_q != '0 || w_beat_q <= m_axi_awlen))
  else $error("awlen does not match the W beats sent ahead of it");

  // OUTSTANDING WRITES PER TAG
  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag_count
    a_wr_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) wr_tag_dec[tag] |->
        wr_tag_count[tag] != '0)
    else $error("write count of a job tag underflows");
  end

  // ABORT DRAIN
  // A draining tag gets no new read tracker and no landing write, except a landing offered
  // before the drain. Once the tag is seen idle in both directions during its drain, no core
  // write of it is accepted until the drain ends.
  logic [NUM_JOB_TAGS-1:0] drained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= '0;
    end else begin
      drained_q <= (drained_q | (cmd_unit_drain & dma_cmd_rd_idle & dma_cmd_wr_idle)) &
          cmd_unit_drain;
    end
  end

  a_drain_no_read_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc && !rd_alloc_to_cmd |->
      !cmd_unit_drain[rd_alloc_tag])
  else $error("read tracker allocated for a draining tag");
  a_drain_no_landing :
  assert property (@(posedge clk) disable iff (!rst_n) dma_gbuf_wr_valid &&
      cmd_unit_drain[land_tag] |-> $past(dma_gbuf_wr_valid && !gbuf_dma_wr_ready))
  else $error("landing write of a draining tag that was not already offered");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_drained_writes
    a_drained_no_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_dma_wr_valid[core] && dma_core_wr_ready[core] |->
        !drained_q[core_dma_wr_beat[core].tag])
    else $error("write of a tag accepted after the tag was drained");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_dma cit_dma_checker u_cit_dma_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .stmu_dma_rd_valid  (stmu_dma_rd_valid),
    .stmu_dma_rd_req    (stmu_dma_rd_req),
    .dma_stmu_rd_ready  (dma_stmu_rd_ready),
    .cmd_dma_rd_valid   (cmd_dma_rd_valid),
    .cmd_dma_rd_req     (cmd_dma_rd_req),
    .dma_cmd_rd_ready   (dma_cmd_rd_ready),
    .dma_cmd_rdata_valid(dma_cmd_rdata_valid),
    .dma_cmd_rdata      (dma_cmd_rdata),
    .cmd_dma_rdata_ready(cmd_dma_rdata_ready),
    .dma_gbuf_wr_valid  (dma_gbuf_wr_valid),
    .dma_gbuf_wr_req    (dma_gbuf_wr_req),
    .gbuf_dma_wr_ready  (gbuf_dma_wr_ready),
    .core_dma_wr_valid  (core_dma_wr_valid),
    .core_dma_wr_beat   (core_dma_wr_beat),
    .dma_core_wr_ready  (dma_core_wr_ready),
    .cmd_dma_wr_valid   (cmd_dma_wr_valid),
    .cmd_dma_wr_beat    (cmd_dma_wr_beat),
    .dma_cmd_wr_ready   (dma_cmd_wr_ready),
    .rd_entry_valid     (rd_entry_valid),
    .wr_entry_valid     (wr_entry_valid),
    .wr_tag_count       (wr_tag_count),
    .wr_tag_dec         (wr_tag_dec),
    .cmd_unit_drain     (cmd_unit_drain),
    .dma_cmd_rd_idle    (dma_cmd_rd_idle),
    .dma_cmd_wr_idle    (dma_cmd_wr_idle),
    .rd_alloc           (u_rd.ar_push_valid),
    .rd_alloc_to_cmd    (u_rd.issue_burst.to_cmd),
    .rd_alloc_tag       (u_rd.issue_burst.tag),
    .land_tag           (u_rd.land_head.tag)
);
