// V middle return of the four PV group terms of one DPU, add(t, mul(u, mid)).
module cit_fmcu_mid
  import cit_pkg::*;
  import cit_fp_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    u_enable,       // stages 3 and 4 hold PV
    input  logic                                    w_enable,       // stages 5 and 6 hold PV
    input  logic                                    sum_enable,     // stages 7 and 8 hold a beat
    input  logic                                    op_pv_s9,
    input  logic [DPU_GROUPS-1:0][P_CODE_SUM_W-1:0] code_sums_s3,
    input  logic [DPU_GROUPS-1:0][            15:0] row_scales_s3,
    input  logic [DPU_GROUPS-1:0][            15:0] mids_s5,
    input  logic [DPU_GROUPS-1:0][            31:0] term_s7,
    output logic [DPU_GROUPS-1:0][            31:0] value_s9
);

  localparam int unsigned BF16_MANT_W = 8;
  localparam int unsigned U_MANT_W = P_CODE_SUM_W + BF16_MANT_W;
  localparam int unsigned W_PROD_W = U_MANT_W + BF16_MANT_W;
  localparam int unsigned EXP_SUM_W = 10;  // signed biased exponent of a product

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_ZERO = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_NAN  = 2'd3
  } special_e;

  typedef struct packed {
    logic                sign;
    special_e            special;
    logic [7:0]          exponent;
    logic [U_MANT_W-1:0] product;   // c times the significand of sp, not normalized
  } u_partial_t;

  // u keeps its 22 significant bits with the leading one at the top.
  typedef struct packed {
    logic                sign;
    special_e            special;
    logic [7:0]          exponent;
    logic [U_MANT_W-1:0] significand;
  } u_float_t;

  typedef struct packed {
    logic                        sign;
    special_e                    special;
    logic signed [EXP_SUM_W-1:0] exp_sum;
    logic [W_PROD_W-1:0]         product;
  } w_partial_t;

  // U MULTIPLIER
  // mul(i2f(c), sp) has at most 22 significant bits, so it is exact and only normalizes.
  u_partial_t u_partial_s3[DPU_GROUPS];
  u_partial_t u_partial_s4[DPU_GROUPS];
  u_float_t   u_s4        [DPU_GROUPS];
  u_float_t   u_s5        [DPU_GROUPS];

  always_comb begin
    for (int group = 0; group < DPU_GROUPS; group++) begin
      bf16_t scale;
      logic  scale_zero;
      logic  scale_inf;
      logic  scale_nan;
      logic  sum_zero;
      scale = row_scales_s3[group];
      scale_zero = fp32_is_zero(bf16_to_fp32(scale));
      scale_inf = fp32_is_inf(bf16_to_fp32(scale));
      scale_nan = fp32_is_nan(bf16_to_fp32(scale));
      sum_zero = code_sums_s3[group] == '0;
      u_partial_s3[group].sign = scale[15];
      if (scale_nan || (scale_inf && sum_zero)) begin
        u_partial_s3[group].special = SPECIAL_NAN;
      end else if (scale_inf) begin
        u_partial_s3[group].special = SPECIAL_INF;
      end else if (scale_zero || sum_zero) begin
        u_partial_s3[group].special = SPECIAL_ZERO;
      end else begin
        u_partial_s3[group].special = SPECIAL_NONE;
      end
      u_partial_s3[group].exponent = scale[14:7];
      u_partial_s3[group].product  = U_MANT_W'(code_sums_s3[group]) * U_MANT_W'({1'b1, scale[6:0]});
    end
  end

  always_ff @(posedge clk) begin
    if (u_enable) begin
      u_partial_s4 <= u_partial_s3;
    end
  end

  // A product with its leading one at bit p has the biased exponent of sp plus p - 7.
  always_comb begin
    for (int group = 0; group < DPU_GROUPS; group++) begin
      logic        [          5:0] zeros;
      logic signed [EXP_SUM_W-1:0] exponent;
      zeros = count_leading_zeros32({u_partial_s4[group].product, (32 - U_MANT_W)'(0)});
      exponent = EXP_SUM_W'(u_partial_s4[group].exponent) + EXP_SUM_W'(U_MANT_W - BF16_MANT_W) -
          EXP_SUM_W'(zeros);
      u_s4[group].sign = u_partial_s4[group].sign;
      u_s4[group].exponent = exponent[7:0];
      u_s4[group].significand = u_partial_s4[group].product << zeros[4:0];
      u_s4[group].special = u_partial_s4[group].special;
      if (u_partial_s4[group].special == SPECIAL_NONE) begin
        if (exponent < EXP_SUM_W'(1)) begin
          u_s4[group].special = SPECIAL_ZERO;
        end else if (exponent >= EXP_SUM_W'(255)) begin
          u_s4[group].special = SPECIAL_INF;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_enable) begin
      u_s5 <= u_s4;
    end
  end

  // W MULTIPLIER
  w_partial_t w_partial_s5[DPU_GROUPS];
  w_partial_t w_partial_s6[DPU_GROUPS];
  fp32_t      w_s6        [DPU_GROUPS];
  fp32_t      w_s7        [DPU_GROUPS];

  always_comb begin
    for (int group = 0; group < DPU_GROUPS; group++) begin
      bf16_t mid;
      logic  mid_zero;
      logic  mid_inf;
      logic  mid_nan;
      logic  u_zero;
      logic  u_inf;
      logic  u_nan;
      mid = mids_s5[group];
      mid_zero = fp32_is_zero(bf16_to_fp32(mid));
      mid_inf = fp32_is_inf(bf16_to_fp32(mid));
      mid_nan = fp32_is_nan(bf16_to_fp32(mid));
      u_zero = u_s5[group].special == SPECIAL_ZERO;
      u_inf = u_s5[group].special == SPECIAL_INF;
      u_nan = u_s5[group].special == SPECIAL_NAN;
      w_partial_s5[group].sign = u_s5[group].sign ^ mid[15];
      if (u_nan || mid_nan || (u_inf && mid_zero) || (u_zero && mid_inf)) begin
        w_partial_s5[group].special = SPECIAL_NAN;
      end else if (u_inf || mid_inf) begin
        w_partial_s5[group].special = SPECIAL_INF;
      end else if (u_zero || mid_zero) begin
        w_partial_s5[group].special = SPECIAL_ZERO;
      end else begin
        w_partial_s5[group].special = SPECIAL_NONE;
      end
      w_partial_s5[group].exp_sum = EXP_SUM_W'(u_s5[group].exponent) + EXP_SUM_W'(mid[14:7]) -
          EXP_SUM_W'(FP32_BIAS);
      w_partial_s5[group].product = W_PROD_W'(u_s5[group].significand) *
          W_PROD_W'({1'b1, mid[6:0]});
    end
  end

  always_ff @(posedge clk) begin
    if (w_enable) begin
      w_partial_s6 <= w_partial_s5;
    end
  end

  // Normalize and round to nearest even, with the limits of mul
  always_comb begin
    for (int group = 0; group < DPU_GROUPS; group++) begin
      logic [FP32_PRODUCT_W-1:0] product;
      product = {w_partial_s6[group].product, (FP32_PRODUCT_W - W_PROD_W)'(0)};
      w_s6[group] = fp32_round_product(
        w_partial_s6[group].sign,
        w_partial_s6[group].special == SPECIAL_NAN,
        w_partial_s6[group].special == SPECIAL_INF,
        w_partial_s6[group].special == SPECIAL_ZERO,
        w_partial_s6[group].exp_sum,
        product
      );
    end
  end

  always_ff @(posedge clk) begin
    if (w_enable) begin
      w_s7 <= w_s6;
    end
  end

  // TERM SUM
  // QK takes the delay beside the adder, because add(-0, +0) would turn a -0 score into +0.
  fp32_t sum_s9 [DPU_GROUPS];
  fp32_t term_s8[DPU_GROUPS];
  fp32_t term_s9[DPU_GROUPS];

  for (genvar group = 0; group < DPU_GROUPS; group++) begin : g_sum
    cit_fp32_add u_sum (
        .clk(clk),
        .rst_n(rst_n),
        .en(sum_enable),
        .a(term_s7[group]),
        .b(w_s7[group]),
        .y(sum_s9[group])
    );

    always_ff @(posedge clk) begin
      if (sum_enable) begin
        term_s8[group] <= term_s7[group];
        term_s9[group] <= term_s8[group];
      end
    end

    assign value_s9[group] = op_pv_s9 ? sum_s9[group] : term_s9[group];
  end

endmodule
