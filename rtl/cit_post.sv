// Output normalizer: scales final O rows by recip(l) and writes them as BF16 or INT8 rows.
module cit_post
  import cit_pkg::*;
#(
    parameter bit HAS_INT8OUT = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    // Query blocks and job-end markers
    input  logic         sas_post_block_valid,
    input  post_block_t  sas_post_block,
    output logic         post_sas_block_ready,
    output logic         post_sas_credit,
    // Row sums and final values
    input  logic         rfu_post_l_valid,
    input  rfu_l_t       rfu_post_l,
    input  logic         rfu_post_o_valid,
    // Tile tag and last_tile are implied by the credit protocol.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rfu_o_t       rfu_post_o,
    /* verilator lint_on UNUSEDSIGNAL */
    // Output writes
    output logic         core_dma_wr_valid,
    output dma_wr_beat_t core_dma_wr_beat,
    input  logic         dma_core_wr_ready,
    output logic         core_cmd_jobend_valid,
    output job_tag_t     core_cmd_jobend_tag,
    // Abort drain by job tag
    input  logic [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    output logic [NUM_JOB_TAGS-1:0] post_core_drained
);

  localparam int unsigned VALUES = NUM_DPUS * 2;  // FP32 values per beat, in and out
  localparam int unsigned VALUE_W = $clog2(VALUES);
  localparam int unsigned BUF_W = $clog2(POST_RG_BUFS);
  localparam int unsigned ROW_W = $clog2(ROW_GROUP_ROWS);
  localparam int unsigned RG_W = $clog2(NUM_ROW_GROUPS);
  localparam int unsigned HALF_RG_W = RG_W - 1;  // row group inside a query half
  localparam int unsigned HALF_ROW_W = HALF_RG_W + ROW_W;  // row inside a query half
  localparam int unsigned QUARTER_W = 2;  // 16-lane quarter of a 64-lane half
  localparam int unsigned GROUP_W = BUF_W + QUARTER_W;  // row-group buffer word group
  localparam int unsigned BLOCK_QUEUE_DEPTH = 4;
  localparam int unsigned DRAIN_QUEUE_DEPTH = 6;
  localparam int unsigned MARKER_LIMIT = DRAIN_QUEUE_DEPTH - POST_RG_BUFS;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_QUEUE_DEPTH + 1);
  localparam int unsigned QUANT_STAGES = HAS_INT8OUT ? FP_MUL_LATENCY + 2 : 0;
  localparam int unsigned MUL_STAGE = 2 + FP_MUL_LATENCY;  // stage with the scaled values
  localparam int unsigned NORM_STAGES = MUL_STAGE + QUANT_STAGES;
  // Every beat in the pipeline has a place reserved, so the queue covers the pipeline at full rate.
  localparam int unsigned OUT_QUEUE_DEPTH = NORM_STAGES + 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);

  typedef logic [VALUES-1:0][31:0] value_beat_t;

  // Row group waiting for, or in, the drain; a marker carries only its tag
  typedef struct packed {
    logic             marker;
    job_tag_t         tag;
    logic [BUF_W-1:0] buffer;
    logic [RG_W-1:0]  row_group;
    logic             head_dim_128;
    logic             upper_valid;
    logic             int8_out;
    group_e           group;
    out_half_t        out;
    logic [23:0]      token_stride;
    logic [31:0]      row_stride;
    logic [31:0]      plane_stride;
  } drain_entry_t;

  // BLOCK QUEUE
  logic block_head_valid;
  logic block_pop;
  logic block_push;
  // The bank of a block comes with its final values, and the queue level is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  post_block_t block_head;
  logic [$clog2(BLOCK_QUEUE_DEPTH+1)-1:0] block_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_fifo #(
      .WIDTH($bits(post_block_t)),
      .DEPTH(BLOCK_QUEUE_DEPTH)
  ) u_block_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sas_post_block_valid),
      .push_ready(post_sas_block_ready),
      .push_data (sas_post_block),
      .pop_valid (block_head_valid),
      .pop_ready (block_pop),
      .pop_data  (block_head),
      .count     (block_count)
  );

  assign block_push = sas_post_block_valid && post_sas_block_ready;

  // FILL
  logic fill_active_q;  // a row group has started and not ended
  logic fill_first;
  logic fill_last;
  logic fill_half;
  logic fill_half_end;  // last row group of a query half
  logic [BUF_W-1:0] fill_buffer;
  value_beat_t fill_values;

  assign fill_first = rfu_post_o_valid && (rfu_post_o.lane == '0);
  assign fill_last = rfu_post_o_valid && rfu_post_o.last_beat;
  assign fill_half = rfu_post_o.row_group[RG_W-1];
  assign fill_half_end = fill_last && (rfu_post_o.row_group[HALF_RG_W-1:0] == '1);
  assign fill_values = rfu_post_o.o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buffer <= '0;
    end else if (fill_last) begin
      fill_buffer <= (fill_buffer == BUF_W'(POST_RG_BUFS - 1)) ? '0 : fill_buffer + BUF_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
    end else if (fill_last) begin
      fill_active_q <= 1'b0;
    end else if (fill_first) begin
      fill_active_q <= 1'b1;
    end
  end

  // ABORT DRAIN
  // The core starts no final row group of a draining tag at this input (a row group that has
  // started arrives whole), so a block of the tag is dropped from the queue head once no row
  // group is in progress. The drain is taken a cycle late for that, which leaves room for a
  // gate one register ahead of this input.
  logic [NUM_JOB_TAGS-1:0] abort_q;
  logic                    block_abort_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else begin
      abort_q <= cmd_unit_drain;
    end
  end

  assign block_abort_pass = block_head_valid && cmd_unit_drain[block_head.tag] &&
      abort_q[block_head.tag] && !fill_active_q && !rfu_post_o_valid;

  // BLOCK COMPLETION
  // The query halves of a block arrive separately and in either order, each as its 8 row groups
  // in order. The block is done when every present half has arrived.
  logic [1:0] halves_done_q;
  logic [1:0] halves_done_next;
  logic       block_complete;
  logic       block_empty_pass;

  assign halves_done_next = halves_done_q | ({1'b0, fill_half_end} << fill_half);
  assign block_complete = fill_half_end && ((block_head.qhalf_valid & ~halves_done_next) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halves_done_q <= '0;
    end else if (block_pop) begin
      halves_done_q <= '0;
    end else if (fill_half_end) begin
      halves_done_q <= halves_done_next;
    end
  end

  // Markers leave room in the drain queue for every row-group buffer.
  logic                             drain_push_valid;
  // Space in the drain and output queues is reserved ahead, and the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             drain_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  drain_entry_t                     drain_push_entry;
  logic                             drain_head_valid;
  logic                             drain_pop;
  drain_entry_t                     drain_head;
  logic         [DRAIN_COUNT_W-1:0] drain_count;
  logic                             marker_pass;

  assign marker_pass = block_head_valid && block_head.job_end && !fill_last &&
      (drain_count < DRAIN_COUNT_W'(MARKER_LIMIT));
  assign block_empty_pass = block_head_valid && !block_head.job_end &&
      (block_head.qhalf_valid == '0) && !fill_last;
  assign block_pop = marker_pass || block_empty_pass || block_complete || block_abort_pass;
  assign drain_push_valid = fill_last || marker_pass;

  always_comb begin
    drain_push_entry              = '0;
    drain_push_entry.marker       = !fill_last;
    drain_push_entry.tag          = block_head.tag;
    drain_push_entry.buffer       = fill_buffer;
    drain_push_entry.row_group    = rfu_post_o.row_group;
    drain_push_entry.head_dim_128 = block_head.head_dim_128;
    drain_push_entry.upper_valid  = block_head.half_valid[1];
    drain_push_entry.int8_out     = HAS_INT8OUT && block_head.int8_out;
    drain_push_entry.group        = block_head.group;
    drain_push_entry.out          = block_head.out[fill_half];
    drain_push_entry.token_stride = block_head.token_stride;
    drain_push_entry.row_stride   = block_head.row_stride;
    drain_push_entry.plane_stride = block_head.plane_stride;
  end

  cit_fifo #(
      .WIDTH($bits(drain_entry_t)),
      .DEPTH(DRAIN_QUEUE_DEPTH)
  ) u_drain_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drain_push_valid),
      .push_ready(drain_push_ready),
      .push_data (drain_push_entry),
      .pop_valid (drain_head_valid),
      .pop_ready (drain_pop),
      .pop_data  (drain_head),
      .count     (drain_count)
  );

  // ROW-GROUP BUFFERS
  // Value s = 2 * row + half of lane pair p in a quarter sits in bank (s + p) mod 8 at
  // {buffer, quarter, s}. Rows 4..7 are drained last, so no read meets the late write of
  // slots 8..15.
  logic                      drain_read;
  logic        [GROUP_W-1:0] drain_read_group;
  logic        [VALUE_W-1:0] drain_read_slot;
  value_beat_t               values_s1;

  cit_pair_bank #(
      .GROUP_W(GROUP_W)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_valid (rfu_post_o_valid),
      .fill_odd   (rfu_post_o.lane[0]),
      .fill_group ({fill_buffer, rfu_post_o.lane[5:4]}),
      .fill_pair  (rfu_post_o.lane[3:1]),
      .fill_values(fill_values),
      .read_valid (drain_read),
      .read_group (drain_read_group),
      .read_slot  (drain_read_slot),
      .read_values(values_s1)
  );

  // ROW SUMS AND RECIPROCALS
  logic  [POST_RG_BUFS-1:0] recip_done;
  logic  [       BUF_W-1:0] norm_recip_buffer;
  logic  [     VALUE_W-1:0] norm_recip_slot;
  fp32_t                    norm_recip;
  logic  [       BUF_W-1:0] scale_recip_buffer;
  logic  [     VALUE_W-1:0] scale_recip_slot;
  fp32_t                    scale_recip;

  cit_post_recip u_recip (
      .clk             (clk),
      .rst_n           (rst_n),
      .rfu_post_l_valid(rfu_post_l_valid),
      .rfu_post_l      (rfu_post_l),
      .fill_first      (fill_first),
      .fill_l_addr     ({rfu_post_o.bank, rfu_post_o.row_group}),
      .fill_buffer     (fill_buffer),
      .recip_done      (recip_done),
      .norm_buffer     (norm_recip_buffer),
      .norm_slot       (norm_recip_slot),
      .norm_recip      (norm_recip),
      .scale_buffer    (scale_recip_buffer),
      .scale_slot      (scale_recip_slot),
      .scale_recip     (scale_recip)
  );

  // INT8 SCALES
  // Group scales of a buffer are worked out row by row once its fill ends; a row drains once
  // its scales are written.
  logic [POST_RG_BUFS-1:0][3:0] scale_rows_done;
  logic inverse_read;
  logic [BUF_W-1:0] inverse_buffer;
  logic [ROW_W-1:0] inverse_row;
  logic [1:0] inverse_chunk;
  fp32_t mul_inverse;
  gbuf_word_t mul_scale_beat;
  logic [BUF_W-1:0] mul_buffer;
  logic [ROW_W-1:0] mul_row;
  logic mul_head;
  logic mul_head_dim_128;
  group_e mul_group;

  if (HAS_INT8OUT) begin : g_scale
    cit_post_scale u_scale (
        .clk              (clk),
        .rst_n            (rst_n),
        .fill_valid       (rfu_post_o_valid),
        .fill_first       (fill_first),
        .fill_upper       (rfu_post_o.lane[5]),
        .fill_values      (fill_values),
        .fill_buffer      (fill_buffer),
        .pass_start       (fill_last && block_head.int8_out),
        .pass_buffer      (fill_buffer),
        .pass_head_dim_128(block_head.head_dim_128),
        .pass_group       (block_head.group),
        .pass_recip_buffer(scale_recip_buffer),
        .pass_recip_slot  (scale_recip_slot),
        .pass_recip       (scale_recip),
        .rows_done        (scale_rows_done),
        .inverse_read     (inverse_read),
        .inverse_buffer   (inverse_buffer),
        .inverse_row      (inverse_row),
        .inverse_chunk    (inverse_chunk),
        .read_inverse     (mul_inverse),
        .read_buffer      (mul_buffer),
        .read_row         (mul_row),
        .read_head        (mul_head),
        .read_head_dim_128(mul_head_dim_128),
        .read_group       (mul_group),
        .read_scale_beat  (mul_scale_beat)
    );
  end else begin : g_no_scale
    assign scale_rows_done    = '0;
    assign mul_inverse        = FP32_ZERO;
    assign mul_scale_beat     = '0;
    assign scale_recip_buffer = '0;
    assign scale_recip_slot   = '0;

    // Without INT8 output the read indices have no reader.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_read;
    assign unused_read = ^{mul_buffer, mul_row, mul_head, mul_head_dim_128, mul_group,
                           scale_recip, inverse_read, inverse_buffer, inverse_row, inverse_chunk};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // DRAIN SEQUENCE
  // Rows of the head entry in order. A BF16 row is 8 beats at d = 128 or 4 per head at d = 64.
  // An INT8 row reads the same beats and adds a scale step after each head, and every second
  // read and each scale step give one output beat.
  logic      [      ROW_W-1:0] drain_row;
  logic      [            2:0] drain_beat;
  logic                        drain_scale;  // scale step of an INT8 head
  logic      [ HALF_ROW_W-1:0] drain_half_row;
  logic                        drain_int8;
  logic                        drain_row_valid;
  logic                        drain_last_row;
  logic                        drain_half_last_row;
  logic                        drain_head_end;
  logic                        drain_row_end;
  logic                        drain_last_step;
  logic                        drain_to_scale;
  logic                        drain_burst_last;
  logic                        drain_push;
  logic                        drain_fire;
  logic                        drain_entry_ready;
  logic                        drain_scales_ready;
  logic                        drain_pass_done;
  logic                        drain_entry_end;
  logic                        drain_entry_empty;
  logic                        drain_space;
  logic      [            3:0] drain_burst_beats;
  axi_addr_t                   drain_base;
  axi_addr_t                   walk_offset;
  logic      [OUT_COUNT_W-1:0] out_count;
  logic      [OUT_COUNT_W-1:0] out_reserved;
  logic                        marker_done;
  logic                        pipe_empty;
  logic                        drain_aborting;
  logic                        drain_row_start;
  logic                        drain_abort_pop;

  assign drain_half_row = {drain_head.row_group[HALF_RG_W-1:0], drain_row};
  assign drain_int8 = HAS_INT8OUT && drain_head.int8_out;
  assign drain_row_valid = {1'b0, drain_half_row} < drain_head.out.rows;
  assign drain_half_last_row = ({1'b0, drain_half_row} + 7'd1) >= drain_head.out.rows;
  assign drain_last_row = (drain_row == ROW_W'(ROW_GROUP_ROWS - 1)) || drain_half_last_row;
  assign drain_head_end = (drain_beat[1:0] == 2'd3) && (drain_beat[2] || !drain_head.head_dim_128);
  assign drain_row_end = (drain_beat == 3'd7) ||
      (!drain_head.head_dim_128 && !drain_head.upper_valid && (drain_beat == 3'd3));
  assign drain_last_step = drain_row_end && (!drain_int8 || drain_scale);
  assign drain_to_scale = drain_int8 && !drain_scale && drain_head_end;
  assign drain_burst_last = drain_int8 ? drain_scale : drain_head_end;
  assign drain_push = !drain_int8 || drain_scale || drain_beat[0];

  always_comb begin
    if (drain_int8) begin
      drain_burst_beats = drain_head.head_dim_128 ? 4'd5 : 4'd3;
    end else begin
      drain_burst_beats = drain_head.head_dim_128 ? 4'd8 : 4'd4;
    end
  end

  // An INT8 entry leaves only after its whole scale pass, because a refill of the buffer would
  // meet the pass still writing the later rows.
  assign drain_scales_ready = !drain_int8 ||
      (scale_rows_done[drain_head.buffer] > {1'b0, drain_row});
  assign drain_pass_done = !drain_int8 ||
      (scale_rows_done[drain_head.buffer] == 4'(ROW_GROUP_ROWS));
  assign drain_entry_end = drain_last_step && drain_last_row;
  assign drain_entry_ready = drain_head_valid && !drain_head.marker &&
      recip_done[drain_head.buffer] && drain_scales_ready;
  assign drain_entry_empty = drain_head_valid && !drain_head.marker && !drain_row_valid &&
      drain_pass_done;
  assign drain_space = 32'(out_count) + 32'(out_reserved) < OUT_QUEUE_DEPTH;
  // An entry of a draining tag is dropped at a row start, so no burst is cut.
  assign drain_aborting = drain_head_valid && cmd_unit_drain[drain_head.tag];
  assign drain_row_start = (drain_beat == '0) && !drain_scale;
  assign drain_abort_pop = drain_aborting && (drain_head.marker || (drain_row_start &&
                                                                    drain_pass_done));
  assign drain_fire = drain_entry_ready && drain_row_valid && drain_space &&
      (!drain_entry_end || drain_pass_done) && !(drain_aborting && drain_row_start);
  assign drain_read = drain_fire && !drain_scale;
  assign drain_read_group = {drain_head.buffer, drain_beat[1:0]};
  assign drain_read_slot = {drain_row, drain_beat[2]};
  assign drain_base = (!drain_head.head_dim_128 && drain_beat[2]) ? drain_head.out.addr_hi :
      drain_head.out.addr_lo;
  assign marker_done = drain_head_valid && drain_head.marker && pipe_empty && !drain_aborting;
  assign drain_pop = drain_entry_empty || marker_done || (drain_fire && drain_entry_end) ||
      drain_abort_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_row   <= '0;
      drain_beat  <= '0;
      drain_scale <= 1'b0;
    end else if (drain_pop) begin
      drain_row   <= '0;
      drain_beat  <= '0;
      drain_scale <= 1'b0;
    end else if (drain_fire) begin
      if (drain_last_step) begin
        drain_row   <= drain_row + ROW_W'(1);
        drain_beat  <= '0;
        drain_scale <= 1'b0;
      end else if (drain_to_scale) begin
        drain_scale <= 1'b1;
      end else begin
        drain_beat  <= drain_beat + 3'd1;
        drain_scale <= 1'b0;
      end
    end
  end

  // ROW ADDRESSES
  // The walker restarts after the last valid row of a half, so the next half starts at row 0.
  cit_post_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     ((drain_fire && drain_last_step && drain_half_last_row) || drain_abort_pop),
      .step        (drain_fire && drain_last_step),
      .run_w       (drain_head.out.run_w),
      .run_h       (drain_head.out.run_h),
      .token_stride(drain_head.token_stride),
      .row_stride  (drain_head.row_stride),
      .plane_stride(drain_head.plane_stride),
      .offset      (walk_offset)
  );

  // CREDITS AND JOB END
  // A job end is withheld if its tag starts draining in the cycle it would leave.
  logic jobend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_sas_credit     <= 1'b0;
      jobend_q            <= 1'b0;
      core_cmd_jobend_tag <= '0;
    end else begin
      post_sas_credit <= drain_pop && !drain_head.marker;
      jobend_q        <= marker_done;
      if (marker_done) begin
        core_cmd_jobend_tag <= drain_head.tag;
      end
    end
  end

  assign core_cmd_jobend_valid = jobend_q && !cmd_unit_drain[core_cmd_jobend_tag];

  // NORMALIZE PIPELINE
  // Stage 1 has the bank data, stage 2 the rotated values, recip(l) and the address, and the
  // multiplier output comes FP_MUL_LATENCY cycles later. INT8 beats then take QUANT_STAGES more
  // to code, and other beats wait beside them.
  typedef struct packed {
    job_tag_t         tag;
    axi_addr_t        addr;
    logic [3:0]       beats;
    logic             last;
    logic             push;
    logic             int8_out;
    logic             scale;
    logic [BUF_W-1:0] buffer;
    logic [ROW_W-1:0] row;
    logic [2:0]       beat;
    logic             head_dim_128;
    group_e           group;
  } beat_header_t;

  logic [NORM_STAGES:1] norm_valid;
  beat_header_t header_pipe[NORM_STAGES:1];
  axi_addr_t offset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= '0;
    end else begin
      norm_valid <= {norm_valid[NORM_STAGES-1:1], drain_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (drain_fire) begin
      header_pipe[1] <= '{
          tag: drain_head.tag,
          addr: drain_base,
          beats: drain_burst_beats,
          last: drain_burst_last,
          push: drain_push,
          int8_out: drain_int8,
          scale: drain_scale,
          buffer: drain_head.buffer,
          row: drain_row,
          beat: drain_beat,
          head_dim_128: drain_head.head_dim_128,
          group: drain_head.group
      };
      offset_s1 <= walk_offset;
    end
    if (norm_valid[1]) begin
      header_pipe[2]      <= header_pipe[1];
      header_pipe[2].addr <= header_pipe[1].addr + offset_s1;
    end
    for (int stage = 3; stage <= NORM_STAGES; stage++) begin
      if (norm_valid[stage-1]) begin
        header_pipe[stage] <= header_pipe[stage-1];
      end
    end
  end

  // Stage 1: pick recip(l); d = 128 rows take half 0's sum.
  assign norm_recip_buffer = header_pipe[1].buffer;
  assign norm_recip_slot = {header_pipe[1].row, header_pipe[1].beat[2] && !header_pipe[1].head_dim_128};

  value_beat_t values_s2;
  fp32_t       recip_s2;

  always_ff @(posedge clk) begin
    if (norm_valid[1]) begin
      values_s2 <= values_s1;
      recip_s2  <= norm_recip;
    end
  end

  // Stage 2 on: multiply
  value_beat_t scaled;

  for (genvar lane = 0; lane < VALUES; lane++) begin : g_scale_lane
    cit_fp32_mul u_mul (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (1'b1),
        .a    (values_s2[lane]),
        .b    (recip_s2),
        .y    (scaled[lane])
    );
  end

  // Scaled values: BF16 data, or the scale beat, and the group inverse for INT8 codes. The scale
  // tables of a buffer stay put for a full row group after its credit returns. The inverse RAM
  // is read by the code beats only, a stage ahead.
  gbuf_word_t mul_data;
  logic       mul_scale;
  logic       mul_int8_out;

  assign inverse_read = norm_valid[MUL_STAGE-1] && header_pipe[MUL_STAGE-1].int8_out &&
      !header_pipe[MUL_STAGE-1].scale;
  assign inverse_buffer = header_pipe[MUL_STAGE-1].buffer;
  assign inverse_row = header_pipe[MUL_STAGE-1].row;
  assign inverse_chunk = header_pipe[MUL_STAGE-1].beat[2:1];

  assign mul_scale        = header_pipe[MUL_STAGE].scale;
  assign mul_int8_out     = header_pipe[MUL_STAGE].int8_out;
  assign mul_buffer       = header_pipe[MUL_STAGE].buffer;
  assign mul_row          = header_pipe[MUL_STAGE].row;
  assign mul_head         = header_pipe[MUL_STAGE].beat[2];
  assign mul_head_dim_128 = header_pipe[MUL_STAGE].head_dim_128;
  assign mul_group        = header_pipe[MUL_STAGE].group;

  always_comb begin
    mul_data = '0;
    for (int lane = 0; lane < VALUES; lane++) begin
      mul_data[16*lane+:16] = cit_fp_pkg::fp32_to_bf16(scaled[lane]);
    end
    if (mul_scale) begin
      mul_data = mul_scale_beat;
    end
  end

  // INT8 CODES
  gbuf_word_t out_data;

  if (HAS_INT8OUT) begin : g_quant
    localparam int unsigned HALF_BEAT_W = AXI_DATA_W / 2;

    logic [VALUES-1:0][7:0] codes;
    logic [HALF_BEAT_W-1:0] code_pair_q;  // codes of the even read of an INT8 beat
    gbuf_word_t data_pipe[QUANT_STAGES];
    logic end_codes;  // the end stage holds codes, not a BF16 or scale beat
    // Stage timing comes from the shared header pipeline.
    /* verilator lint_off UNUSEDSIGNAL */
    logic codes_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    cit_post_quant u_quant (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (norm_valid[MUL_STAGE] && mul_int8_out && !mul_scale),
        .in_value  (scaled),
        .in_inverse(mul_inverse),
        .out_valid (codes_valid),
        .out_code  (codes)
    );

    always_ff @(posedge clk) begin
      if (norm_valid[MUL_STAGE]) begin
        data_pipe[0] <= mul_data;
      end
      for (int stage = 1; stage < QUANT_STAGES; stage++) begin
        if (norm_valid[MUL_STAGE+stage]) begin
          data_pipe[stage] <= data_pipe[stage-1];
        end
      end
    end

    assign end_codes = header_pipe[NORM_STAGES].int8_out && !header_pipe[NORM_STAGES].scale;

    always_ff @(posedge clk) begin
      if (norm_valid[NORM_STAGES] && end_codes && !header_pipe[NORM_STAGES].beat[0]) begin
        code_pair_q <= codes;
      end
    end

    assign out_data = end_codes ? {codes, code_pair_q} :
        data_pipe[QUANT_STAGES-1];
  end else begin : g_no_quant
    assign out_data = mul_data;

    // Without INT8 output the inverse has no reader.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inverse;
    assign unused_inverse = ^{mul_inverse, mul_int8_out};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // OUTPUT QUEUE
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_push_valid;
  dma_wr_beat_t out_push_beat;
  logic [NORM_STAGES:1] norm_push;
  logic [NUM_JOB_TAGS-1:0] out_tag_held;

  assign out_push_valid = norm_valid[NORM_STAGES] && header_pipe[NORM_STAGES].push;

  always_comb begin
    out_push_beat       = '0;
    out_push_beat.tag   = header_pipe[NORM_STAGES].tag;
    out_push_beat.addr  = header_pipe[NORM_STAGES].addr;
    out_push_beat.beats = header_pipe[NORM_STAGES].beats;
    out_push_beat.last  = header_pipe[NORM_STAGES].last;
    out_push_beat.data  = out_data;
  end

  always_comb begin
    for (int stage = 1; stage <= NORM_STAGES; stage++) begin
      norm_push[stage] = norm_valid[stage] && header_pipe[stage].push;
    end
  end

  assign out_reserved = OUT_COUNT_W'($countones(norm_push));
  assign pipe_empty   = (norm_valid == '0) && (out_count == '0);

  cit_post_out #(
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (out_push_valid),
      .push_ready       (out_push_ready),
      .push_beat        (out_push_beat),
      .count            (out_count),
      .core_dma_wr_valid(core_dma_wr_valid),
      .core_dma_wr_beat (core_dma_wr_beat),
      .dma_core_wr_ready(dma_core_wr_ready),
      .cmd_unit_drain   (cmd_unit_drain),
      .tag_held         (out_tag_held)
  );

  // DRAINED TAGS
  // Post holds a tag while the block queue, the drain queue, the pipeline or the output queue
  // has anything of it.
  localparam int unsigned BLOCK_COUNT_W = $clog2(BLOCK_QUEUE_DEPTH + 1);

  logic [NUM_JOB_TAGS-1:0][BLOCK_COUNT_W-1:0] tag_blocks_q;
  logic [NUM_JOB_TAGS-1:0][DRAIN_COUNT_W-1:0] tag_entries_q;
  logic [NUM_JOB_TAGS-1:0]                    tag_in_pipe;

  always_comb begin
    tag_in_pipe = '0;
    for (int stage = 1; stage <= NORM_STAGES; stage++) begin
      if (norm_valid[stage]) begin
        tag_in_pipe[header_pipe[stage].tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_blocks_q     <= '0;
      tag_entries_q    <= '0;
      post_core_drained <= '1;
    end else begin
      for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        tag_blocks_q[tag] <= tag_blocks_q[tag] +
            BLOCK_COUNT_W'(block_push && (sas_post_block.tag == job_tag_t'(tag))) -
            BLOCK_COUNT_W'(block_pop && (block_head.tag == job_tag_t'(tag)));
        tag_entries_q[tag] <= tag_entries_q[tag] +
            DRAIN_COUNT_W'(drain_push_valid && (drain_push_entry.tag == job_tag_t'(tag))) -
            DRAIN_COUNT_W'(drain_pop && (drain_head.tag == job_tag_t'(tag)));
        post_core_drained[tag] <= (tag_blocks_q[tag] == '0) && (tag_entries_q[tag] == '0) &&
            !out_tag_held[tag] && !tag_in_pipe[tag] &&
            !(block_push && (sas_post_block.tag == job_tag_t'(tag))) &&
            !(drain_push_valid && (drain_push_entry.tag == job_tag_t'(tag))) &&
            !(drain_fire && (drain_head.tag == job_tag_t'(tag)));
      end
    end
  end

endmodule
