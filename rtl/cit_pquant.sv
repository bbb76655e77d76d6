// P quantizer: FP32 P rows to unsigned 8-bit with one BF16 scale per key group.
module cit_pquant
  import cit_pkg::*;
  import cit_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   rfu_pquant_p_valid,
    input rfu_p_t rfu_pquant_p,

    output logic        pquant_sas_row_valid,
    output pquant_row_t pquant_sas_row
);

  localparam int unsigned CHUNK_VALUES = 16;
  localparam int unsigned CHUNKS = TILE_KEYS / CHUNK_VALUES;
  localparam int unsigned WAIT_DEPTH = 32;  // covers the max, scale and reciprocal latency
  localparam int unsigned WAIT_PTR_W = $clog2(WAIT_DEPTH);
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned SCALE_QUEUE_DEPTH = 4;
  localparam int unsigned SCALE_COUNT_W = $clog2(SCALE_QUEUE_DEPTH + 1);
  localparam int unsigned PMAX = 255;
  localparam fp32_t CINV = FP32_INV_255;
  localparam logic [WAIT_PTR_W-1:0] WAIT_LAST = WAIT_PTR_W'(WAIT_DEPTH - 1);

  typedef logic [CHUNK_VALUES-1:0][31:0] chunk_t;

  typedef struct packed {
    tile_tag_t  tag;
    logic [3:0] row_group;
    logic [2:0] row;
    logic       half;
    logic [1:0] chunk;
    logic       last;
    logic       narrow;     // key groups of 32
    logic       group_end;
  } chunk_info_t;

  typedef struct packed {
    fp32_t inv;
    bf16_t scale;
    logic  zero;
  } group_scale_t;

  // INPUT
  logic in_valid_s1;
  chunk_t in_p_s1;
  chunk_info_t in_info_s1;
  logic in_narrow_s0;
  logic in_group_start_s0;
  logic in_group_start_s1;

  assign in_narrow_s0 = rfu_pquant_p.group == GROUP_32;
  assign in_group_start_s0 = (rfu_pquant_p.chunk == 2'd0) ||
      (in_narrow_s0 && (rfu_pquant_p.chunk == 2'd2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= rfu_pquant_p_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_p_s1           <= '0;
      in_info_s1        <= '0;
      in_group_start_s1 <= 1'b0;
    end else if (rfu_pquant_p_valid) begin
      in_p_s1 <= rfu_pquant_p.p;
      in_info_s1.tag <= rfu_pquant_p.tag;
      in_info_s1.row_group <= rfu_pquant_p.row_group;
      in_info_s1.row <= rfu_pquant_p.row;
      in_info_s1.half <= rfu_pquant_p.half;
      in_info_s1.chunk <= rfu_pquant_p.chunk;
      in_info_s1.last <= rfu_pquant_p.last;
      in_info_s1.narrow <= in_narrow_s0;
      in_info_s1.group_end <= (rfu_pquant_p.chunk == 2'd3) ||
          (in_narrow_s0 && (rfu_pquant_p.chunk == 2'd1));
      in_group_start_s1 <= in_group_start_s0;
    end
  end

  // CHUNK MAX
  // Magnitudes compare as unsigned integers; non-finite values count as zero.
  logic [CHUNK_VALUES-1:0][30:0] magnitude_s1;
  logic [3:0][30:0] max4_s1;
  logic [3:0][30:0] max4_s2;
  logic max_valid_s2;
  logic group_start_s2;
  logic group_end_s2;
  logic [30:0] chunk_max_s2;
  logic [30:0] chunk_max_s3;
  logic max_valid_s3;
  logic group_start_s3;
  logic group_end_s3;

  always_comb begin
    for (int value = 0; value < CHUNK_VALUES; value++) begin
      magnitude_s1[value] = fp32_is_nonfinite(in_p_s1[value]) ? '0 : in_p_s1[value][30:0];
    end
    for (int quad = 0; quad < 4; quad++) begin
      logic [30:0] pair_low;
      logic [30:0] pair_high;
      pair_low = (magnitude_s1[4*quad] > magnitude_s1[4*quad+1]) ? magnitude_s1[4*quad] :
          magnitude_s1[4*quad+1];
      pair_high = (magnitude_s1[4*quad+2] > magnitude_s1[4*quad+3]) ? magnitude_s1[4*quad+2] :
          magnitude_s1[4*quad+3];
      max4_s1[quad] = (pair_low > pair_high) ? pair_low : pair_high;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_valid_s2 <= 1'b0;
    end else begin
      max_valid_s2 <= in_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max4_s2        <= '0;
      group_start_s2 <= 1'b0;
      group_end_s2   <= 1'b0;
    end else if (in_valid_s1) begin
      max4_s2        <= max4_s1;
      group_start_s2 <= in_group_start_s1;
      group_end_s2   <= in_info_s1.group_end;
    end
  end

  always_comb begin
    logic [30:0] pair_low;
    logic [30:0] pair_high;
    pair_low = (max4_s2[0] > max4_s2[1]) ? max4_s2[0] : max4_s2[1];
    pair_high = (max4_s2[2] > max4_s2[3]) ? max4_s2[2] : max4_s2[3];
    chunk_max_s2 = (pair_low > pair_high) ? pair_low : pair_high;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_valid_s3 <= 1'b0;
    end else begin
      max_valid_s3 <= max_valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_max_s3   <= '0;
      group_start_s3 <= 1'b0;
      group_end_s3   <= 1'b0;
    end else if (max_valid_s2) begin
      chunk_max_s3   <= chunk_max_s2;
      group_start_s3 <= group_start_s2;
      group_end_s3   <= group_end_s2;
    end
  end

  // GROUP MAX
  logic [30:0] running_max_q;
  logic [30:0] group_max_s3;
  logic group_valid_s4;
  fp32_t group_max_s4;

  assign group_max_s3 = (group_start_s3 || (chunk_max_s3 > running_max_q)) ? chunk_max_s3 :
      running_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_max_q <= '0;
    end else if (max_valid_s3) begin
      running_max_q <= group_max_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_s4 <= 1'b0;
    end else begin
      group_valid_s4 <= max_valid_s3 && group_end_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_max_s4 <= '0;
    end else if (max_valid_s3 && group_end_s3) begin
      group_max_s4 <= {1'b0, group_max_s3};
    end
  end

  // SCALE
  fp32_t scale_product_s6;
  logic [FP_MUL_LATENCY-1:0] scale_valid_q;
  logic scale_valid_s6;
  bf16_t scale_bf16_s6;
  logic scale_zero_s6;
  bf16_t scale_s7;
  logic scale_zero_s7;
  logic scale_valid_s7;

  cit_fp32_mul u_scale_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .a    (group_max_s4),
      .b    (CINV),
      .y    (scale_product_s6)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[FP_MUL_LATENCY-2:0], group_valid_s4};
    end
  end

  assign scale_valid_s6 = scale_valid_q[FP_MUL_LATENCY-1];
  assign scale_bf16_s6  = fp32_to_bf16(scale_product_s6);
  assign scale_zero_s6  = fp32_is_zero(bf16_to_fp32(scale_bf16_s6));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s7 <= 1'b0;
    end else begin
      scale_valid_s7 <= scale_valid_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_s7      <= '0;
      scale_zero_s7 <= 1'b1;
    end else if (scale_valid_s6) begin
      scale_s7      <= scale_zero_s6 ? '0 : scale_bf16_s6;
      scale_zero_s7 <= scale_zero_s6;
    end
  end

  // RECIPROCAL
  typedef struct packed {
    logic  valid;
    bf16_t scale;
    logic  zero;
  } recip_side_t;

  recip_side_t [RECIP_LATENCY-1:0] recip_side_q;
  fp32_t inverse_s20;
  group_scale_t scale_push_s20;

  cit_recip u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .x    (bf16_to_fp32(scale_s7)),
      .y    (inverse_s20)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_side_q <= '0;
    end else begin
      recip_side_q <= {recip_side_q[RECIP_LATENCY-2:0], {scale_valid_s7, scale_s7, scale_zero_s7}};
    end
  end

  assign scale_push_s20.inv   = inverse_s20;
  assign scale_push_s20.scale = recip_side_q[RECIP_LATENCY-1].scale;
  assign scale_push_s20.zero  = recip_side_q[RECIP_LATENCY-1].zero;

  // SCALE QUEUE
  logic scale_push_valid;
  logic scale_push_ready;
  logic scale_head_valid;
  group_scale_t scale_head;
  logic [SCALE_COUNT_W-1:0] scale_count;
  logic scale_pop;

  assign scale_push_valid = recip_side_q[RECIP_LATENCY-1].valid;

  cit_fifo #(
      .WIDTH($bits(group_scale_t)),
      .DEPTH(SCALE_QUEUE_DEPTH)
  ) u_scale_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scale_push_valid),
      .push_ready(scale_push_ready),
      .push_data (scale_push_s20),
      .pop_valid (scale_head_valid),
      .pop_ready (scale_pop),
      .pop_data  (scale_head),
      .count     (scale_count)
  );

  // WAIT QUEUE
  // Values wait here until the scale of their group comes out of the reciprocal.
  logic [WAIT_PTR_W-1:0] wait_write_ptr_q;
  logic [WAIT_PTR_W-1:0] wait_read_ptr_q;
  logic [WAIT_COUNT_W-1:0] wait_count_q;
  chunk_info_t wait_info_q[WAIT_DEPTH];
  chunk_info_t wait_head_info;
  logic wait_pop;
  chunk_t wait_data_q1;

  assign wait_head_info = wait_info_q[wait_read_ptr_q];
  assign wait_pop = (wait_count_q != '0) && scale_head_valid;
  assign scale_pop = wait_pop && wait_head_info.group_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_write_ptr_q <= '0;
      wait_read_ptr_q  <= '0;
      wait_count_q     <= '0;
    end else begin
      if (in_valid_s1) begin
        wait_write_ptr_q <= (wait_write_ptr_q == WAIT_LAST) ? '0 :
            wait_write_ptr_q + WAIT_PTR_W'(1);
      end
      if (wait_pop) begin
        wait_read_ptr_q <= (wait_read_ptr_q == WAIT_LAST) ? '0 : wait_read_ptr_q + WAIT_PTR_W'(1);
      end
      if (in_valid_s1 || wait_pop) begin
        wait_count_q <= wait_count_q + WAIT_COUNT_W'(in_valid_s1) - WAIT_COUNT_W'(wait_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s1) begin
      wait_info_q[wait_write_ptr_q] <= in_info_s1;
    end
  end

  cit_ram_1r1w #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(chunk_t))
  ) u_wait_data (
      .clk  (clk),
      .re   (wait_pop),
      .raddr(wait_read_ptr_q),
      .rdata(wait_data_q1),
      .we   (in_valid_s1),
      .waddr(wait_write_ptr_q),
      .wdata(in_p_s1)
  );

  // QUANTIZE
  typedef struct packed {
    logic        valid;
    chunk_info_t info;
    bf16_t       scale;
    logic        zero;
  } quant_side_t;

  quant_side_t quant_side_q1;
  fp32_t quant_inv_q1;
  quant_side_t [FP_MUL_LATENCY-1:0] quant_side_q;
  quant_side_t quant_side_q3;
  chunk_t quant_product_q3;
  logic [CHUNK_VALUES-1:0][8:0] quant_value_q3;  // clamped code before packing

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_side_q1.valid <= 1'b0;
    end else begin
      quant_side_q1.valid <= wait_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_side_q1.info  <= '0;
      quant_side_q1.scale <= '0;
      quant_side_q1.zero  <= 1'b1;
      quant_inv_q1        <= '0;
    end else if (wait_pop) begin
      quant_side_q1.info  <= wait_head_info;
      quant_side_q1.scale <= scale_head.scale;
      quant_side_q1.zero  <= scale_head.zero;
      quant_inv_q1        <= scale_head.inv;
    end
  end

  for (genvar value = 0; value < CHUNK_VALUES; value++) begin : g_quant_mul
    cit_fp32_mul u_quant_mul (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (1'b1),
        .a    (wait_data_q1[value]),
        .b    (quant_inv_q1),
        .y    (quant_product_q3[value])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_side_q <= '0;
    end else begin
      quant_side_q <= {quant_side_q[FP_MUL_LATENCY-2:0], quant_side_q1};
    end
  end

  assign quant_side_q3 = quant_side_q[FP_MUL_LATENCY-1];

  // A non-finite P value counts as zero. With a finite scale only its product is non-finite, and
  // +inf would otherwise saturate to 255.
  always_comb begin
    for (int value = 0; value < CHUNK_VALUES; value++) begin
      fp_rint_t rounded;
      logic     nonfinite;
      rounded   = fp32_rint(quant_product_q3[value]);
      nonfinite = fp32_is_nonfinite(quant_product_q3[value]);
      if (quant_side_q3.zero || nonfinite || rounded[RINT_W-1]) begin
        quant_value_q3[value] = '0;
      end else if (rounded > fp_rint_t'(PMAX)) begin
        quant_value_q3[value] = 9'(PMAX);
      end else begin
        quant_value_q3[value] = rounded[8:0];
      end
    end
  end

  // CODE REGISTER
  logic [CHUNK_VALUES-1:0][7:0] quant_bytes_q3;
  logic [CHUNK_VALUES-1:0][7:0] quant_bytes_q4;
  logic quant_valid_q4;
  chunk_info_t quant_info_q4;
  bf16_t quant_scale_q4;

  always_comb begin
    for (int value = 0; value < CHUNK_VALUES; value++) begin
      quant_bytes_q3[value] = quant_value_q3[value][7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_valid_q4 <= 1'b0;
    end else begin
      quant_valid_q4 <= quant_side_q3.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_bytes_q4 <= '0;
      quant_info_q4  <= '0;
      quant_scale_q4 <= '0;
    end else if (quant_side_q3.valid) begin
      quant_bytes_q4 <= quant_bytes_q3;
      quant_info_q4  <= quant_side_q3.info;
      quant_scale_q4 <= quant_side_q3.scale;
    end
  end

  // CODE SUMS
  // Key group 1 is chunks 2 and 3 of a row half at width 32. Otherwise all four chunks are key
  // group 0.
  localparam int unsigned CHUNK_SUM_W = 12;  // 16 codes of at most 255

  logic [CHUNK_SUM_W-1:0] chunk_sum_q4;
  logic [P_CODE_SUM_W-1:0] group_sum_q4;
  logic [P_CODE_SUM_W-1:0] first_sum_q;
  logic [P_CODE_SUM_W-1:0] running_sum_q;
  logic group_start_q4;

  always_comb begin
    chunk_sum_q4 = '0;
    for (int value = 0; value < CHUNK_VALUES; value++) begin
      chunk_sum_q4 = chunk_sum_q4 + CHUNK_SUM_W'(quant_bytes_q4[value]);
    end
  end

  assign group_start_q4 = (quant_info_q4.chunk == 2'd0) ||
      (quant_info_q4.narrow && (quant_info_q4.chunk == 2'd2));
  assign group_sum_q4 = (group_start_q4 ? '0 : running_sum_q) + P_CODE_SUM_W'(chunk_sum_q4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_sum_q <= '0;
    end else if (quant_valid_q4) begin
      running_sum_q <= group_sum_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_sum_q <= '0;
    end else if (quant_valid_q4 && quant_info_q4.narrow && (quant_info_q4.chunk == 2'd1)) begin
      first_sum_q <= group_sum_q4;
    end
  end

  // ROW ASSEMBLY
  logic [CHUNKS-2:0][CHUNK_VALUES-1:0][7:0] partial_q;
  bf16_t first_scale_q;
  logic row_done_q4;

  assign row_done_q4 = quant_valid_q4 && (quant_info_q4.chunk == 2'(CHUNKS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (quant_valid_q4 && !row_done_q4) begin
      partial_q[quant_info_q4.chunk] <= quant_bytes_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_scale_q <= '0;
    end else if (quant_valid_q4 && (quant_info_q4.chunk == 2'd0)) begin
      first_scale_q <= quant_scale_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pquant_sas_row_valid <= 1'b0;
    end else begin
      pquant_sas_row_valid <= row_done_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pquant_sas_row <= '0;
    end else if (row_done_q4) begin
      pquant_sas_row.tag       <= quant_info_q4.tag;
      pquant_sas_row.row_group <= quant_info_q4.row_group;
      pquant_sas_row.row       <= quant_info_q4.row;
      pquant_sas_row.half      <= quant_info_q4.half;
      pquant_sas_row.last      <= quant_info_q4.last;
      pquant_sas_row.data      <= {quant_bytes_q4, partial_q};
      pquant_sas_row.scales[0] <= first_scale_q;
      pquant_sas_row.scales[1] <= quant_info_q4.narrow ? quant_scale_q4 : 16'h0000;
      pquant_sas_row.sums[0]   <= quant_info_q4.narrow ? first_sum_q : group_sum_q4;
      pquant_sas_row.sums[1]   <= quant_info_q4.narrow ? group_sum_q4 : '0;
    end
  end

  // Queue occupancy and push_ready are checked by the bound checker, not used here. The group
  // end of a chunk was used at the scale queue, so the code stage does not read it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_status;
  assign unused_status = scale_push_ready ^ (^scale_count) ^ quant_info_q4.group_end;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
