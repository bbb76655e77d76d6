// One 128-wide dot-product unit with group taps and fused BF16 dequantization.
module cit_fmcu_dpu
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter  int unsigned GROUP_LANES = 32,  // lanes of each scale group
    localparam int unsigned NUM_GROUPS  = 4,
    localparam int unsigned DPU_LANES   = NUM_GROUPS * GROUP_LANES
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_valid_s1,
    input  logic                                   op_pv_s1,
    input  logic                                   head_dim_128_s1,
    input  logic [          1:0]                   width_s1,
    input  logic [DPU_LANES-1:0][             3:0] narrow_s1,
    input  logic [DPU_LANES-1:0][             8:0] wide_s1,
    input  logic [          3:0][            15:0] row_scales_s1,
    input  logic [          3:0][            15:0] beat_scales_s1,
    input  logic [          3:0][P_CODE_SUM_W-1:0] row_sums_s1,
    input  logic [          3:0][            15:0] beat_mids_s5,
    output logic [          1:0][            31:0] value_s14
);

  // Group width codes shared with cit_fmcu
  localparam logic [1:0] WIDTH_32 = 2'd0;
  localparam logic [1:0] WIDTH_64 = 2'd1;
  localparam logic [1:0] WIDTH_128 = 2'd2;

  localparam int unsigned PART_LANES = 8;
  localparam int unsigned NUM_PARTS = DPU_LANES / PART_LANES;
  localparam int unsigned PARTS_PER_GROUP = GROUP_LANES / PART_LANES;
  localparam int unsigned PRODUCT_W = 13;  // 4-bit signed times 9-bit signed
  localparam int unsigned PART_W = 16;
  localparam int unsigned GROUP_SUM_W = 18;
  localparam int unsigned SLOT_SUM_W = 20;
  localparam int unsigned LAST_STAGE = 13;

  typedef struct packed {
    logic       valid;
    logic       op_pv;
    logic       head_dim_128;
    logic [1:0] width;
  } control_t;

  // CONTROL PIPELINE
  // control_q[k] is the control word of stage k.
  control_t control_q  [2:LAST_STAGE];
  control_t control_s1;

  assign control_s1 = '{
          valid: beat_valid_s1,
          op_pv: op_pv_s1,
          head_dim_128: head_dim_128_s1,
          width: width_s1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 2; stage <= LAST_STAGE; stage++) begin
        control_q[stage] <= '0;
      end
    end else begin
      control_q[2] <= control_s1;
      for (int stage = 3; stage <= LAST_STAGE; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  // MULTIPLIERS AND FIRST TREE LEVELS
  // The operands come selected from cit_fmcu flops. Narrow is Q (QK) or V (PV), and wide is K
  // sign-extended or P zero-extended to 9 bits.
  logic signed [PRODUCT_W-1:0] product_s1[DPU_LANES];
  logic signed [PART_W-1:0] part_s1[NUM_PARTS];
  logic signed [PART_W-1:0] part_s2[NUM_PARTS];

  always_comb begin
    for (int lane = 0; lane < DPU_LANES; lane++) begin
      product_s1[lane] = PRODUCT_W'($signed(narrow_s1[lane]) * $signed(wide_s1[lane]));
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      part_s1[part] = '0;
      for (int lane = 0; lane < PART_LANES; lane++) begin
        part_s1[part] = part_s1[part] + PART_W'(product_s1[PART_LANES*part+lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      part_s2 <= part_s1;
    end
  end

  // GROUP SUMS
  logic signed [GROUP_SUM_W-1:0] group_sum_s2[NUM_GROUPS];
  logic signed [GROUP_SUM_W-1:0] group_sum_s3[NUM_GROUPS];

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_sum_s2[group] = '0;
      for (int part = 0; part < PARTS_PER_GROUP; part++) begin
        group_sum_s2[group] = group_sum_s2[group] +
            GROUP_SUM_W'(part_s2[PARTS_PER_GROUP*group+part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (control_q[2].valid) begin
      group_sum_s3 <= group_sum_s2;
    end
  end

  // GROUP TAPS
  // Width 64 puts its two sums in slots 0 and 2, width 128 its one sum in slot 0.
  logic signed [SLOT_SUM_W-1:0] slot_sum_s3  [NUM_GROUPS];
  logic signed [SLOT_SUM_W-1:0] slot_sum_s4  [NUM_GROUPS];
  logic signed [SLOT_SUM_W-1:0] pair_low_s3;
  logic signed [SLOT_SUM_W-1:0] pair_high_s3;

  assign pair_low_s3  = SLOT_SUM_W'(group_sum_s3[0]) + SLOT_SUM_W'(group_sum_s3[1]);
  assign pair_high_s3 = SLOT_SUM_W'(group_sum_s3[2]) + SLOT_SUM_W'(group_sum_s3[3]);

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      slot_sum_s3[group] = SLOT_SUM_W'(group_sum_s3[group]);
    end
    unique case (control_q[3].width)
      WIDTH_64: begin
        slot_sum_s3[0] = pair_low_s3;
        slot_sum_s3[2] = pair_high_s3;
      end
      WIDTH_128: begin
        slot_sum_s3[0] = pair_low_s3 + pair_high_s3;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (control_q[3].valid) begin
      slot_sum_s4 <= slot_sum_s3;
    end
  end

  // SUM NORMALIZATION
  // Each slot sum becomes sign, exponent and a significand of SLOT_SUM_W bits with its leading one
  // at the top, which is i2f of the sum without the rounding that can never occur.
  typedef struct packed {
    logic                  sign;
    logic                  zero;
    logic [7:0]            exponent;
    logic [SLOT_SUM_W-1:0] significand;
  } sum_float_t;

  sum_float_t slot_float_s4[NUM_GROUPS];
  sum_float_t slot_float_s5[NUM_GROUPS];

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [SLOT_SUM_W-1:0] magnitude;
      logic [5:0] zeros;
      magnitude = slot_sum_s4[group][SLOT_SUM_W-1] ? SLOT_SUM_W'(-slot_sum_s4[group]) :
          SLOT_SUM_W'(slot_sum_s4[group]);
      zeros = count_leading_zeros32({magnitude, (32 - SLOT_SUM_W)'(0)});
      slot_float_s4[group] = '{
          sign: slot_sum_s4[group][SLOT_SUM_W-1],
          zero: magnitude == '0,
          exponent: 8'(FP32_BIAS + SLOT_SUM_W - 1) - 8'(zeros),
          significand: magnitude << zeros[4:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (control_q[4].valid) begin
      slot_float_s5 <= slot_float_s4;
    end
  end

  // SCALE PRODUCTS
  // Scales ride two stages so that their products land beside the normalized sums. A BF16 product
  // has at most 16 significant bits, so it is exact in FP32 and needs no rounding.
  localparam int unsigned BF16_MANT_W = 8;
  localparam int unsigned SCALE_MANT_W = 2 * BF16_MANT_W;
  localparam int unsigned EXP_SUM_W = 10;  // signed biased exponent of a product

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_ZERO = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_NAN  = 2'd3
  } special_e;

  typedef struct packed {
    logic                        sign;
    special_e                    special;
    logic signed [EXP_SUM_W-1:0] exp_sum;
    logic [SCALE_MANT_W-1:0]     product;
  } scale_partial_t;

  logic [3:0][15:0] row_scales_s2;
  logic [3:0][15:0] row_scales_s3;
  logic [3:0][15:0] beat_scales_s2;
  logic [3:0][15:0] beat_scales_s3;
  logic [3:0][15:0] row_pick_s3;
  logic [3:0][P_CODE_SUM_W-1:0] row_sums_s2;
  logic [3:0][P_CODE_SUM_W-1:0] row_sums_s3;
  logic [3:0][15:0] beat_pick_s3;
  scale_partial_t scale_partial_s3[NUM_GROUPS];
  scale_partial_t scale_partial_s4[NUM_GROUPS];
  fp32_t scale_product_s4[NUM_GROUPS];
  fp32_t scale_product_s5[NUM_GROUPS];
  logic scale_enable;

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      row_scales_s2  <= row_scales_s1;
      beat_scales_s2 <= beat_scales_s1;
      row_sums_s2    <= row_sums_s1;
    end
    if (control_q[2].valid) begin
      row_scales_s3  <= row_scales_s2;
      beat_scales_s3 <= beat_scales_s2;
      row_sums_s3    <= row_sums_s2;
    end
  end

  // QK at width 64 scales its upper sum with group 1; PV uses key group 0 of lane a + 64.
  always_comb begin
    row_pick_s3  = row_scales_s3;
    beat_pick_s3 = beat_scales_s3;
    if ((control_q[3].width == WIDTH_64) && !control_q[3].op_pv) begin
      row_pick_s3[2]  = row_scales_s3[1];
      beat_pick_s3[2] = beat_scales_s3[1];
    end
  end

  // Unpack and multiply the significands
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bf16_t row_scale;
      bf16_t beat_scale;
      logic  row_zero;
      logic  beat_zero;
      logic  row_inf;
      logic  beat_inf;
      logic  row_nan;
      logic  beat_nan;
      row_scale = row_pick_s3[group];
      beat_scale = beat_pick_s3[group];
      row_zero = row_scale[14:7] == '0;
      beat_zero = beat_scale[14:7] == '0;
      row_inf = (row_scale[14:7] == 8'hFF) && (row_scale[6:0] == '0);
      beat_inf = (beat_scale[14:7] == 8'hFF) && (beat_scale[6:0] == '0);
      row_nan = (row_scale[14:7] == 8'hFF) && (row_scale[6:0] != '0);
      beat_nan = (beat_scale[14:7] == 8'hFF) && (beat_scale[6:0] != '0);
      scale_partial_s3[group].sign = row_scale[15] ^ beat_scale[15];
      if (row_nan || beat_nan || (row_inf && beat_zero) || (row_zero && beat_inf)) begin
        scale_partial_s3[group].special = SPECIAL_NAN;
      end else if (row_inf || beat_inf) begin
        scale_partial_s3[group].special = SPECIAL_INF;
      end else if (row_zero || beat_zero) begin
        scale_partial_s3[group].special = SPECIAL_ZERO;
      end else begin
        scale_partial_s3[group].special = SPECIAL_NONE;
      end
      scale_partial_s3[group].exp_sum = EXP_SUM_W'(row_scale[14:7]) +
          EXP_SUM_W'(beat_scale[14:7]) - EXP_SUM_W'(FP32_BIAS);
      scale_partial_s3[group].product = SCALE_MANT_W'({1'b1, row_scale[6:0]}) *
          SCALE_MANT_W'({1'b1, beat_scale[6:0]});
    end
  end

  assign scale_enable = control_q[3].valid || control_q[4].valid;

  always_ff @(posedge clk) begin
    if (scale_enable) begin
      scale_partial_s4 <= scale_partial_s3;
    end
  end

  // Normalize by one place and pack, with the limits of mul
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic                        carry;
      logic [SCALE_MANT_W-2:0]     fraction;
      logic signed [EXP_SUM_W-1:0] exponent;
      carry = scale_partial_s4[group].product[SCALE_MANT_W-1];
      fraction = carry ? scale_partial_s4[group].product[SCALE_MANT_W-2:0] :
          {scale_partial_s4[group].product[SCALE_MANT_W-3:0], 1'b0};
      exponent = scale_partial_s4[group].exp_sum + EXP_SUM_W'(carry);
      unique case (scale_partial_s4[group].special)
        SPECIAL_NAN:  scale_product_s4[group] = FP32_QNAN;
        SPECIAL_INF:  scale_product_s4[group] = {scale_partial_s4[group].sign, 8'hFF, 23'd0};
        SPECIAL_ZERO: scale_product_s4[group] = {scale_partial_s4[group].sign, 31'd0};
        default: begin
          if (exponent < EXP_SUM_W'(1)) begin
            scale_product_s4[group] = {scale_partial_s4[group].sign, 31'd0};
          end else if (exponent >= EXP_SUM_W'(255)) begin
            scale_product_s4[group] = {scale_partial_s4[group].sign, 8'hFF, 23'd0};
          end else begin
            scale_product_s4[group] = {
              scale_partial_s4[group].sign,
              exponent[7:0],
              fraction,
              (FP32_FRAC_W - SCALE_MANT_W + 1)'(0)
            };
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (scale_enable) begin
      scale_product_s5 <= scale_product_s4;
    end
  end

  // DEQUANTIZATION
  // The term multiplier is mul(i2f(sum), scale product) cut to the operands' widths: a normalized
  // sum of SLOT_SUM_W bits times the 16 significant bits of the scale product. The partial
  // products split the scale significand in two bytes, as cit_fp32_mul splits its operand.
  localparam int unsigned TERM_PROD_W = SLOT_SUM_W + SCALE_MANT_W;
  localparam int unsigned TERM_PART_W = SLOT_SUM_W + BF16_MANT_W;

  typedef struct packed {
    logic                        sign;
    special_e                    special;
    logic signed [EXP_SUM_W-1:0] exp_sum;
    logic [TERM_PART_W-1:0]      part_low;
    logic [TERM_PART_W-1:0]      part_high;
  } term_partial_t;

  term_partial_t term_partial_s5[NUM_GROUPS];
  term_partial_t term_partial_s6[NUM_GROUPS];
  fp32_t         term_s6[NUM_GROUPS];
  fp32_t         term_s7[NUM_GROUPS];
  logic          term_enable;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      fp32_t                   scale;
      logic                    scale_zero;
      logic                    scale_inf;
      logic                    scale_nan;
      logic [SCALE_MANT_W-1:0] scale_significand;
      scale = scale_product_s5[group];
      scale_zero = scale[30:23] == '0;
      scale_inf = (scale[30:23] == 8'hFF) && (scale[22:0] == '0);
      scale_nan = (scale[30:23] == 8'hFF) && (scale[22:0] != '0);
      scale_significand = {1'b1, scale[22-:(SCALE_MANT_W-1)]};
      term_partial_s5[group].sign = slot_float_s5[group].sign ^ scale[31];
      if (scale_nan || (scale_inf && slot_float_s5[group].zero)) begin
        term_partial_s5[group].special = SPECIAL_NAN;
      end else if (scale_inf) begin
        term_partial_s5[group].special = SPECIAL_INF;
      end else if (scale_zero || slot_float_s5[group].zero) begin
        term_partial_s5[group].special = SPECIAL_ZERO;
      end else begin
        term_partial_s5[group].special = SPECIAL_NONE;
      end
      term_partial_s5[group].exp_sum = EXP_SUM_W'(slot_float_s5[group].exponent) +
          EXP_SUM_W'(scale[30:23]) - EXP_SUM_W'(FP32_BIAS);
      term_partial_s5[group].part_low = TERM_PART_W'(slot_float_s5[group].significand) *
          TERM_PART_W'(scale_significand[BF16_MANT_W-1:0]);
      term_partial_s5[group].part_high = TERM_PART_W'(slot_float_s5[group].significand) *
          TERM_PART_W'(scale_significand[SCALE_MANT_W-1:BF16_MANT_W]);
    end
  end

  assign term_enable = control_q[5].valid || control_q[6].valid;

  always_ff @(posedge clk) begin
    if (term_enable) begin
      term_partial_s6 <= term_partial_s5;
    end
  end

  // Sum, normalize and round to nearest even, with the limits of mul
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [   TERM_PROD_W-1:0] sum;
      logic [FP32_PRODUCT_W-1:0] product;
      sum = TERM_PROD_W'(term_partial_s6[group].part_low) +
          (TERM_PROD_W'(term_partial_s6[group].part_high) << BF16_MANT_W);
      product = {sum, (FP32_PRODUCT_W - TERM_PROD_W)'(0)};
      term_s6[group] = fp32_round_product(
        term_partial_s6[group].sign,
        term_partial_s6[group].special == SPECIAL_NAN,
        term_partial_s6[group].special == SPECIAL_INF,
        term_partial_s6[group].special == SPECIAL_ZERO,
        term_partial_s6[group].exp_sum,
        product
      );
    end
  end

  always_ff @(posedge clk) begin
    if (term_enable) begin
      term_s7 <= term_s6;
    end
  end

  // MIDDLE RETURN
  logic [DPU_GROUPS-1:0][31:0] term_pack_s7;
  logic [DPU_GROUPS-1:0][31:0] value_pack_s9;
  fp32_t value_s9[NUM_GROUPS];
  logic u_enable;
  logic w_enable;
  logic sum_enable;

  assign u_enable = (control_q[3].valid && control_q[3].op_pv) ||
      (control_q[4].valid && control_q[4].op_pv);
  assign w_enable = (control_q[5].valid && control_q[5].op_pv) ||
      (control_q[6].valid && control_q[6].op_pv);
  assign sum_enable = control_q[7].valid || control_q[8].valid;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      term_pack_s7[group] = term_s7[group];
      value_s9[group] = value_pack_s9[group];
    end
  end

  cit_fmcu_mid u_mid (
      .clk(clk),
      .rst_n(rst_n),
      .u_enable(u_enable),
      .w_enable(w_enable),
      .sum_enable(sum_enable),
      .op_pv_s9(control_q[9].op_pv),
      .code_sums_s3(row_sums_s3),
      .row_scales_s3(row_scales_s3),
      .mids_s5(beat_mids_s5),
      .term_s7(term_pack_s7),
      .value_s9(value_pack_s9)
  );

  // GROUP ADDER TREE
  // First level: adder A takes values 0 and 1 (0 and 2 for a 128-wide QK row at width 64),
  // adder B takes values 2 and 3.
  fp32_t first_a_in_s9;
  fp32_t first_a_s11;
  fp32_t first_b_s11;
  fp32_t second_s13;
  logic  first_enable;
  logic  second_enable;
  logic  pair_64_s9;

  assign pair_64_s9 = (control_q[9].width == WIDTH_64) && !control_q[9].op_pv &&
      control_q[9].head_dim_128;
  assign first_a_in_s9 = pair_64_s9 ? value_s9[2] : value_s9[1];
  assign first_enable = control_q[9].valid || control_q[10].valid;
  assign second_enable = control_q[11].valid || control_q[12].valid;

  cit_fp32_add u_first_a (
      .clk(clk),
      .rst_n(rst_n),
      .en(first_enable),
      .a(value_s9[0]),
      .b(first_a_in_s9),
      .y(first_a_s11)
  );

  cit_fp32_add u_first_b (
      .clk(clk),
      .rst_n(rst_n),
      .en(first_enable),
      .a(value_s9[2]),
      .b(value_s9[3]),
      .y(first_b_s11)
  );

  cit_fp32_add u_second (
      .clk(clk),
      .rst_n(rst_n),
      .en(second_enable),
      .a(first_a_s11),
      .b(first_b_s11),
      .y(second_s13)
  );

  // BYPASS DELAYS
  // Each two-flop delay advances with the adder it runs beside, so the two stay aligned.
  fp32_t value_0_s10;
  fp32_t value_2_s10;
  fp32_t value_0_s11;
  fp32_t value_2_s11;
  fp32_t value_0_s12;
  fp32_t value_2_s12;
  fp32_t value_0_s13;
  fp32_t value_2_s13;
  fp32_t first_a_s12;
  fp32_t first_b_s12;
  fp32_t first_a_s13;
  fp32_t first_b_s13;

  always_ff @(posedge clk) begin
    if (first_enable) begin
      value_0_s10 <= value_s9[0];
      value_2_s10 <= value_s9[2];
      value_0_s11 <= value_0_s10;
      value_2_s11 <= value_2_s10;
    end
    if (second_enable) begin
      value_0_s12 <= value_0_s11;
      value_2_s12 <= value_2_s11;
      first_a_s12 <= first_a_s11;
      first_b_s12 <= first_b_s11;
      value_0_s13 <= value_0_s12;
      value_2_s13 <= value_2_s12;
      first_a_s13 <= first_a_s12;
      first_b_s13 <= first_b_s12;
    end
  end

  // RESULT SELECT
  logic [1:0][31:0] value_s13;

  always_comb begin
    if (!control_q[13].op_pv && control_q[13].head_dim_128) begin
      unique case (control_q[13].width)
        WIDTH_32: value_s13[0] = second_s13;
        WIDTH_64: value_s13[0] = first_a_s13;
        default:  value_s13[0] = value_0_s13;
      endcase
      value_s13[1] = FP32_ZERO;
    end else if (control_q[13].width == WIDTH_32) begin
      value_s13[0] = first_a_s13;
      value_s13[1] = first_b_s13;
    end else begin
      value_s13[0] = value_0_s13;
      value_s13[1] = value_2_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (control_q[13].valid) begin
      value_s14 <= value_s13;
    end
  end

endmodule
