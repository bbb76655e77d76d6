// Job tag table, completion detection and completion record writes.
module cit_cmd_track
  import cit_pkg::*;
#(
    parameter int unsigned RING_INDEX_W = 12
) (
    input logic clk,
    input logic rst_n,

    input axi_addr_t regs_track_comp_base,

    // Tag allocation, in ring order
    input  logic                        ring_track_alloc_valid,
    input  logic                        ring_track_alloc_invalid,
    input  logic                        ring_track_alloc_aborted,
    input  logic     [            31:0] ring_track_alloc_job_id,
    input  logic     [RING_INDEX_W-1:0] ring_track_alloc_index,
    output logic                        track_ring_tag_free,
    output job_tag_t                    track_ring_alloc_tag,
    output logic                        track_ring_all_done,
    output logic                        track_ring_none_live,

    // Job hand-over to the tile manager
    input logic     ring_track_accept_valid,
    input job_tag_t ring_track_accept_tag,

    // Aborts and the drain by tag
    input  logic                        abort_set_valid,
    input  logic     [RING_INDEX_W-1:0] abort_set_index,
    output logic                        track_abort_oldest_valid,
    output logic     [RING_INDEX_W-1:0] track_abort_oldest_index,
    output logic                        track_abort_clear_valid,
    output logic     [RING_INDEX_W-1:0] track_abort_clear_index,
    output logic     [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input  logic     [NUM_JOB_TAGS-1:0] stmu_cmd_drained,

    // Job progress
    input logic       [   NUM_CORES-1:0] core_cmd_jobend_valid,
    input job_tag_t   [   NUM_CORES-1:0] core_cmd_jobend_tag,
    input logic       [NUM_JOB_TAGS-1:0] dma_cmd_wr_idle,
    input logic                          dma_cmd_err_valid,
    input dma_error_t                    dma_cmd_err,
    input logic       [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite,

    // Completion records
    output logic         cmd_dma_wr_valid,
    output dma_wr_beat_t cmd_dma_wr_beat,
    input  logic         dma_cmd_wr_ready,
    input  logic         dma_cmd_bresp_valid,
    input  logic         dma_cmd_bresp_error,

    // Events
    output logic            track_regs_record_written,
    output logic            track_record_error,
    output logic            track_regs_bus_error,
    output logic            track_regs_nonfinite,
    output logic            track_regs_failed_valid,
    output job_tag_t        track_regs_failed_tag,
    output logic     [31:0] track_regs_failed_record,
    output logic     [31:0] track_regs_failed_job_id
);

  localparam int unsigned PTR_W = JOB_TAG_W + 1;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned RECORD_WORDS = RECORD_BYTES / 4;

  // TAG STATE
  logic     [NUM_JOB_TAGS-1:0]                   live_q;
  logic     [NUM_JOB_TAGS-1:0]                   invalid_q;
  logic     [NUM_JOB_TAGS-1:0]                   aborted_q;
  logic     [NUM_JOB_TAGS-1:0]                   drain_q;
  logic     [NUM_JOB_TAGS-1:0]                   accepted_q;
  logic     [NUM_JOB_TAGS-1:0]                   drained_seen_q;
  logic     [NUM_JOB_TAGS-1:0]                   recorded_q;
  logic     [NUM_JOB_TAGS-1:0]                   done_q;
  logic     [NUM_JOB_TAGS-1:0]                   nonfinite_q;
  logic     [NUM_JOB_TAGS-1:0]                   bus_error_q;
  logic     [NUM_JOB_TAGS-1:0][   NUM_CORES-1:0] jobend_seen_q;
  logic     [NUM_JOB_TAGS-1:0][            31:0] job_id_q;
  logic     [NUM_JOB_TAGS-1:0][RING_INDEX_W-1:0] ring_index_q;

  logic     [       PTR_W-1:0]                   alloc_ptr_q;
  logic     [       PTR_W-1:0]                   issue_ptr_q;
  logic     [       PTR_W-1:0]                   retire_ptr_q;
  job_tag_t                                      alloc_tag;
  job_tag_t                                      issue_tag;
  job_tag_t                                      retire_tag;

  logic     [NUM_JOB_TAGS-1:0]                   alloc_onehot;
  logic     [NUM_JOB_TAGS-1:0]                   retire_onehot;
  logic     [NUM_JOB_TAGS-1:0][   NUM_CORES-1:0] jobend_set;
  logic     [NUM_JOB_TAGS-1:0]                   done_set;
  logic     [NUM_JOB_TAGS-1:0]                   bus_error_set;
  logic     [NUM_JOB_TAGS-1:0]                   accept_set;
  logic     [NUM_JOB_TAGS-1:0]                   record_set;
  logic     [NUM_JOB_TAGS-1:0]                   abort_match;
  logic     [NUM_JOB_TAGS-1:0]                   abort_match_q;
  logic     [NUM_JOB_TAGS-1:0]                   abort_hit;
  logic     [NUM_JOB_TAGS-1:0]                   drained_now;
  logic                                          record_load;
  logic                                          retire;

  // The error direction is not recorded, and the completion base is 32-byte aligned
  // verilator lint_off UNUSEDSIGNAL
  logic                                          unused_inputs;
  assign unused_inputs = ^{dma_cmd_err.write, regs_track_comp_base[RECORD_SHIFT-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  assign alloc_tag     = alloc_ptr_q[JOB_TAG_W-1:0];
  assign issue_tag     = issue_ptr_q[JOB_TAG_W-1:0];
  assign retire_tag    = retire_ptr_q[JOB_TAG_W-1:0];
  assign retire        = dma_cmd_bresp_valid;

  // Jobend pulses of several cores may name different tags in one cycle
  always_comb begin
    alloc_onehot  = '0;
    retire_onehot = '0;
    jobend_set    = '0;
    bus_error_set = '0;
    accept_set    = '0;
    record_set    = '0;
    alloc_onehot[alloc_tag]   = ring_track_alloc_valid;
    retire_onehot[retire_tag] = retire;
    accept_set[ring_track_accept_tag] = ring_track_accept_valid;
    record_set[issue_tag]     = record_load;
    for (int c = 0; c < NUM_CORES; c++) begin
      jobend_set[core_cmd_jobend_tag[c]][c] = core_cmd_jobend_valid[c];
    end
    bus_error_set[dma_cmd_err.tag]       = dma_cmd_err_valid;
    // A drained job is done once the tile manager and the DMA writes are drained. The drained
    // flag counts only from two cycles after the hand-over, so a flag sampled before the tile
    // manager took the job (or one register late) is not mistaken for a drain.
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      drained_now[t] = drain_q[t] & accepted_q[t] & stmu_cmd_drained[t] & dma_cmd_wr_idle[t];
      done_set[t] = live_q[t] & (drain_q[t] ? (drained_now[t] & drained_seen_q[t]) :
          ((&jobend_seen_q[t]) & dma_cmd_wr_idle[t]));
    end

    // A started job that is not yet complete is drained; a complete one keeps its status. A
    // job end or write response taken in the cycle of the abort counts as before it, so the
    // completion is judged one cycle later, once both have reached the done condition.
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      abort_match[t] = ABORT_RUNNING_JOBS & abort_set_valid & live_q[t] & ~recorded_q[t] &
          ~done_q[t] & (ring_index_q[t] == abort_set_index);
      abort_hit[t] = abort_match_q[t] & ~done_q[t] & ~done_set[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      invalid_q     <= '0;
      aborted_q     <= '0;
      drain_q       <= '0;
      accepted_q    <= '0;
      drained_seen_q <= '0;
      recorded_q    <= '0;
      abort_match_q <= '0;
      done_q        <= '0;
      nonfinite_q   <= '0;
      bus_error_q   <= '0;
      jobend_seen_q <= '0;
      alloc_ptr_q   <= '0;
      retire_ptr_q  <= '0;
    end else begin
      live_q <= (live_q & ~retire_onehot) | alloc_onehot;
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        if (alloc_onehot[t]) begin
          invalid_q[t]      <= ring_track_alloc_invalid;
          aborted_q[t]      <= ring_track_alloc_aborted;
          done_q[t]         <= ring_track_alloc_invalid | ring_track_alloc_aborted;
          accepted_q[t]     <= 1'b0;
          drained_seen_q[t] <= 1'b0;
          recorded_q[t]     <= 1'b0;
          nonfinite_q[t]    <= 1'b0;
          bus_error_q[t]    <= 1'b0;
          jobend_seen_q[t]  <= '0;
        end else begin
          aborted_q[t]      <= aborted_q[t] | abort_hit[t];
          accepted_q[t]     <= accepted_q[t] | accept_set[t];
          drained_seen_q[t] <= drained_now[t];
          recorded_q[t]     <= recorded_q[t] | record_set[t];
          done_q[t]         <= done_q[t] | done_set[t];
          // The non-finite bit keeps what was seen up to the abort
          nonfinite_q[t]   <= nonfinite_q[t] | (kvq_cmd_nonfinite[t] & live_q[t] & ~aborted_q[t]);
          bus_error_q[t]   <= bus_error_q[t] | (bus_error_set[t] & live_q[t]);
          jobend_seen_q[t] <= jobend_seen_q[t] | (jobend_set[t] & {NUM_CORES{live_q[t]}});
        end
      end
      // The drain is held until the record has its write response, when the tag is freed
      drain_q <= (drain_q | abort_hit) & ~retire_onehot;
      abort_match_q <= abort_match;
      if (ring_track_alloc_valid) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (retire) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_track_alloc_valid) begin
      job_id_q[alloc_tag]     <= ring_track_alloc_job_id;
      ring_index_q[alloc_tag] <= ring_track_alloc_index;
    end
  end

  assign track_ring_tag_free  = ~live_q[alloc_tag];
  assign track_ring_alloc_tag = alloc_tag;
  assign track_ring_all_done  = &(~live_q | done_q);
  assign track_ring_none_live = ~|live_q;

  // RECORD CONTENTS
  function automatic logic [7:0] record_status(logic aborted, logic invalid, logic bus_error);
    if (aborted) begin
      return STATUS_ABORTED;
    end
    if (invalid) begin
      return STATUS_INVALID;
    end
    if (bus_error) begin
      return STATUS_BUS_ERR;
    end
    return STATUS_OK;
  endfunction

  logic [RECORD_WORDS-1:0][31:0] record_words;
  logic [             7:0]       issue_status;

  assign issue_status = record_status(aborted_q[issue_tag], invalid_q[issue_tag],
                                      bus_error_q[issue_tag]);

  always_comb begin
    record_words    = '0;
    record_words[0] = job_id_q[issue_tag];
    record_words[1] = {1'b1, 22'd0, nonfinite_q[issue_tag], issue_status};
    record_words[2] = 32'(ring_index_q[issue_tag]);
  end

  // RECORD WRITE
  // Records leave in ring order; a record issues once its job is done and the write port is free.
  logic         wr_valid_q;
  dma_wr_beat_t wr_beat_q;
  logic         issue_pending;

  assign issue_pending = (issue_ptr_q != alloc_ptr_q);
  assign record_load   = issue_pending & done_q[issue_tag] & (~wr_valid_q | dma_cmd_wr_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q  <= 1'b0;
      issue_ptr_q <= '0;
    end else begin
      if (record_load) begin
        wr_valid_q  <= 1'b1;
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end else if (dma_cmd_wr_ready) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      wr_beat_q.tag <= issue_tag;
      wr_beat_q.addr <= {
        regs_track_comp_base[AXI_ADDR_W-1:RECORD_SHIFT] +
                          (AXI_ADDR_W - RECORD_SHIFT)'(ring_index_q[issue_tag]),
        RECORD_SHIFT'(0)
      };
      wr_beat_q.beats <= 4'd1;
      wr_beat_q.last <= 1'b1;
      wr_beat_q.data <= record_words;
    end
  end

  assign cmd_dma_wr_valid = wr_valid_q;
  assign cmd_dma_wr_beat  = wr_beat_q;

  // ABORT WINDOW AND DRAIN
  assign track_abort_oldest_valid = issue_pending;
  assign track_abort_oldest_index = ring_index_q[issue_tag];
  assign track_abort_clear_valid  = record_load;
  assign track_abort_clear_index  = ring_index_q[issue_tag];
  assign cmd_unit_drain           = drain_q;

  // WRITE RESPONSES
  logic [7:0] retire_status;

  assign retire_status = record_status(aborted_q[retire_tag], invalid_q[retire_tag],
                                       bus_error_q[retire_tag]);

  assign track_regs_record_written = retire;
  assign track_record_error = retire & dma_cmd_bresp_error;
  assign track_regs_bus_error = dma_cmd_err_valid;
  assign track_regs_nonfinite = kvq_cmd_nonfinite != '0;
  assign track_regs_failed_valid = retire & dma_cmd_bresp_error;
  assign track_regs_failed_tag = retire_tag;
  assign track_regs_failed_record = {
    ring_index_q[retire_tag], 3'd0, nonfinite_q[retire_tag], retire_status, 8'd1
  };
  assign track_regs_failed_job_id = job_id_q[retire_tag];

endmodule
