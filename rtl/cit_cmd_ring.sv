// Descriptor fetch, decode and job hand-over of the command processor.
module cit_cmd_ring
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter bit HAS_STA = 1'b1,
    parameter bit HAS_INT8OUT = 1'b1,
    parameter int unsigned RING_INDEX_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic                         regs_ring_enable,
    input  logic                         regs_ring_restart,
    input  logic                         regs_ring_clear,
    input  axi_addr_t                    regs_ring_base,
    input  logic      [RING_INDEX_W-1:0] regs_ring_mask,
    input  logic      [RING_INDEX_W-1:0] regs_ring_tail,
    output logic      [RING_INDEX_W-1:0] ring_regs_head,
    output logic                         ring_regs_halted,
    output logic                         ring_regs_draining,
    output logic                         ring_regs_fetch_error,
    output logic                         ring_regs_invalid,
    output logic                         ring_regs_halt,
    output logic                         ring_busy,

    // Pending aborts
    input  logic                    abort_set_valid,
    input  logic [RING_INDEX_W-1:0] abort_set_index,
    output logic [RING_INDEX_W-1:0] ring_abort_lookup_index,
    input  logic                    abort_ring_lookup_pending,

    // Descriptor fetch
    output logic             cmd_dma_rd_valid,
    output dma_cmd_rd_req_t  cmd_dma_rd_req,
    input  logic             dma_cmd_rd_ready,
    input  logic             dma_cmd_rdata_valid,
    input  dma_cmd_rd_data_t dma_cmd_rdata,
    output logic             cmd_dma_rdata_ready,

    // Job hand-over
    output logic cmd_stmu_job_valid,
    output job_t cmd_stmu_job,
    input  logic stmu_cmd_job_ready,

    // Tag table
    input  logic                        track_ring_tag_free,
    input  job_tag_t                    track_ring_alloc_tag,
    input  logic                        track_ring_all_done,
    input  logic                        track_ring_none_live,
    input  logic                        track_record_error,
    output logic                        ring_track_alloc_valid,
    output logic                        ring_track_alloc_invalid,
    output logic                        ring_track_alloc_aborted,
    output logic     [            31:0] ring_track_alloc_job_id,
    output logic     [RING_INDEX_W-1:0] ring_track_alloc_index
);

  localparam int unsigned DESC_SLOTS = 2;  // descriptors between fetch and hand-over
  localparam int unsigned COUNT_W = $clog2(DESC_SLOTS + 1);
  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned DESC_WORDS = DESC_BYTES / 4;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4;
  localparam logic [3:0] DESC_BEATS = 4'(DESC_BYTES / BEAT_BYTES);
  localparam logic [HEADS_W-1:0] MAX_HEADS = 7'd64;
  localparam logic [15:0] MIN_LEN_M1 = 16'd63;
  localparam logic [15:0] MAX_LEN_M1 = 16'd32767;
  localparam int unsigned BASE_ALIGN_W = 8;  // 256-byte alignment
  localparam int unsigned EXTENT_W = 9;  // grid extent, 1..256
  localparam int unsigned AREA_W = 2 * EXTENT_W - 1;  // H * W, up to 2^16
  localparam int unsigned VOLUME_W = 3 * EXTENT_W - 2;  // T * H * W, up to 2^24
  localparam int unsigned PLANE_W = 32 + EXTENT_W;  // H * W * token stride before the range check
  localparam logic [2:0] TILE_LOG2_SUM = 3'd6;  // 64 tokens per tile
  localparam logic [1:0] GROUP_LOG2_SUM = 2'd3;  // 8 tiles per group
  localparam logic [VOLUME_W-1:0] MIN_VOLUME = VOLUME_W'(64);
  localparam logic [VOLUME_W-1:0] MAX_VOLUME = VOLUME_W'(32768);
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned STRIDE_HALF_W = STRIDE_W / 2;
  localparam int unsigned PARTIAL_W = LEN_W + STRIDE_HALF_W;  // length times half a stride
  localparam int unsigned TOKEN_SPAN_W = LEN_W + STRIDE_W;  // (L - 1) * stride + 2d - 1
  localparam int unsigned HEAD_SPAN_W = HEADS_W + 32;  // (heads - 1) * head stride
  localparam int unsigned FIRST_W = AXI_ADDR_W + 1;  // base plus head span
  localparam int unsigned LAST_W = AXI_ADDR_W + 2;  // last byte of a tensor, without wrap

  typedef struct packed {
    logic                    fetch_error;
    logic                    invalid;
    logic                    aborted;
    logic [31:0]             job_id;
    logic [RING_INDEX_W-1:0] ring_index;
    job_t                    job;
  } desc_entry_t;

  // FP32 times 2^23 by exponent add, with the product's zero, overflow and NaN rules
  function automatic fp32_t times_two_pow_23(fp32_t value);
    logic [7:0] exponent;
    exponent = value[30:23];
    if (exponent == 8'd0) begin
      return {value[31], 31'd0};
    end
    if (exponent == 8'hFF) begin
      return (value[22:0] != '0) ? FP32_QNAN : value;
    end
    if (exponent >= 8'd232) begin
      return {value[31], 8'hFF, 23'd0};
    end
    return {value[31], exponent + 8'd23, value[22:0]};
  endfunction

  // Last byte of a tensor at 2^40 or above
  function automatic logic past_top(logic [FIRST_W-1:0] first, logic [TOKEN_SPAN_W-1:0] span);
    return ((LAST_W'(first) + LAST_W'(span)) >> AXI_ADDR_W) != '0;
  endfunction

  // HALT STATE
  logic halt_pending_q;
  logic halted_q;
  logic halt_enter;
  logic halt_request;
  logic stopped;

  assign stopped = halt_pending_q | halted_q;

  // FETCH ISSUE
  logic            [RING_INDEX_W-1:0] head_q;
  logic            [RING_INDEX_W-1:0] fetch_ptr_q;
  logic            [     COUNT_W-1:0] desc_count_q;
  logic                               rd_valid_q;
  dma_cmd_rd_req_t                    rd_req_q;
  logic                               fetch_issue;
  logic                               desc_retire;

  assign fetch_issue = regs_ring_enable & ~stopped & (fetch_ptr_q != regs_ring_tail) &
      (desc_count_q < COUNT_W'(DESC_SLOTS)) & (~rd_valid_q | dma_cmd_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q   <= 1'b0;
      fetch_ptr_q  <= '0;
      desc_count_q <= '0;
    end else begin
      if (fetch_issue) begin
        rd_valid_q <= 1'b1;
      end else if (dma_cmd_rd_ready) begin
        rd_valid_q <= 1'b0;
      end

      if (regs_ring_clear) begin
        fetch_ptr_q <= '0;
      end else if (halt_enter) begin
        fetch_ptr_q <= head_q;
      end else if (fetch_issue) begin
        fetch_ptr_q <= (fetch_ptr_q + 1'b1) & regs_ring_mask;
      end

      if (fetch_issue && !desc_retire) begin
        desc_count_q <= desc_count_q + 1'b1;
      end else if (!fetch_issue && desc_retire) begin
        desc_count_q <= desc_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      rd_req_q.addr <= {
        regs_ring_base[AXI_ADDR_W-1:DESC_SHIFT] + (AXI_ADDR_W - DESC_SHIFT)'(fetch_ptr_q),
        DESC_SHIFT'(0)
      };
      rd_req_q.beats <= DESC_BEATS;
    end
  end

  assign cmd_dma_rd_valid = rd_valid_q;
  assign cmd_dma_rd_req   = rd_req_q;

  // DESCRIPTOR RECEIVE
  logic                          rdata_enable_q;
  logic                          rdata_accept;
  logic                          beat_odd_q;
  logic [  BEAT_WORDS-1:0][31:0] beat_low_q;
  logic                          beat_low_error_q;
  logic                          desc_arrive;
  logic [  DESC_WORDS-1:0][31:0] desc_words;
  logic [RING_INDEX_W-1:0]       rx_ptr_q;

  assign cmd_dma_rdata_ready = rdata_enable_q;
  assign rdata_accept = dma_cmd_rdata_valid & rdata_enable_q;
  assign desc_arrive = rdata_accept & beat_odd_q;
  assign desc_words = {dma_cmd_rdata.data, beat_low_q};

  // Beats are counted, so last is only checked, and the ring base is 64-byte aligned
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{dma_cmd_rdata.last, regs_ring_base[DESC_SHIFT-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_enable_q <= 1'b0;
      beat_odd_q     <= 1'b0;
      rx_ptr_q       <= '0;
    end else begin
      rdata_enable_q <= 1'b1;
      if (rdata_accept) begin
        beat_odd_q <= ~beat_odd_q;
      end
      if (regs_ring_clear) begin
        rx_ptr_q <= '0;
      end else if (halt_enter) begin
        rx_ptr_q <= head_q;
      end else if (desc_arrive) begin
        rx_ptr_q <= (rx_ptr_q + 1'b1) & regs_ring_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rdata_accept && !beat_odd_q) begin
      beat_low_q       <= dma_cmd_rdata.data;
      beat_low_error_q <= dma_cmd_rdata.error;
    end
  end

  // DECODE AND VALIDATE
  desc_entry_t        decoded;
  fp32_t              decoded_scale;
  logic               windowed;
  logic               int8_out;
  logic        [15:0] q_len_m1;
  logic        [15:0] kv_len_m1;
  logic        [23:0] stride_unit_mask;
  logic        [ 3:0] tile_log2_sum;
  logic        [ 2:0] group_log2_sum;
  logic               bad_heads;
  logic               bad_group;
  logic               bad_length;
  logic               bad_align;
  logic               bad_stride;
  logic               bad_tile;
  logic               bad_group_shape;
  logic               bad_scale;
  logic               not_built;

  assign windowed  = desc_words[0][1];
  assign int8_out  = desc_words[0][5];
  assign q_len_m1  = desc_words[2][15:0];
  assign kv_len_m1 = desc_words[2][31:16];

  always_comb begin
    decoded = '0;
    decoded.fetch_error = beat_low_error_q | dma_cmd_rdata.error;
    decoded.job_id = desc_words[1];
    decoded.ring_index = rx_ptr_q;
    decoded.job.fence = desc_words[0][0];
    decoded.job.windowed = windowed;
    decoded.job.head_dim_128 = desc_words[0][2];
    decoded.job.group = group_e'(desc_words[0][4:3]);
    decoded.job.heads = desc_words[0][14:8];
    decoded.job.int8_out = int8_out & HAS_INT8OUT;
    decoded.job.q_len = LEN_W'(q_len_m1) + 1'b1;
    decoded.job.kv_len = LEN_W'(kv_len_m1) + 1'b1;
    decoded.job.q_base = {desc_words[5][7:0], desc_words[4]};
    decoded.job.k_base = {desc_words[7][7:0], desc_words[6]};
    decoded.job.v_base = {desc_words[9][7:0], desc_words[8]};
    decoded.job.o_base = {desc_words[11][7:0], desc_words[10]};
    decoded.job.token_stride = desc_words[12][23:0];
    decoded.job.q_head_stride = desc_words[13];
    decoded.job.kv_head_stride = desc_words[14];

    // Window, group and grid fields, kept at zero in dense mode
    tile_log2_sum = {1'b0, desc_words[3][26:24]} + {1'b0, desc_words[3][29:27]};
    group_log2_sum = {1'b0, desc_words[0][26:25]} + {1'b0, desc_words[0][28:27]};
    if (windowed && HAS_STA) begin
      decoded.job.grid_t = desc_words[3][7:0];
      decoded.job.grid_h = desc_words[3][15:8];
      decoded.job.grid_w = desc_words[3][23:16];
      decoded.job.tile_log2_t = desc_words[3][26:24];
      decoded.job.tile_log2_h = desc_words[3][29:27];
      decoded.job.tile_log2_w = TILE_LOG2_SUM - tile_log2_sum[2:0];
      decoded.job.window_t = desc_words[0][18:16];
      decoded.job.window_h = desc_words[0][21:19];
      decoded.job.window_w = desc_words[0][24:22];
      decoded.job.group_log2_t = desc_words[0][26:25];
      decoded.job.group_log2_h = desc_words[0][28:27];
      decoded.job.group_log2_w = GROUP_LOG2_SUM - group_log2_sum[1:0];
    end

    stride_unit_mask = decoded.job.head_dim_128 ? 24'hFF : 24'h7F;
    bad_heads = (decoded.job.heads == '0) | (decoded.job.heads > MAX_HEADS);
    bad_group = (desc_words[0][4:3] == 2'd3);
    // Windowed lengths come from the grid and are checked after the volume multiply
    bad_length = ~windowed & ((q_len_m1 < MIN_LEN_M1) | (q_len_m1 > MAX_LEN_M1) |
        (kv_len_m1 < MIN_LEN_M1) | (kv_len_m1 > MAX_LEN_M1));
    bad_align = (decoded.job.q_base[BASE_ALIGN_W-1:0] != '0) |
        (decoded.job.k_base[BASE_ALIGN_W-1:0] != '0) |
        (decoded.job.v_base[BASE_ALIGN_W-1:0] != '0) |
        (decoded.job.o_base[BASE_ALIGN_W-1:0] != '0) |
        (decoded.job.q_head_stride[BASE_ALIGN_W-1:0] != '0) |
        (decoded.job.kv_head_stride[BASE_ALIGN_W-1:0] != '0);
    bad_stride = ((decoded.job.token_stride & stride_unit_mask) != '0) |
        (decoded.job.token_stride == '0);
    bad_tile = windowed & (tile_log2_sum > {1'b0, TILE_LOG2_SUM});
    bad_group_shape = windowed & (group_log2_sum > {1'b0, GROUP_LOG2_SUM});
    // A scale other than 0 must be positive, normal and finite, so no exp argument is positive
    bad_scale = (desc_words[15] != FP32_ZERO) & (fp32_sign(desc_words[15]) |
        (fp32_exp(desc_words[15]) == '0) | (fp32_exp(desc_words[15]) == FP32_EXP_MAX));
    not_built = (windowed & ~HAS_STA) | (int8_out & ~HAS_INT8OUT);

    decoded.invalid = bad_heads | bad_group | bad_length | bad_align | bad_stride | bad_tile |
        bad_group_shape | bad_scale | not_built;

    if (desc_words[15] != FP32_ZERO) begin
      decoded_scale = desc_words[15];
    end else begin
      decoded_scale = decoded.job.head_dim_128 ? FP32_RSQRT_128 : FP32_RSQRT_64;
    end
  end

  // SCALE PIPELINE
  // Stage 0 feeds the multiplier; the entry leaves stage FP_MUL_LATENCY with its product.
  localparam int unsigned STAGES = FP_MUL_LATENCY + 1;

  logic        [STAGES-1:0] stage_valid_q;
  desc_entry_t              stage_entry_q [STAGES];
  fp32_t                    scale_q;
  fp32_t                    scale_product;
  desc_entry_t              pipe_entry;
  logic                     pipe_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], desc_arrive};
    end
  end

  always_ff @(posedge clk) begin
    if (desc_arrive) begin
      stage_entry_q[0] <= decoded;
      scale_q          <= decoded_scale;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (stage_valid_q[s-1]) begin
        stage_entry_q[s] <= stage_entry_q[s-1];
      end
    end
  end

  cit_fp32_mul u_scale_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .a    (scale_q),
      .b    (FP32_LOG2E),
      .y    (scale_product)
  );

  // WINDOW GEOMETRY PIPELINE
  // Two multiply stages run beside the scale multiplier: H * W and W * token stride, then
  // T * H * W and H * (W * token stride). The volume and plane checks act at the exit.
  logic [EXTENT_W-1:0] extent_t_0;
  logic [EXTENT_W-1:0] extent_h_0;
  logic [EXTENT_W-1:0] extent_w_0;
  logic [  AREA_W-1:0] area_1_q;
  logic [        31:0] row_stride_1_q;
  logic [EXTENT_W-1:0] extent_t_1_q;
  logic [EXTENT_W-1:0] extent_h_1_q;
  logic [VOLUME_W-1:0] volume_2_q;
  logic [ PLANE_W-1:0] plane_2_q;
  logic [        31:0] row_stride_2_q;
  logic                bad_volume;
  logic                bad_plane;

  if (STAGES != 3) begin : g_stages_error
    $error("the window geometry needs exactly three decode stages");
  end

  assign extent_t_0 = EXTENT_W'(stage_entry_q[0].job.grid_t) + 1'b1;
  assign extent_h_0 = EXTENT_W'(stage_entry_q[0].job.grid_h) + 1'b1;
  assign extent_w_0 = EXTENT_W'(stage_entry_q[0].job.grid_w) + 1'b1;

  // The W extent is at most 256 and the stride below 2^24, so the row stride fits 32 bits
  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      area_1_q       <= AREA_W'(extent_h_0 * extent_w_0);
      row_stride_1_q <= 32'(extent_w_0 * stage_entry_q[0].job.token_stride);
      extent_t_1_q   <= extent_t_0;
      extent_h_1_q   <= extent_h_0;
    end
    if (stage_valid_q[1]) begin
      volume_2_q     <= VOLUME_W'(extent_t_1_q * area_1_q);
      plane_2_q      <= PLANE_W'(extent_h_1_q * row_stride_1_q);
      row_stride_2_q <= row_stride_1_q;
    end
  end

  assign bad_volume = (volume_2_q < MIN_VOLUME) | (volume_2_q > MAX_VOLUME);
  assign bad_plane  = (plane_2_q[PLANE_W-1:32] != '0);

  desc_entry_t geometry_entry;
  logic        geometry_valid;

  always_comb begin
    geometry_entry               = stage_entry_q[STAGES-1];
    geometry_entry.job.exp_alpha = times_two_pow_23(scale_product);
    if (geometry_entry.job.windowed && HAS_STA) begin
      geometry_entry.job.q_len        = volume_2_q[LEN_W-1:0];
      geometry_entry.job.kv_len       = volume_2_q[LEN_W-1:0];
      geometry_entry.job.row_stride   = row_stride_2_q;
      geometry_entry.job.plane_stride = plane_2_q[31:0];
      geometry_entry.invalid          = stage_entry_q[STAGES-1].invalid | bad_volume | bad_plane;
    end
  end

  assign geometry_valid = stage_valid_q[STAGES-1];

  // ADDRESS RANGE PIPELINE
  // Stage 3 multiplies with the token stride split in halves, stage 4 adds the token spans and
  // head starts, and the last add and compare feed the queue write. (L - 1) * stride is formed
  // as L * stride + (2d - 1 - stride), so no decrement sits in front of a multiplier.
  logic        [              1:0] range_valid_q;
  desc_entry_t                     range_entry_3_q;
  desc_entry_t                     range_entry_4_q;
  logic        [      HEADS_W-1:0] heads_m1_2;
  logic        [STRIDE_HALF_W-1:0] stride_low_2;
  logic        [STRIDE_HALF_W-1:0] stride_high_2;
  logic        [ TOKEN_SPAN_W-1:0] row_end_2;
  logic        [    PARTIAL_W-1:0] q_low_3_q;
  logic        [    PARTIAL_W-1:0] q_high_3_q;
  logic        [    PARTIAL_W-1:0] kv_low_3_q;
  logic        [    PARTIAL_W-1:0] kv_high_3_q;
  logic        [  HEAD_SPAN_W-1:0] q_head_span_3_q;
  logic        [  HEAD_SPAN_W-1:0] kv_head_span_3_q;
  logic        [ TOKEN_SPAN_W-1:0] token_adjust_3_q;
  logic        [ TOKEN_SPAN_W-1:0] q_token_span_4_q;
  logic        [ TOKEN_SPAN_W-1:0] kv_token_span_4_q;
  logic        [      FIRST_W-1:0] q_first_4_q;
  logic        [      FIRST_W-1:0] k_first_4_q;
  logic        [      FIRST_W-1:0] v_first_4_q;
  logic        [      FIRST_W-1:0] o_first_4_q;
  logic                            bad_range;

  assign heads_m1_2    = geometry_entry.job.heads - 1'b1;
  assign stride_low_2  = geometry_entry.job.token_stride[STRIDE_HALF_W-1:0];
  assign stride_high_2 = geometry_entry.job.token_stride[STRIDE_W-1:STRIDE_HALF_W];
  assign row_end_2 = geometry_entry.job.head_dim_128 ? TOKEN_SPAN_W'(255) : TOKEN_SPAN_W'(127);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= '0;
    end else begin
      range_valid_q <= {range_valid_q[0], geometry_valid};
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (geometry_valid) begin
      range_entry_3_q <= geometry_entry;
      q_low_3_q <= PARTIAL_W'(geometry_entry.job.q_len * stride_low_2);
      q_high_3_q <= PARTIAL_W'(geometry_entry.job.q_len * stride_high_2);
      kv_low_3_q <= PARTIAL_W'(geometry_entry.job.kv_len * stride_low_2);
      kv_high_3_q <= PARTIAL_W'(geometry_entry.job.kv_len * stride_high_2);
      q_head_span_3_q <= HEAD_SPAN_W'(heads_m1_2 * geometry_entry.job.q_head_stride);
      kv_head_span_3_q <= HEAD_SPAN_W'(heads_m1_2 * geometry_entry.job.kv_head_stride);
      token_adjust_3_q <= row_end_2 - TOKEN_SPAN_W'(geometry_entry.job.token_stride);
    end
  end

  // Spans and head starts. L >= 1, so the token span is never negative and its sum modulo
  // 2^TOKEN_SPAN_W is exact.
  always_ff @(posedge clk) begin
    if (range_valid_q[0]) begin
      range_entry_4_q <= range_entry_3_q;
      q_token_span_4_q <= {q_high_3_q, STRIDE_HALF_W'(0)} + TOKEN_SPAN_W'(q_low_3_q) +
          token_adjust_3_q;
      kv_token_span_4_q <= {kv_high_3_q, STRIDE_HALF_W'(0)} + TOKEN_SPAN_W'(kv_low_3_q) +
          token_adjust_3_q;
      q_first_4_q <= FIRST_W'(range_entry_3_q.job.q_base) + FIRST_W'(q_head_span_3_q);
      k_first_4_q <= FIRST_W'(range_entry_3_q.job.k_base) + FIRST_W'(kv_head_span_3_q);
      v_first_4_q <= FIRST_W'(range_entry_3_q.job.v_base) + FIRST_W'(kv_head_span_3_q);
      o_first_4_q <= FIRST_W'(range_entry_3_q.job.o_base) + FIRST_W'(q_head_span_3_q);
    end
  end

  // Last bytes
  assign bad_range = past_top(
      q_first_4_q, q_token_span_4_q
  ) | past_top(
      k_first_4_q, kv_token_span_4_q
  ) | past_top(
      v_first_4_q, kv_token_span_4_q
  ) | past_top(
      o_first_4_q, q_token_span_4_q
  );

  always_comb begin
    pipe_entry         = range_entry_4_q;
    pipe_entry.invalid = range_entry_4_q.invalid | bad_range;
  end

  assign pipe_valid = range_valid_q[1];

  // A descriptor picks up its pending-abort bit as it enters the queue, and the queue then
  // follows later aborts of the indices it holds.
  assign ring_abort_lookup_index = pipe_entry.ring_index;

  // DISPATCH QUEUE
  // The fetch credit bounds the entries in flight, so the queue never overflows.
  localparam int unsigned QUEUE_PTR_W = $clog2(DESC_SLOTS);

  desc_entry_t                   queue_q       [DESC_SLOTS];
  logic        [QUEUE_PTR_W-1:0] queue_wr_q;
  logic        [QUEUE_PTR_W-1:0] queue_rd_q;
  logic        [    COUNT_W-1:0] queue_count_q;
  desc_entry_t                   queue_head;
  logic                          queue_pop;

  assign queue_head = queue_q[queue_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (pipe_valid) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      if (pipe_valid && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (!pipe_valid && queue_pop) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DESC_SLOTS; e++) begin
      if (pipe_valid && queue_wr_q == QUEUE_PTR_W'(e)) begin
        queue_q[e]         <= pipe_entry;
        queue_q[e].aborted <= abort_ring_lookup_pending;
      end else if (abort_set_valid && queue_q[e].ring_index == abort_set_index) begin
        queue_q[e].aborted <= 1'b1;
      end
    end
  end

  // HAND-OVER
  logic job_valid_q;
  job_t job_q;
  logic queue_ready;
  logic out_free;
  logic fence_clear;
  logic alloc_invalid;
  logic alloc_job;
  logic drop;
  logic head_aborted;

  assign queue_ready = (queue_count_q != '0);
  assign out_free = ~job_valid_q | stmu_cmd_job_ready;
  assign fence_clear = ~queue_head.job.fence | track_ring_all_done;
  // An aborted descriptor starts like an invalid one: it takes a tag for its record in ring
  // order but is not handed over.
  assign head_aborted = queue_head.aborted |
      (abort_set_valid & (abort_set_index == queue_head.ring_index));
  assign drop = queue_ready & (stopped | queue_head.fetch_error);
  assign alloc_invalid = queue_ready & ~drop & track_ring_tag_free &
      (queue_head.invalid | head_aborted);
  assign alloc_job     = queue_ready & ~drop & track_ring_tag_free & ~queue_head.invalid &
      ~head_aborted & out_free & fence_clear;
  assign queue_pop = drop | alloc_invalid | alloc_job;
  assign desc_retire = queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      head_q      <= '0;
    end else begin
      if (alloc_job) begin
        job_valid_q <= 1'b1;
      end else if (stmu_cmd_job_ready) begin
        job_valid_q <= 1'b0;
      end
      if (regs_ring_clear) begin
        head_q <= '0;
      end else if (alloc_job || alloc_invalid) begin
        head_q <= (head_q + 1'b1) & regs_ring_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_job) begin
      job_q     <= queue_head.job;
      job_q.tag <= track_ring_alloc_tag;
    end
  end

  assign cmd_stmu_job_valid = job_valid_q;
  assign cmd_stmu_job = job_q;
  assign ring_track_alloc_valid = alloc_job | alloc_invalid;
  assign ring_track_alloc_invalid = queue_head.invalid;
  assign ring_track_alloc_aborted = head_aborted;
  assign ring_track_alloc_job_id = queue_head.job_id;
  assign ring_track_alloc_index = queue_head.ring_index;

  // HALT CONTROL
  // A ring error stops new hand-overs; the ring halts once every started job has its record
  // and every fetched descriptor has been dropped. A failed fetch acts only when it reaches
  // the queue head, after the descriptors ahead of it have started, so the head names it.
  assign halt_request = (queue_ready & queue_head.fetch_error) | track_record_error;
  assign halt_enter = halt_pending_q & (desc_count_q == '0) & track_ring_none_live & ~job_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_pending_q <= 1'b0;
      halted_q       <= 1'b0;
    end else begin
      if (halt_enter) begin
        halt_pending_q <= 1'b0;
      end else if (halt_request) begin
        halt_pending_q <= 1'b1;
      end
      if (halt_enter) begin
        halted_q <= 1'b1;
      end else if (regs_ring_restart) begin
        halted_q <= 1'b0;
      end
    end
  end

  assign ring_regs_head        = head_q;
  assign ring_regs_halted      = halted_q;
  assign ring_regs_draining    = halt_pending_q;
  assign ring_regs_fetch_error = desc_arrive & decoded.fetch_error;
  assign ring_regs_invalid     = alloc_invalid & ~head_aborted;
  assign ring_regs_halt        = halt_enter;
  assign ring_busy             = (desc_count_q != '0) | job_valid_q;

endmodule
