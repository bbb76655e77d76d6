// Stream, buffer-credit, row-address and burst checks of cit_post.
module cit_post_checker
  import cit_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sas_post_block_valid,
    input logic         post_sas_block_ready,
    input post_block_t  sas_post_block,
    input logic         post_sas_credit,
    input logic         rfu_post_o_valid,
    // Checks read only the control fields of these payloads.
    /* verilator lint_off UNUSEDSIGNAL */
    input rfu_o_t       rfu_post_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         core_dma_wr_valid,
    input logic         dma_core_wr_ready,
    input dma_wr_beat_t core_dma_wr_beat,
    input logic         core_cmd_jobend_valid,
    input job_tag_t     core_cmd_jobend_tag,
    input logic [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input logic [NUM_JOB_TAGS-1:0] post_core_drained,
    // Internal
    input logic         fill_last,
    input logic         fill_half,
    input logic [1:0]   halves_done,
    input logic         block_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input post_block_t  block_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         drain_push_valid,
    input logic         drain_push_ready,
    input logic         drain_push_marker,
    input job_tag_t     drain_push_tag,
    input logic [2:0]   drain_push_row_group,  // inside the query half
    input logic [6:0]   drain_push_rows,
    input logic [1:0]   drain_push_heads,
    input logic         drain_fire,
    input logic [5:0]   drain_half_row,
    input logic [6:0]   drain_rows,
    input logic [6:0]   drain_run_w,
    input logic [6:0]   drain_run_h,
    input logic [23:0]  drain_token_stride,
    input logic [31:0]  drain_row_stride,
    input logic [31:0]  drain_plane_stride,
    input axi_addr_t    walk_offset,
    input logic         out_push_valid,
    input logic         out_push_ready,
    input logic         out_push_int8,
    input logic         out_push_head_dim_128,
    input logic [3:0]   out_push_beats,
    input logic         out_push_last,
    input logic         bank_read,
    input logic [2:0]   bank_read_group,
    input logic         bank_read_half,  // upper slots 8..15
    input logic         bank_lower_write,
    input logic         bank_upper_write,
    input logic [2:0]   bank_write_group,
    input logic         inverse_read,
    input logic [2:0]   inverse_row,
    input logic [3:0]   inverse_rows_done
);

  localparam int unsigned FREE_W = $clog2(POST_RG_BUFS + 1) + 1;
  localparam int unsigned BURST_COUNT_W = 16;

  // FREE ROW-GROUP BUFFERS
  logic              first_beat;
  logic [FREE_W-1:0] free_buffers;
  logic [       5:0] expected_lane;

  assign first_beat = rfu_post_o_valid && (rfu_post_o.lane == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_buffers  <= FREE_W'(POST_RG_BUFS);
      expected_lane <= '0;
    end else begin
      free_buffers <= free_buffers - FREE_W'(first_beat) + FREE_W'(post_sas_credit);
      if (rfu_post_o_valid) begin
        expected_lane <= rfu_post_o.lane + 6'd1;
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  a_final_beat_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> free_buffers != '0)
  else $error("final row group started without a free buffer");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_buffers <= FREE_W'(POST_RG_BUFS))
  else $error("more buffer credits returned than taken");

  a_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfu_post_o_valid |-> rfu_post_o.lane == expected_lane)
  else $error("final values out of lane order");

  a_last_beat_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfu_post_o_valid |-> rfu_post_o.last_beat == (rfu_post_o.lane == 6'd63))
  else $error("last_beat not on lane 63");

  // ROW-GROUP BUFFER PORTS
  // A write covers one half of the slots of one quarter in every bank, and the RAM read of a
  // word being written is undefined.
  a_bank_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_lower_write && bank_upper_write))
  else $error("two row-group buffer writes in one cycle");

  a_bank_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_read && (bank_lower_write || bank_upper_write) |->
      {bank_read_group, bank_read_half} != {bank_write_group, bank_upper_write})
  else $error("row-group buffer read of the word being written");

  // The scale pass writes the inverses of a buffer row by row, so a code beat that reads a
  // finished row never meets a write of its word.
  a_inverse_row_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      inverse_read |-> inverse_rows_done > {1'b0, inverse_row})
  else $error("inverse read of a row whose scales are not written");

  // QUERY HALVES
  a_group_has_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_last |-> block_head_valid && !block_head.job_end)
  else $error("row group completed with no query block at the queue head");

  a_group_of_head_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_last |-> rfu_post_o.bank == block_head.bank)
  else $error("final row group of another block than the queue head");

  a_half_present_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_last |-> block_head.qhalf_valid[fill_half] && !halves_done[fill_half])
  else $error("final row group of an absent or already finished query half");

  // QUEUES
  a_drain_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) drain_push_valid |-> drain_push_ready)
  else $error("drain queue overflow");

  a_out_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready)
  else $error("output queue overflow");

  a_jobend_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) core_cmd_jobend_valid |-> !core_dma_wr_valid)
  else $error("job end while a write is pending");

  // ROW ADDRESS WALKER
  // Reference: row n of a half at (n % run_w) token strides, ((n / run_w) % run_h) row strides
  // and n / (run_w * run_h) plane strides.
  function automatic axi_addr_t reference_offset(logic [5:0] row, logic [6:0] run_w,
                                                 logic [6:0] run_h, logic [23:0] token_stride,
                                                 logic [31:0] row_stride,
                                                 logic [31:0] plane_stride);
    axi_addr_t n;
    axi_addr_t w;
    axi_addr_t h;
    n = AXI_ADDR_W'(row);
    w = AXI_ADDR_W'(run_w);
    h = AXI_ADDR_W'(run_h);
    return (n % w) * AXI_ADDR_W'(token_stride) + ((n / w) % h) * AXI_ADDR_W'(row_stride) +
        (n / (w * h)) * AXI_ADDR_W'(plane_stride);
  endfunction

  a_run_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_fire |-> drain_run_w inside {[7'd1 : 7'd64]} &&
      drain_run_h inside {[7'd1 : 7'd64]} && drain_rows <= 7'd64)
  else $error("output half with a run or row count out of range");

  a_walker_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_fire && (drain_run_w != '0) && (drain_run_h != '0) |->
      walk_offset == reference_offset(drain_half_row, drain_run_w, drain_run_h,
                                      drain_token_stride, drain_row_stride, drain_plane_stride))
  else $error("row address walker differs from the reference");

  // BURSTS
  // Every output burst is full beats with the header's count; an INT8 row is d / 32 + 1 beats.
  logic [3:0] push_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= '0;
    end else if (out_push_valid) begin
      push_count_q <= (push_count_q + 4'd1 == out_push_beats) ? 4'd0 : push_count_q + 4'd1;
    end
  end

  a_int8_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push_valid && out_push_int8 |-> out_push_beats == (out_push_head_dim_128 ? 4'd5 : 4'd3))
  else $error("INT8 row burst is not d / 32 + 1 beats");

  a_burst_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push_valid |-> out_push_beats inside {[4'd1 : 4'd8]} &&
      (out_push_last == (push_count_q + 4'd1 == out_push_beats)))
  else $error("output burst does not end on its beat count");

  // ROWS WRITTEN ONCE PER HEAD
  // Bursts expected from the row groups of a job against bursts handed to the DMA, compared at
  // the job end, which follows the job's last write.
  logic [NUM_JOB_TAGS-1:0][BURST_COUNT_W-1:0] expected_bursts_q;
  logic [NUM_JOB_TAGS-1:0][BURST_COUNT_W-1:0] written_bursts_q;
  logic [7:0] push_group_rows;
  logic [BURST_COUNT_W-1:0] push_group_bursts;

  always_comb begin
    logic [6:0] first_row;
    first_row = {1'b0, drain_push_row_group, 3'd0};
    if (drain_push_rows <= first_row) begin
      push_group_rows = '0;
    end else if (drain_push_rows - first_row >= 7'd8) begin
      push_group_rows = 8'd8;
    end else begin
      push_group_rows = 8'(drain_push_rows - first_row);
    end
    push_group_bursts = BURST_COUNT_W'(push_group_rows) * BURST_COUNT_W'(drain_push_heads);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_bursts_q <= '0;
      written_bursts_q  <= '0;
    end else begin
      for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        if ((core_cmd_jobend_valid && (core_cmd_jobend_tag == job_tag_t'(tag))) ||
            cmd_unit_drain[tag]) begin
          expected_bursts_q[tag] <= '0;
          written_bursts_q[tag]  <= '0;
        end else begin
          if (drain_push_valid && !drain_push_marker && (drain_push_tag == job_tag_t'(tag))) begin
            expected_bursts_q[tag] <= expected_bursts_q[tag] + push_group_bursts;
          end
          if (core_dma_wr_valid && dma_core_wr_ready && core_dma_wr_beat.last &&
              (core_dma_wr_beat.tag == job_tag_t'(tag))) begin
            written_bursts_q[tag] <= written_bursts_q[tag] + BURST_COUNT_W'(1);
          end
        end
      end
    end
  end

  a_rows_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_cmd_jobend_valid |->
      written_bursts_q[core_cmd_jobend_tag] == expected_bursts_q[core_cmd_jobend_tag])
  else $error("job end with a row written other than once per head");

  a_no_extra_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_wr_valid && !cmd_unit_drain[core_dma_wr_beat.tag] |->
      written_bursts_q[core_dma_wr_beat.tag] < expected_bursts_q[core_dma_wr_beat.tag])
  else $error("more rows written than the job's row groups hold");

  // ABORT DRAIN
  // Once Post reports a draining tag drained, nothing of the tag arrives or leaves until the
  // drain is lowered.
  logic [NUM_JOB_TAGS-1:0] drained_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_seen_q <= '0;
    end else begin
      drained_seen_q <= cmd_unit_drain & (drained_seen_q | post_core_drained);
    end
  end

  a_no_write_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_wr_valid |-> !drained_seen_q[core_dma_wr_beat.tag])
  else $error("write of a tag after Post reported it drained");

  a_no_block_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      sas_post_block_valid |-> !drained_seen_q[sas_post_block.tag])
  else $error("query block of a tag after Post reported it drained");

  a_no_jobend_of_draining_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_cmd_jobend_valid |-> !cmd_unit_drain[core_cmd_jobend_tag])
  else $error("job end reported for a draining tag");

  /* verilator lint_on SYNCASYNCNET */

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH($bits(post_block_t))
  ) u_block_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sas_post_block_valid),
      .ready  (post_sas_block_ready),
      .payload(sas_post_block)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_wr_beat_t))
  ) u_dma_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (core_dma_wr_valid),
      .ready  (dma_core_wr_ready),
      .payload(core_dma_wr_beat)
  );

endmodule

bind cit_post cit_post_checker u_post_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sas_post_block_valid (sas_post_block_valid),
    .post_sas_block_ready (post_sas_block_ready),
    .sas_post_block       (sas_post_block),
    .post_sas_credit      (post_sas_credit),
    .rfu_post_o_valid     (rfu_post_o_valid),
    .rfu_post_o           (rfu_post_o),
    .core_dma_wr_valid    (core_dma_wr_valid),
    .dma_core_wr_ready    (dma_core_wr_ready),
    .core_dma_wr_beat     (core_dma_wr_beat),
    .core_cmd_jobend_valid(core_cmd_jobend_valid),
    .core_cmd_jobend_tag  (core_cmd_jobend_tag),
    .cmd_unit_drain       (cmd_unit_drain),
    .post_core_drained    (post_core_drained),
    .fill_last            (fill_last),
    .fill_half            (fill_half),
    .halves_done          (halves_done_q),
    .block_head_valid     (block_head_valid),
    .block_head           (block_head),
    .drain_push_valid     (drain_push_valid),
    .drain_push_ready     (drain_push_ready),
    .drain_push_marker    (drain_push_entry.marker),
    .drain_push_tag       (drain_push_entry.tag),
    .drain_push_row_group (drain_push_entry.row_group[2:0]),
    .drain_push_rows      (drain_push_entry.out.rows),
    .drain_push_heads     ((drain_push_entry.head_dim_128 || !drain_push_entry.upper_valid) ?
                               2'd1 : 2'd2),
    .drain_fire           (drain_fire),
    .drain_half_row       (drain_half_row),
    .drain_rows           (drain_head.out.rows),
    .drain_run_w          (drain_head.out.run_w),
    .drain_run_h          (drain_head.out.run_h),
    .drain_token_stride   (drain_head.token_stride),
    .drain_row_stride     (drain_head.row_stride),
    .drain_plane_stride   (drain_head.plane_stride),
    .walk_offset          (walk_offset),
    .out_push_valid       (out_push_valid),
    .out_push_ready       (out_push_ready),
    .out_push_int8        (header_pipe[NORM_STAGES].int8_out),
    .out_push_head_dim_128(header_pipe[NORM_STAGES].head_dim_128),
    .out_push_beats       (header_pipe[NORM_STAGES].beats),
    .out_push_last        (header_pipe[NORM_STAGES].last),
    .bank_read            (drain_read),
    .bank_read_group      (drain_read_group),
    .bank_read_half       (drain_read_slot[3]),
    .bank_lower_write     (u_rows.lower_write),
    .bank_upper_write     (u_rows.upper_write_q),
    .bank_write_group     (u_rows.write_group),
    .inverse_read         (inverse_read),
    .inverse_row          (inverse_row),
    .inverse_rows_done    (scale_rows_done[inverse_buffer])
);
