#include "cit_numerics.h"

#include <cmath>
#include <cstring>

namespace cit {

namespace {

// FP32 FIELDS
uint32_t sign_of(uint32_t x) { return x & 0x80000000u; }
uint32_t exponent_of(uint32_t x) { return (x >> 23) & 0xFFu; }
uint32_t fraction_of(uint32_t x) { return x & 0x7FFFFFu; }
bool is_nan(uint32_t x) { return exponent_of(x) == 0xFFu && fraction_of(x) != 0; }
bool is_inf(uint32_t x) { return (x & 0x7FFFFFFFu) == kFp32PosInf; }

// Subnormal inputs read as a zero of the same sign
uint32_t flush_input(uint32_t x) { return exponent_of(x) == 0 ? sign_of(x) : x; }
bool is_zero(uint32_t x) { return (x & 0x7FFFFFFFu) == 0; }

float to_float(uint32_t x) {
  float f;
  std::memcpy(&f, &x, sizeof f);
  return f;
}

uint32_t to_bits(float f) {
  uint32_t x;
  std::memcpy(&x, &f, sizeof x);
  return x;
}

// Round an exact (or innocuously pre-rounded) double result to FP32.
// A double holds a product of two floats exactly, and a sum rounded to
// double then to float equals the direct rounding (53 >= 2 * 24 + 2).
uint32_t round_result(double value) {
  const double min_normal = 1.17549435082228750797e-38;  // 2^-126
  if (std::fabs(value) < min_normal) return std::signbit(value) ? 0x80000000u : 0u;
  return to_bits(static_cast<float>(value));
}

}  // namespace

// FP32 PRIMITIVES
uint32_t fp_mul(uint32_t a, uint32_t b) {
  if (is_nan(a) || is_nan(b)) return kFp32Nan;
  a = flush_input(a);
  b = flush_input(b);
  const uint32_t sign = sign_of(a) ^ sign_of(b);
  if (is_inf(a) || is_inf(b)) {
    if (is_zero(a) || is_zero(b)) return kFp32Nan;
    return sign | kFp32PosInf;
  }
  if (is_zero(a) || is_zero(b)) return sign;
  return round_result(static_cast<double>(to_float(a)) * static_cast<double>(to_float(b)));
}

uint32_t fp_add(uint32_t a, uint32_t b) {
  if (is_nan(a) || is_nan(b)) return kFp32Nan;
  a = flush_input(a);
  b = flush_input(b);
  if (is_inf(a) && is_inf(b)) return sign_of(a) == sign_of(b) ? a : kFp32Nan;
  if (is_inf(a)) return a;
  if (is_inf(b)) return b;
  if (is_zero(a) && is_zero(b)) return (sign_of(a) & sign_of(b));
  const double sum = static_cast<double>(to_float(a)) + static_cast<double>(to_float(b));
  if (sum == 0.0) return 0u;
  return round_result(sum);
}

uint32_t fp_sub(uint32_t a, uint32_t b) { return fp_add(a, b ^ 0x80000000u); }

uint32_t fp_i2f(int32_t n) {
  if (n == 0) return 0u;
  return to_bits(static_cast<float>(n));
}

uint16_t fp_bf16(uint32_t x) {
  if (is_nan(x)) return kBf16Nan;
  const uint64_t rounded = static_cast<uint64_t>(x) + 0x7FFFu + ((x >> 16) & 1u);
  return static_cast<uint16_t>(rounded >> 16);
}

uint32_t bf16_widen(uint16_t x) { return static_cast<uint32_t>(x) << 16; }

int64_t fp_rint(uint32_t x) {
  const int64_t limit = int64_t(1) << 40;
  if (is_nan(x)) return 0;
  x = flush_input(x);
  if (is_inf(x)) return sign_of(x) ? -limit : limit;
  double value = std::nearbyint(static_cast<double>(to_float(x)));
  if (value > static_cast<double>(limit)) return limit;
  if (value < -static_cast<double>(limit)) return -limit;
  return static_cast<int64_t>(value);
}

static int64_t order_key(uint32_t x) {
  const int64_t magnitude = x & 0x7FFFFFFFu;
  return sign_of(x) ? -magnitude - 1 : magnitude;
}

bool fp_less(uint32_t a, uint32_t b) { return order_key(a) < order_key(b); }

uint32_t fp_max(uint32_t a, uint32_t b) { return fp_less(a, b) ? b : a; }

bool fp_is_nonfinite(uint32_t x) { return exponent_of(x) == 0xFFu; }

bool bf16_is_nonfinite(uint16_t x) { return ((x >> 7) & 0xFFu) == 0xFFu; }

// RECIPROCAL
uint32_t recip_table(unsigned m) {
  if (m == 0 || m > 127) return 0;
  const uint64_t numerator = uint64_t(1) << 31;
  const uint64_t denominator = 128 + m;
  const uint64_t quotient = numerator / denominator;
  const uint64_t remainder = numerator % denominator;
  const uint64_t rounded = quotient + (2 * remainder > denominator ? 1 : 0);
  return static_cast<uint32_t>(rounded - (uint64_t(1) << 23));
}

uint32_t recip_seed(uint32_t x) {
  x &= 0x7FFFFFFFu;
  if (is_nan(x)) return kFp32Nan;
  const uint32_t e = exponent_of(x);
  if (e == 0) return kFp32PosInf;
  if (e == 0xFFu) return 0u;
  const unsigned m = (x >> 16) & 0x7Fu;
  const int seed_exponent = m == 0 ? 254 - static_cast<int>(e) : 253 - static_cast<int>(e);
  if (seed_exponent < 1) return 0u;
  return (static_cast<uint32_t>(seed_exponent) << 23) | recip_table(m);
}

uint32_t fp_recip(uint32_t x) {
  x &= 0x7FFFFFFFu;
  const uint32_t y0 = recip_seed(x);
  if (y0 == 0u || y0 == kFp32PosInf || y0 == kFp32Nan) return y0;
  const uint32_t y1 = fp_mul(y0, fp_sub(kFp32Two, fp_mul(x, y0)));
  return fp_mul(y1, fp_sub(kFp32Two, fp_mul(x, y1)));
}

// EXPONENTIAL
const ExpTableEntry kExpTable[8] = {
    {0x000000u, 0x0B95C2u}, {0x0B843Fu, 0x0CA22Eu}, {0x1824D8u, 0x0DC6E6u},
    {0x25EA03u, 0x0F061Du}, {0x34EE3Du, 0x106237u}, {0x454E66u, 0x11DDD3u},
    {0x5729FBu, 0x137BCAu}, {0x6AA353u, 0x153F39u},
};

uint32_t softmax_scale(uint32_t field, int head_dim) {
  if (field != 0) return field;
  return head_dim == 128 ? kRsqrt128 : kRsqrt64;
}

uint32_t exp_alpha(uint32_t scale) { return fp_mul(fp_mul(scale, kLog2e), kTwoPow23); }

uint32_t fp_exp(uint32_t t, uint32_t alpha, bool skip_built, uint32_t thr) {
  if (is_nan(t)) return kFp32Nan;
  if (skip_built && fp_less(t & 0x7FFFFFFFu, thr)) return kFp32One;
  const uint32_t y = fp_add(fp_mul(t, alpha), kExpBeta);
  if (is_nan(y)) return kFp32Nan;
  if (fp_less(y, kTwoPow23)) return 0u;

  if (exponent_of(y) >= 158) return kFp32PosInf;  // y >= 2^31
  const uint32_t n = static_cast<uint32_t>(to_float(y));
  const uint32_t e = (n >> 23) & 0xFFu;
  if (e == 0xFFu) return kFp32PosInf;
  const uint32_t f = n & 0x7FFFFFu;
  const uint32_t segment = f >> 20;
  const uint64_t offset = f & 0xFFFFFu;
  const uint32_t corrected =
      kExpTable[segment].base +
      static_cast<uint32_t>((static_cast<uint64_t>(kExpTable[segment].slope) * offset) >> 20);
  return (e << 23) | (corrected & 0x7FFFFFu);
}

// GROUP QUANTIZATION
int quant_max(QuantFormat format) {
  switch (format) {
    case kQuantK:
      return 127;
    case kQuantP:
      return 255;
    default:
      return 7;
  }
}

uint32_t quant_cinv(QuantFormat format) {
  switch (format) {
    case kQuantK:
      return 0x3C010204u;
    case kQuantP:
      return 0x3B808081u;
    default:
      return 0x3E124925u;
  }
}

uint16_t quantize_group(QuantFormat format, const uint32_t* x, const uint8_t* valid,
                        int count, int32_t* q) {
  uint32_t max_abs = 0;
  for (int i = 0; i < count; ++i) {
    if ((valid && !valid[i]) || fp_is_nonfinite(x[i]) || exponent_of(x[i]) == 0) continue;
    const uint32_t magnitude = x[i] & 0x7FFFFFFFu;
    if (magnitude > max_abs) max_abs = magnitude;
  }
  const uint16_t scale = fp_bf16(fp_mul(max_abs, quant_cinv(format)));
  if ((scale & 0x7FFFu) == 0) {
    for (int i = 0; i < count; ++i) q[i] = 0;
    return 0;
  }

  const uint32_t inverse = fp_recip(bf16_widen(scale));
  const int64_t high = quant_max(format);
  const int64_t low = format == kQuantP ? 0 : -high;
  // Masked and non-finite elements code to 0, P included.
  for (int i = 0; i < count; ++i) {
    if ((valid && !valid[i]) || fp_is_nonfinite(x[i])) {
      q[i] = 0;
      continue;
    }
    int64_t code = fp_rint(fp_mul(x[i], inverse));
    if (code > high) code = high;
    if (code < low) code = low;
    q[i] = static_cast<int32_t>(code);
  }
  return scale;
}

uint16_t quantize_group_bf16(QuantFormat format, const uint16_t* x, const uint8_t* valid,
                             int count, int32_t* q, bool* nonfinite) {
  uint32_t wide[128];
  for (int i = 0; i < count; ++i) {
    wide[i] = bf16_widen(x[i]);
    if (nonfinite && (!valid || valid[i]) && bf16_is_nonfinite(x[i])) *nonfinite = true;
  }
  return quantize_group(format, wide, valid, count, q);
}

// ROTATION OF Q AND K
int rotation_shift(QuantFormat format, int head_dim) {
  if (format == kQuantK && head_dim == 128) return 4;
  return 3;
}

void rotate_head(const uint16_t* x, const uint8_t* valid, int d, int shift, uint16_t* y,
                 bool* nonfinite) {
  // lanes and alignment exponent
  int exponent[128];
  int top = 0;
  for (int l = 0; l < d; ++l) {
    exponent[l] = (x[l] >> 7) & 0xFF;
    if (valid && !valid[l]) exponent[l] = 0;
    if (exponent[l] == 0xFF) {
      if (nonfinite) *nonfinite = true;
      exponent[l] = 0;
    }
    if (exponent[l] > top) top = exponent[l];
  }
  if (top == 0) {
    for (int l = 0; l < d; ++l) y[l] = 0;
    return;
  }

  // aligned integers, truncated towards zero
  int64_t a[128];
  for (int l = 0; l < d; ++l) {
    if (exponent[l] == 0) {
      a[l] = 0;
      continue;
    }
    const int64_t significand = 128 + (x[l] & 0x7F);
    const int distance = top - exponent[l];
    // A shift of 64 or more is undefined in C++, so every lane 15 or more below the top is 0
    const int64_t magnitude = distance >= 15  ? 0
                              : distance <= 7 ? significand << (7 - distance)
                                              : significand >> (distance - 7);
    a[l] = (x[l] & 0x8000u) ? -magnitude : magnitude;
  }

  // butterflies, lane bits 6..4 then 3..0
  for (int bit = 6; bit >= 0; --bit) {
    const int span = 1 << bit;
    if (span >= d) continue;
    for (int l = 0; l < d; ++l) {
      if (l & span) continue;
      const int64_t sum = a[l] + a[l + span];
      const int64_t difference = a[l] - a[l + span];
      a[l] = sum;
      a[l + span] = difference;
    }
  }

  // one rounding to BF16
  for (int l = 0; l < d; ++l) {
    if (a[l] == 0) {
      y[l] = 0;
      continue;
    }
    uint64_t magnitude = a[l] < 0 ? static_cast<uint64_t>(-a[l]) : static_cast<uint64_t>(a[l]);
    int leading = 63 - __builtin_clzll(magnitude);
    uint64_t significand;
    if (leading <= 7) {
      significand = magnitude << (7 - leading);
    } else {
      const int dropped = leading - 7;
      significand = magnitude >> dropped;
      const uint64_t rest = magnitude & ((uint64_t(1) << dropped) - 1);
      const uint64_t half = uint64_t(1) << (dropped - 1);
      if (rest > half || (rest == half && (significand & 1))) ++significand;
      if (significand == 256) {
        significand = 128;
        ++leading;
      }
    }
    const int biased = top + leading - 14 - shift;
    if (biased < 1) {
      y[l] = 0;
      continue;
    }
    if (biased >= 255) {
      if (nonfinite) *nonfinite = true;
      y[l] = 0;
      continue;
    }
    const uint16_t sign = a[l] < 0 ? 0x8000u : 0u;
    y[l] = static_cast<uint16_t>(sign | (biased << 7) | (significand & 0x7F));
  }
}

// V GROUP MIDDLES
uint16_t quantize_v_group_mid(const uint16_t* x, const uint8_t* valid, int count, uint16_t* mid,
                              int32_t* q, bool* nonfinite) {
  // elements of the valid keys, subnormals as signed zeros, non-finite as +0
  uint32_t element[128];
  uint32_t high = 0, low = 0;
  bool any = false;
  for (int k = 0; k < count; ++k) {
    element[k] = flush_input(bf16_widen(x[k]));
    if (valid && !valid[k]) continue;
    if (bf16_is_nonfinite(x[k])) {
      if (nonfinite) *nonfinite = true;
      element[k] = 0;
    }
    if (!any) {
      high = element[k];
      low = element[k];
      any = true;
      continue;
    }
    high = fp_max(high, element[k]);
    if (fp_less(element[k], low)) low = element[k];
  }

  // middle, +0 at 2^120 or more
  const uint32_t bound = 0x7B800000u;
  const uint32_t half = 0x3F000000u;
  const bool huge = (high & 0x7FFFFFFFu) >= bound || (low & 0x7FFFFFFFu) >= bound;
  const uint16_t middle = huge ? 0 : fp_bf16(fp_add(fp_mul(high, half), fp_mul(low, half)));
  *mid = middle;
  const uint32_t wide_middle = bf16_widen(middle);

  const uint32_t high_distance = fp_sub(high, wide_middle) & 0x7FFFFFFFu;
  const uint32_t low_distance = fp_sub(low, wide_middle) & 0x7FFFFFFFu;
  const uint32_t max_abs = high_distance > low_distance ? high_distance : low_distance;
  const uint16_t scale = fp_bf16(fp_mul(max_abs, quant_cinv(kQuantV)));
  if ((scale & 0x7FFFu) == 0) {
    for (int k = 0; k < count; ++k) q[k] = 0;
    return 0;
  }

  const uint32_t inverse = fp_recip(bf16_widen(scale));
  for (int k = 0; k < count; ++k) {
    if (valid && !valid[k]) {
      q[k] = 0;
      continue;
    }
    int64_t code = fp_rint(fp_mul(fp_sub(element[k], wide_middle), inverse));
    if (code > 7) code = 7;
    if (code < -7) code = -7;
    q[k] = static_cast<int32_t>(code);
  }
  return scale;
}

// SCORES AND PV
uint32_t group_term(int32_t n, uint16_t scale_a, uint16_t scale_b) {
  return fp_mul(fp_i2f(n), fp_mul(bf16_widen(scale_a), bf16_widen(scale_b)));
}

uint32_t combine_terms(const uint32_t* terms, int count) {
  if (count == 1) return terms[0];
  if (count == 2) return fp_add(terms[0], terms[1]);
  return fp_add(fp_add(terms[0], terms[1]), fp_add(terms[2], terms[3]));
}

void score_row(const int32_t* q, const uint16_t* q_scale, const int32_t* k,
               const uint16_t* k_scale, int head_dim, int group, uint32_t* out) {
  const int width = group < head_dim ? group : head_dim;
  const int groups = 128 / width;
  uint32_t terms[4];
  for (int g = 0; g < groups; ++g) {
    int32_t sum = 0;
    for (int lane = g * width; lane < (g + 1) * width; ++lane) sum += q[lane] * k[lane];
    terms[g] = group_term(sum, q_scale[g], k_scale[g]);
  }
  if (head_dim == 128) {
    out[0] = combine_terms(terms, groups);
    return;
  }
  const int per_head = groups / 2;
  out[0] = combine_terms(terms, per_head);
  out[1] = combine_terms(terms + per_head, per_head);
}

uint32_t pv_lane(const int32_t* pq, const uint16_t* p_scale, const int32_t* v,
                 const uint16_t* v_scale, int group) {
  const int width = group < 64 ? group : 64;
  const int groups = 64 / width;
  uint32_t terms[2];
  for (int g = 0; g < groups; ++g) {
    int32_t sum = 0;
    for (int key = g * width; key < (g + 1) * width; ++key) sum += pq[key] * v[key];
    terms[g] = group_term(sum, p_scale[g], v_scale[g]);
  }
  return groups == 1 ? terms[0] : fp_add(terms[0], terms[1]);
}

// P CODE SUMS AND PV
uint32_t group_term_mid(int32_t n, uint32_t c, uint16_t sp, uint16_t sv, uint16_t mid) {
  const uint32_t term = group_term(n, sp, sv);
  const uint32_t sum = fp_mul(fp_i2f(static_cast<int32_t>(c)), bf16_widen(sp));
  return fp_add(term, fp_mul(sum, bf16_widen(mid)));
}

uint32_t pv_lane_mid(const int32_t* pq, const uint16_t* p_scale, const int32_t* v,
                     const uint16_t* v_scale, const uint16_t* v_mid, int group) {
  const int width = group < 64 ? group : 64;
  const int groups = 64 / width;
  uint32_t terms[2];
  for (int g = 0; g < groups; ++g) {
    int32_t sum = 0;
    uint32_t code_sum = 0;
    for (int key = g * width; key < (g + 1) * width; ++key) {
      sum += pq[key] * v[key];
      code_sum += static_cast<uint32_t>(pq[key]);
    }
    terms[g] = group_term_mid(sum, code_sum, p_scale[g], v_scale[g], v_mid[g]);
  }
  return groups == 1 ? terms[0] : fp_add(terms[0], terms[1]);
}

// ONLINE SOFTMAX
uint32_t pairwise_sum64(const uint32_t* p) {
  uint32_t level[64];
  for (int i = 0; i < 64; ++i) level[i] = p[i];
  for (int width = 32; width >= 1; width /= 2) {
    for (int i = 0; i < width; ++i) level[i] = fp_add(level[2 * i], level[2 * i + 1]);
  }
  return level[0];
}

void softmax_tile(RowState* state, bool first, const uint32_t* s, const uint8_t* valid,
                  uint32_t alpha, bool skip_built, uint32_t thr, uint32_t* p, uint32_t* r) {
  uint32_t tile_max = kFp32NegInf;
  for (int k = 0; k < 64; ++k) {
    if (valid[k]) tile_max = fp_max(tile_max, s[k]);
  }
  const uint32_t m_old = first ? kFp32NegInf : state->m;
  const uint32_t m_new = fp_max(m_old, tile_max);
  for (int k = 0; k < 64; ++k) {
    p[k] = valid[k] ? fp_exp(fp_sub(s[k], m_new), alpha, skip_built, thr) : 0u;
  }
  *r = m_old == m_new ? kFp32One : fp_exp(fp_sub(m_old, m_new), alpha, skip_built, thr);
  const uint32_t tile_sum = pairwise_sum64(p);
  state->l = first ? tile_sum : fp_add(fp_mul(state->l, *r), tile_sum);
  state->m = m_new;
}

uint32_t output_update(uint32_t o, uint32_t r, uint32_t pv, bool first) {
  return first ? pv : fp_add(fp_mul(o, r), pv);
}

uint16_t output_normalize(uint32_t o, uint32_t l) { return fp_bf16(fp_mul(o, fp_recip(l))); }

}  // namespace cit
