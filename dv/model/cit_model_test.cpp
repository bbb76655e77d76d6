#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "cit_model.h"
#include "cit_numerics.h"

using namespace cit;

static int failures = 0;

static void expect(const std::string& what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  std::printf("FAIL %s: seen %llu (0x%llx) expected %llu (0x%llx)\n", what.c_str(),
              (unsigned long long)seen, (unsigned long long)seen, (unsigned long long)expected,
              (unsigned long long)expected);
  ++failures;
}

static uint32_t bits_of(float f) {
  uint32_t x;
  std::memcpy(&x, &f, sizeof x);
  return x;
}

static float value_of(uint32_t x) {
  float f;
  std::memcpy(&f, &x, sizeof f);
  return f;
}

static Descriptor windowed(std::array<unsigned, 3> grid, std::array<unsigned, 3> tile_log2,
                           std::array<unsigned, 3> window, unsigned heads, int d,
                           std::array<unsigned, 3> group_log2 = {0, 0, 3}, int group = 128) {
  WindowShape shape;
  shape.grid = grid;
  shape.tile_log2 = tile_log2;
  shape.window = window;
  shape.group_log2 = group_log2;
  Descriptor descriptor;
  descriptor.set_windowed(heads, d, group, shape);
  descriptor.word[12] = 2 * d;
  return descriptor;
}

// DESCRIPTOR FIELDS AND VALIDATION
static void test_descriptor() {
  Descriptor descriptor = windowed({5, 20, 36}, {1, 2, 3}, {2, 4, 8}, 3, 64, {1, 0, 2}, 64);
  expect("windowed bit", descriptor.windowed(), 1);
  expect("grid t", descriptor.grid_t(), 5);
  expect("grid h", descriptor.grid_h(), 20);
  expect("grid w", descriptor.grid_w(), 36);
  expect("tile t", descriptor.tile_log2_t(), 1);
  expect("tile h", descriptor.tile_log2_h(), 2);
  expect("tile w", descriptor.tile_log2_w(), 3);
  expect("window t", descriptor.window_t(), 2);
  expect("window h", descriptor.window_h(), 4);
  expect("window w", descriptor.window_w(), 8);
  expect("group t", descriptor.group_log2_t(), 1);
  expect("group h", descriptor.group_log2_h(), 0);
  expect("group w", descriptor.group_log2_w(), 2);
  expect("heads", descriptor.heads(), 3);
  expect("group", descriptor.group(), 64);
  expect("tokens", descriptor.query_tokens(), 3600);
  descriptor.set_int8_output(true);
  expect("int8 bit", descriptor.int8_output(), 1);
  expect("word 0", descriptor.word[0], 0x03D9032Au);

  ModelOptions none;
  none.windowing_built = false;
  none.int8_output_built = false;
  ModelOptions every;
  every.windowing_built = true;
  every.int8_output_built = true;
  ModelOptions window_only = every;
  window_only.int8_output_built = false;

  expect("valid, every option", descriptor_check(descriptor, every).empty(), 1);
  expect("INT8 without the option", descriptor_check(descriptor, window_only) == "INT8 output", 1);
  expect("windowed without the option", descriptor_check(descriptor, none) == "windowed mode", 1);
  expect("one-argument check", descriptor_check(descriptor) == "windowed mode", 1);

  // Length fields are ignored in windowed mode
  Descriptor lengths = descriptor;
  lengths.word[2] = 0xFFFFFFFFu;
  expect("length fields ignored", descriptor_check(lengths, every).empty(), 1);

  auto broken = [&](const char* name, auto edit, const char* reason) {
    Descriptor copy = descriptor;
    edit(copy);
    const std::string seen = descriptor_check(copy, every);
    if (seen != reason) {
      std::printf("FAIL %s: reason '%s' expected '%s'\n", name, seen.c_str(), reason);
      ++failures;
    }
  };
  broken("tile log2 sum 7", [](Descriptor& d) { d.word[3] = (d.word[3] & ~(0x3Fu << 24)) | (4u << 24) | (3u << 27); }, "tile shape");
  broken("tile log2 t 7", [](Descriptor& d) { d.word[3] = (d.word[3] & ~(0x3Fu << 24)) | (7u << 24); }, "tile shape");
  broken("group log2 sum 4", [](Descriptor& d) { d.word[0] = (d.word[0] & ~(0xFu << 25)) | (2u << 25) | (2u << 27); }, "group shape");
  broken("grid 63 tokens", [](Descriptor& d) { d.word[3] = (d.word[3] & ~0xFFFFFFu) | (6u) | (8u << 8); }, "grid size");
  broken("grid 33,024 tokens", [](Descriptor& d) { d.word[3] = (d.word[3] & ~0xFFFFFFu) | 128u | (255u << 8); }, "grid size");
  broken("grid 256 x 256 x 1", [](Descriptor& d) { d.word[3] = (d.word[3] & ~0xFFFFFFu) | 255u | (255u << 8); }, "grid size");
  broken("plane stride 2^32", [](Descriptor& d) {
    d.word[3] = (d.word[3] & ~0xFFFFFFu) | (255u << 8) | (127u << 16);  // 1 x 256 x 128 tokens
    d.word[12] = 131072;                                                // 256 * 128 * 2^17 = 2^32
  }, "plane stride");
  Descriptor grid_edge = descriptor;
  grid_edge.word[3] = (grid_edge.word[3] & ~0xFFFFFFu) | 0u | (127u << 8) | (255u << 16);  // 1 x 128 x 256
  expect("grid 32,768 tokens", descriptor_check(grid_edge, every).empty(), 1);
  grid_edge.word[3] = (grid_edge.word[3] & ~0xFFFFFFu) | 0u | (7u << 8) | (7u << 16);  // 1 x 8 x 8
  expect("grid 64 tokens", descriptor_check(grid_edge, every).empty(), 1);
  Descriptor plane = descriptor;
  plane.word[3] = (plane.word[3] & ~0xFFFFFFu) | (255u << 8) | (127u << 16);
  plane.word[12] = 131072 - 128;
  expect("plane stride below 2^32", descriptor_check(plane, every).empty(), 1);

  // Dense lengths above 32,768 and INT8 output in dense mode
  Descriptor dense;
  dense.set_dense(1, 128, 128, 32768, 64);
  dense.word[12] = 256;
  expect("dense 32,768", descriptor_check(dense, every).empty(), 1);
  dense.set_dense(1, 128, 128, 32769, 64);
  expect("dense 32,769", descriptor_check(dense, every) == "query length", 1);
  dense.set_dense(1, 128, 128, 64, 65536);
  expect("dense key 65,536", descriptor_check(dense, every) == "key length", 1);
  dense.set_dense(1, 128, 128, 64, 64);
  dense.set_int8_output(true);
  expect("dense INT8", descriptor_check(dense, every).empty(), 1);
  expect("dense INT8 without the option", descriptor_check(dense, window_only) == "INT8 output", 1);
}

// MINIMUM DRAM BYTES
static void test_minimum_bytes() {
  // Every window is the whole grid of 16 tiles, which fits the cache
  {
    const Descriptor descriptor = windowed({4, 16, 16}, {0, 3, 3}, {8, 8, 8}, 3, 64);
    const MinimumBytes result = minimum_bytes(descriptor);
    const uint64_t compulsory = 3ull * 1024 * 128 * 3;
    expect("whole grid compulsory", result.compulsory, compulsory);
    expect("whole grid members", result.members.size(), 10);
    for (const MemberBytes& member : result.members) {
      expect("whole grid member misses", member.kv_misses, 16);
      expect("whole grid member bytes", member.bytes, compulsory);
    }
    expect("whole grid best", result.best, 0);
    expect("whole grid minimum", result.minimum, compulsory);
  }

  // A row of four tiles along W, window 3, windows {0,1,2} {0,1,2} {1,2,3} {1,2,3}.
  // Two-tile cache: groups of one tile visit 0 1 2 0 1 2 1 2 3 1 2 3 with
  // misses at visits 0, 1, 2, 4, 8 and 10; groups of two visit 0 1 2 1 2 3
  // (4 misses); wider groups visit 0 1 2 3 once.
  for (int partial = 0; partial < 2; ++partial) {
    const unsigned h = partial ? 6 : 8;  // 8 x 6 x 1 partial tiles of 48 tokens
    const uint64_t tile_tokens = 8 * h;
    const uint64_t tokens = 4 * tile_tokens;
    const Descriptor descriptor = windowed({8, h, 4}, {3, 3, 0}, {1, 1, 3}, 1, 64);
    const MinimumBytes result = minimum_bytes(descriptor, 2);
    const std::string name = partial ? "row of partial tiles" : "row of tiles";
    expect(name + " members", result.members.size(), 10);
    for (const MemberBytes& member : result.members) {
      const unsigned gw = 1u << member.group_log2[2];
      const uint64_t misses = gw == 1 ? 6 : 4;
      expect(name + " misses", member.kv_misses, misses);
      expect(name + " bytes", member.bytes, (2 * misses * tile_tokens + tokens) * 128);
    }
    expect(name + " best", result.best, 0);
    expect(name + " minimum", result.minimum, 3 * tokens * 128);
    expect(name + " compulsory", result.compulsory, 3 * tokens * 128);
    expect(name + " member (8,1,1) bytes", member_bytes(descriptor, {3, 0, 0}, 2).bytes,
           (12 * tile_tokens + tokens) * 128);
  }

  // Ties go to the first shape, and the best member never exceeds any other
  {
    const Descriptor descriptor = windowed({16, 32, 32}, {0, 3, 3}, {2, 4, 4}, 2, 128);
    const MinimumBytes result = minimum_bytes(descriptor);
    for (unsigned index = 0; index < result.members.size(); ++index) {
      if (result.members[index].bytes < result.minimum ||
          (index < result.best && result.members[index].bytes == result.minimum)) {
        std::printf("FAIL best member is not the first smallest\n");
        ++failures;
      }
    }
    if (result.minimum < result.compulsory) {
      std::printf("FAIL minimum below compulsory\n");
      ++failures;
    }
  }
}

// INT8 OUTPUT ROWS
static void test_int8_rows() {
  uint32_t x[128];

  // All-zero groups
  for (int i = 0; i < 128; ++i) x[i] = i % 2 ? 0x80000000u : 0;
  auto bytes = int8_output_row(x, 64, 32);
  expect("zero row size", bytes.size(), 96);
  for (size_t i = 0; i < bytes.size(); ++i) expect("zero row byte " + std::to_string(i), bytes[i], 0);

  // One large value: group 0 is 1.0 with 1000 at lane 5, group 1 is 2.0 with -1000 at lane 40
  for (int i = 0; i < 64; ++i) x[i] = bits_of(i < 32 ? 1.0f : 2.0f);
  x[5] = bits_of(1000.0f);
  x[40] = bits_of(-1000.0f);
  bytes = int8_output_row(x, 64, 32);
  for (int i = 0; i < 64; ++i) {
    const uint8_t expected = i == 5 ? 127 : i == 40 ? 0x81 : 0;  // -127 at lane 40
    expect("large value code " + std::to_string(i), bytes[i], expected);
  }
  expect("large value scale 0", bytes[64] | (bytes[65] << 8), 0x40FC);  // bf16(1000 / 127) = 7.875
  expect("large value scale 1", bytes[66] | (bytes[67] << 8), 0x40FC);
  for (int i = 68; i < 96; ++i) expect("large value pad " + std::to_string(i), bytes[i], 0);

  // Plain group: bf16(2 / 127) = 0x3C81 and every code 127
  for (int i = 0; i < 64; ++i) x[i] = bits_of(2.0f);
  bytes = int8_output_row(x, 64, 64);
  for (int i = 0; i < 64; ++i) expect("equal code", bytes[i], 127);
  expect("equal scale", bytes[64] | (bytes[65] << 8), 0x3C81);
  for (int i = 66; i < 96; ++i) expect("equal pad", bytes[i], 0);

  // NaN and infinities count as zero and code to 0
  for (int i = 0; i < 128; ++i) x[i] = 0;
  x[0] = kFp32Nan;
  x[1] = kFp32PosInf;
  x[2] = kFp32NegInf;
  x[3] = bits_of(1.0f);
  x[4] = bits_of(-0.5f);
  for (int i = 32; i < 64; ++i) x[i] = i % 2 ? kFp32PosInf : kFp32Nan;
  bytes = int8_output_row(x, 128, 32);
  expect("nonfinite size", bytes.size(), 160);
  expect("nan code", bytes[0], 0);
  expect("inf code", bytes[1], 0);
  expect("-inf code", bytes[2], 0);
  expect("one code", bytes[3], 127);
  expect("half code", bytes[4], 0xC0);  // rint(-63.5) = -64
  expect("nonfinite scale", bytes[128] | (bytes[129] << 8), 0x3C01);  // bf16(1 / 127)
  for (int i = 32; i < 64; ++i) expect("all nonfinite code", bytes[i], 0);
  expect("all nonfinite scale", bytes[130] | (bytes[131] << 8), 0);
  expect("zero group scale 2", bytes[132] | (bytes[133] << 8), 0);
  expect("zero group scale 3", bytes[134] | (bytes[135] << 8), 0);
  for (int i = 136; i < 160; ++i) expect("d128 pad", bytes[i], 0);

  // Largest finite value does not overflow the scale
  for (int i = 0; i < 128; ++i) x[i] = 0;
  x[7] = 0xFF7FFFFFu;
  bytes = int8_output_row(x, 128, 128);
  expect("max finite code", bytes[7], 0x81);
  expect("max finite scale finite", (bytes[129] & 0x7F) != 0x7F || (bytes[128] & 0x80) == 0, 1);
}

// WINDOWED JOBS
struct Layout {
  uint64_t q = 0x100000000ull, k = 0x200000000ull, v = 0x300000000ull, o = 0x400000000ull;
};

static void fill(SparseMemory* memory, const Descriptor& descriptor, const Layout& layout,
                 unsigned seed, float spread) {
  std::mt19937 random(seed);
  std::normal_distribution<float> normal(0.0f, spread);
  const uint64_t tokens = descriptor.query_tokens();
  const uint64_t bases[3] = {layout.q, layout.k, layout.v};
  for (int tensor = 0; tensor < 3; ++tensor) {
    const uint64_t stride = tensor == 0 ? descriptor.q_head_stride() : descriptor.kv_head_stride();
    for (unsigned head = 0; head < descriptor.heads(); ++head) {
      for (uint64_t token = 0; token < tokens; ++token) {
        for (int c = 0; c < descriptor.head_dim(); ++c) {
          memory->write16(bases[tensor] + head * stride + token * descriptor.token_stride() + 2 * c,
                          fp_bf16(bits_of(normal(random))));
        }
      }
    }
  }
}

static void place(Descriptor* descriptor, const Layout& layout) {
  const uint64_t head_bytes = (descriptor->query_tokens() * descriptor->token_stride() + 255) / 256 * 256;
  descriptor->set_address(0, layout.q);
  descriptor->set_address(1, layout.k);
  descriptor->set_address(2, layout.v);
  descriptor->set_address(3, layout.o);
  descriptor->word[13] = static_cast<uint32_t>(head_bytes);
  descriptor->word[14] = static_cast<uint32_t>(head_bytes);
}

static float bf16_value(uint16_t x) { return value_of(bf16_widen(x)); }

static void test_windowed_jobs() {
  ModelOptions options;
  options.windowing_built = true;
  options.int8_output_built = true;
  const Layout layout;

  // One row of tiles covered by every window equals the dense job
  const struct {
    unsigned w;
    unsigned window;
  } rows[] = {{64, 1}, {128, 2}, {100, 2}, {200, 8}};
  for (const auto& row : rows) {
    for (int d : {64, 128}) {
      Descriptor win = windowed({1, 1, row.w}, {0, 0, 6}, {1, 1, row.window}, 3, d, {0, 0, 3}, 32);
      place(&win, layout);
      Descriptor dense = win;
      dense.set_dense(3, d, 32, row.w, row.w);
      SparseMemory memory;
      fill(&memory, win, layout, row.w + d, 1.5f);
      const JobResult a = run_job(memory, win, options);
      const JobResult b = run_job(memory, dense, options);
      const std::string name = "row of " + std::to_string(row.w) + " d " + std::to_string(d);
      expect(name + " status", a.status, kStatusOk);
      expect(name + " rows", a.rows.size(), b.rows.size());
      bool same = a.rows.size() == b.rows.size();
      for (size_t i = 0; same && i < a.rows.size(); ++i) {
        same = a.rows[i].address == b.rows[i].address && a.rows[i].bytes == b.rows[i].bytes;
      }
      expect(name + " equals dense", same, 1);
    }
  }

  // Outputs depend on the window only: every group shape gives the same rows,
  // and they follow double-precision attention over the key set
  const struct {
    std::array<unsigned, 3> grid, tile_log2, window;
    unsigned heads;
    int d, g;
  } jobs[] = {
      {{5, 10, 12}, {1, 2, 3}, {2, 2, 2}, 3, 64, 32},
      {{3, 9, 20}, {0, 3, 3}, {3, 1, 2}, 1, 128, 64},
      {{9, 5, 6}, {2, 2, 2}, {1, 8, 1}, 2, 128, 128},
  };
  for (const auto& job : jobs) {
    std::vector<JobResult> results;
    for (std::array<unsigned, 3> group : {std::array<unsigned, 3>{0, 0, 3}, {1, 1, 1}, {3, 0, 0}}) {
      Descriptor descriptor = windowed(job.grid, job.tile_log2, job.window, job.heads, job.d, group, job.g);
      place(&descriptor, layout);
      SparseMemory memory;
      fill(&memory, descriptor, layout, 7, 1.0f);
      results.push_back(run_job(memory, descriptor, options));
      if (results.size() > 1) {
        bool same = results[0].rows.size() == results.back().rows.size();
        for (size_t i = 0; same && i < results[0].rows.size(); ++i) {
          same = results[0].rows[i].bytes == results.back().rows[i].bytes;
        }
        expect("group shape leaves outputs unchanged", same, 1);
      }
      if (results.size() > 1) continue;

      const JobResult& result = results[0];
      expect("windowed status", result.status, kStatusOk);
      expect("windowed row count", result.rows.size(), descriptor.query_tokens() * job.heads);
      const WindowGeometry geometry = window_geometry(descriptor);
      double error = 0, power = 0;
      for (const OutputRow& out : result.rows) {
        auto element = [&](uint64_t base, uint64_t stride, unsigned token, int c) {
          return bf16_value(memory.read16(base + out.head * stride + token * descriptor.token_stride() + 2 * c));
        };
        const std::vector<unsigned> keys = window_keys(geometry, out.token);
        std::vector<double> score(keys.size());
        double top = -1e300;
        for (size_t k = 0; k < keys.size(); ++k) {
          double sum = 0;
          for (int c = 0; c < job.d; ++c) {
            sum += element(layout.q, descriptor.q_head_stride(), out.token, c) *
                   element(layout.k, descriptor.kv_head_stride(), keys[k], c);
          }
          score[k] = sum / std::sqrt(double(job.d));
          top = std::max(top, score[k]);
        }
        double total = 0;
        for (double& s : score) total += (s = std::exp(s - top));
        for (int c = 0; c < job.d; ++c) {
          double want = 0;
          for (size_t k = 0; k < keys.size(); ++k) {
            want += score[k] * element(layout.v, descriptor.kv_head_stride(), keys[k], c);
          }
          want /= total;
          const double seen = bf16_value(out.values[c]);
          error += (seen - want) * (seen - want);
          power += want * want;
        }
      }
      const double relative = std::sqrt(error / power);
      if (!(relative < 0.15)) {
        std::printf("FAIL windowed job against double attention: relative RMS error %.4f\n", relative);
        ++failures;
      }
    }
  }

  // INT8 output follows the BF16 output of the same job
  {
    Descriptor descriptor = windowed({4, 6, 10}, {1, 1, 4}, {2, 3, 1}, 3, 64, {0, 1, 2}, 32);
    place(&descriptor, layout);
    SparseMemory memory;
    fill(&memory, descriptor, layout, 11, 1.0f);
    const JobResult bf16 = run_job(memory, descriptor, options);
    descriptor.set_int8_output(true);
    const JobResult int8 = run_job(memory, descriptor, options);
    expect("INT8 rows", int8.rows.size(), bf16.rows.size());
    for (size_t i = 0; i < int8.rows.size() && i < bf16.rows.size(); ++i) {
      const OutputRow& row = int8.rows[i];
      expect("INT8 address", row.address, bf16.rows[i].address);
      expect("INT8 row bytes", row.bytes.size(), 96);
      expect("INT8 values empty", row.values.size(), 0);
      for (int c = 0; c < 64; ++c) {
        const uint16_t scale = row.bytes[64 + 2 * (c / 32)] | (row.bytes[65 + 2 * (c / 32)] << 8);
        const double seen = static_cast<int8_t>(row.bytes[c]) * bf16_value(scale);
        const double want = bf16_value(bf16.rows[i].values[c]);
        if (std::fabs(seen - want) > bf16_value(scale) * 0.51 + std::fabs(want) * 0.01) {
          std::printf("FAIL INT8 row %zu lane %d: %g against %g\n", i, c, seen, want);
          ++failures;
          break;
        }
      }
    }
    const auto ranges = job_write_ranges(descriptor);
    uint64_t covered = 0;
    for (const AddressRange& range : ranges) covered += range.end - range.begin;
    expect("INT8 write bytes", covered, descriptor.query_tokens() * 3 * 96);
  }
}

// TENSOR END AT THE TOP OF THE ADDRESS SPACE
static void test_tensor_end() {
  constexpr uint64_t kTop = uint64_t(1) << 40;
  ModelOptions every;
  every.windowing_built = true;
  every.int8_output_built = true;
  const char* const reasons[4] = {"Q tensor end", "K tensor end", "V tensor end", "O tensor end"};
  auto check = [](const std::string& name, const Descriptor& descriptor, const ModelOptions& options,
                  const std::string& reason) {
    const std::string seen = descriptor_check(descriptor, options);
    if (seen == reason) return;
    std::printf("FAIL %s: reason '%s' expected '%s'\n", name.c_str(), seen.c_str(), reason.c_str());
    ++failures;
  };

  // Each tensor ends at 2^40 - 1, then one step of its base, head stride or length past it
  for (int d : {64, 128}) {
    for (int tensor = 0; tensor < 4; ++tensor) {
      const bool query_side = tensor == 0 || tensor == 3;
      const unsigned heads = d == 64 ? 3 : 2;
      const unsigned query_length = 64;
      const unsigned key_length = 130;
      const uint64_t token_stride = 2 * d;
      const uint64_t head_stride = 0x10100;
      const unsigned length = query_side ? query_length : key_length;
      Descriptor descriptor;
      descriptor.set_dense(heads, d, 64, query_length, key_length);
      descriptor.word[12] = static_cast<uint32_t>(token_stride);
      descriptor.word[13] = descriptor.word[14] = static_cast<uint32_t>(head_stride);
      for (int other = 0; other < 4; ++other) descriptor.set_address(other, 0x12'0000'0000ull + other * 0x100'0000ull);
      const uint64_t edge = kTop - (heads - 1) * head_stride - (length - 1) * token_stride - 2 * d;
      descriptor.set_address(tensor, edge);
      const std::string name = std::string(reasons[tensor]) + " at d = " + std::to_string(d);
      check(name + ", last byte 2^40 - 1", descriptor, every, "");

      Descriptor base = descriptor;
      base.set_address(tensor, edge + 256);
      check(name + ", base 256 higher", base, every, reasons[tensor]);
      Descriptor head = descriptor;
      head.word[query_side ? 13 : 14] += 256;
      check(name + ", head stride 256 larger", head, every, reasons[tensor]);
      Descriptor token = descriptor;
      token.set_dense(heads, d, 64, query_length + query_side, key_length + !query_side);
      check(name + ", one more token", token, every, reasons[tensor]);
      Descriptor one_head = descriptor;
      one_head.word[0] = (one_head.word[0] & ~(0x7Fu << 8)) | (1u << 8);
      check(name + ", one head", one_head, every, "");
    }
  }

  // Terms whose sum passes 2^40 by far, so that a 40-bit sum would wrap below the base
  Descriptor large;
  large.set_dense(64, 128, 128, 32768, 64);
  large.word[12] = 0xFFFF00u;
  large.word[13] = large.word[14] = 0xFFFFFF00u;
  for (int index = 0; index < 4; ++index) large.set_address(index, 0);
  check("largest strides from address 0", large, every, "");
  large.set_address(0, uint64_t(1) << 39);
  check("largest strides from 2^39", large, every, "Q tensor end");

  // Windowed mode takes T * H * W tokens and ignores the length fields
  Descriptor window = windowed({2, 8, 8}, {0, 3, 3}, {2, 1, 1}, 1, 128);
  for (int index = 0; index < 4; ++index) window.set_address(index, 0x12'0000'0000ull + index * 0x100'0000ull);
  window.set_address(1, kTop - 128 * 256);
  window.word[2] = 0xFFFFFFFFu;
  check("windowed K ending at 2^40 - 1", window, every, "");
  window.set_address(1, kTop - 127 * 256);
  window.word[2] = 0;
  check("windowed K one row past", window, every, "K tensor end");
  ModelOptions none;
  check("windowed K one row past without windowing", window, none, "windowed mode");
}

int main() {
  test_descriptor();
  test_tensor_end();
  test_minimum_bytes();
  test_int8_rows();
  test_windowed_jobs();
  if (failures) {
    std::printf("cit_model self-test: %d failures\n", failures);
    return 1;
  }
  std::printf("cit_model self-test: PASS\n");
  return 0;
}
