#include <cmath>
#include <cstdio>
#include <cstring>

#include "cit_numerics.h"

using namespace cit;

static int failures = 0;

static void expect(const char* what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  std::printf("FAIL %s: seen 0x%llx expected 0x%llx\n", what, (unsigned long long)seen,
              (unsigned long long)expected);
  ++failures;
}

static double value_of(uint32_t x) {
  float f;
  std::memcpy(&f, &x, sizeof f);
  return f;
}

static uint32_t bits_of(float f) {
  uint32_t x;
  std::memcpy(&x, &f, sizeof x);
  return x;
}

// PRIMITIVE EDGE CASES
static void test_primitives() {
  expect("mul 1*1", fp_mul(kFp32One, kFp32One), kFp32One);
  expect("mul 0*inf", fp_mul(0, kFp32PosInf), kFp32Nan);
  expect("mul -0*inf", fp_mul(0x80000000u, kFp32PosInf), kFp32Nan);
  expect("mul sub*1", fp_mul(0x00000001u, kFp32One), 0);
  expect("mul -sub*1", fp_mul(0x80400000u, kFp32One), 0x80000000u);
  expect("mul sub*inf", fp_mul(0x00400000u, kFp32PosInf), kFp32Nan);
  expect("mul tiny", fp_mul(0x00800000u, 0x3F000000u), 0);          // 2^-127
  expect("mul -tiny", fp_mul(0x80800000u, 0x3F000000u), 0x80000000u);
  // exact product just below 2^-126 that would round up to it
  expect("mul below min", fp_mul(0x00FFFFFFu, 0x3F000000u), 0);
  expect("mul at min", fp_mul(0x01000000u, 0x3F000000u), 0x00800000u);
  expect("mul overflow", fp_mul(0x7F7FFFFFu, 0x40000000u), kFp32PosInf);
  expect("mul -overflow", fp_mul(0xFF7FFFFFu, 0x40000000u), kFp32NegInf);
  expect("mul nan", fp_mul(0x7F800001u, kFp32One), kFp32Nan);
  expect("add x-x", fp_add(0x3F812345u, 0xBF812345u), 0);
  expect("add -0-0", fp_add(0x80000000u, 0x80000000u), 0x80000000u);
  expect("add +0-0", fp_add(0x00000000u, 0x80000000u), 0);
  expect("add -sub -0", fp_add(0x80000010u, 0x80000000u), 0x80000000u);
  expect("add inf-inf", fp_add(kFp32PosInf, kFp32NegInf), kFp32Nan);
  expect("add inf+1", fp_add(kFp32PosInf, kFp32One), kFp32PosInf);
  expect("add tiny diff", fp_add(0x00C00000u, 0x80800000u), 0);  // 2^-127 exact
  expect("add -tiny diff", fp_add(0x80C00000u, 0x00800000u), 0x80000000u);
  expect("add tie even", fp_add(0x4B800000u, 0x3F800000u), 0x4B800000u);  // 2^24 + 1
  expect("add tie odd", fp_add(0x4B800001u, 0x3F800000u), 0x4B800002u);
  expect("sub", fp_sub(kFp32Two, kFp32One), kFp32One);
  expect("i2f", fp_i2f(-3), 0xC0400000u);
  expect("i2f 0", fp_i2f(0), 0);
  expect("bf16 tie even", fp_bf16(0x3F808000u), 0x3F80u);
  expect("bf16 tie odd", fp_bf16(0x3F818000u), 0x3F82u);
  expect("bf16 up", fp_bf16(0x3F808001u), 0x3F81u);
  expect("bf16 carry inf", fp_bf16(0x7F7FFFFFu), 0x7F80u);
  expect("bf16 nan", fp_bf16(0xFFC12345u), 0x7FC0u);
  expect("rint 2.5", (uint64_t)fp_rint(0x40200000u), 2);
  expect("rint 3.5", (uint64_t)fp_rint(0x40600000u), 4);
  expect("rint -2.5", (uint64_t)fp_rint(0xC0200000u), (uint64_t)(int64_t)-2);
  expect("less -0 +0", fp_less(0x80000000u, 0), 1);
  expect("less -1 -2", fp_less(0xBF800000u, 0xC0000000u), 0);
  expect("max -inf x", fp_max(kFp32NegInf, 0xC2000000u), 0xC2000000u);
}

// RECIPROCAL
static void test_recip() {
  expect("recip 1", fp_recip(kFp32One), kFp32One);
  expect("recip 2", fp_recip(kFp32Two), 0x3F000000u);
  expect("recip 0", fp_recip(0), kFp32PosInf);
  expect("recip inf", fp_recip(kFp32PosInf), 0);
  expect("recip huge", fp_recip(0x7F000001u), 0);  // seed exponent 0
  expect("recip 2^127", fp_recip(0x7F000000u), 0);  // seed exponent 0
  expect("recip 2^126", fp_recip(0x7E800000u), 0x00800000u);
  expect("table 1", recip_table(1), (uint32_t)std::lround(2147483648.0 / 129) - 0x800000u);

  // two Newton steps from a 7-bit seed leave at most a few ulp
  double worst = 0;
  for (uint32_t x = 0x3F800000u; x < 0x40000000u; x += 0x111u) {
    const double exact = 1.0 / value_of(x);
    const double error = std::fabs(value_of(fp_recip(x)) - exact) / exact;
    if (error > worst) worst = error;
  }
  if (worst > 4.0 * std::ldexp(1.0, -24)) {
    std::printf("FAIL recip error %.3g\n", worst);
    ++failures;
  }
}

// EXPONENTIAL
static void test_exp() {
  const uint32_t alpha = exp_alpha(kFp32One);
  expect("E(0)", fp_exp(0, alpha, true, kZeroThresholdReset), kFp32One);
  expect("E(0) no skip", fp_exp(0, alpha, false, 0), kFp32One);
  expect("E(-inf)", fp_exp(kFp32NegInf, alpha, true, kZeroThresholdReset), 0);
  expect("E(-200)", fp_exp(0xC3480000u, alpha, false, 0), 0);
  expect("E skip", fp_exp(0xBA800000u, alpha, true, kZeroThresholdReset), kFp32One);
  expect("E thr 0", fp_exp(0x80000000u, alpha, true, 0) == kFp32One, 1);
  expect("E(nan)", fp_exp(kFp32Nan, alpha, true, 0x7FFFFFFFu), kFp32Nan);
  expect("E negative scale", fp_exp(0xC3480000u, exp_alpha(0xBF800000u), false, 0), kFp32PosInf);

  // exp error over every BF16 argument in [-64, 0] (target 4)
  double worst = 0;
  for (uint32_t b = 0x8000u; b <= 0xC280u; ++b) {
    const uint32_t t = bf16_widen(static_cast<uint16_t>(b));
    if ((t & 0x7F800000u) == 0 && (t & 0x7FFFFFu) != 0) continue;
    const double exact = std::exp(value_of(t));
    if (exact < std::ldexp(1.0, -126)) continue;
    const double seen = value_of(fp_exp(t, alpha, true, kZeroThresholdReset));
    const double error = std::fabs(seen - exact) / exact;
    if (error > worst) worst = error;
  }
  std::printf("exp worst relative error over BF16 [-64, 0]: %.4f%%\n", 100 * worst);
  if (worst > 0.005) {
    std::printf("FAIL exp error above 0.5%%\n");
    ++failures;
  }
}

// QUANTIZATION AND STATE
static void test_quant() {
  uint32_t x[64];
  int32_t q[64];
  for (int i = 0; i < 32; ++i) x[i] = bits_of(0.75f);
  uint16_t scale = quantize_group(kQuantQ, x, nullptr, 32, q);
  expect("equal scale", scale, fp_bf16(fp_mul(bits_of(0.75f), 0x3E124925u)));
  for (int i = 0; i < 32; ++i) expect("equal code", (uint64_t)q[i], 7);
  for (int i = 0; i < 32; ++i) x[i] = 0;
  scale = quantize_group(kQuantK, x, nullptr, 32, q);
  expect("zero scale", scale, 0);
  uint16_t raw[4] = {0x7F80u, 0x3F80u, 0xBF80u, 0x0001u};
  bool nonfinite = false;
  scale = quantize_group_bf16(kQuantK, raw, nullptr, 4, q, &nonfinite);
  expect("nonfinite flag", nonfinite, 1);
  expect("nonfinite code", (uint64_t)q[0], 0);
  expect("k code", (uint64_t)q[1], 127);
  expect("k code neg", (uint64_t)q[2], (uint64_t)(int64_t)-127);
  uint8_t valid[4] = {1, 1, 0, 1};
  raw[0] = 0x3F80u;
  raw[2] = 0x7FC0u;
  nonfinite = false;
  quantize_group_bf16(kQuantV, raw, valid, 4, q, &nonfinite);
  expect("masked nonfinite", nonfinite, 0);

  // a row of equal scores gives p = 1 everywhere
  uint32_t s[64], p[64], r;
  uint8_t all[64];
  for (int k = 0; k < 64; ++k) {
    s[k] = bits_of(3.0f);
    all[k] = 1;
  }
  RowState state{};
  softmax_tile(&state, true, s, all, exp_alpha(kFp32One), true, kZeroThresholdReset, p, &r);
  expect("l first", state.l, bits_of(64.0f));
  expect("m first", state.m, bits_of(3.0f));
  s[5] = bits_of(5.0f);
  softmax_tile(&state, false, s, all, exp_alpha(kFp32One), true, kZeroThresholdReset, p, &r);
  expect("m jump", state.m, bits_of(5.0f));
  expect("p max", p[5], kFp32One);
  if (!(value_of(r) > 0.13 && value_of(r) < 0.14)) {
    std::printf("FAIL r %g\n", value_of(r));
    ++failures;
  }
  expect("output", output_normalize(bits_of(3.0f), bits_of(2.0f)), 0x3FC0u);
}

// ROTATION OF Q AND K
static int parity(int x) { return __builtin_popcount(x) & 1; }

static void rotate_row(const uint16_t* x, const uint8_t* valid, int d, int shift, uint16_t* y,
                       bool* nonfinite) {
  if (d == 128) {
    rotate_head(x, valid, 128, shift, y, nonfinite);
    return;
  }
  rotate_head(x, valid, 64, shift, y, nonfinite);
  rotate_head(x + 64, valid ? valid + 64 : nullptr, 64, shift, y + 64, nonfinite);
}

static void test_rotation_rows() {
  expect("shift q 128", rotation_shift(kQuantQ, 128), 3);
  expect("shift q 64", rotation_shift(kQuantQ, 64), 3);
  expect("shift k 64", rotation_shift(kQuantK, 64), 3);
  expect("shift k 128", rotation_shift(kQuantK, 128), 4);

  uint16_t x[128], y[128];
  uint8_t valid[128];
  int32_t q[128];
  bool nonfinite = false;

  // all-zero row and a row past the tensor end
  for (int l = 0; l < 128; ++l) {
    x[l] = 0;
    valid[l] = 1;
  }
  rotate_head(x, valid, 128, 3, y, &nonfinite);
  for (int l = 0; l < 128; ++l) expect("zero row", y[l], 0);
  for (int l = 0; l < 128; ++l) {
    x[l] = l == 9 ? 0x7F80u : 0x4123u;
    valid[l] = 0;
  }
  rotate_head(x, valid, 128, 3, y, &nonfinite);
  for (int l = 0; l < 128; ++l) expect("masked row", y[l], 0);
  expect("masked row flag", nonfinite, 0);

  // lane 5 = 2^100, every other lane 1.0
  for (int l = 0; l < 128; ++l) x[l] = l == 5 ? 0x7180u : 0x3F80u;
  rotate_head(x, nullptr, 128, 3, y, &nonfinite);
  for (int l = 0; l < 128; ++l) expect("huge lane", y[l], parity(l & 5) ? 0xF000u : 0x7000u);
  expect("huge lane flag", nonfinite, 0);
  for (int group = 32; group <= 128; group *= 2) {
    for (int first = 0; first < 128; first += group) {
      quantize_group_bf16(kQuantQ, y + first, nullptr, group, q, &nonfinite);
      for (int l = 0; l < group; ++l)
        expect("huge lane code", (uint64_t)q[l], (uint64_t)(int64_t)(parity((first + l) & 5) ? -7 : 7));
    }
  }

  // lane 3 = +inf, lane 4 = 3.0
  for (int l = 0; l < 128; ++l) x[l] = 0;
  x[3] = 0x7F80u;
  x[4] = 0x4040u;
  rotate_head(x, nullptr, 128, 3, y, &nonfinite);
  for (int l = 0; l < 128; ++l) expect("inf lane", y[l], parity(l & 4) ? 0xBEC0u : 0x3EC0u);
  expect("inf lane flag", nonfinite, 1);

  // every lane 3.0e38: lane 0 overflows, the others cancel
  nonfinite = false;
  for (int l = 0; l < 128; ++l) x[l] = 0x7F62u;
  rotate_head(x, nullptr, 128, 3, y, &nonfinite);
  for (int l = 0; l < 128; ++l) expect("overflow row", y[l], 0);
  expect("overflow row flag", nonfinite, 1);
  expect("overflow row scale", quantize_group_bf16(kQuantQ, y, nullptr, 128, q, nullptr), 0);

  // rounding carry to 256 and a tie to even, at d = 64
  nonfinite = false;
  for (int l = 0; l < 64; ++l) x[l] = 0;
  x[0] = 0x3FFFu;
  x[1] = 0x3B80u;
  rotate_head(x, nullptr, 64, 3, y, &nonfinite);
  for (int l = 0; l < 64; ++l) expect("carry", y[l], (l & 1) ? 0x3E7Eu : 0x3E80u);

  // results below exponent 1 flush to +0
  for (int l = 0; l < 64; ++l) x[l] = 0;
  x[0] = 0x8100u;
  rotate_head(x, nullptr, 64, 3, y, &nonfinite);
  for (int l = 0; l < 64; ++l) expect("underflow", y[l], 0);
  expect("underflow flag", nonfinite, 0);

  // d = 64, one active head: the masked half stays +0 whatever it holds
  for (int l = 0; l < 128; ++l) {
    x[l] = l < 64 ? static_cast<uint16_t>(0x3F00u + 3 * l) : (l == 70 ? 0x7FC0u : 0xC2F0u);
    valid[l] = l < 64;
  }
  uint16_t alone[64];
  rotate_row(x, valid, 64, 3, y, &nonfinite);
  rotate_head(x, nullptr, 64, 3, alone, nullptr);
  for (int l = 0; l < 64; ++l) expect("active head", y[l], alone[l]);
  for (int l = 64; l < 128; ++l) expect("masked head", y[l], 0);
  expect("masked head flag", nonfinite, 0);
  for (int group = 32; group <= 128; group *= 2) {
    const int width = group < 64 ? group : 64;
    for (int first = 64; first < 128; first += width) {
      expect("masked head scale", quantize_group_bf16(kQuantQ, y + first, nullptr, width, q, nullptr), 0);
      for (int l = 0; l < width; ++l) expect("masked head code", (uint64_t)q[l], 0);
    }
  }
}

// Against a float64 Hadamard transform scaled by 2^-n. With the unit U = 2^(E - 141 - n) of the
// aligned integers, truncation loses less than U per lane, so less than d * U per output, and the
// rounding to 8 significant bits adds at most 2^-8 of the rounded magnitude. Rows whose lanes all
// lie within 7 binades of the largest are aligned exactly and meet 2^-8 * |reference|.
static void test_rotation_reference() {
  uint32_t state = 12345;
  auto next = [&state]() {
    state = state * 1664525u + 1013904223u;
    return state >> 8;
  };
  double worst_ratio = 0, worst_exact = 0;
  for (int trial = 0; trial < 4000; ++trial) {
    const int d = (trial & 1) ? 128 : 64;
    const int shift = (trial & 2) ? 4 : 3;
    const int spread = trial % 5 == 0 ? 7 : 1 + static_cast<int>(next() % 24);
    uint16_t x[128], y[128];
    int top = 0;
    for (int l = 0; l < d; ++l) {
      const int exponent = 100 - static_cast<int>(next() % (spread + 1));
      x[l] = static_cast<uint16_t>(((next() & 1) << 15) | (exponent << 7) | (next() & 0x7F));
      if (next() % 9 == 0) x[l] = 0;
      const int e = (x[l] >> 7) & 0xFF;
      if (e > top) top = e;
    }
    bool nonfinite = false;
    rotate_head(x, nullptr, d, shift, y, &nonfinite);
    if (nonfinite) {
      std::printf("FAIL rotation reference flag\n");
      ++failures;
    }
    const double unit = std::ldexp(1.0, top - 141 - shift);
    for (int l = 0; l < d; ++l) {
      double reference = 0;
      for (int j = 0; j < d; ++j) {
        const double value = value_of(bf16_widen(x[j]));
        reference += parity(l & j) ? -value : value;
      }
      reference = std::ldexp(reference, -shift);
      const double error = std::fabs(value_of(bf16_widen(y[l])) - reference);
      const bool exact_alignment = spread <= 7;
      const double bound = exact_alignment
                               ? std::ldexp(std::fabs(reference), -8)
                               : std::ldexp(std::fabs(reference), -8) + (1 + std::ldexp(1.0, -8)) * d * unit;
      if (error > bound) {
        std::printf("FAIL rotation reference d %d lane %d error %g bound %g\n", d, l, error, bound);
        ++failures;
        return;
      }
      if (bound > 0 && error / bound > worst_ratio) worst_ratio = error / bound;
      if (exact_alignment && reference != 0 && error / std::fabs(reference) > worst_exact)
        worst_exact = error / std::fabs(reference);
    }
  }
  std::printf("rotation against float64: worst error %.3f of the bound, %.3g relative with exact "
              "alignment (bound 2^-8)\n", worst_ratio, worst_exact);
}

// V GROUP MIDDLES
static uint16_t bf16_of(float f) { return static_cast<uint16_t>(bits_of(f) >> 16); }

static void test_v_middles() {
  uint16_t x[64], mid;
  uint8_t valid[64];
  int32_t q[64], plain[64];
  bool nonfinite = false;

  // constant groups come back exactly
  const uint16_t constants[] = {0x3F80u, 0xC2C8u, 0x0100u, 0x8100u, 0x7B7Fu, 0xFB7Fu, 0x4049u};
  for (uint16_t value : constants) {
    for (int k = 0; k < 32; ++k) x[k] = value;
    const uint16_t scale = quantize_v_group_mid(x, nullptr, 32, &mid, q, &nonfinite);
    expect("constant mid", mid, value);
    expect("constant scale", scale, 0);
    for (int k = 0; k < 32; ++k) expect("constant code", (uint64_t)q[k], 0);
  }
  expect("constant flag", nonfinite, 0);

  // below 2^-125 the half flushes, and the group is the plain one
  for (int k = 0; k < 32; ++k) x[k] = 0x0080u;
  expect("tiny scale", quantize_v_group_mid(x, nullptr, 32, &mid, q, nullptr), 0);
  expect("tiny mid", mid, 0);

  // all-zero group and a group without a valid key
  for (int k = 0; k < 64; ++k) {
    x[k] = 0;
    valid[k] = 1;
  }
  expect("zero scale", quantize_v_group_mid(x, valid, 64, &mid, q, nullptr), 0);
  expect("zero mid", mid, 0);
  for (int k = 0; k < 64; ++k) {
    x[k] = k == 3 ? 0x7F80u : 0x4400u;
    valid[k] = 0;
  }
  expect("empty scale", quantize_v_group_mid(x, valid, 64, &mid, q, &nonfinite), 0);
  expect("empty mid", mid, 0);
  expect("empty flag", nonfinite, 0);
  for (int k = 0; k < 64; ++k) expect("empty code", (uint64_t)q[k], 0);

  // the 2^120 rule
  for (int k = 0; k < 32; ++k) x[k] = k == 7 ? 0x7B80u : 0x3F80u;
  uint16_t scale = quantize_v_group_mid(x, nullptr, 32, &mid, q, nullptr);
  expect("2^120 mid", mid, 0);
  expect("2^120 scale", scale, quantize_group_bf16(kQuantV, x, nullptr, 32, plain, nullptr));
  for (int k = 0; k < 32; ++k) expect("2^120 code", (uint64_t)q[k], (uint64_t)(int64_t)plain[k]);
  for (int k = 0; k < 32; ++k) x[k] = k == 7 ? 0xFB80u : 0x3F80u;
  quantize_v_group_mid(x, nullptr, 32, &mid, q, nullptr);
  expect("-2^120 mid", mid, 0);
  for (int k = 0; k < 32; ++k) x[k] = k == 7 ? 0x7B7Fu : 0x7B00u;
  scale = quantize_v_group_mid(x, nullptr, 32, &mid, q, nullptr);
  expect("below 2^120 mid", mid, fp_bf16(fp_add(fp_mul(0x7B7F0000u, 0x3F000000u), fp_mul(0x7B000000u, 0x3F000000u))));
  expect("below 2^120 finite", fp_is_nonfinite(bf16_widen(scale)), 0);

  // one element at -3.4e38 and p = 1 on the others: finite PV, as in the plain scheme
  uint32_t p[64];
  int32_t pq[64];
  for (int k = 0; k < 64; ++k) {
    x[k] = k == 10 ? 0xFF7Fu : 0;
    p[k] = k == 10 ? 0 : kFp32One;
  }
  uint16_t v_scale = quantize_v_group_mid(x, nullptr, 64, &mid, q, nullptr);
  const uint16_t p_scale = quantize_group(kQuantP, p, nullptr, 64, pq);
  expect("bound mid", mid, 0);
  expect("bound pv", pv_lane_mid(pq, &p_scale, q, &v_scale, &mid, 64), 0);
  expect("bound plain pv", pv_lane(pq, &p_scale, q, &v_scale, 64), 0);

  // key length 100 at g = 32: the second tile's group 1 holds keys 96 to 99
  for (int k = 0; k < 64; ++k) {
    valid[k] = k < 36;
    x[k] = valid[k] ? bf16_of(1.0f + 0.125f * k) : (k == 50 ? 0x7FC0u : 0xC700u);
  }
  nonfinite = false;
  const uint16_t scale0 = quantize_v_group_mid(x, valid, 32, &mid, q, &nonfinite);
  expect("partial mid 0", mid, bf16_of(2.9375f));
  expect("partial scale 0", scale0, fp_bf16(fp_mul(bits_of(1.9375f), quant_cinv(kQuantV))));
  expect("partial code 0", (uint64_t)q[0], (uint64_t)(int64_t)-7);
  expect("partial code 31", (uint64_t)q[31], 7);
  quantize_v_group_mid(x + 32, valid + 32, 32, &mid, q + 32, &nonfinite);
  expect("partial mid 1", mid, bf16_of(5.1875f));
  for (int k = 36; k < 64; ++k) expect("partial invalid code", (uint64_t)q[k], 0);
  expect("partial flag", nonfinite, 0);
  quantize_v_group_mid(x, valid, 64, &mid, q, &nonfinite);
  expect("partial g64 mid", mid, bf16_of(3.1875f));
  for (int k = 36; k < 64; ++k) expect("partial g64 invalid code", (uint64_t)q[k], 0);

  // a windowed edge tile of 48 valid tokens: rows 48 to 63 take no part and code 0
  for (int k = 0; k < 64; ++k) {
    valid[k] = k < 48;
    x[k] = valid[k] ? bf16_of(-4.0f + 0.125f * k) : bf16_of(1000.0f);
  }
  quantize_v_group_mid(x, valid, 64, &mid, q, nullptr);
  expect("edge tile mid", mid, bf16_of(-1.0625f));
  for (int k = 48; k < 64; ++k) expect("edge tile invalid code", (uint64_t)q[k], 0);

  // a non-finite element of a valid key reads +0 and raises the flag
  for (int k = 0; k < 32; ++k) x[k] = k == 4 ? 0xFF80u : bf16_of(1.0f + k);
  nonfinite = false;
  quantize_v_group_mid(x, nullptr, 32, &mid, q, &nonfinite);
  expect("nonfinite flag", nonfinite, 1);
  expect("nonfinite mid", mid, bf16_of(16.0f));

  // a skewed lane: the middle takes the offset out of the codes
  double plain_error = 0, mid_error = 0;
  for (int k = 0; k < 64; ++k) x[k] = bf16_of(300.0f + 0.5f * (k % 13) - 3.0f);
  scale = quantize_v_group_mid(x, nullptr, 64, &mid, q, nullptr);
  const uint16_t plain_scale = quantize_group_bf16(kQuantV, x, nullptr, 64, plain, nullptr);
  for (int k = 0; k < 64; ++k) {
    const double value = value_of(bf16_widen(x[k]));
    mid_error += std::fabs(q[k] * value_of(bf16_widen(scale)) + value_of(bf16_widen(mid)) - value);
    plain_error += std::fabs(plain[k] * value_of(bf16_widen(plain_scale)) - value);
  }
  if (!(mid_error * 4 < plain_error)) {
    std::printf("FAIL skewed lane error %g with middle, %g without\n", mid_error, plain_error);
    ++failures;
  }
}

// P CODE SUMS AND PV
static void test_code_sums() {
  // c bounds: p = 1.0 codes 254 because bf16(CINV) rounds up, and a clamp to 255 is the limit
  uint32_t p[64];
  int32_t pq[64];
  for (int k = 0; k < 64; ++k) p[k] = kFp32One;
  for (int width = 32; width <= 64; width *= 2) {
    const uint16_t scale = quantize_group(kQuantP, p, nullptr, width, pq);
    expect("top p scale", scale, fp_bf16(quant_cinv(kQuantP)));
    uint32_t sum = 0;
    for (int k = 0; k < width; ++k) sum += static_cast<uint32_t>(pq[k]);
    expect("c of ones", sum, 254u * width);
  }
  uint32_t state = 777;
  uint32_t largest = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int width = (trial & 1) ? 64 : 32;
    for (int k = 0; k < width; ++k) {
      state = state * 1664525u + 1013904223u;
      p[k] = 0x3F000000u + (state >> 9) % 0x00800001u;  // [0.5, 1.0]
    }
    const uint16_t scale = quantize_group(kQuantP, p, nullptr, width, pq);
    uint32_t sum = 0;
    for (int k = 0; k < width; ++k) sum += static_cast<uint32_t>(pq[k]);
    if (sum > 255u * width || sum >= (1u << 14)) {
      std::printf("FAIL c %u above its bound at kw = %d\n", sum, width);
      ++failures;
    }
    const double u = value_of(fp_mul(fp_i2f(static_cast<int32_t>(sum)), bf16_widen(scale)));
    if (!(u < 65.0)) {
      std::printf("FAIL u %g not below 65\n", u);
      ++failures;
    }
    if (sum > largest) largest = sum;
  }
  std::printf("largest c of random P groups with p in [0.5, 1]: %u\n", largest);

  // u = mul(i2f(c), sp) is exact for every c and every normal sp up to bf16(CINV)
  const uint16_t top_scale = fp_bf16(quant_cinv(kQuantP));
  long inexact = 0;
  for (uint32_t scale = 0x0080u; scale <= top_scale; scale += 3) {
    for (uint32_t c = 0; c <= 16320; ++c) {
      const uint32_t u = fp_mul(fp_i2f(static_cast<int32_t>(c)), bf16_widen(static_cast<uint16_t>(scale)));
      if (value_of(u) != static_cast<double>(c) * value_of(bf16_widen(static_cast<uint16_t>(scale)))) ++inexact;
    }
  }
  expect("u inexact count", static_cast<uint64_t>(inexact), 0);

  // group term with its middle
  expect("term mid", group_term_mid(10, 20, 0x3F80u, 0x3F00u, 0x4000u), bits_of(45.0f));
  expect("term mid 0", group_term_mid(-3, 20, 0x3F80u, 0x3F00u, 0), bits_of(-1.5f));
  expect("term -0", group_term_mid(0, 0, 0x3F80u, 0xBF00u, 0), 0);
  expect("term c 0", group_term_mid(0, 0, 0x3F80u, 0x3F00u, 0xC000u), 0);
  expect("term -0 -0", group_term_mid(0, 1, 0x3F80u, 0xBF00u, 0x8000u), 0x80000000u);

  // constant V comes back as c * sp * v, and zero middles give pv_lane
  int32_t v[64];
  uint16_t x[64], mid[2], v_scale[2], p_scale[2];
  for (int k = 0; k < 64; ++k) {
    p[k] = bits_of(1.0f / (1 + k));
    x[k] = 0xC1A0u;  // -20.0
  }
  for (int group = 32; group <= 128; group *= 2) {
    const int width = group < 64 ? group : 64;
    double expected = 0;
    for (int g = 0; g < 64 / width; ++g) {
      p_scale[g] = quantize_group(kQuantP, p + g * width, nullptr, width, pq + g * width);
      v_scale[g] = quantize_v_group_mid(x + g * width, nullptr, width, &mid[g], v + g * width, nullptr);
      double sum = 0;
      for (int k = g * width; k < (g + 1) * width; ++k) sum += pq[k];
      expected += sum * value_of(bf16_widen(p_scale[g])) * -20.0;
    }
    const double seen = value_of(pv_lane_mid(pq, p_scale, v, v_scale, mid, group));
    if (std::fabs(seen - expected) > std::ldexp(std::fabs(expected), -22)) {
      std::printf("FAIL constant pv g %d: %g against %g\n", group, seen, expected);
      ++failures;
    }
    mid[0] = mid[1] = 0;
    for (int k = 0; k < 64; ++k) v[k] = (k * 5) % 15 - 7;
    const uint32_t plain_pv = pv_lane(pq, p_scale, v, v_scale, group);
    expect("zero middles", pv_lane_mid(pq, p_scale, v, v_scale, mid, group),
           plain_pv == 0x80000000u ? 0 : plain_pv);
  }
}

int main() {
  test_primitives();
  test_recip();
  test_exp();
  test_quant();
  test_rotation_rows();
  test_rotation_reference();
  test_v_middles();
  test_code_sums();
  if (failures) {
    std::printf("cit_numerics self-test: %d failures\n", failures);
    return 1;
  }
  std::printf("cit_numerics self-test: PASS\n");
  return 0;
}
