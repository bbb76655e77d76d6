#ifndef CIT_NUMERICS_H
#define CIT_NUMERICS_H

#include <cstdint>

// Every FP32 value is a uint32_t bit pattern and every BF16 value a uint16_t
// bit pattern.

namespace cit {

// CONSTANTS
constexpr uint32_t kFp32Zero = 0x00000000u;
constexpr uint32_t kFp32One = 0x3F800000u;
constexpr uint32_t kFp32Two = 0x40000000u;
constexpr uint32_t kFp32PosInf = 0x7F800000u;
constexpr uint32_t kFp32NegInf = 0xFF800000u;
constexpr uint32_t kFp32Nan = 0x7FC00000u;
constexpr uint16_t kBf16Nan = 0x7FC0u;
constexpr uint32_t kLog2e = 0x3FB8AA3Bu;
constexpr uint32_t kTwoPow23 = 0x4B000000u;
constexpr uint32_t kExpBeta = 0x4E7E0000u;
constexpr uint32_t kRsqrt128 = 0x3DB504F3u;
constexpr uint32_t kRsqrt64 = 0x3E000000u;
constexpr uint32_t kZeroThresholdReset = 0x3B000000u;

// FP32 PRIMITIVES
// Round to nearest even, subnormal inputs read as zero, results below 2^-126
// flushed to a zero of the exact result's sign, canonical NaN.
uint32_t fp_mul(uint32_t a, uint32_t b);
uint32_t fp_add(uint32_t a, uint32_t b);
uint32_t fp_sub(uint32_t a, uint32_t b);
uint32_t fp_i2f(int32_t n);
uint16_t fp_bf16(uint32_t x);          // FP32 to BF16, RNE, NaN gives 0x7FC0
uint32_t bf16_widen(uint16_t x);       // append 16 zero bits
int64_t fp_rint(uint32_t x);           // RNE to integer, saturates at +-2^40

// Sign-magnitude order (-0 below +0)
bool fp_less(uint32_t a, uint32_t b);
uint32_t fp_max(uint32_t a, uint32_t b);
bool fp_is_nonfinite(uint32_t x);
bool bf16_is_nonfinite(uint16_t x);

// RECIPROCAL
uint32_t recip_table(unsigned m);      // T[m], 23-bit fraction of the seed
uint32_t recip_seed(uint32_t x);       // y0, or the special result for 0, inf, tiny seeds
uint32_t fp_recip(uint32_t x);

// EXPONENTIAL
struct ExpTableEntry {
  uint32_t base;
  uint32_t slope;
};
extern const ExpTableEntry kExpTable[8];

uint32_t softmax_scale(uint32_t field, int head_dim);  // 0 selects 1/sqrt(d)
uint32_t exp_alpha(uint32_t scale);
// E(t) for t <= 0. skip_built enables the zero detector with threshold thr.
uint32_t fp_exp(uint32_t t, uint32_t alpha, bool skip_built, uint32_t thr);

// GROUP QUANTIZATION
enum QuantFormat { kQuantQ = 0, kQuantK = 1, kQuantV = 2, kQuantP = 3 };
int quant_max(QuantFormat format);
uint32_t quant_cinv(QuantFormat format);

// Quantizes count FP32 values. An element with valid[i] == 0 (valid may be
// null) or with exponent 255 counts as zero in the max-abs. Masked elements
// code to 0, and so do non-finite Q, K and V elements. Returns the BF16
// scale. Codes go to q[0..count-1].
uint16_t quantize_group(QuantFormat format, const uint32_t* x, const uint8_t* valid,
                        int count, int32_t* q);
// The same on BF16 inputs. BF16 subnormals read as zero. Sets *nonfinite
// when a valid element has exponent 255 (nonfinite may be null).
uint16_t quantize_group_bf16(QuantFormat format, const uint16_t* x, const uint8_t* valid,
                             int count, int32_t* q, bool* nonfinite);

// ROTATION OF Q AND K
// Exponent offset n of the final rounding: 3 for Q, 3 for K at d = 64, 4 for K at d = 128.
int rotation_shift(QuantFormat format, int head_dim);
// Rotates one head of d lanes (64 or 128) in block fixed point and rounds once to BF16. A lane
// with valid[l] == 0 (valid may be null) is zero. Sets *nonfinite (may be null) for a valid lane
// with exponent 255 and for a rounding overflow.
void rotate_head(const uint16_t* x, const uint8_t* valid, int d, int shift, uint16_t* y,
                 bool* nonfinite);

// V GROUP MIDDLES
// One lane and key group of count keys (valid[k] == 0 marks an invalid key). Returns the BF16
// scale, writes the BF16 middle to *mid and the codes to q[0..count-1]. Sets *nonfinite for a
// non-finite element of a valid key.
uint16_t quantize_v_group_mid(const uint16_t* x, const uint8_t* valid, int count, uint16_t* mid,
                              int32_t* q, bool* nonfinite);

// SCORES AND PV
// One group term: mul(i2f(n), mul(scale_a, scale_b)).
uint32_t group_term(int32_t n, uint16_t scale_a, uint16_t scale_b);
// Combine 1, 2 or 4 terms in the fixed order of the score table.
uint32_t combine_terms(const uint32_t* terms, int count);

// Score of one query row against one key row over 128 lanes.
// head_dim 128: returns one score in out[0]. head_dim 64: out[h] per head
// half. q_scale/k_scale hold 128 / min(g, d) BF16 scales.
void score_row(const int32_t* q, const uint16_t* q_scale, const int32_t* k,
               const uint16_t* k_scale, int head_dim, int group, uint32_t* out);

// PV of one output lane: pq[64] codes of the row (head half of the lane),
// p_scale[key groups], v[64] codes of the lane, v_scale[key groups].
uint32_t pv_lane(const int32_t* pq, const uint16_t* p_scale, const int32_t* v,
                 const uint16_t* v_scale, int group);

// P CODE SUMS AND PV
// One group term with its middle: add(mul(i2f(n), mul(sp, sv)), mul(mul(i2f(c), sp), mid)).
uint32_t group_term_mid(int32_t n, uint32_t c, uint16_t sp, uint16_t sv, uint16_t mid);
// pv_lane with the middles v_mid[key groups]. The code sum c of each key group is formed from pq.
uint32_t pv_lane_mid(const int32_t* pq, const uint16_t* p_scale, const int32_t* v,
                     const uint16_t* v_scale, const uint16_t* v_mid, int group);

// ONLINE SOFTMAX
struct RowState {
  uint32_t m;  // running max
  uint32_t l;  // running sum
};
uint32_t pairwise_sum64(const uint32_t* p);

// One tile step for one row and head half. s[64] scores, valid[64] key mask.
// Writes p[64] and the rescale factor r; updates state. first selects tile 0.
void softmax_tile(RowState* state, bool first, const uint32_t* s, const uint8_t* valid,
                  uint32_t alpha, bool skip_built, uint32_t thr, uint32_t* p, uint32_t* r);

uint32_t output_update(uint32_t o, uint32_t r, uint32_t pv, bool first);
uint16_t output_normalize(uint32_t o, uint32_t l);

}  // namespace cit

#endif
