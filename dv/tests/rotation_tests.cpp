#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "top_common.h"

namespace cit {

namespace {

// MODEL CHECKS
// The stimulus of each test is checked on the model first, so that a test cannot pass for a
// reason other than the one it was written for.
JobResult model_run(Harness& h, const Descriptor& descriptor, bool rotate, bool middles) {
  ModelOptions options = h.model_options;
  options.rotate_qk = rotate;
  options.v_middles = middles;
  return run_job(h.memory, descriptor, options);
}

bool same_rows(const JobResult& a, const JobResult& b) {
  if (a.rows.size() != b.rows.size()) return false;
  for (size_t index = 0; index < a.rows.size(); ++index) {
    if (a.rows[index].address != b.rows[index].address || a.rows[index].bytes != b.rows[index].bytes) return false;
  }
  return true;
}

bool finite_rows(const JobResult& result) {
  for (const OutputRow& row : result.rows) {
    for (uint16_t value : row.values) {
      if (bf16_is_nonfinite(value)) return false;
    }
  }
  return true;
}

void expect_model(Harness& h, bool condition, const std::string& what) {
  if (!condition) h.fail("model check: " + what);
}

double value_of(uint16_t bf16) {
  const uint32_t bits = bf16_widen(bf16);
  float f;
  std::memcpy(&f, &bits, sizeof f);
  return f;
}

Job& submit_job(Harness& h, const Descriptor& descriptor, const char* note) {
  std::printf("  submit H=%u d=%d g=%d Lq=%u Lk=%u, %s\n", descriptor.heads(), descriptor.head_dim(),
              descriptor.group(), descriptor.query_length(), descriptor.key_length(), note);
  Job& job = h.submit(descriptor);
  if (job.expected.status != kStatusOk) h.fail("model rejects the job: " + job.expected.invalid_reason);
  return job;
}

void write_k(Harness& h, const Tensors& t, unsigned head, unsigned token, int column, uint16_t value) {
  const TensorLayout& l = t.layout;
  h.memory.write16(l.k + head * l.kv_head_stride + token * l.token_stride + 2 * column, value);
}

void write_v(Harness& h, const Tensors& t, unsigned head, unsigned token, int column, uint16_t value) {
  const TensorLayout& l = t.layout;
  h.memory.write16(l.v + head * l.kv_head_stride + token * l.token_stride + 2 * column, value);
}

void write_q(Harness& h, const Tensors& t, unsigned head, unsigned token, int column, uint16_t value) {
  const TensorLayout& l = t.layout;
  h.memory.write16(l.q + head * l.q_head_stride + token * l.token_stride + 2 * column, value);
}

// Float64 softmax attention with 1/sqrt(d) for some output lanes of one head, [lane][query]
std::vector<std::vector<double>> reference_lanes(Harness& h, const Tensors& t, unsigned head,
                                                 const std::vector<int>& columns) {
  const Shape& s = t.shape;
  const TensorLayout& l = t.layout;
  const double scale = 1.0 / std::sqrt(static_cast<double>(s.head_dim));
  auto read = [&](uint64_t base, uint64_t head_stride, unsigned token, int lane) {
    return value_of(h.memory.read16(base + head * head_stride + token * l.token_stride + 2 * lane));
  };
  std::vector<std::vector<double>> keys(s.key_length, std::vector<double>(s.head_dim));
  for (unsigned key = 0; key < s.key_length; ++key) {
    for (int lane = 0; lane < s.head_dim; ++lane) keys[key][lane] = read(l.k, l.kv_head_stride, key, lane);
  }
  std::vector<std::vector<double>> reference(columns.size(), std::vector<double>(s.query_length));
  std::vector<double> scores(s.key_length);
  for (unsigned query = 0; query < s.query_length; ++query) {
    std::vector<double> row(s.head_dim);
    for (int lane = 0; lane < s.head_dim; ++lane) row[lane] = read(l.q, l.q_head_stride, query, lane);
    double top = -INFINITY;
    for (unsigned key = 0; key < s.key_length; ++key) {
      double dot = 0;
      for (int lane = 0; lane < s.head_dim; ++lane) dot += row[lane] * keys[key][lane];
      scores[key] = dot * scale;
      top = std::max(top, scores[key]);
    }
    for (size_t index = 0; index < columns.size(); ++index) {
      double sum = 0, weighted = 0;
      for (unsigned key = 0; key < s.key_length; ++key) {
        const double p = std::exp(scores[key] - top);
        sum += p;
        weighted += p * read(l.v, l.kv_head_stride, key, columns[index]);
      }
      reference[index][query] = weighted / sum;
    }
  }
  return reference;
}

// RMS error of one output lane of one head
double lane_error(const JobResult& result, unsigned head, int column, const std::vector<double>& reference) {
  double error = 0;
  for (const OutputRow& row : result.rows) {
    if (row.head != head) continue;
    const double difference = value_of(row.values[column]) - reference[row.token];
    error += difference * difference;
  }
  return std::sqrt(error / reference.size());
}

// TESTS

// One lane at 2^100 beside lanes of 1.0 in a Q row and in a K row, in different heads so that
// their scores stay finite, at d = 128 and in the two heads of a d = 64 pair
void test_rotation_outliers(Harness& h) {
  start(h);
  const uint16_t huge = 0x7180u;  // 2^100
  for (int head_dim : {128, 64}) {
    for (int group : {32, 128}) {
      const Shape shape{head_dim == 64 ? 3u : 2u, head_dim, group, 130, 200};
      Tensors t = make_tensors(h, shape);
      for (int column = 0; column < head_dim; ++column) {
        write_q(h, t, 0, 3, column, column == 5 ? huge : bf16_of(1.0));
        write_k(h, t, 1, 10, column, column == 6 ? huge : bf16_of(1.0));
      }
      // A milder outlier, where the aligned 1.0 lanes keep some bits
      for (unsigned token = 40; token < 44; ++token) {
        for (int column = 0; column < head_dim; ++column) {
          write_q(h, t, 1, token, column, column == 9 ? bf16_of(1000.0) : bf16_of(1.0 + 0.01 * column));
        }
      }
      const Descriptor descriptor = descriptor_of(h, t);
      Job& job = submit_job(h, descriptor, "one lane at 2^100 in a Q and a K row");
      expect_model(h, !job.expected.nonfinite, "outlier job flagged as non-finite");
      expect_model(h, finite_rows(job.expected), "outlier job gives a non-finite output");
      expect_model(h, !same_rows(job.expected, model_run(h, descriptor, false, true)),
                   "the rotation does not change the outlier job");
    }
  }
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// V lanes far from zero with a small spread, so that the group middle carries the offset
void test_vmid_skew(Harness& h) {
  start(h);
  const Shape shapes[] = {
      {1, 128, 32, 128, 200},
      {1, 128, 64, 100, 256},
      {1, 128, 128, 64, 130},
      {2, 64, 32, 100, 100},
      {3, 64, 64, 70, 192},
  };
  for (const Shape& shape : shapes) {
    Tensors t = make_tensors(h, shape);
    std::normal_distribution<double> spread(0.0, 4.0);
    for (unsigned head = 0; head < shape.heads; ++head) {
      for (unsigned token = 0; token < shape.key_length; ++token) {
        write_v(h, t, head, token, 9, bf16_of(64.0 + spread(h.random)));
        write_v(h, t, head, token, shape.head_dim - 2, bf16_of(-300.0 + 0.25 * spread(h.random)));
      }
    }
    const Descriptor descriptor = descriptor_of(h, t);
    Job& job = submit_job(h, descriptor, "V lanes with large offsets");
    const JobResult plain = model_run(h, descriptor, true, false);
    expect_model(h, !job.expected.nonfinite, "skewed V flagged as non-finite");
    const std::vector<int> columns = {9, shape.head_dim - 2};
    const auto reference = reference_lanes(h, t, 0, columns);
    for (size_t index = 0; index < columns.size(); ++index) {
      const int column = columns[index];
      const double with_middle = lane_error(job.expected, 0, column, reference[index]);
      const double without = lane_error(plain, 0, column, reference[index]);
      std::printf("    lane %d: RMS error %.4f with middles, %.4f without\n", column, with_middle, without);
      expect_model(h, 2 * with_middle < without, "the middle does not halve the error of a skewed lane");
    }
  }
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Key length 100, so the last tile has 36 valid keys: at g = 32 its second key group has four.
// Memory past the last key holds Inf, which must never be read. A windowed edge tile of
// 48 valid tokens follows in a build with windowing.
void test_vmid_partial(Harness& h) {
  start(h);
  for (int head_dim : {128, 64}) {
    for (int group : {32, 64, 128}) {
      const Shape shape{head_dim == 64 ? 2u : 1u, head_dim, group, 150, 100};
      Tensors t{h.allocate(shape.heads, head_dim, shape.query_length, 128), shape};
      const TensorLayout& l = t.layout;
      h.fill_gaussian(l.q, shape.heads, shape.query_length, head_dim, l.token_stride, l.q_head_stride, 1.0, 0.2);
      h.fill_gaussian(l.k, shape.heads, 128, head_dim, l.token_stride, l.kv_head_stride, 1.0, 0.0);
      h.fill_gaussian(l.v, shape.heads, 128, head_dim, l.token_stride, l.kv_head_stride, 1.0, 0.1);
      std::normal_distribution<double> spread(0.0, 1.0);
      for (unsigned head = 0; head < shape.heads; ++head) {
        for (unsigned token = 0; token < 128; ++token) {
          for (int column = 0; column < head_dim; ++column) {
            if (token >= 100) {
              write_k(h, t, head, token, column, kBf16PosInf);
              write_v(h, t, head, token, column, kBf16NegInf);
            } else if (column % 4 == 1) {
              write_v(h, t, head, token, column, bf16_of(20.0 * (column % 3) - 30.0 + spread(h.random)));
            }
          }
        }
      }
      const Descriptor descriptor = descriptor_of(h, t);
      Job& job = submit_job(h, descriptor, "key length 100, Inf past the last key");
      expect_model(h, !job.expected.nonfinite, "keys past the key length flagged as non-finite");
      expect_model(h, !same_rows(job.expected, model_run(h, descriptor, true, false)),
                   "the middles do not change the partial-tile job");
    }
  }

  if (CIT_HAS_STA) {
    use_window_key_sets(h);
    WindowShape shape;
    shape.grid = {2, 16, 6};
    shape.tile_log2 = {0, 3, 3};
    shape.window = {2, 2, 1};
    shape.group_log2 = {0, 0, 3};
    const unsigned tokens = 2 * 16 * 6;
    TensorLayout layout = h.allocate(1, 128, tokens, tokens);
    h.fill_gaussian(layout.q, 1, tokens, 128, layout.token_stride, layout.q_head_stride, 1.0, 0.2);
    h.fill_gaussian(layout.k, 1, tokens, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
    h.fill_gaussian(layout.v, 1, tokens, 128, layout.token_stride, layout.kv_head_stride, 1.0, 25.0);
    const Descriptor descriptor = h.windowed_descriptor(layout, 1, 128, 32, shape);
    std::printf("  submit windowed grid 2x16x6, (1,8,8) tiles of 48 valid tokens, g=32\n");
    Job& job = h.submit(descriptor);
    if (job.expected.status != kStatusOk) h.fail("model rejects the windowed job: " + job.expected.invalid_reason);
    prepare_window_keys(h, job);
    expect_model(h, !same_rows(job.expected, model_run(h, descriptor, true, false)),
                 "the middles do not change the windowed job");
  }
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// d = 64 with an odd head count: the lone head of the last pair has an outlier lane, and the
// memory of the head that does not exist holds Inf
void test_rotation_d64_odd(Harness& h) {
  start(h);
  for (unsigned heads : {3u, 5u}) {
    for (int group : {32, 64, 128}) {
      const Shape shape{heads, 64, group, 100, 130};
      Tensors t{h.allocate(heads + 1, 64, shape.query_length, shape.key_length), shape};
      const TensorLayout& l = t.layout;
      h.fill_gaussian(l.q, heads, shape.query_length, 64, l.token_stride, l.q_head_stride, 1.0, 0.2);
      h.fill_gaussian(l.k, heads, shape.key_length, 64, l.token_stride, l.kv_head_stride, 1.0, 0.0);
      h.fill_gaussian(l.v, heads, shape.key_length, 64, l.token_stride, l.kv_head_stride, 1.0, 0.1);
      h.fill_tensor(l.q + heads * l.q_head_stride, 1, shape.query_length, 64, l.token_stride, 0,
                    [](unsigned, unsigned, unsigned) { return kBf16PosInf; });
      h.fill_tensor(l.k + heads * l.kv_head_stride, 1, shape.key_length, 64, l.token_stride, 0,
                    [](unsigned, unsigned, unsigned) { return kBf16NegInf; });
      h.fill_tensor(l.v + heads * l.kv_head_stride, 1, shape.key_length, 64, l.token_stride, 0,
                    [](unsigned, unsigned, unsigned) { return kBf16PosInf; });
      for (unsigned token = 0; token < shape.query_length; token += 7) {
        write_q(h, t, heads - 1, token, 11, bf16_of(-200.0));
      }
      for (unsigned token = 0; token < shape.key_length; token += 5) {
        write_k(h, t, heads - 1, token, 40, bf16_of(90.0));
      }
      const Descriptor descriptor = descriptor_of(h, t);
      Job& job = submit_job(h, descriptor, "odd heads, outlier lanes in the lone head");
      expect_model(h, !job.expected.nonfinite, "the head past the count flagged as non-finite");
      expect_model(h, job.expected.rows.size() == heads * shape.query_length, "row count of an odd head count");
      if (group == 128) {
        Descriptor narrower = descriptor;
        narrower.word[0] = (narrower.word[0] & ~(3u << 3)) | (1u << 3);
        expect_model(h, same_rows(job.expected, run_job(h.memory, narrower, h.model_options)),
                     "g = 64 and g = 128 differ at d = 64");
      }
    }
  }
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Non-finite inputs in Q, K and V, rows whose rotation overflows, and a V group at -3.4e38
// beside zeros. Each job's record carries its own non-finite bit.
void test_nonfinite_flags(Harness& h) {
  start(h);

  auto submit_edited = [&](const Shape& shape, const char* note, bool flagged, auto edit) -> Job& {
    Tensors t = make_tensors(h, shape);
    edit(t);
    const Descriptor descriptor = descriptor_of(h, t);
    Job& job = submit_job(h, descriptor, note);
    expect_model(h, job.expected.nonfinite == flagged, std::string("non-finite flag of: ") + note);
    return job;
  };

  submit_edited({1, 128, 32, 100, 130}, "Inf in one Q lane", true,
                [&](Tensors& t) { write_q(h, t, 0, 77, 19, kBf16PosInf); });
  submit_edited({2, 64, 64, 64, 100}, "no non-finite input", false, [](Tensors&) {});
  submit_edited({2, 64, 64, 64, 100}, "NaN in one K lane of the upper head", true,
                [&](Tensors& t) { write_k(h, t, 1, 99, 63, 0x7FC1u); });
  submit_edited({1, 128, 128, 64, 64}, "-Inf in one V element", true,
                [&](Tensors& t) { write_v(h, t, 0, 31, 100, kBf16NegInf); });

  // Finite rows that overflow in the rotation: every lane at 3.0e38
  for (int head_dim : {128, 64}) {
    const Shape shape{1, head_dim, 64, 64, 128};
    Tensors t = make_tensors(h, shape);
    for (int column = 0; column < head_dim; ++column) {
      write_k(h, t, 0, 70, column, 0x7F62u);
      write_q(h, t, 0, 12, column, 0x7F62u);
    }
    const Descriptor descriptor = descriptor_of(h, t);
    Job& job = submit_job(h, descriptor, "rows at 3.0e38 whose rotation overflows");
    expect_model(h, job.expected.nonfinite, "rotation overflow not flagged");
    expect_model(h, !model_run(h, descriptor, false, true).nonfinite, "finite inputs flagged without the rotation");
  }

  // A V group at 2^120 or more keeps the plain scale and codes
  {
    const Shape shape{1, 128, 32, 64, 64};
    Tensors t = make_tensors(h, shape);
    for (unsigned token = 0; token < 64; ++token) {
      for (int column = 0; column < 128; ++column) write_v(h, t, 0, token, column, 0);
    }
    write_v(h, t, 0, 17, 3, 0xFF7Fu);
    const Descriptor descriptor = descriptor_of(h, t);
    Job& job = submit_job(h, descriptor, "one V element at -3.4e38 beside zeros");
    expect_model(h, !job.expected.nonfinite, "a finite -3.4e38 flagged as non-finite");
    expect_model(h, same_rows(job.expected, model_run(h, descriptor, true, false)),
                 "a group at 2^120 or more differs from the plain scheme");
  }

  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 1u << 4);
  if (!(h.reg_read(kRegErrStatus) & (1u << 4))) h.fail("ERR_STATUS[4] not set by the non-finite jobs");
  h.check_counters();
}

// All-zero tensors, an all-zero KV tile and all-zero Q rows
void test_rotation_zero(Harness& h) {
  start(h);
  {
    const Shape shape{1, 128, 64, 130, 130};
    Tensors t = make_tensors(h, shape);
    const TensorLayout& l = t.layout;
    for (uint64_t base : {l.q, l.k, l.v}) {
      h.fill_tensor(base, 1, 130, 128, l.token_stride, 0, [](unsigned, unsigned, unsigned) { return uint16_t(0); });
    }
    Job& job = submit_job(h, descriptor_of(h, t), "every input zero");
    bool zero = true;
    for (const OutputRow& row : job.expected.rows) {
      for (uint16_t value : row.values) zero &= value == 0;
    }
    expect_model(h, zero, "an all-zero job gives a value other than +0");
  }
  for (int group : {32, 128}) {
    const Shape shape{2, 64, group, 128, 192};
    Tensors t = make_tensors(h, shape);
    for (unsigned head = 0; head < 2; ++head) {
      for (unsigned token = 64; token < 128; ++token) {
        for (int column = 0; column < 64; ++column) {
          write_k(h, t, head, token, column, 0);
          write_v(h, t, head, token, column, column % 2 ? 0x8000u : 0);
        }
      }
      for (unsigned token = 0; token < 64; ++token) {
        for (int column = 0; column < 64; ++column) write_q(h, t, head, token, column, 0);
      }
    }
    Job& job = submit_job(h, descriptor_of(h, t), "an all-zero KV tile and 64 zero Q rows");
    expect_model(h, !job.expected.nonfinite && finite_rows(job.expected), "zero tile job not finite");
  }
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

}  // namespace

void add_rotation_tests(TestMap& tests) {
  tests["rotation_outliers"] = test_rotation_outliers;
  tests["vmid_skew"] = test_vmid_skew;
  tests["vmid_partial"] = test_vmid_partial;
  tests["rotation_d64_odd"] = test_rotation_d64_odd;
  tests["nonfinite_flags"] = test_nonfinite_flags;
  tests["rotation_zero"] = test_rotation_zero;
}

}  // namespace cit
