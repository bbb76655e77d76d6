// Bound assertions for the drain of a job tag, seen at the unit boundaries of the top level.
module cit_drain_checker
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drain vector and drained flags
    input logic [NUM_JOB_TAGS-1:0]                   cmd_unit_drain,
    input logic [NUM_JOB_TAGS-1:0]                   stmu_cmd_drained,
    input logic [NUM_JOB_TAGS-1:0]                   kvq_stmu_drained,
    input logic [   NUM_CORES-1:0][NUM_JOB_TAGS-1:0] core_stmu_drained,
    input logic [NUM_JOB_TAGS-1:0]                   dma_cmd_rd_idle,
    input logic [NUM_JOB_TAGS-1:0]                   dma_cmd_wr_idle,

    // Only the tags, slots, addresses and record status of these payloads are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    // Command processor
    input logic         cmd_stmu_job_valid,
    input job_t         cmd_stmu_job,
    input logic         stmu_cmd_job_ready,
    input logic         cmd_dma_wr_valid,
    input dma_wr_beat_t cmd_dma_wr_beat,
    input logic         dma_cmd_wr_ready,

    // Tile manager
    input logic                        stmu_dma_rd_valid,
    input dma_rd_req_t                 stmu_dma_rd_req,
    input logic                        dma_stmu_rd_ready,
    input logic                        stmu_kvq_work_valid,
    input kvq_work_t                   stmu_kvq_work,
    input logic                        kvq_stmu_work_ready,
    input logic        [NUM_CORES-1:0] stmu_core_post_valid,
    input core_post_t  [NUM_CORES-1:0] stmu_core_post,
    input logic        [NUM_CORES-1:0] core_stmu_post_ready,

    // Quantizer
    input logic         kvq_gbuf_wr_valid,
    input gbuf_wr_req_t kvq_gbuf_wr_req,
    input logic         gbuf_kvq_wr_ready,
    input logic         [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite,

    // DMA
    input logic         dma_gbuf_wr_valid,
    input gbuf_wr_req_t dma_gbuf_wr_req,
    input logic         gbuf_dma_wr_ready,
    input logic         dma_cmd_err_valid,
    input dma_error_t   dma_cmd_err,

    // Cores
    input logic         [NUM_CORES-1:0] core_dma_wr_valid,
    input dma_wr_beat_t [NUM_CORES-1:0] core_dma_wr_beat,
    input logic         [NUM_CORES-1:0] dma_core_wr_ready,
    input logic         [NUM_CORES-1:0] core_cmd_jobend_valid,
    input job_tag_t     [NUM_CORES-1:0] core_cmd_jobend_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned STATUS_LSB = 32;  // record word 1, bits 7:0

  default clocking cb @(posedge clk);
  endclocking

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // HANDSHAKES
  logic                 job_accept;
  logic                 record_accept;
  logic                 rd_accept;
  logic                 work_accept;
  logic [NUM_CORES-1:0] post_accept;
  logic                 land_accept;
  logic                 kvq_write_accept;
  logic [NUM_CORES-1:0] core_write_accept;

  assign job_accept        = cmd_stmu_job_valid & stmu_cmd_job_ready;
  assign record_accept     = cmd_dma_wr_valid & dma_cmd_wr_ready;
  assign rd_accept         = stmu_dma_rd_valid & dma_stmu_rd_ready;
  assign work_accept       = stmu_kvq_work_valid & kvq_stmu_work_ready;
  assign post_accept       = stmu_core_post_valid & core_stmu_post_ready;
  assign land_accept       = dma_gbuf_wr_valid & gbuf_dma_wr_ready;
  assign kvq_write_accept  = kvq_gbuf_wr_valid & gbuf_kvq_wr_ready;
  assign core_write_accept = core_dma_wr_valid & dma_core_wr_ready;

  // SLOT OF A BUFFER WORD
  // Landing and quantizer writes carry no tag. Their job is the tag of the last request that
  // named the slot as its destination.
  typedef struct packed {
    logic     found;
    slot_id_t slot;
  } slot_hit_t;

  function automatic int unsigned slot_words(int unsigned slot);
    if (slot < FIRST_Q_SLOT) return STAGE_SLOT_WORDS;
    if (slot < FIRST_KV_SLOT) return Q_SLOT_WORDS;
    return KV_SLOT_WORDS;
  endfunction

  function automatic slot_hit_t slot_of(gbuf_addr_t addr);
    slot_hit_t   hit;
    int unsigned base;
    hit = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      base = 32'(slot_base(slot_id_t'(slot)));
      if (32'(addr) >= base && 32'(addr) < base + slot_words(slot)) begin
        hit.found = 1'b1;
        hit.slot  = slot_id_t'(slot);
      end
    end
    return hit;
  endfunction

  slot_hit_t land_hit;
  slot_hit_t kvq_write_hit;

  assign land_hit      = slot_of(dma_gbuf_wr_req.addr);
  assign kvq_write_hit = slot_of(kvq_gbuf_wr_req.addr);

  // SLOT OWNERS
  job_tag_t [NUM_SLOTS-1:0] land_owner_q;
  logic     [NUM_SLOTS-1:0] land_owned_q;
  job_tag_t [NUM_SLOTS-1:0] kvq_owner_q;
  logic     [NUM_SLOTS-1:0] kvq_owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_owner_q <= '0;
      land_owned_q <= '0;
      kvq_owner_q  <= '0;
      kvq_owned_q  <= '0;
    end else begin
      if (rd_accept && 32'(stmu_dma_rd_req.dest_slot) < NUM_SLOTS) begin
        land_owner_q[stmu_dma_rd_req.dest_slot] <= stmu_dma_rd_req.tag;
        land_owned_q[stmu_dma_rd_req.dest_slot] <= 1'b1;
      end
      if (work_accept && 32'(stmu_kvq_work.dest_slot) < NUM_SLOTS) begin
        kvq_owner_q[stmu_kvq_work.dest_slot] <= stmu_kvq_work.tag;
        kvq_owned_q[stmu_kvq_work.dest_slot] <= 1'b1;
      end
    end
  end

  // DRAINED WINDOWS
  // A window opens when a unit reports the tag drained during its drain and stays open until the
  // drain is lowered. The write-idle flag goes low again for every write a core hands over, so
  // the DMA write side is checked only while the flag itself is high.
  logic [NUM_JOB_TAGS-1:0]                   stmu_seen_q;
  logic [NUM_JOB_TAGS-1:0]                   kvq_seen_q;
  logic [NUM_JOB_TAGS-1:0]                   rd_seen_q;
  logic [   NUM_CORES-1:0][NUM_JOB_TAGS-1:0] core_seen_q;
  logic [NUM_JOB_TAGS-1:0]                   record_ready_seen_q;
  logic [NUM_JOB_TAGS-1:0]                   wr_idle_prev_q;

  logic [NUM_JOB_TAGS-1:0]                   stmu_window;
  logic [NUM_JOB_TAGS-1:0]                   kvq_window;
  logic [NUM_JOB_TAGS-1:0]                   rd_window;
  logic [   NUM_CORES-1:0][NUM_JOB_TAGS-1:0] core_window;
  logic [NUM_JOB_TAGS-1:0]                   wr_window;
  logic [NUM_JOB_TAGS-1:0]                   record_ready;

  assign stmu_window = cmd_unit_drain & (stmu_seen_q | stmu_cmd_drained);
  assign kvq_window = cmd_unit_drain & (kvq_seen_q | kvq_stmu_drained);
  assign rd_window = cmd_unit_drain & (rd_seen_q | dma_cmd_rd_idle);
  assign wr_window = cmd_unit_drain & dma_cmd_wr_idle & wr_idle_prev_q;
  assign record_ready = cmd_unit_drain & (record_ready_seen_q | (stmu_cmd_drained & dma_cmd_wr_idle));

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_window[core] = cmd_unit_drain & (core_seen_q[core] | core_stmu_drained[core]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stmu_seen_q         <= '0;
      kvq_seen_q          <= '0;
      rd_seen_q           <= '0;
      core_seen_q         <= '0;
      record_ready_seen_q <= '0;
      wr_idle_prev_q      <= '0;
    end else begin
      stmu_seen_q         <= stmu_window;
      kvq_seen_q          <= kvq_window;
      rd_seen_q           <= rd_window;
      core_seen_q         <= core_window;
      record_ready_seen_q <= record_ready;
      wr_idle_prev_q      <= dma_cmd_wr_idle;
    end
  end

  // AFTER THE ABORTED RECORD
  // Open from the record of a draining tag until the tag is handed to the tile manager again.
  logic [NUM_JOB_TAGS-1:0] recorded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        if (job_accept && cmd_stmu_job.tag == job_tag_t'(tag)) begin
          recorded_q[tag] <= 1'b0;
        end else if (record_accept && cmd_dma_wr_beat.tag == job_tag_t'(tag) && cmd_unit_drain[tag]) begin
          recorded_q[tag] <= 1'b1;
        end
      end
    end
  end

  // PER TAG
  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag
    localparam job_tag_t TAG = job_tag_t'(tag);

    logic [NUM_CORES-1:0] post_of_tag;
    logic [NUM_CORES-1:0] write_of_tag;
    logic [NUM_CORES-1:0] cores_drained;

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_tag
      assign post_of_tag[core]   = post_accept[core] && stmu_core_post[core].tag == TAG;
      assign write_of_tag[core]  = core_write_accept[core] && core_dma_wr_beat[core].tag == TAG;
      assign cores_drained[core] = core_window[core][tag];
    end

    // Tile manager
    stmu_read_after_drained_a :
    assert property (stmu_window[tag] |-> !(rd_accept && stmu_dma_rd_req.tag == TAG));
    stmu_work_after_drained_a :
    assert property (stmu_window[tag] |-> !(work_accept && stmu_kvq_work.tag == TAG));
    stmu_post_after_drained_a :
    assert property (stmu_window[tag] |-> post_of_tag == '0);

    // Quantizer
    kvq_write_after_drained_a :
    assert property (kvq_window[tag] && kvq_write_accept && kvq_write_hit.found &&
                     kvq_owned_q[kvq_write_hit.slot] |-> kvq_owner_q[kvq_write_hit.slot] != TAG);
    kvq_nonfinite_after_drained_a :
    assert property (kvq_window[tag] |-> !kvq_cmd_nonfinite[tag]);

    // DMA reads
    dma_landing_after_idle_a :
    assert property (rd_window[tag] && land_accept && land_hit.found && land_owned_q[land_hit.slot]
                     |-> land_owner_q[land_hit.slot] != TAG);
    dma_read_error_after_idle_a :
    assert property (cmd_unit_drain[tag] && rd_seen_q[tag]
                     |-> !(dma_cmd_err_valid && !dma_cmd_err.write && dma_cmd_err.tag == TAG));

    // DMA writes
    dma_write_error_after_idle_a :
    assert property (wr_window[tag] |-> !(dma_cmd_err_valid && dma_cmd_err.write && dma_cmd_err.tag == TAG));

    // Cores
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      core_write_after_drained_a :
      assert property (core_window[core][tag] |-> !write_of_tag[core]);
      core_jobend_after_drained_a :
      assert property (core_window[core][tag] |-> !(core_cmd_jobend_valid[core] &&
                                                    core_cmd_jobend_tag[core] == TAG));
    end

    // The tile manager reports the tag only once every unit it waits for has
    stmu_drained_after_units_a :
    assert property (cmd_unit_drain[tag] && stmu_cmd_drained[tag]
                     |-> kvq_window[tag] && rd_window[tag] && (&cores_drained));

    // Command processor
    record_after_drained_a :
    assert property (record_accept && cmd_dma_wr_beat.tag == TAG && cmd_unit_drain[tag]
                     |-> record_ready[tag] && dma_cmd_wr_idle[tag]);
    record_aborted_status_a :
    assert property (record_accept && cmd_dma_wr_beat.tag == TAG && cmd_unit_drain[tag]
                     |-> cmd_dma_wr_beat.data[STATUS_LSB+:8] == STATUS_ABORTED);

    // No write of the job after its record: nothing more reaches the DMA, and the job had no
    // write without its response when the record was handed over.
    write_after_record_a :
    assert property (recorded_q[tag] |-> write_of_tag == '0);
    post_after_record_a :
    assert property (recorded_q[tag] |-> post_of_tag == '0 &&
                                         !(rd_accept && stmu_dma_rd_req.tag == TAG) &&
                                         !(work_accept && stmu_kvq_work.tag == TAG));

    // COVER
    drain_started_c :
    cover property (cmd_unit_drain[tag] && !$past(cmd_unit_drain[tag]));
    drain_with_writes_c :
    cover property (cmd_unit_drain[tag] && !dma_cmd_wr_idle[tag]);
    drain_with_reads_c :
    cover property (cmd_unit_drain[tag] && !dma_cmd_rd_idle[tag]);
    stmu_drained_c :
    cover property (stmu_window[tag]);
    aborted_record_c :
    cover property (record_accept && cmd_dma_wr_beat.tag == TAG && cmd_unit_drain[tag]);
    tag_reused_after_drain_c :
    cover property (recorded_q[tag] && job_accept && cmd_stmu_job.tag == TAG);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_top cit_drain_checker u_drain_checker (
    .clk                    (clk),
    .rst_n                  (rst_n_sync),
    .cmd_unit_drain         (cmd_unit_drain),
    .stmu_cmd_drained       (stmu_cmd_drained),
    .kvq_stmu_drained       (kvq_stmu_drained),
    .core_stmu_drained      (core_stmu_drained),
    .dma_cmd_rd_idle        (dma_cmd_rd_idle),
    .dma_cmd_wr_idle        (dma_cmd_wr_idle),
    .cmd_stmu_job_valid     (cmd_stmu_job_valid),
    .cmd_stmu_job           (cmd_stmu_job),
    .stmu_cmd_job_ready     (stmu_cmd_job_ready),
    .cmd_dma_wr_valid       (cmd_dma_wr_valid),
    .cmd_dma_wr_beat        (cmd_dma_wr_beat),
    .dma_cmd_wr_ready       (dma_cmd_wr_ready),
    .stmu_dma_rd_valid      (stmu_dma_rd_valid),
    .stmu_dma_rd_req        (stmu_dma_rd_req),
    .dma_stmu_rd_ready      (dma_stmu_rd_ready),
    .stmu_kvq_work_valid    (stmu_kvq_work_valid),
    .stmu_kvq_work          (stmu_kvq_work),
    .kvq_stmu_work_ready    (kvq_stmu_work_ready),
    .stmu_core_post_valid   (stmu_core_post_valid),
    .stmu_core_post         (stmu_core_post),
    .core_stmu_post_ready   (core_stmu_post_ready),
    .kvq_gbuf_wr_valid      (kvq_gbuf_wr_valid),
    .kvq_gbuf_wr_req        (kvq_gbuf_wr_req),
    .gbuf_kvq_wr_ready      (gbuf_kvq_wr_ready),
    .kvq_cmd_nonfinite      (kvq_cmd_nonfinite),
    .dma_gbuf_wr_valid      (dma_gbuf_wr_valid),
    .dma_gbuf_wr_req        (dma_gbuf_wr_req),
    .gbuf_dma_wr_ready      (gbuf_dma_wr_ready),
    .dma_cmd_err_valid      (dma_cmd_err_valid),
    .dma_cmd_err            (dma_cmd_err),
    .core_dma_wr_valid      (core_dma_wr_valid),
    .core_dma_wr_beat       (core_dma_wr_beat),
    .dma_core_wr_ready      (dma_core_wr_ready),
    .core_cmd_jobend_valid  (core_cmd_jobend_valid),
    .core_cmd_jobend_tag    (core_cmd_jobend_tag)
);
