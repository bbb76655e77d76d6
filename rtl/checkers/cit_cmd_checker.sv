// Bound assertions for the command processor.
module cit_cmd_checker
  import cit_pkg::*;
#(
    parameter int unsigned RING_INDEX_W = 12,
    parameter int unsigned IRQ_W = 4,
    parameter int unsigned DESC_SLOTS = 2,
    parameter int unsigned DECODE_STAGES = 5
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq,

    // Streams
    input logic            cmd_dma_rd_valid,
    input dma_cmd_rd_req_t cmd_dma_rd_req,
    input logic            dma_cmd_rd_ready,
    input logic            dma_cmd_rdata_valid,
    input logic            dma_cmd_rdata_last,
    input logic            cmd_dma_rdata_ready,
    input logic            cmd_dma_wr_valid,
    input dma_wr_beat_t    cmd_dma_wr_beat,
    input logic            dma_cmd_wr_ready,
    input logic            dma_cmd_bresp_valid,
    input logic            cmd_stmu_job_valid,
    input job_t            cmd_stmu_job,
    input logic            stmu_cmd_job_ready,

    // Job progress
    input logic     [   NUM_CORES-1:0] core_cmd_jobend_valid,
    input job_tag_t [   NUM_CORES-1:0] core_cmd_jobend_tag,
    input logic     [NUM_JOB_TAGS-1:0] dma_cmd_wr_idle,
    input logic     [NUM_JOB_TAGS-1:0] dma_cmd_rd_idle,

    // Abort
    input logic [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input logic [NUM_JOB_TAGS-1:0] stmu_cmd_drained,
    input logic [(1<<RING_INDEX_W)-1:0] abort_pending,
    input logic                         abort_clear_valid,
    input logic [RING_INDEX_W-1:0]      abort_clear_index,
    input logic                         start_valid,
    input logic [RING_INDEX_W-1:0]      start_index,
    input logic                         start_aborted,
    input logic                         start_handed,

    // Internal state
    input logic      [        IRQ_W-1:0] irq_status,
    input logic      [        IRQ_W-1:0] irq_enable,
    input logic                          ring_clear,
    input logic      [ RING_INDEX_W-1:0] ring_mask,
    input axi_addr_t                     comp_base,
    input logic                          queue_push,
    input logic                          queue_pop,
    input logic      [              1:0] queue_count,
    input logic                          beat_odd,
    input logic                          desc_arrive,
    input logic      [DECODE_STAGES-1:0] decode_valid,
    input logic      [              1:0] desc_count,
    input logic                          range_bad,
    input logic                          queue_push_invalid
);

  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned TAG_PTR_W = JOB_TAG_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  logic job_accept;
  logic record_accept;
  logic rdata_accept;

  assign job_accept    = cmd_stmu_job_valid & stmu_cmd_job_ready;
  logic [NUM_JOB_TAGS-1:0] drain_done_q;
  assign record_accept = cmd_dma_wr_valid & dma_cmd_wr_ready;
  assign rdata_accept  = dma_cmd_rdata_valid & cmd_dma_rdata_ready;

  // RESET
  // Checked on the falling edge during reset itself: a simulation that starts with the reset
  // already low sees no reset edge before the first rising clock edge.
  logic reset_outputs;

  assign reset_outputs = s_axil_awready | s_axil_wready | s_axil_bvalid | s_axil_arready |
      s_axil_rvalid | irq | cmd_dma_rd_valid | cmd_dma_rdata_ready | cmd_dma_wr_valid |
      cmd_stmu_job_valid;

  // Skip the first clock edge of simulation: a reset that powers up low gives the flops behind
  // the synchronizer no falling edge, so they only take their reset value at that edge.
  logic clock_seen_q;
  initial clock_seen_q = 1'b0;
  always @(posedge clk) clock_seen_q <= 1'b1;

  always @(negedge clk) begin
    if (!rst_n && clock_seen_q) begin
      reset_quiet_a : assert (!reset_outputs);
    end
  end

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH(2)
  ) u_b_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  cit_hs_checker #(
      .WIDTH(AXIL_DATA_W + 2)
  ) u_r_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp})
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_cmd_rd_req_t))
  ) u_fetch_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_dma_rd_valid),
      .ready  (dma_cmd_rd_ready),
      .payload(cmd_dma_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_wr_beat_t))
  ) u_record_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_dma_wr_valid),
      .ready  (dma_cmd_wr_ready),
      .payload(cmd_dma_wr_beat)
  );

  cit_hs_checker #(
      .WIDTH($bits(job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_stmu_job_valid),
      .ready  (stmu_cmd_job_ready),
      .payload(cmd_stmu_job)
  );

  // AXI4-LITE
  bresp_okay_a :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00);
  rresp_okay_a :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // One write and one read in flight: a response only follows an accepted request
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(s_axil_awvalid & s_axil_awready) -
          2'(s_axil_bvalid & s_axil_bready);
      w_open_q <= w_open_q + 2'(s_axil_wvalid & s_axil_wready) - 2'(s_axil_bvalid & s_axil_bready);
      ar_open_q <= ar_open_q + 2'(s_axil_arvalid & s_axil_arready) -
          2'(s_axil_rvalid & s_axil_rready);
    end
  end

  bvalid_after_request_a :
  assert property (s_axil_bvalid |-> aw_open_q != '0 && w_open_q != '0);
  rvalid_after_request_a :
  assert property (s_axil_rvalid |-> ar_open_q != '0);
  write_bound_a :
  assert property (aw_open_q <= 2'd2 && w_open_q <= 2'd2);
  read_bound_a :
  assert property (ar_open_q <= 2'd1);

  // STREAM HANDSHAKES
  fetch_shape_a :
  assert property (cmd_dma_rd_valid |->
                   cmd_dma_rd_req.beats == 4'd2 && cmd_dma_rd_req.addr[5:0] == '0);
  fetch_last_a :
  assert property (rdata_accept |-> dma_cmd_rdata_last == beat_odd);

  // DECODE PIPELINE
  // Every fetched descriptor passes the decode and range stages in a fixed number of cycles
  // and holds its fetch credit until it leaves the queue.
  decode_latency_a :
  assert property (desc_arrive |-> ##DECODE_STAGES queue_push);
  decode_source_a :
  assert property (queue_push |-> $past(desc_arrive, DECODE_STAGES));
  decode_credit_a :
  assert property (3'($countones(decode_valid)) + 3'(queue_count) <= 3'(desc_count));
  range_invalid_a :
  assert property (queue_push && range_bad |-> queue_push_invalid);

  // DISPATCH QUEUE
  queue_no_overflow_a :
  assert property (queue_push |-> queue_count < 2'(DESC_SLOTS) || queue_pop);
  queue_no_underflow_a :
  assert property (queue_pop |-> queue_count != '0);

  // INTERRUPT
  irq_matches_status_a :
  assert property (irq == |(irq_status & irq_enable));

  // RECORDS IN RING ORDER
  logic [RING_INDEX_W-1:0] record_index;
  logic [RING_INDEX_W-1:0] next_index_q;

  assign record_index = cmd_dma_wr_beat.data[64+:RING_INDEX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (ring_clear) begin
      next_index_q <= '0;
    end else if (record_accept) begin
      next_index_q <= (record_index + 1'b1) & ring_mask;
    end
  end

  record_order_a :
  assert property (record_accept |-> record_index == next_index_q);
  record_shape_a :
  assert property (cmd_dma_wr_valid |->
                   cmd_dma_wr_beat.beats == 4'd1 && cmd_dma_wr_beat.last &&
                   cmd_dma_wr_beat.data[63] &&
                   cmd_dma_wr_beat.addr == comp_base + (axi_addr_t'(record_index) << RECORD_SHIFT));

  // TAG LIFE
  // A tag is live from its job hand-over until its record has its write response.
  logic     [NUM_JOB_TAGS-1:0]                live_q;
  logic     [NUM_JOB_TAGS-1:0]                complete_q;
  logic     [NUM_JOB_TAGS-1:0][NUM_CORES-1:0] jobend_seen_q;
  job_tag_t [NUM_JOB_TAGS-1:0]                record_tag_q;
  logic     [   TAG_PTR_W-1:0]                record_push_q;
  logic     [   TAG_PTR_W-1:0]                record_pop_q;
  job_tag_t                                   bresp_tag;
  logic     [NUM_JOB_TAGS-1:0]                pending_record;
  logic                                       job_offer_new;
  logic                                       job_offer_q;

  assign bresp_tag = record_tag_q[record_pop_q[JOB_TAG_W-1:0]];

  always_comb begin
    pending_record = '0;
    for (int i = 0; i < NUM_JOB_TAGS; i++) begin
      if (TAG_PTR_W'(i) < TAG_PTR_W'(record_push_q - record_pop_q)) begin
        pending_record[record_tag_q[(record_pop_q[JOB_TAG_W-1:0]+JOB_TAG_W'(i))]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      complete_q    <= '0;
      jobend_seen_q <= '0;
      record_push_q <= '0;
      record_pop_q  <= '0;
      job_offer_q   <= 1'b0;
      drain_done_q  <= '0;
    end else begin
      job_offer_q <= cmd_stmu_job_valid & ~stmu_cmd_job_ready;
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (core_cmd_jobend_valid[c] && core_cmd_jobend_tag[c] == job_tag_t'(t)) begin
            jobend_seen_q[t][c] <= 1'b1;
          end
        end
        if (live_q[t] && (&jobend_seen_q[t]) && dma_cmd_wr_idle[t]) begin
          complete_q[t] <= 1'b1;
        end
        if (live_q[t] && cmd_unit_drain[t] && stmu_cmd_drained[t] && dma_cmd_wr_idle[t]) begin
          drain_done_q[t] <= 1'b1;
        end
      end
      if (job_accept) begin
        live_q[cmd_stmu_job.tag]        <= 1'b1;
        complete_q[cmd_stmu_job.tag]    <= 1'b0;
        jobend_seen_q[cmd_stmu_job.tag] <= '0;
        drain_done_q[cmd_stmu_job.tag]  <= 1'b0;
      end
      if (record_accept) begin
        record_tag_q[record_push_q[JOB_TAG_W-1:0]] <= cmd_dma_wr_beat.tag;
        record_push_q <= record_push_q + 1'b1;
      end
      if (dma_cmd_bresp_valid) begin
        record_pop_q <= record_pop_q + 1'b1;
        if (!(job_accept && cmd_stmu_job.tag == bresp_tag)) begin
          live_q[bresp_tag] <= 1'b0;
        end
      end
    end
  end

  assign job_offer_new = cmd_stmu_job_valid & ~job_offer_q;

  tag_not_reused_a :
  assert property (job_offer_new |->
                   !live_q[cmd_stmu_job.tag] && !pending_record[cmd_stmu_job.tag]);
  record_tag_free_a :
  assert property (record_accept |-> !pending_record[cmd_dma_wr_beat.tag]);
  // A drained job has its record only once the tile manager and its writes are drained
  record_after_completion_a :
  assert property (record_accept && live_q[cmd_dma_wr_beat.tag] && !cmd_unit_drain[cmd_dma_wr_beat.tag]
                   |-> complete_q[cmd_dma_wr_beat.tag] && dma_cmd_rd_idle[cmd_dma_wr_beat.tag]);
  record_after_drain_a :
  assert property (record_accept && live_q[cmd_dma_wr_beat.tag] && cmd_unit_drain[cmd_dma_wr_beat.tag]
                   |-> drain_done_q[cmd_dma_wr_beat.tag] && dma_cmd_rd_idle[cmd_dma_wr_beat.tag]);

  // A drain is raised only for a started job and lowered only by its record's response
  logic     [NUM_JOB_TAGS-1:0] drain_prev_q;
  logic     [NUM_JOB_TAGS-1:0] offered_tag;
  logic     [NUM_JOB_TAGS-1:0] retired_tag_q;

  assign offered_tag = cmd_stmu_job_valid ? (NUM_JOB_TAGS'(1) << cmd_stmu_job.tag) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prev_q  <= '0;
      retired_tag_q <= '0;
    end else begin
      drain_prev_q  <= cmd_unit_drain;
      retired_tag_q <= dma_cmd_bresp_valid ? (NUM_JOB_TAGS'(1) << bresp_tag) : '0;
    end
  end

  drain_of_started_job_a :
  assert property ((cmd_unit_drain & ~drain_prev_q & ~live_q & ~offered_tag) == '0);
  drain_held_to_record_a :
  assert property ((drain_prev_q & ~cmd_unit_drain & ~retired_tag_q) == '0);

  // ONE RECORD PER STARTED DESCRIPTOR
  // Started descriptors, invalid and aborted ones included, in start order
  logic [NUM_JOB_TAGS-1:0][RING_INDEX_W-1:0] started_index_q;
  logic [TAG_PTR_W-1:0]                      started_push_q;
  logic [TAG_PTR_W-1:0]                      started_pop_q;
  logic [TAG_PTR_W-1:0]                      started_count;

  assign started_count = started_push_q - started_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_push_q <= '0;
      started_pop_q  <= '0;
    end else begin
      if (start_valid) begin
        started_index_q[started_push_q[JOB_TAG_W-1:0]] <= start_index;
        started_push_q <= started_push_q + 1'b1;
      end
      if (record_accept) begin
        started_pop_q <= started_pop_q + 1'b1;
      end
    end
  end

  started_bound_a :
  assert property (started_count <= TAG_PTR_W'(NUM_JOB_TAGS));
  record_of_started_a :
  assert property (record_accept |->
                   started_count != '0 &&
                   record_index == started_index_q[started_pop_q[JOB_TAG_W-1:0]]);

  // PENDING ABORTS
  // A descriptor started with its bit set moves no data, and its record clears the bit
  start_aborted_a :
  assert property (start_valid && abort_pending[start_index] |-> start_aborted);
  aborted_not_handed_a :
  assert property (start_aborted |-> !start_handed);
  pending_cleared_by_record_a :
  assert property (abort_clear_valid |=> !abort_pending[$past(abort_clear_index)]);
  aborted_status_a :
  assert property (record_accept && cmd_dma_wr_beat.data[39:32] == 8'd3 && live_q[cmd_dma_wr_beat.tag]
                   |-> cmd_unit_drain[cmd_dma_wr_beat.tag]);

  logic [NUM_CORES-1:0] jobend_dead;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      jobend_dead[c] = core_cmd_jobend_valid[c] & ~live_q[core_cmd_jobend_tag[c]];
    end
  end

  jobend_of_live_tag_a :
  assert property (jobend_dead == '0);
  bresp_expected_a :
  assert property (dma_cmd_bresp_valid |-> record_push_q != record_pop_q);

  // A fenced job is offered only when every earlier job has completed or drained
  fence_a :
  assert property (job_offer_new && cmd_stmu_job.fence |-> &(~live_q | complete_q | drain_done_q));

  // COVER
  two_jobends_one_cycle_c :
  cover property ($countones(core_cmd_jobend_valid) > 1);
  irq_raised_c :
  cover property (irq);
  // The DMA keeps one record write in flight, so a second record waits at the port instead.
  record_waits_c :
  cover property (cmd_dma_wr_valid && !dma_cmd_wr_ready && (record_push_q != record_pop_q));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_cmd cit_cmd_checker #(
    .RING_INDEX_W(RING_INDEX_W),
    .IRQ_W       (IRQ_W)
) u_cit_cmd_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .irq                  (irq),
    .cmd_dma_rd_valid     (cmd_dma_rd_valid),
    .cmd_dma_rd_req       (cmd_dma_rd_req),
    .dma_cmd_rd_ready     (dma_cmd_rd_ready),
    .dma_cmd_rdata_valid  (dma_cmd_rdata_valid),
    .dma_cmd_rdata_last   (dma_cmd_rdata.last),
    .cmd_dma_rdata_ready  (cmd_dma_rdata_ready),
    .cmd_dma_wr_valid     (cmd_dma_wr_valid),
    .cmd_dma_wr_beat      (cmd_dma_wr_beat),
    .dma_cmd_wr_ready     (dma_cmd_wr_ready),
    .dma_cmd_bresp_valid  (dma_cmd_bresp_valid),
    .cmd_stmu_job_valid   (cmd_stmu_job_valid),
    .cmd_stmu_job         (cmd_stmu_job),
    .stmu_cmd_job_ready   (stmu_cmd_job_ready),
    .core_cmd_jobend_valid(core_cmd_jobend_valid),
    .core_cmd_jobend_tag  (core_cmd_jobend_tag),
    .dma_cmd_wr_idle      (dma_cmd_wr_idle),
    .dma_cmd_rd_idle      (dma_cmd_rd_idle),
    .cmd_unit_drain       (cmd_unit_drain),
    .stmu_cmd_drained     (stmu_cmd_drained),
    .abort_pending        (u_abort.pending_q),
    .abort_clear_valid    (track_abort_clear_valid),
    .abort_clear_index    (track_abort_clear_index),
    .start_valid          (ring_track_alloc_valid),
    .start_index          (ring_track_alloc_index),
    .start_aborted        (ring_track_alloc_aborted),
    .start_handed         (u_ring.alloc_job),
    .irq_status           (u_regs.irq_status_q),
    .irq_enable           (u_regs.irq_enable_q),
    .ring_clear           (regs_ring_clear),
    .ring_mask            (regs_ring_mask),
    .comp_base            (regs_track_comp_base),
    .queue_push           (u_ring.pipe_valid),
    .queue_pop            (u_ring.queue_pop),
    .queue_count          (u_ring.queue_count_q),
    .beat_odd             (u_ring.beat_odd_q),
    .desc_arrive          (u_ring.desc_arrive),
    .decode_valid         ({u_ring.range_valid_q, u_ring.stage_valid_q}),
    .desc_count           (u_ring.desc_count_q),
    .range_bad            (u_ring.bad_range),
    .queue_push_invalid   (u_ring.pipe_entry.invalid)
);
