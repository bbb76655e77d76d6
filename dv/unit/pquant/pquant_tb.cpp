// P quantizer unit test: P row halves against the model's group quantization and code sums.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>

#include "Vpquant_tb_top.h"
#include "cit_numerics.h"
#include "verilated.h"

namespace {

constexpr int kKeys = 64;
constexpr int kChunkValues = 16;
constexpr int kChunks = kKeys / kChunkValues;
constexpr int kSumBits = 14;  // P_CODE_SUM_W

struct RowHalf {
  unsigned tag, row_group, row, half, last, group_code;
  uint32_t p[kKeys];
};

struct Expected {
  uint32_t meta;
  uint8_t codes[kKeys];
  uint16_t scale[2];
  uint32_t sum[2];
};

// The model's group quantization of each key group, and the sums of its codes
Expected reference(const RowHalf& row) {
  Expected e{};
  e.meta = (row.tag << 9) | (row.row_group << 5) | (row.row << 2) | (row.half << 1) | row.last;
  const int width = row.group_code == 0 ? 32 : 64;
  for (int g = 0; g < kKeys / width; ++g) {
    int32_t q[kKeys];
    e.scale[g] = cit::quantize_group(cit::kQuantP, row.p + g * width, nullptr, width, q);
    for (int k = 0; k < width; ++k) {
      e.codes[g * width + k] = static_cast<uint8_t>(q[k]);
      e.sum[g] += static_cast<uint32_t>(q[k]);
    }
  }
  return e;
}

// STIMULUS
class Generator {
 public:
  explicit Generator(uint32_t seed) : rng_(seed) {}

  uint32_t next(uint32_t n) { return static_cast<uint32_t>(rng_() % n); }
  bool chance(int percent) { return next(100) < static_cast<uint32_t>(percent); }

  // Softmax outputs lie in [0, 1]; a few values outside it check the limits.
  uint32_t value(uint32_t mode) {
    switch (mode) {
      case 0: return 0;
      case 1: return cit::kFp32One;
      case 2:
        if (next(4) == 0) return cit::kFp32One;
        return (static_cast<uint32_t>(96 + next(31)) << 23) | next(1u << 23);
      case 3: return next(1u << 23);  // subnormal, reads as zero
      case 4: {
        const uint32_t pick = next(10);
        if (pick == 0) return cit::kFp32PosInf;
        if (pick == 1) return cit::kFp32Nan;
        return (static_cast<uint32_t>(127 + next(20)) << 23) | next(1u << 23);
      }
      case 5: return (static_cast<uint32_t>(1 + next(40)) << 23) | next(1u << 23);  // tiny
      default: return (static_cast<uint32_t>(110 + next(17)) << 23) | next(1u << 23);
    }
  }

  RowHalf row_half() {
    RowHalf row{};
    for (int start = 0; start < kKeys; start += 32) {
      const uint32_t pick = next(100);
      uint32_t mode = 6;
      if (pick < 10) mode = 0;
      else if (pick < 18) mode = 1;
      else if (pick < 35) mode = 2;
      else if (pick < 40) mode = 3;
      else if (pick < 44) mode = 4;
      else if (pick < 48) mode = 5;
      for (int k = start; k < start + 32; ++k) row.p[k] = chance(90) ? value(mode) : value(6);
      // All equal: every code is 255 when the scale rounds down, 254 when it rounds up.
      if (mode == 1) {
        const uint32_t equal = (126u << 23) | next(1u << 23);
        for (int k = start; k < start + 32; ++k) row.p[k] = equal;
      }
    }
    if (chance(5)) {
      const uint32_t equal = (126u << 23) | next(1u << 23);
      for (int k = 0; k < kKeys; ++k) row.p[k] = equal;
    }
    return row;
  }

 private:
  std::mt19937_64 rng_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vpquant_tb_top>(context.get());

  Generator gen(20261221u);
  const int kRows = 6000;

  uint64_t cycle = 0;
  uint64_t checked = 0;
  uint64_t errors = 0;
  uint64_t full_sums = 0;  // 255 on every key of a group of 32
  uint64_t full_wide_sums = 0;  // and of 64
  uint64_t zero_sums = 0;
  int group_counts[3] = {0, 0, 0};
  std::deque<Expected> expected;

  auto tick = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
  };

  auto check_outputs = [&]() {
    if (!top->row_valid) return;
    if (expected.empty()) {
      if (errors < 20)
        std::printf("cycle %llu: row without input\n", static_cast<unsigned long long>(cycle));
      ++errors;
      return;
    }
    const Expected& e = expected.front();
    bool bad = top->row_meta != e.meta;
    for (int k = 0; k < kKeys; ++k) {
      const uint32_t code = (top->row_data[k / 4] >> (8 * (k % 4))) & 0xFFu;
      bad = bad || code != e.codes[k];
    }
    const uint16_t scale[2] = {static_cast<uint16_t>(top->row_scales & 0xFFFFu),
                               static_cast<uint16_t>(top->row_scales >> 16)};
    const uint32_t sum[2] = {static_cast<uint32_t>(top->row_sums & ((1u << kSumBits) - 1)),
                             static_cast<uint32_t>(top->row_sums >> kSumBits)};
    for (int g = 0; g < 2; ++g) bad = bad || scale[g] != e.scale[g] || sum[g] != e.sum[g];
    if (bad) {
      if (errors < 20)
        std::printf("cycle %llu: row %03x scales %04x %04x sums %u %u, expected row %03x scales "
                    "%04x %04x sums %u %u\n",
                    static_cast<unsigned long long>(cycle), top->row_meta, scale[0], scale[1],
                    sum[0], sum[1], e.meta, e.scale[0], e.scale[1], e.sum[0], e.sum[1]);
      ++errors;
    }
    for (int g = 0; g < 2; ++g) {
      if (e.sum[g] == 8160) ++full_sums;
      if (e.sum[g] == 16320) ++full_wide_sums;
      if (e.sum[g] == 0) ++zero_sums;
    }
    ++checked;
    expected.pop_front();
  };

  top->p_valid = 0;
  top->rst_n = 0;
  for (int i = 0; i < 4; ++i) tick();
  top->rst_n = 1;

  // Tiles in tag order, each over the row groups of one or both query halves. Chunks of a row
  // half go in order, and gaps come between and inside row halves.
  std::deque<RowHalf> rows;
  unsigned tag = 0;
  while (static_cast<int>(rows.size()) < kRows) {
    const unsigned first = gen.chance(50) ? 0 : 8;
    const unsigned count = 1 + gen.next(16 - first);
    const unsigned halves = 1 + gen.next(2);
    const unsigned group_code = gen.next(3);
    for (unsigned rg = first; rg < first + count; ++rg) {
      for (unsigned r = 0; r < 8; ++r) {
        for (unsigned h = 0; h < halves; ++h) {
          RowHalf row = gen.row_half();
          row.tag = tag;
          row.row_group = rg;
          row.row = r;
          row.half = h;
          row.last = (r == 7 && h == halves - 1) ? 1 : 0;
          row.group_code = group_code;
          rows.push_back(row);
        }
      }
    }
    tag = (tag + 1) % 4;
  }

  for (const RowHalf& row : rows) {
    expected.push_back(reference(row));
    ++group_counts[row.group_code];
    const bool burst = gen.chance(50);
    for (int chunk = 0; chunk < kChunks; ++chunk) {
      while (!burst && gen.chance(30)) {
        top->p_valid = 0;
        top->eval();
        check_outputs();
        tick();
      }
      top->p_valid = 1;
      top->p_meta = (row.tag << 13) | (row.row_group << 9) | (row.row << 6) | (row.half << 5) |
                    (static_cast<unsigned>(chunk) << 3) | (row.last << 2) | row.group_code;
      for (int v = 0; v < kChunkValues; ++v) top->p_data[v] = row.p[chunk * kChunkValues + v];
      top->eval();
      check_outputs();
      tick();
    }
  }
  top->p_valid = 0;
  for (int i = 0; i < 100; ++i) {
    top->eval();
    check_outputs();
    tick();
  }
  if (!expected.empty()) {
    std::printf("%zu row halves never came out\n", expected.size());
    ++errors;
  }

  std::printf("pquant: %llu row halves checked over %llu cycles, %llu errors\n",
              static_cast<unsigned long long>(checked), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(errors));
  std::printf("  g32 %d, g64 %d, g128 %d row halves; key groups with sums 8160 %llu, 16320 %llu "
              "and 0 %llu\n",
              group_counts[0], group_counts[1], group_counts[2],
              static_cast<unsigned long long>(full_sums),
              static_cast<unsigned long long>(full_wide_sums),
              static_cast<unsigned long long>(zero_sums));
  top->final();
  if (errors != 0 || checked == 0 || full_sums == 0 || full_wide_sums == 0 || zero_sums == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
