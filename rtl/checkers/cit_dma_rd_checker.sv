// Tracker, ID pool and tag count checks of cit_dma_rd.
module cit_dma_rd_checker
  import cit_pkg::*;
  import cit_dma_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 2,
    parameter  int unsigned TAG_COUNT_W   = 7,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned QUEUE_PTR_W   = $clog2(QUEUE_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    // address generator
    input logic agen_rd_accept_valid,
    input job_tag_t agen_rd_accept_tag,
    input logic rd_agen_step,
    input logic agen_rd_burst_valid,
    input logic agen_rd_burst_to_cmd,
    input logic agen_rd_burst_last,
    input job_tag_t agen_rd_burst_tag,
    // AXI read channels and consumers
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    // The upper ID bits are checked by cit_dma_checker, and arlen is below 8 there.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] m_axi_arlen,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic gbuf_dma_wr_ready,
    input logic cmd_dma_rdata_ready,
    // trackers and ID pool
    input logic alloc,
    input logic alloc_valid,
    input logic [RD_ID_W-1:0] alloc_id,
    input beat_index_t alloc_len,
    input logic burst_skip,
    input logic beat_fire,
    input logic [RD_ID_W-1:0] beat_id,
    input logic beat_final,
    input logic beat_drop,
    input logic release_valid,
    input logic [DMA_RD_TRACKERS-1:0] rd_entry_valid,
    input rd_entry_t entries[DMA_RD_TRACKERS],
    input logic [RD_ID_W:0] free_count,
    input logic [RD_ID_W-1:0] pool_entries[DMA_RD_TRACKERS],
    input logic [RD_ID_W-1:0] pool_head,
    input logic [RD_ID_W-1:0] pool_tail,
    // queues
    input logic [$bits(rd_ar_t)-1:0] ar_slots[QUEUE_DEPTH],
    input logic [QUEUE_PTR_W-1:0] ar_read_ptr,
    input logic [QUEUE_COUNT_W-1:0] ar_count,
    input logic [$bits(rd_r_t)-1:0] r_slots[QUEUE_DEPTH],
    input logic [QUEUE_PTR_W-1:0] r_read_ptr,
    input logic [QUEUE_COUNT_W-1:0] r_count,
    input logic [$bits(rd_land_t)-1:0] land_slots[QUEUE_DEPTH],
    input logic [QUEUE_PTR_W-1:0] land_read_ptr,
    input logic [QUEUE_COUNT_W-1:0] land_count,
    input logic land_push_valid,
    input logic land_fire,
    input logic land_drop,
    input logic land_last,
    input job_tag_t land_tag,
    input logic land_stalled,
    input logic dma_gbuf_wr_valid,
    // tag counts
    input logic [NUM_JOB_TAGS-1:0][TAG_COUNT_W-1:0] tag_count,
    input logic [NUM_JOB_TAGS-1:0] rd_idle,
    // abort drain
    input logic [NUM_JOB_TAGS-1:0] cmd_unit_drain
);

  localparam int unsigned OPEN_MAX = 8;  // requests inside the address generator
  localparam int unsigned RELEASE_BOUND = 1;  // cycles in use after the last beat was owed
  localparam int unsigned READY_HISTORY = 3;
  localparam int unsigned LEFT_W = 4;  // 1 to 8 beats
  localparam int unsigned WAIT_W = 3;

  typedef logic [RD_ID_W-1:0] rd_id_t;
  typedef logic [RD_ID_W:0] id_count_t;
  typedef logic [TAG_COUNT_W-1:0] tag_count_t;
  typedef logic [LEFT_W-1:0] left_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // SUBORDINATE AND TRACKER HISTORY
  // Per tracker: the beats the subordinate still owes, whether the AR was taken since the
  // allocation, the burst length and the beats taken from the R queue.
  logic                              ar_fire;
  logic                              r_fire;
  rd_id_t                            ar_id;
  rd_id_t                            r_id;
  left_t       [DMA_RD_TRACKERS-1:0] owed_q;
  logic        [DMA_RD_TRACKERS-1:0] ar_done_q;
  beat_index_t [DMA_RD_TRACKERS-1:0] fired_q;
  beat_index_t [DMA_RD_TRACKERS-1:0] len_q;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign ar_id   = rd_id_t'(m_axi_arid);
  assign r_id    = rd_id_t'(m_axi_rid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q    <= '0;
      ar_done_q <= '0;
      fired_q   <= '0;
      len_q     <= '0;
    end else begin
      if (r_fire) begin
        owed_q[r_id] <= owed_q[r_id] - left_t'(1);
      end
      if (ar_fire) begin
        owed_q[ar_id] <= left_t'(m_axi_arlen) + left_t'(1);
      end
      if (beat_fire) begin
        fired_q[beat_id] <= fired_q[beat_id] + beat_index_t'(1);
      end
      if (alloc) begin
        ar_done_q[alloc_id] <= 1'b0;
        fired_q[alloc_id]   <= '0;
        len_q[alloc_id]     <= alloc_len;
      end
      if (ar_fire) begin
        ar_done_q[ar_id] <= 1'b1;
      end
    end
  end

  // OWNERSHIP
  a_rd_alloc_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |->
      alloc_valid && !rd_entry_valid[alloc_id])
  else $error("read tracker allocated from an empty pool or while in use");

  a_rd_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> rd_entry_valid[beat_id])
  else $error("read tracker released while free");

  a_rd_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |->
      m_axi_arid[AXI_ID_W-1:RD_ID_W] == '0 && owed_q[ar_id] == '0)
  else $error("AR carries an ID that still owes beats");

  a_rd_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |->
      rd_entry_valid[beat_id] && ar_done_q[beat_id])
  else $error("R queue beat for a tracker not in use or without its AR");

  a_rd_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |->
      beat_final == (fired_q[beat_id] == len_q[beat_id]))
  else $error("read tracker freed on another beat than its arlen + 1-th");

  // ID POOL
  // Every ID is either in the free pool or in use, exactly once.
  id_count_t                       in_use;
  id_count_t [DMA_RD_TRACKERS-1:0] pool_hits;

  always_comb begin
    in_use    = id_count_t'($countones(rd_entry_valid));
    pool_hits = '0;
    for (int unsigned position = 0; position < DMA_RD_TRACKERS; position++) begin
      if (id_count_t'(position) < free_count) begin
        pool_hits[pool_entries[pool_head+rd_id_t'(position)]] =
            pool_hits[pool_entries[pool_head+rd_id_t'(position)]] + id_count_t'(1);
      end
    end
  end

  a_rd_pool_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count + in_use == id_count_t'(DMA_RD_TRACKERS))
  else $error("free read IDs and trackers in use do not add up to the tracker count");

  a_rd_pool_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_tail == pool_head + rd_id_t'(free_count))
  else $error("read ID pool pointers disagree with its count");

  for (genvar id = 0; id < DMA_RD_TRACKERS; id++) begin : g_id
    a_rd_id_owned_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_hits[id] + id_count_t'(rd_entry_valid[id]) == id_count_t'(1))
    else $error("read ID missing from the pool or held twice");
  end

  // TRACKER LOCATION
  // A tracker in use waits in the AR queue, or its remaining beats are split between the
  // subordinate and the R queue.
  rd_ar_t    [    QUEUE_DEPTH-1:0] ar_slot;
  rd_r_t     [    QUEUE_DEPTH-1:0] r_slot;
  rd_land_t  [    QUEUE_DEPTH-1:0] land_slot;
  id_count_t [DMA_RD_TRACKERS-1:0] ar_hits;
  id_count_t [DMA_RD_TRACKERS-1:0] r_hits;
  logic      [DMA_RD_TRACKERS-1:0] ar_len_match;

  always_comb begin
    ar_hits      = '0;
    r_hits       = '0;
    ar_len_match = '1;
    for (int unsigned position = 0; position < QUEUE_DEPTH; position++) begin
      ar_slot[position]   = ar_slots[ar_read_ptr+QUEUE_PTR_W'(position)];
      r_slot[position]    = r_slots[r_read_ptr+QUEUE_PTR_W'(position)];
      land_slot[position] = land_slots[land_read_ptr+QUEUE_PTR_W'(position)];
      if (QUEUE_COUNT_W'(position) < ar_count) begin
        ar_hits[ar_slot[position].id] = ar_hits[ar_slot[position].id] + id_count_t'(1);
        if (ar_slot[position].len != len_q[ar_slot[position].id]) begin
          ar_len_match[ar_slot[position].id] = 1'b0;
        end
      end
      if (QUEUE_COUNT_W'(position) < r_count) begin
        r_hits[r_slot[position].id] = r_hits[r_slot[position].id] + id_count_t'(1);
      end
    end
  end

  for (genvar id = 0; id < DMA_RD_TRACKERS; id++) begin : g_location
    a_rd_tracker_located :
    assert property (@(posedge clk) disable iff (!rst_n) rd_entry_valid[id] |->
        ar_hits[id] + id_count_t'(ar_done_q[id]) == id_count_t'(1) && ar_len_match[id])
    else $error("read tracker in use is not in the AR queue or past it exactly once");

    a_rd_beats_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rd_entry_valid[id] && ar_done_q[id] |->
        32'(owed_q[id]) + 32'(r_hits[id]) == 32'(entries[id].beats_left) + 1 &&
        32'(fired_q[id]) + 32'(entries[id].beats_left) == 32'(len_q[id]))
    else $error("beats of a read tracker lost or added");

    a_rd_beats_untouched :
    assert property (@(posedge clk) disable iff (!rst_n) rd_entry_valid[id] && !ar_done_q[id] |->
        owed_q[id] == '0 && r_hits[id] == '0 && fired_q[id] == '0 &&
        entries[id].beats_left == len_q[id])
    else $error("read tracker moved beats before its AR");

    a_rd_free_untouched :
    assert property (@(posedge clk) disable iff (!rst_n) !rd_entry_valid[id] |->
        ar_hits[id] == '0 && r_hits[id] == '0 && owed_q[id] == '0)
    else $error("free read tracker is queued or owed beats");
  end

  // COUNTS PER TAG
  // A request holds one unit of its tag's count inside the address generator, and a burst one
  // until its final beat lands or is discarded.
  tag_count_t  [NUM_JOB_TAGS-1:0] open_q;
  tag_count_t  [NUM_JOB_TAGS-1:0] flight_q;
  tag_count_t  [NUM_JOB_TAGS-1:0] flight_held;
  int unsigned                    open_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      flight_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        open_q[tag] <= open_q[tag] +
            tag_count_t'(agen_rd_accept_valid && agen_rd_accept_tag == job_tag_t'(tag)) -
            tag_count_t'(agen_rd_burst_valid && agen_rd_burst_last &&
                          agen_rd_burst_tag == job_tag_t'(tag));
        flight_q[tag] <= flight_q[tag] +
            tag_count_t'(agen_rd_burst_valid && !burst_skip &&
                          agen_rd_burst_tag == job_tag_t'(tag)) -
            tag_count_t'((land_fire || land_drop) && land_last && land_tag == job_tag_t'(tag)) -
            tag_count_t'(beat_drop && beat_final && entries[beat_id].tag == job_tag_t'(tag));
      end
    end
  end

  always_comb begin
    open_total  = 0;
    flight_held = '0;
    for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      open_total = open_total + 32'(open_q[tag]);
    end
    for (int unsigned id = 0; id < DMA_RD_TRACKERS; id++) begin
      if (rd_entry_valid[id] && !entries[id].to_cmd) begin
        flight_held[entries[id].tag] = flight_held[entries[id].tag] + tag_count_t'(1);
      end
    end
    for (int unsigned position = 0; position < QUEUE_DEPTH; position++) begin
      if (QUEUE_COUNT_W'(position) < land_count && land_slot[position].burst_last) begin
        flight_held[land_slot[position].tag] = flight_held[land_slot[position].tag] +
            tag_count_t'(1);
      end
    end
  end

  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag
    a_rd_tag_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_count[tag] == open_q[tag] + flight_q[tag])
    else $error("read count of a job tag differs from its open requests and bursts");

    a_rd_idle_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_idle[tag] == (open_q[tag] == '0 && flight_q[tag] == '0))
    else $error("read idle flag disagrees with the open requests and bursts");

    a_rd_flight_held :
    assert property (@(posedge clk) disable iff (!rst_n) flight_q[tag] == flight_held[tag])
    else $error("burst of a job tag in flight without a tracker or a landing beat");
  end

  // ADDRESS GENERATOR
  // The read proof takes these as assumptions, so they are checked here.
  a_agen_burst_on_step :
  assert property (@(posedge clk) disable iff (!rst_n) agen_rd_burst_valid |->
      rd_agen_step && !agen_rd_burst_to_cmd && open_q[agen_rd_burst_tag] != '0)
  else $error("address generator burst off its step, marked as a fetch or without a request");

  a_agen_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_total < OPEN_MAX)
  else $error("more requests open in the address generator than the read proof allows");

  // RELEASE BOUND
  // Only cycles in which both consumers are ready, and were ready in each of the three cycles
  // before, are counted, because a stalled consumer holds the R queue back.
  logic  [  READY_HISTORY-1:0] consumers_ready_q;
  logic                        consumers_ready;
  wait_t [DMA_RD_TRACKERS-1:0] wait_q;

  assign consumers_ready = gbuf_dma_wr_ready && cmd_dma_rdata_ready && (&consumers_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumers_ready_q <= '0;
      wait_q            <= '0;
    end else begin
      consumers_ready_q <= {
        consumers_ready_q[READY_HISTORY-2:0], gbuf_dma_wr_ready && cmd_dma_rdata_ready
      };
      for (int unsigned id = 0; id < DMA_RD_TRACKERS; id++) begin
        if (rd_entry_valid[id] && ar_done_q[id] && owed_q[id] == '0 && consumers_ready) begin
          wait_q[id] <= (wait_q[id] == '1) ? wait_q[id] : wait_q[id] + wait_t'(1);
        end else begin
          wait_q[id] <= '0;
        end
      end
    end
  end

  for (genvar id = 0; id < DMA_RD_TRACKERS; id++) begin : g_release
    a_rd_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[id] <= wait_t'(RELEASE_BOUND))
    else $error("read tracker held after its last beat with the consumers ready");
  end

  // LANDING TAGS
  // The tag of each landing beat is followed from the burst given to its tracker, not read from
  // the landing queue. The queue model keeps the tags by position, head first.
  job_tag_t                     tracker_tag_q   [DMA_RD_TRACKERS];
  job_tag_t                     land_tag_q      [    QUEUE_DEPTH];
  logic     [QUEUE_COUNT_W-1:0] land_count_q;
  logic                         land_pop;
  job_tag_t                     land_head_tag;
  logic                         land_tags_match;

  assign land_pop      = land_fire || land_drop;
  assign land_head_tag = land_tag_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_count_q <= '0;
    end else begin
      land_count_q <= land_count_q + QUEUE_COUNT_W'(land_push_valid) - QUEUE_COUNT_W'(land_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tracker_tag_q[alloc_id] <= agen_rd_burst_tag;
    end
    if (land_pop) begin
      for (int unsigned position = 0; position + 1 < QUEUE_DEPTH; position++) begin
        land_tag_q[position] <= land_tag_q[position+1];
      end
    end
    if (land_push_valid) begin
      land_tag_q[QUEUE_PTR_W'(land_count_q-QUEUE_COUNT_W'(land_pop))] <= tracker_tag_q[beat_id];
    end
  end

  always_comb begin
    land_tags_match = land_count_q == land_count;
    for (int unsigned position = 0; position < QUEUE_DEPTH; position++) begin
      if (QUEUE_COUNT_W'(position) < land_count && land_tag_q[position] != land_slot[position].tag)
      begin
        land_tags_match = 1'b0;
      end
    end
  end

  for (genvar id = 0; id < DMA_RD_TRACKERS; id++) begin : g_tracker_tag
    a_rd_tag_followed :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_entry_valid[id] && !entries[id].to_cmd |-> tracker_tag_q[id] == entries[id].tag)
    else $error("read tracker holds another tag than its burst");
  end

  a_rd_land_tag_followed :
  assert property (@(posedge clk) disable iff (!rst_n) land_tags_match)
  else $error("landing queue holds another tag than the bursts of its beats");

  // LANDINGS IN A DRAIN
  // After a tag's drain rises, at most one of its beats is accepted by the global buffer, and
  // only from a landing head offered without a break since before the rise. The quantizer's drop
  // delay counts on this bound (Microarchitecture, Quantizer).
  logic                    land_accept;
  logic [NUM_JOB_TAGS-1:0] drain_landed_q;  // a beat of the tag was accepted in this drain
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

  a_drain_one_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_accept && cmd_unit_drain[land_head_tag] |->
      offered_before_drain_q && !drain_landed_q[land_head_tag])
  else $error("second landing of a draining tag, or one not offered before the drain");

  a_drain_stalled_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) land_stalled |->
      land_count != '0 && (!cmd_unit_drain[land_head_tag] ||
      (offered_before_drain_q && !drain_landed_q[land_head_tag])))
  else $error("stalled landing head of a draining tag that is not its first landing");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_dma_rd cit_dma_rd_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .TAG_COUNT_W(TAG_COUNT_W)
) u_rd_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .agen_rd_accept_valid(agen_rd_accept_valid),
    .agen_rd_accept_tag  (agen_rd_accept_tag),
    .rd_agen_step        (rd_agen_step),
    .agen_rd_burst_valid (agen_rd_burst_valid),
    .agen_rd_burst_to_cmd(agen_rd_burst.to_cmd),
    .agen_rd_burst_last  (agen_rd_burst.request_last),
    .agen_rd_burst_tag   (agen_rd_burst.tag),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .gbuf_dma_wr_ready   (gbuf_dma_wr_ready),
    .cmd_dma_rdata_ready (cmd_dma_rdata_ready),
    .alloc               (ar_push_valid),
    .alloc_valid         (id_alloc_valid),
    .alloc_id            (id_alloc),
    .alloc_len           (ar_push.len),
    .burst_skip          (burst_skip),
    .beat_fire           (beat_fire),
    .beat_id             (beat_id),
    .beat_final          (beat_final),
    .beat_drop           (beat_drop),
    .release_valid       (id_release),
    .rd_entry_valid      (rd_entry_valid),
    .entries             (entries_q),
    .free_count          (id_free_count),
    .pool_entries        (u_id_pool.entries),
    .pool_head           (u_id_pool.head_ptr),
    .pool_tail           (u_id_pool.tail_ptr),
    .ar_slots            (u_ar_queue.entries),
    .ar_read_ptr         (u_ar_queue.read_ptr),
    .ar_count            (ar_count),
    .r_slots             (u_r_queue.entries),
    .r_read_ptr          (u_r_queue.read_ptr),
    .r_count             (r_count),
    .land_slots          (u_land_queue.entries),
    .land_read_ptr       (u_land_queue.read_ptr),
    .land_count          (land_count),
    .land_push_valid     (land_push_valid),
    .land_fire           (land_fire),
    .land_drop           (land_drop),
    .land_last           (land_head.burst_last),
    .land_tag            (land_head.tag),
    .land_stalled        (land_stalled_q),
    .dma_gbuf_wr_valid   (dma_gbuf_wr_valid),
    .tag_count           (tag_count_q),
    .rd_idle             (rd_idle),
    .cmd_unit_drain      (cmd_unit_drain)
);
