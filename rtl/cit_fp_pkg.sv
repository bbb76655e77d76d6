// Combinational FP32 and BF16 helpers shared by the datapath units.
package cit_fp_pkg;

  // Helpers take whole words and read only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */

  import cit_pkg::*;

  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_FRAC_W = 23;
  localparam int unsigned FP32_MANT_W = FP32_FRAC_W + 1;  // with the hidden bit
  localparam int unsigned FP32_BIAS = 127;
  localparam logic [FP32_EXP_W-1:0] FP32_EXP_MAX = 8'hFF;
  localparam bf16_t BF16_QNAN = 16'h7FC0;

  localparam int unsigned INT_IN_W = 25;  // signed integer input of fp32_from_int
  localparam int unsigned RINT_W = 32;  // signed result of fp32_rint

  typedef logic signed [INT_IN_W-1:0] fp_int_in_t;
  typedef logic signed [RINT_W-1:0] fp_rint_t;

  // FIELD ACCESS
  function automatic logic fp32_sign(fp32_t x);
    return x[31];
  endfunction

  function automatic logic [FP32_EXP_W-1:0] fp32_exp(fp32_t x);
    return x[30:23];
  endfunction

  function automatic logic [FP32_FRAC_W-1:0] fp32_frac(fp32_t x);
    return x[22:0];
  endfunction

  function automatic logic fp32_is_nonfinite(fp32_t x);
    return x[30:23] == FP32_EXP_MAX;
  endfunction

  function automatic logic fp32_is_nan(fp32_t x);
    return (x[30:23] == FP32_EXP_MAX) && (x[22:0] != '0);
  endfunction

  function automatic logic fp32_is_inf(fp32_t x);
    return (x[30:23] == FP32_EXP_MAX) && (x[22:0] == '0);
  endfunction

  // Subnormals count as zero everywhere
  function automatic logic fp32_is_zero(fp32_t x);
    return x[30:23] == '0;
  endfunction

  function automatic logic bf16_is_nonfinite(bf16_t x);
    return x[14:7] == FP32_EXP_MAX;
  endfunction

  function automatic fp32_t fp32_abs(fp32_t x);
    return {1'b0, x[30:0]};
  endfunction

  // ORDER
  // Sign-magnitude order as integers, so -0 sorts below +0.
  function automatic logic [31:0] fp32_order_key(fp32_t x);
    return x[31] ? ~x : {1'b1, x[30:0]};
  endfunction

  function automatic logic fp32_lt(fp32_t a, fp32_t b);
    return fp32_order_key(a) < fp32_order_key(b);
  endfunction

  function automatic fp32_t fp32_max(fp32_t a, fp32_t b);
    return fp32_lt(a, b) ? b : a;
  endfunction

  // FORMAT CONVERSION
  function automatic fp32_t bf16_to_fp32(bf16_t x);
    return {x, 16'h0000};
  endfunction

  function automatic bf16_t fp32_to_bf16(fp32_t x);
    logic [31:0] rounded;
    if (fp32_is_nan(x)) begin
      return BF16_QNAN;
    end
    rounded = x + 32'h0000_7FFF + {31'd0, x[16]};
    return rounded[31:16];
  endfunction

  // Leading zeros of a 32-bit word, 32 for zero
  function automatic logic [5:0] count_leading_zeros32(logic [31:0] value);
    logic [31:0] shifted;
    logic [ 5:0] count;
    shifted = value;
    count   = '0;
    if (shifted[31:16] == '0) begin
      count[4] = 1'b1;
      shifted  = shifted << 16;
    end
    if (shifted[31:24] == '0) begin
      count[3] = 1'b1;
      shifted  = shifted << 8;
    end
    if (shifted[31:28] == '0) begin
      count[2] = 1'b1;
      shifted  = shifted << 4;
    end
    if (shifted[31:30] == '0) begin
      count[1] = 1'b1;
      shifted  = shifted << 2;
    end
    if (shifted[31] == 1'b0) begin
      count[0] = 1'b1;
      shifted  = shifted << 1;
    end
    if (shifted[31] == 1'b0) begin
      count = 6'd32;
    end
    return count;
  endfunction

  // Exact for every input; the largest magnitude is 2^24
  function automatic fp32_t fp32_from_int(fp_int_in_t value);
    logic                  sign;
    logic [  INT_IN_W-1:0] magnitude;
    logic [          31:0] aligned;
    logic [           5:0] zeros;
    logic [FP32_EXP_W-1:0] exponent;
    sign      = value[INT_IN_W-1];
    magnitude = sign ? INT_IN_W'(-value) : INT_IN_W'(value);
    if (magnitude == '0) begin
      return FP32_ZERO;
    end
    zeros    = count_leading_zeros32({magnitude, 7'd0});
    aligned  = {magnitude, 7'd0} << zeros;
    exponent = FP32_EXP_W'(FP32_BIAS + INT_IN_W - 1) - FP32_EXP_W'(zeros);
    return {sign, exponent, aligned[30:8]};
  endfunction

  // Round to the nearest integer, ties to even, saturating at the signed range
  function automatic fp_rint_t fp32_rint(fp32_t x);
    logic [ FP32_EXP_W-1:0] exponent;
    logic [FP32_MANT_W-1:0] mantissa;
    logic [            7:0] right_shift;
    logic [            7:0] left_shift;
    logic [           48:0] shifted;
    logic [     RINT_W-1:0] magnitude;
    logic                   guard;
    logic                   sticky;
    exponent = x[30:23];
    mantissa = {1'b1, x[22:0]};
    if (fp32_is_nan(x)) begin
      return '0;
    end
    // |x| >= 2^31
    if (exponent >= 8'(FP32_BIAS + RINT_W - 1)) begin
      return x[31] ? {1'b1, {(RINT_W - 1) {1'b0}}} : {1'b0, {(RINT_W - 1) {1'b1}}};
    end
    // |x| < 0.5, subnormals included
    if (exponent < 8'(FP32_BIAS - 1)) begin
      return '0;
    end
    if (exponent >= 8'(FP32_BIAS + FP32_FRAC_W)) begin
      left_shift = exponent - 8'(FP32_BIAS + FP32_FRAC_W);
      magnitude  = RINT_W'(mantissa) << left_shift;
    end else begin
      right_shift = 8'(FP32_BIAS + FP32_FRAC_W) - exponent;  // 1..24
      shifted = {mantissa, 25'd0} >> right_shift;
      guard = shifted[24];
      sticky = shifted[23:0] != '0;
      magnitude = RINT_W'(shifted[48:25]) + RINT_W'(guard && (sticky || shifted[25]));
    end
    return x[31] ? -fp_rint_t'(magnitude) : fp_rint_t'(magnitude);
  endfunction

  // Magnitude of a quantizer code, rounded to nearest, ties to even. Codes never exceed 127 in
  // magnitude, so the rounding works on a 9-bit magnitude that saturates at 256 and above,
  // which the callers' clamp treats like any value above their format maximum.
  localparam int unsigned QUANT_MAG_W = 9;

  function automatic logic [QUANT_MAG_W-1:0] quant_round_magnitude(fp32_t value);
    logic [ 7:0] exponent;
    logic [23:0] mantissa;
    logic [ 4:0] shift;  // 150 - exponent, 16..24
    logic [23:0] kept;
    logic [23:0] dropped_mask;
    logic        guard;
    logic        sticky;
    exponent = value[30:23];
    mantissa = {1'b1, value[22:0]};
    // |x| < 0.5
    if (exponent < 8'd126) begin
      return '0;
    end
    // |x| >= 256
    if (exponent >= 8'd135) begin
      return '1;
    end
    shift = 5'(8'd150 - exponent);
    kept = mantissa >> shift;
    guard = mantissa[shift-1];
    dropped_mask = (24'd1 << (shift - 5'd1)) - 24'd1;
    sticky = (mantissa & dropped_mask) != '0;
    return QUANT_MAG_W'(kept) + QUANT_MAG_W'(guard && (sticky || kept[0]));
  endfunction

  // PRODUCT ROUNDING
  // A product significand, left-aligned with its leading one at bit 47 or 46, rounded to
  // nearest even with the limits of mul. The flags are the operands' special cases, at most one
  // set. A result whose normalized exponent is below 1 is zero before any rounding.
  localparam int unsigned FP32_PRODUCT_W = 2 * FP32_MANT_W;
  localparam int unsigned FP32_PRODUCT_EXP_W = 10;  // signed biased exponent sum of the operands

  function automatic fp32_t fp32_round_product(
      logic sign, logic is_nan, logic is_inf, logic is_zero,
      logic signed [FP32_PRODUCT_EXP_W-1:0] exp_sum, logic [FP32_PRODUCT_W-1:0] product);
    logic                                 carry;
    logic        [       FP32_MANT_W-1:0] mantissa;
    logic                                 guard;
    logic                                 sticky;
    logic        [         FP32_MANT_W:0] rounded;
    logic signed [FP32_PRODUCT_EXP_W-1:0] exp_norm;
    logic signed [FP32_PRODUCT_EXP_W-1:0] exp_final;
    carry = product[FP32_PRODUCT_W-1];
    if (carry) begin
      mantissa = product[FP32_PRODUCT_W-1-:FP32_MANT_W];
      guard = product[FP32_PRODUCT_W-FP32_MANT_W-1];
      sticky = product[FP32_PRODUCT_W-FP32_MANT_W-2:0] != '0;
    end else begin
      mantissa = product[FP32_PRODUCT_W-2-:FP32_MANT_W];
      guard = product[FP32_PRODUCT_W-FP32_MANT_W-2];
      sticky = product[FP32_PRODUCT_W-FP32_MANT_W-3:0] != '0;
    end
    rounded   = {1'b0, mantissa} + (FP32_MANT_W + 1)'(guard && (sticky || mantissa[0]));
    exp_norm  = exp_sum + FP32_PRODUCT_EXP_W'(carry);
    exp_final = exp_norm + FP32_PRODUCT_EXP_W'(rounded[FP32_MANT_W]);
    if (is_nan) begin
      return FP32_QNAN;
    end
    if (is_inf) begin
      return {sign, FP32_EXP_MAX, FP32_FRAC_W'(0)};
    end
    if (is_zero || (exp_norm < FP32_PRODUCT_EXP_W'(1))) begin
      return {sign, 31'd0};
    end
    if (exp_final >= FP32_PRODUCT_EXP_W'(255)) begin
      return {sign, FP32_EXP_MAX, FP32_FRAC_W'(0)};
    end
    return {sign, exp_final[FP32_EXP_W-1:0], rounded[FP32_FRAC_W-1:0]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
