#ifndef CIT_TOP_COMMON_H
#define CIT_TOP_COMMON_H

#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>

#include "cit_numerics.h"
#include "harness.h"

namespace cit {

using TestMap = std::map<std::string, std::function<void(Harness&)>>;

// Tests of each file, added to the map of the runner
void add_window_tests(TestMap& tests);
void add_int8_tests(TestMap& tests);
void add_abort_tests(TestMap& tests);
void add_rotation_tests(TestMap& tests);

// Key sets of windowed jobs from the model and from the NumPy script, compared with each other
// when a job is submitted
void use_window_key_sets(Harness& h);
void prepare_window_keys(Harness& h, const Job& job);

inline constexpr uint64_t kRingBase = 0x00'4000'0000ull;
inline constexpr uint64_t kCompBase = 0x00'4010'0000ull;
inline constexpr uint16_t kBf16PosInf = 0x7F80u;
inline constexpr uint16_t kBf16NegInf = 0xFF80u;

inline uint16_t bf16_of(double value) {
  const float f = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &f, sizeof bits);
  return fp_bf16(bits);
}

struct Shape {
  unsigned heads;
  int head_dim;
  int group;
  unsigned query_length;
  unsigned key_length;
};

inline std::string describe(const Shape& shape) {
  char text[96];
  std::snprintf(text, sizeof text, "H=%u d=%d g=%d Lq=%u Lk=%u", shape.heads, shape.head_dim,
                shape.group, shape.query_length, shape.key_length);
  return text;
}

struct Tensors {
  TensorLayout layout;
  Shape shape;
};

// Gaussian Q, K and V. A token pad leaves a gap after every row.
inline Tensors make_tensors(Harness& h, const Shape& shape, double q_sigma = 1.0, uint64_t token_pad = 0) {
  Tensors tensors{h.allocate(shape.heads, shape.head_dim, shape.query_length, shape.key_length,
                             token_pad),
                  shape};
  const TensorLayout& l = tensors.layout;
  h.fill_gaussian(l.q, shape.heads, shape.query_length, shape.head_dim, l.token_stride,
                  l.q_head_stride, q_sigma, 0.2);
  h.fill_gaussian(l.k, shape.heads, shape.key_length, shape.head_dim, l.token_stride,
                  l.kv_head_stride, 1.0, 0.0);
  h.fill_gaussian(l.v, shape.heads, shape.key_length, shape.head_dim, l.token_stride,
                  l.kv_head_stride, 1.0, 0.1);
  return tensors;
}

inline Descriptor descriptor_of(Harness& h, const Tensors& tensors) {
  const Shape& s = tensors.shape;
  return h.dense_descriptor(tensors.layout, s.heads, s.head_dim, s.group, s.query_length,
                            s.key_length);
}

inline Job& submit_shape(Harness& h, const Shape& shape, double q_sigma = 1.0, uint64_t token_pad = 0) {
  const Tensors tensors = make_tensors(h, shape, q_sigma, token_pad);
  std::printf("  submit %s\n", describe(shape).c_str());
  return h.submit(descriptor_of(h, tensors));
}

inline void start(Harness& h, unsigned log2_entries = 6) { h.setup_ring(kRingBase, log2_entries, kCompBase); }

inline void finish_jobs(Harness& h, uint64_t limit) {
  h.wait_idle(limit);
  h.run(50);
}

inline void expect_register(Harness& h, uint32_t offset, uint32_t expected, const char* name) {
  const uint32_t seen = h.reg_read(offset);
  if (seen != expected) {
    char text[128];
    std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", name, seen, expected);
    h.fail(text);
  }
}

inline void expect_clean_errors(Harness& h, uint32_t allowed) {
  const uint32_t err = h.reg_read(kRegErrStatus);
  if (err & ~allowed) {
    char text[96];
    std::snprintf(text, sizeof text, "ERR_STATUS 0x%x has unexpected bits (allowed 0x%x)", err, allowed);
    h.fail(text);
  }
}

}  // namespace cit

#endif
