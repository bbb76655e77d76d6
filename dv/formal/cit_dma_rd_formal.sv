// Formal harness for the read trackers of cit_dma_rd.
module cit_dma_rd_formal
  import cit_pkg::*;
  import cit_dma_pkg::*;
(
    input logic                               clk,
    input logic                               agen_rd_accept_valid,
    input job_tag_t                           agen_rd_accept_tag,
    input logic                               agen_rd_burst_valid,
    input rd_burst_t                          agen_rd_burst,
    input logic                               cmd_dma_rd_valid,
    input dma_cmd_rd_req_t                    cmd_dma_rd_req,
    input logic                               cmd_dma_rdata_ready,
    input logic                               m_axi_arready,
    input logic                               m_axi_rvalid,
    input logic            [    AXI_ID_W-1:0] m_axi_rid,
    input logic            [  AXI_DATA_W-1:0] m_axi_rdata,
    input logic            [             1:0] m_axi_rresp,
    input logic                               gbuf_dma_wr_ready,
    input logic            [NUM_JOB_TAGS-1:0] cmd_unit_drain
);

  localparam int unsigned IDS = DMA_RD_TRACKERS;
  localparam int unsigned LEFT_W = 4;  // 1..8 beats
  localparam int unsigned COUNT_W = RD_ID_W + 1;
  localparam int unsigned OPEN_W = 4;
  localparam int unsigned OPEN_MAX = 8;  // requests inside the address generator
  localparam int unsigned FLIGHT_W = 7;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned RELEASE_BOUND = 1;  // cycles in use after the last beat was owed
  localparam int unsigned READY_HISTORY = 3;

  typedef logic [RD_ID_W-1:0] rd_id_t;
  typedef logic [LEFT_W-1:0] left_t;
  typedef logic [COUNT_W-1:0] id_count_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  logic                                   rd_agen_step;
  logic                                   dma_cmd_rd_ready;
  logic                                   dma_cmd_rdata_valid;
  dma_cmd_rd_data_t                       dma_cmd_rdata;
  logic                                   m_axi_arvalid;
  logic             [       AXI_ID_W-1:0] m_axi_arid;
  logic             [     AXI_ADDR_W-1:0] m_axi_araddr;
  logic             [                7:0] m_axi_arlen;
  logic                                   m_axi_rready;
  logic                                   dma_gbuf_wr_valid;
  gbuf_wr_req_t                           dma_gbuf_wr_req;
  logic             [   NUM_JOB_TAGS-1:0] rd_idle;
  logic                                   rd_err_valid;
  job_tag_t                               rd_err_tag;
  logic                                   rd_beat;
  logic             [DMA_RD_TRACKERS-1:0] rd_entry_valid;

  cit_dma_rd u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .agen_rd_accept_valid(agen_rd_accept_valid),
      .agen_rd_accept_tag  (agen_rd_accept_tag),
      .rd_agen_step        (rd_agen_step),
      .agen_rd_burst_valid (agen_rd_burst_valid),
      .agen_rd_burst       (agen_rd_burst),
      .cmd_dma_rd_valid    (cmd_dma_rd_valid),
      .cmd_dma_rd_req      (cmd_dma_rd_req),
      .dma_cmd_rd_ready    (dma_cmd_rd_ready),
      .dma_cmd_rdata_valid (dma_cmd_rdata_valid),
      .dma_cmd_rdata       (dma_cmd_rdata),
      .cmd_dma_rdata_ready (cmd_dma_rdata_ready),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .dma_gbuf_wr_valid   (dma_gbuf_wr_valid),
      .dma_gbuf_wr_req     (dma_gbuf_wr_req),
      .gbuf_dma_wr_ready   (gbuf_dma_wr_ready),
      .rd_idle             (rd_idle),
      .rd_err_valid        (rd_err_valid),
      .rd_err_tag          (rd_err_tag),
      .rd_beat             (rd_beat),
      .rd_entry_valid      (rd_entry_valid),
      .cmd_unit_drain      (cmd_unit_drain)
  );

  // INTERNAL EVENTS
  logic     alloc;
  rd_id_t   alloc_id;
  logic     alloc_valid;
  logic     beat_fire;
  rd_id_t   beat_id;
  logic     beat_final;
  logic     release_valid;
  logic     land_fire;
  logic     land_drop;
  logic     burst_skip;
  logic     beat_drop;
  rd_land_t land_head;
  logic     ar_fire;
  logic     r_fire;
  rd_id_t   ar_id;
  rd_id_t   r_id;

  assign alloc         = u_dut.ar_push_valid;
  assign alloc_id      = u_dut.id_alloc;
  assign alloc_valid   = u_dut.id_alloc_valid;
  assign beat_fire     = u_dut.beat_fire;
  assign beat_id       = u_dut.beat_id;
  assign beat_final    = u_dut.beat_final;
  assign release_valid = u_dut.id_release;
  assign land_fire     = u_dut.land_fire;
  assign land_drop     = u_dut.land_drop;
  assign burst_skip    = u_dut.burst_skip;
  assign beat_drop     = u_dut.beat_drop;
  assign land_head     = u_dut.land_head;
  assign ar_fire       = m_axi_arvalid && m_axi_arready;
  assign r_fire        = m_axi_rvalid && m_axi_rready;
  assign ar_id         = rd_id_t'(m_axi_arid);
  assign r_id          = rd_id_t'(m_axi_rid);

  // AXI SUBORDINATE MODEL
  left_t [IDS-1:0] slave_left_q;  // beats the subordinate still owes
  logic  [IDS-1:0] ar_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_left_q <= '0;
      ar_done_q    <= '0;
    end else begin
      if (r_fire) begin
        slave_left_q[r_id] <= slave_left_q[r_id] - left_t'(1);
      end
      if (ar_fire) begin
        slave_left_q[ar_id] <= left_t'(m_axi_arlen) + left_t'(1);
      end
      if (alloc) begin
        ar_done_q[alloc_id] <= 1'b0;
      end
      if (ar_fire) begin
        ar_done_q[ar_id] <= 1'b1;
      end
    end
  end

  // BEATS TAKEN PER TRACKER
  beat_index_t [IDS-1:0] fired_q;
  beat_index_t [IDS-1:0] len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_q <= '0;
      len_q   <= '0;
    end else begin
      if (beat_fire) begin
        fired_q[beat_id] <= fired_q[beat_id] + beat_index_t'(1);
      end
      if (alloc) begin
        fired_q[alloc_id] <= '0;
        len_q[alloc_id]   <= u_dut.ar_push.len;
      end
    end
  end

  // REQUESTS AND BURSTS PER TAG
  open_t       [NUM_JOB_TAGS-1:0] open_q;
  flight_t     [NUM_JOB_TAGS-1:0] flight_q;
  int unsigned                    open_total;

  always_comb begin
    open_total = '0;
    for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      open_total = open_total + 32'(open_q[tag]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      flight_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        open_q[tag] <= open_q[tag] +
            open_t'(agen_rd_accept_valid && agen_rd_accept_tag == job_tag_t'(tag)) -
            open_t'(agen_rd_burst_valid && agen_rd_burst.request_last &&
                    agen_rd_burst.tag == job_tag_t'(tag));
        flight_q[tag] <= flight_q[tag] +
            flight_t'(agen_rd_burst_valid && !burst_skip && agen_rd_burst.tag == job_tag_t'(tag)) -
            flight_t'((land_fire || land_drop) && land_head.burst_last &&
                      land_head.tag == job_tag_t'(tag)) -
            flight_t'(beat_drop && beat_final && u_dut.beat_entry.tag == job_tag_t'(tag));
      end
    end
  end

  // RELEASE WAIT PER TRACKER
  // A wait is counted only while both consumers have been ready for READY_HISTORY cycles.
  logic  [READY_HISTORY-1:0] consumers_ready_q;
  logic                      consumers_ready;
  wait_t [          IDS-1:0] wait_q;

  assign consumers_ready = gbuf_dma_wr_ready && cmd_dma_rdata_ready && (&consumers_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumers_ready_q <= '0;
      wait_q            <= '0;
    end else begin
      consumers_ready_q <= {
        consumers_ready_q[READY_HISTORY-2:0], gbuf_dma_wr_ready && cmd_dma_rdata_ready
      };
      for (int unsigned id = 0; id < IDS; id++) begin
        if (rd_entry_valid[id] && ar_done_q[id] && slave_left_q[id] == '0 && consumers_ready) begin
          wait_q[id] <= (wait_q[id] == '1) ? wait_q[id] : wait_q[id] + wait_t'(1);
        end else begin
          wait_q[id] <= '0;
        end
      end
    end
  end

  // LANDING TAGS
  // The tag of each landing beat is followed from the burst the address generator gave its
  // tracker, not read from the landing queue. The queue model keeps the tags by position, head
  // first.
  job_tag_t [IDS-1:0] tracker_tag_q;
  job_tag_t [    1:0] land_tag_q;
  logic     [    1:0] land_count_q;
  logic               land_push;
  logic               land_pop;
  job_tag_t           land_head_tag;

  assign land_push     = u_dut.land_push_valid;
  assign land_pop      = land_fire || land_drop;
  assign land_head_tag = land_tag_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_count_q <= '0;
    end else begin
      land_count_q <= land_count_q + 2'(land_push) - 2'(land_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tracker_tag_q[alloc_id] <= agen_rd_burst.tag;
    end
    if (land_pop) begin
      land_tag_q[0] <= land_tag_q[1];
    end
    if (land_push) begin
      land_tag_q[land_count_q-2'(land_pop)] <= tracker_tag_q[beat_id];
    end
  end

  // LANDINGS IN A DRAIN
  // drain_landed_q marks a tag that has had a beat accepted since its drain rose.
  // offered_before_drain_q marks a landing head that has been offered without a break since a
  // cycle in which its tag was not draining.
  logic                    land_accept;
  logic [NUM_JOB_TAGS-1:0] drain_landed_q;
  logic                    offered_before_drain_q;

  assign land_accept = dma_gbuf_wr_valid && gbuf_dma_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_landed_q         <= '0;
      offered_before_drain_q <= 1'b0;
    end else begin
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        drain_landed_q[tag] <= cmd_unit_drain[tag] &&
            (drain_landed_q[tag] || (land_accept && land_head_tag == job_tag_t'(tag)));
      end
      offered_before_drain_q <= dma_gbuf_wr_valid && !gbuf_dma_wr_ready &&
          (!cmd_unit_drain[land_head_tag] || offered_before_drain_q);
    end
  end

  // FREE POOL CONTENTS
  id_count_t in_use;
  id_count_t [IDS-1:0] pool_hits;

  always_comb begin
    in_use = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      in_use = in_use + id_count_t'(rd_entry_valid[id]);
    end
  end

  always_comb begin
    for (int unsigned id = 0; id < IDS; id++) begin
      pool_hits[id] = '0;
      for (int unsigned position = 0; position < IDS; position++) begin
        if (id_count_t'(position) < u_dut.id_free_count &&
            u_dut.u_id_pool.entries[u_dut.u_id_pool.head_ptr + rd_id_t'(position)] ==
            rd_id_t'(id)) begin
          pool_hits[id] = pool_hits[id] + id_count_t'(1);
        end
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_n) begin
      assume (!agen_rd_burst_valid || rd_agen_step);
      assume (!agen_rd_burst_valid || !agen_rd_burst.to_cmd);
      assume (!agen_rd_burst_valid || open_q[agen_rd_burst.tag] != '0);
      assume (!agen_rd_accept_valid || open_total < OPEN_MAX - 1);
      assume (!m_axi_rvalid || m_axi_rid[AXI_ID_W-1:RD_ID_W] == '0);
      assume (!m_axi_rvalid || slave_left_q[r_id] != '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // ownership
      assert (!alloc || (alloc_valid && !rd_entry_valid[alloc_id]));  // a_rd_alloc_from_pool
      assert (!release_valid || rd_entry_valid[beat_id]);  // a_rd_release_in_use
      // a_rd_ar_id_free
      assert (!ar_fire || (m_axi_arid[AXI_ID_W-1:RD_ID_W] == '0 && slave_left_q[ar_id] == '0));
      assert (!r_fire || rd_entry_valid[r_id]);  // a_r_id_busy of cit_dma_checker
      assert (!beat_fire || (rd_entry_valid[beat_id] && ar_done_q[beat_id]));  // a_rd_beat_owner
      assert (!beat_fire || beat_final == (fired_q[beat_id] == len_q[beat_id]));  // a_rd_final_beat

      // conservation
      assert (u_dut.id_free_count + in_use == id_count_t'(IDS));  // a_rd_pool_conserved
      for (int unsigned id = 0; id < IDS; id++) begin
        // a_rd_id_owned_once
        assert (pool_hits[id] + id_count_t'(rd_entry_valid[id]) == id_count_t'(1));
      end

      // drain: nothing of a draining tag is allocated or landed
      // a_drain_no_read_issue of cit_dma_checker
      assert (!alloc || u_dut.issue_burst.to_cmd || !cmd_unit_drain[u_dut.issue_burst.tag]);
      // a_drain_no_landing of cit_dma_checker
      assert (!dma_gbuf_wr_valid || !cmd_unit_drain[land_head.tag] || u_dut.land_stalled_q);

      // tag counts
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        assert (u_dut.tag_count_q[tag] == 7'(open_q[tag]) + 7'(flight_q[tag]));  // a_rd_tag_count
        assert (rd_idle[tag] == (open_q[tag] == '0 && flight_q[tag] == '0));  // a_rd_idle_matches
      end

`ifdef FORMAL_DRAIN
      // a_drain_one_landing of cit_dma_rd_checker
      assert (!(land_accept && cmd_unit_drain[land_head_tag]) ||
              (offered_before_drain_q && !drain_landed_q[land_head_tag]));
`endif

`ifdef FORMAL_PROGRESS
      // progress
      for (int unsigned id = 0; id < IDS; id++) begin
        assert (wait_q[id] <= wait_t'(RELEASE_BOUND));  // a_rd_release_bound
      end
`endif
    end
  end

  // INDUCTION INVARIANTS
  // A tracker in use waits in the AR queue, or its remaining beats are split between the
  // subordinate and the R queue.
  rd_ar_t    [             1:0] ar_slot;
  rd_r_t     [             1:0] r_slot;
  rd_land_t  [             1:0] land_slot;
  logic      [             1:0] ar_slot_valid;
  logic      [             1:0] r_slot_valid;
  logic      [             1:0] land_slot_valid;
  id_count_t [         IDS-1:0] ar_hits;
  id_count_t [         IDS-1:0] r_hits;
  logic      [         IDS-1:0] ar_len_match;
  flight_t   [NUM_JOB_TAGS-1:0] flight_held;

  always_comb begin
    for (int unsigned position = 0; position < 2; position++) begin
      ar_slot[position] = u_dut.u_ar_queue.entries[u_dut.u_ar_queue.read_ptr+1'(position)];
      r_slot[position] = u_dut.u_r_queue.entries[u_dut.u_r_queue.read_ptr+1'(position)];
      land_slot[position] = u_dut.u_land_queue.entries[u_dut.u_land_queue.read_ptr+1'(position)];
      ar_slot_valid[position] = position < 32'(u_dut.u_ar_queue.count);
      r_slot_valid[position] = position < 32'(u_dut.u_r_queue.count);
      land_slot_valid[position] = position < 32'(u_dut.u_land_queue.count);
    end
  end

  always_comb begin
    ar_len_match = '1;
    for (int unsigned id = 0; id < IDS; id++) begin
      ar_hits[id] = '0;
      r_hits[id]  = '0;
      for (int unsigned position = 0; position < 2; position++) begin
        if (ar_slot_valid[position] && ar_slot[position].id == rd_id_t'(id)) begin
          ar_hits[id] = ar_hits[id] + id_count_t'(1);
          if (ar_slot[position].len != len_q[id]) begin
            ar_len_match[id] = 1'b0;
          end
        end
        if (r_slot_valid[position] && r_slot[position].id == rd_id_t'(id)) begin
          r_hits[id] = r_hits[id] + id_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    flight_held = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (rd_entry_valid[id] && !u_dut.entries_q[id].to_cmd) begin
        flight_held[u_dut.entries_q[id].tag] = flight_held[u_dut.entries_q[id].tag] + flight_t'(1);
      end
    end
    for (int unsigned position = 0; position < 2; position++) begin
      if (land_slot_valid[position] && land_slot[position].burst_last) begin
        flight_held[land_slot[position].tag] = flight_held[land_slot[position].tag] + flight_t'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        if (rd_entry_valid[id]) begin
          // a_rd_tracker_located
          assert (ar_hits[id] + id_count_t'(ar_done_q[id]) == id_count_t'(1));
          assert (ar_len_match[id]);
          if (ar_done_q[id]) begin
            // a_rd_beats_owed
            assert (32'(slave_left_q[id]) + 32'(r_hits[id]) ==
                    32'(u_dut.entries_q[id].beats_left) + 1);
            assert (32'(fired_q[id]) + 32'(u_dut.entries_q[id].beats_left) == 32'(len_q[id]));
          end else begin
            // a_rd_beats_untouched
            assert (slave_left_q[id] == '0 && r_hits[id] == '0 && fired_q[id] == '0);
            assert (u_dut.entries_q[id].beats_left == len_q[id]);
          end
        end else begin
          // a_rd_free_untouched
          assert (ar_hits[id] == '0 && r_hits[id] == '0 && slave_left_q[id] == '0);
        end
      end
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        assert (flight_q[tag] == flight_held[tag]);  // a_rd_flight_held
      end
      assert (open_total < OPEN_MAX);  // a_agen_open_bound
      // a_rd_pool_pointers
      assert (u_dut.u_id_pool.tail_ptr ==
              u_dut.u_id_pool.head_ptr + rd_id_t'(u_dut.u_id_pool.count));
      // queues: a_count_bound, a_ready_matches_count and a_pointers_match_count of cit_fifo_checker
      assert (u_dut.u_ar_queue.count <= 2'd2);
      assert (u_dut.u_ar_queue.push_ready == (u_dut.u_ar_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_ar_queue.write_ptr == u_dut.u_ar_queue.read_ptr + 1'(u_dut.u_ar_queue.count));
      assert (u_dut.u_r_queue.count <= 2'd2);
      assert (u_dut.u_r_queue.push_ready == (u_dut.u_r_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_r_queue.write_ptr == u_dut.u_r_queue.read_ptr + 1'(u_dut.u_r_queue.count));
      assert (u_dut.u_land_queue.count <= 2'd2);
      assert (u_dut.u_land_queue.push_ready == (u_dut.u_land_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_land_queue.write_ptr ==
              u_dut.u_land_queue.read_ptr + 1'(u_dut.u_land_queue.count));
      assert (u_dut.u_cmd_queue.count <= 2'd2);
      assert (u_dut.u_cmd_queue.push_ready == (u_dut.u_cmd_queue.count != 2'd2) ||
              !u_dut.ports_enabled_q);
      assert (u_dut.u_cmd_queue.write_ptr ==
              u_dut.u_cmd_queue.read_ptr + 1'(u_dut.u_cmd_queue.count));

`ifdef FORMAL_DRAIN
      // a_rd_tag_followed
      for (int unsigned id = 0; id < IDS; id++) begin
        assert (!rd_entry_valid[id] || u_dut.entries_q[id].to_cmd ||
                tracker_tag_q[id] == u_dut.entries_q[id].tag);
      end
      // a_rd_land_tag_followed
      assert (land_count_q == u_dut.land_count);
      for (int unsigned position = 0; position < 2; position++) begin
        assert (!land_slot_valid[position] || land_tag_q[position] == land_slot[position].tag);
      end
      // a_drain_stalled_head_first
      assert (!u_dut.land_stalled_q || land_slot_valid[0]);
      assert (!u_dut.land_stalled_q || !cmd_unit_drain[land_head_tag] ||
              (offered_before_drain_q && !drain_landed_q[land_head_tag]));
`endif
    end
  end

`ifdef FORMAL_COVER
  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (rd_entry_valid == '1);
      cover (alloc && release_valid);
      cover (beat_fire && beat_final && fired_q[beat_id] == 3'd2);
      cover (land_fire && land_head.burst_last && u_dut.tag_count_q[land_head.tag] == 7'd1);
      cover (burst_skip && agen_rd_burst.request_last);
      cover (beat_drop && beat_final);
      cover (land_drop && land_head.burst_last);
      cover (land_accept && cmd_unit_drain[land_head_tag]);
      cover (land_drop && drain_landed_q[land_head_tag]);
    end
  end
`endif

endmodule
