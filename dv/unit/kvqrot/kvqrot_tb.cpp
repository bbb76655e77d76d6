// Rotation unit test: masked Q, K and V rows against the model's rotate_head, with latency and
// the non-finite report of rounding overflows.
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkvqrot_tb_top.h"
#include "cit_numerics.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 128;
constexpr int kBeats = 8;
constexpr int kSeqs = 8;
constexpr int kTags = 4;
// Cycles from a row's last beat entering to its first beat leaving: the read-out starts in the
// cycle of the last beat, then alignment, three cross-beat stages, in-beat stages and rounding.
constexpr uint64_t kLeaveDelay = 1 + 15;
constexpr uint64_t kLatency = 23;

enum Kind { kKindQ = 0, kKindK = 1, kKindV = 2 };

using Lanes = std::array<uint16_t, kLanes>;

struct Item {
  Kind kind = kKindQ;
  bool head_dim_128 = true;
  bool upper_active = true;
  int tag = 0;
};

struct Row {
  std::string name;
  int item = 0;
  int row = 0;
  bool row_active = true;
  bool last = false;  // last row of its item
  Lanes raw{};
  Lanes masked{};
  Lanes expected{};
  bool overflow = false;  // rounding overflow, reported by the rotation
  bool input_nonfinite = false;
  // Cycles of idle input before each beat
  std::array<int, kBeats> gap{};
  // Filled by the run
  uint64_t first_in = 0, last_in = 0;
  bool reported = false;
};

template <typename T>
void put_bits(T& target, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      target[bit / 32] |= mask;
    } else {
      target[bit / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& source, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= uint64_t((source[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

bool lane_active(const Item& item, const Row& row, int lane) {
  if (!row.row_active) return false;
  return item.head_dim_128 || lane < 64 || item.upper_active;
}

// The masking register of the read sequencer, then the model's rotation per head.
void expect_row(const Item& item, Row& row) {
  std::array<uint8_t, kLanes> valid{};
  for (int l = 0; l < kLanes; ++l) {
    valid[l] = lane_active(item, row, l);
    const bool nonfinite = ((row.raw[l] >> 7) & 0xFF) == 0xFF;
    row.masked[l] = (valid[l] && !nonfinite) ? row.raw[l] : 0;
    row.input_nonfinite |= valid[l] && nonfinite;
  }
  row.overflow = false;
  if (item.kind == kKindV) {
    row.expected = row.masked;
    return;
  }
  const int d = item.head_dim_128 ? 128 : 64;
  const int shift = cit::rotation_shift(item.kind == kKindQ ? cit::kQuantQ : cit::kQuantK, d);
  for (int head = 0; head < kLanes / d; ++head) {
    bool overflow = false;
    cit::rotate_head(&row.masked[head * d], nullptr, d, shift, &row.expected[head * d], &overflow);
    row.overflow |= overflow;
  }
}

// BENCH
struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkvqrot_tb_top> top;
  std::mt19937 rng;
  uint64_t cycle = 0;
  int failures = 0;

  std::vector<Item> items;
  std::vector<Row> rows;
  size_t next_row = 0;
  int next_beat = 0;
  int gap_left = -1;
  std::array<int, kSeqs> seq_item{};
  std::array<int, kSeqs> seq_in_flight{};
  std::map<uint64_t, std::pair<size_t, int>> due;  // leave cycle to row and beat
  uint64_t beats_out = 0, rows_checked = 0, overflow_rows = 0, back_to_back = 0, full_rate_rows = 0;

  Bench(int argc, char** argv, uint32_t seed) : context(new VerilatedContext), rng(seed) {
    context->commandArgs(argc, argv);
    top.reset(new Vkvqrot_tb_top(context.get()));
    seq_item.fill(-1);
  }

  void fail(const std::string& message) {
    if (failures < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
    ++failures;
  }

  void reset() {
    top->rst_n = 0;
    top->clk = 0;
    top->in_valid = 0;
    for (int i = 0; i < 4; ++i) {
      top->eval();
      top->clk = 1;
      top->eval();
      top->clk = 0;
    }
    top->rst_n = 1;
    top->eval();
  }

  int add_item(Kind kind, bool d128, bool upper, int tag) {
    items.push_back(Item{kind, d128, upper, tag});
    return int(items.size()) - 1;
  }

  void add_row(const std::string& name, int item, const Lanes& raw, bool row_active = true, int gap = 0) {
    Row row;
    row.name = name;
    row.item = item;
    row.row_active = row_active;
    row.raw = raw;
    row.gap[0] = gap;
    const bool same_item = !rows.empty() && rows.back().item == item;
    row.row = same_item ? (rows.back().row + 1) % 64 : 0;
    if (!rows.empty() && !same_item) rows.back().last = true;
    expect_row(items[item], row);
    rows.push_back(row);
  }

  void set_table(int seq, const Item& item) {
    auto place = [](auto& field, int lsb, int width, uint32_t value) {
      const uint32_t mask = ((1u << width) - 1) << lsb;
      field = (field & ~mask) | ((value << lsb) & mask);
    };
    place(top->item_kind, 2 * seq, 2, item.kind);
    place(top->item_tag, 2 * seq, 2, item.tag);
    place(top->item_head_dim_128, seq, 1, item.head_dim_128);
  }

  // Presents the next beat unless its gap runs or its sequence number still has an older item.
  void drive() {
    top->in_valid = 0;
    if (next_row >= rows.size()) return;
    Row& row = rows[next_row];
    if (gap_left < 0) gap_left = row.gap[next_beat];
    if (gap_left > 0) {
      --gap_left;
      return;
    }
    const int seq = row.item % kSeqs;
    if (next_beat == 0 && seq_item[seq] != row.item) {
      if (seq_in_flight[seq] != 0) return;
      seq_item[seq] = row.item;
      set_table(seq, items[row.item]);
    }
    top->in_valid = 1;
    top->in_seq = seq;
    top->in_row = row.row;
    top->in_block = next_beat;
    top->in_row_active = row.row_active;
    top->in_last = row.last && next_beat == kBeats - 1;
    for (int f = 0; f < 16; ++f) put_bits(top->in_data, 16 * f, 16, row.masked[16 * next_beat + f]);
  }

  void accept() {
    if (!top->in_valid) return;
    Row& row = rows[next_row];
    ++seq_in_flight[row.item % kSeqs];
    if (next_beat == 0) row.first_in = cycle;
    if (next_beat == kBeats - 1) {
      row.last_in = cycle;
      if (row.first_in + kBeats - 1 == cycle) ++full_rate_rows;
      for (int b = 0; b < kBeats; ++b) due[cycle + kLeaveDelay + b] = {next_row, b};
      if (next_row + 1 < rows.size() && rows[next_row + 1].gap[0] == 0) ++back_to_back;
      ++next_row;
      next_beat = 0;
    } else {
      ++next_beat;
    }
    gap_left = -1;
  }

  void check_output() {
    auto found = due.find(cycle);
    const uint32_t nonfinite = top->out_nonfinite;
    if (found == due.end()) {
      if (top->out_valid) fail("word out without a word due");
      if (nonfinite != 0) fail("non-finite report without a word");
      return;
    }
    const size_t index = found->second.first;
    const int beat = found->second.second;
    due.erase(found);
    Row& row = rows[index];
    const Item& item = items[row.item];
    if (!top->out_valid) {
      fail("row '" + row.name + "' beat " + std::to_string(beat) + " missing");
      return;
    }
    --seq_in_flight[row.item % kSeqs];
    ++beats_out;
    const bool meta_ok = top->out_seq == uint32_t(row.item % kSeqs) && top->out_row == uint32_t(row.row) &&
                         top->out_block == uint32_t(beat) && top->out_row_active == uint32_t(row.row_active) &&
                         top->out_last == uint32_t(row.last && beat == kBeats - 1);
    if (!meta_ok) fail("row '" + row.name + "' beat " + std::to_string(beat) + ": word fields differ");
    for (int f = 0; f < 16; ++f) {
      const int lane = 16 * beat + f;
      const uint16_t seen = uint16_t(get_bits(top->out_data, 16 * f, 16));
      if (seen != row.expected[lane]) {
        char text[200];
        std::snprintf(text, sizeof text, "row '%s' (kind %d, d %d, tag %d) lane %d: 0x%04x, expected 0x%04x",
                      row.name.c_str(), item.kind, item.head_dim_128 ? 128 : 64, item.tag, lane, seen,
                      row.expected[lane]);
        fail(text);
        if (std::getenv("KVQROT_DUMP")) {
          for (int l = 0; l < kLanes; ++l) std::printf("%04x%c", row.masked[l], l % 16 == 15 ? '\n' : ' ');
        }
        break;
      }
    }
    if ((nonfinite & ~(1u << item.tag)) != 0) fail("row '" + row.name + "': non-finite report of another tag");
    if (nonfinite & (1u << item.tag)) {
      if (!row.overflow) fail("row '" + row.name + "': non-finite report without a rounding overflow");
      row.reported = true;
    }
    if (beat == kBeats - 1) {
      if (row.overflow && !row.reported) fail("row '" + row.name + "': rounding overflow not reported");
      overflow_rows += row.overflow;
      ++rows_checked;
    }
  }

  void step() {
    drive();
    top->clk = 0;
    top->eval();
    check_output();
    accept();
    top->clk = 1;
    top->eval();
    ++cycle;
  }

  bool run() {
    const uint64_t limit = cycle + 200 * rows.size() + 1000;
    while ((next_row < rows.size() || !due.empty()) && cycle < limit) step();
    for (int i = 0; i < 40; ++i) step();
    if (next_row < rows.size() || !due.empty()) fail("rows left at the cycle limit");
    return failures == 0;
  }
};

// ROWS
uint16_t bf16(int sign, int exponent, int fraction) {
  return uint16_t((sign << 15) | (exponent << 7) | fraction);
}

Lanes filled(uint16_t value) {
  Lanes lanes;
  lanes.fill(value);
  return lanes;
}

// Random lanes in one of several exponent ranges, with zeros, subnormals and non-finite values.
Lanes random_lanes(std::mt19937& rng) {
  Lanes lanes;
  const int style = int(rng() % 8);
  int low = 1, high = 254;
  switch (style) {
    case 0: low = 120; high = 135; break;
    case 1: low = 240; high = 254; break;
    case 2: low = 1; high = 24; break;
    case 3: low = 100; high = 140; break;
    default: break;
  }
  const int special_rate = style == 7 ? 300 : 20;
  for (int l = 0; l < kLanes; ++l) {
    const int sign = int(rng() & 1);
    const int pick = int(rng() % 1000);
    if (pick < special_rate / 4) {
      lanes[l] = bf16(sign, 255, pick & 1 ? 0 : 1 + int(rng() % 127));  // infinity or NaN
    } else if (pick < special_rate / 2) {
      lanes[l] = bf16(sign, 0, int(rng() % 128));  // zero or subnormal
    } else if (pick < special_rate) {
      lanes[l] = bf16(sign, 0, 0);
    } else {
      lanes[l] = bf16(sign, low + int(rng() % (high - low + 1)), int(rng() % 128));
    }
  }
  if (style == 6) {
    // One large lane over small ones
    lanes[rng() % kLanes] = bf16(int(rng() & 1), 200 + int(rng() % 55), int(rng() % 128));
  }
  return lanes;
}

// The worked rows of the specification, at d = 128 for Q
bool check_worked_rows(Bench& bench, size_t first) {
  bool ok = true;
  auto lane_check = [&](const Row& row, int lane, uint16_t expected) {
    if (row.expected[lane] != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "worked row '%s' lane %d: model 0x%04x, specified 0x%04x", row.name.c_str(),
                    lane, row.expected[lane], expected);
      bench.fail(text);
      ok = false;
    }
  };
  const Row& zero = bench.rows[first];
  const Row& past_end = bench.rows[first + 1];
  const Row& big = bench.rows[first + 2];
  const Row& inf = bench.rows[first + 3];
  const Row& top = bench.rows[first + 4];
  for (int l = 0; l < kLanes; ++l) {
    lane_check(zero, l, 0);
    lane_check(past_end, l, 0);
    lane_check(big, l, __builtin_popcount(l & 5) & 1 ? 0xF000 : 0x7000);  // -+2^97
    lane_check(inf, l, __builtin_popcount(l & 4) & 1 ? 0xBEC0 : 0x3EC0);  // -+0.375
    lane_check(top, l, 0);
  }
  if (!inf.input_nonfinite || inf.overflow || !top.overflow || big.overflow) {
    bench.fail("worked rows: non-finite sources differ from the specification");
    ok = false;
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv, 7);
  bench.reset();
  std::printf("kvqrot unit test\n");

  // Directed rows, back to back
  const int q128 = bench.add_item(kKindQ, true, true, 0);
  Lanes row = filled(0);
  bench.add_row("all zero", q128, row);
  bench.add_row("past the tensor end", q128, random_lanes(bench.rng), false);
  row = filled(0x3F80);
  row[5] = bf16(0, 227, 0);
  bench.add_row("lane 5 at 2^100", q128, row);
  row = filled(0);
  row[3] = 0x7F80;
  row[4] = 0x4040;
  bench.add_row("lane 3 infinite, lane 4 at 3.0", q128, row);
  bench.add_row("every lane 0x7F62", q128, filled(0x7F62));
  bool ok = check_worked_rows(bench, 0);

  const int k128 = bench.add_item(kKindK, true, true, 1);
  bench.add_row("K every lane 0x7F62", k128, filled(0x7F62));
  row = filled(0);
  for (int l = 0; l < kLanes; ++l) row[l] = bf16(l & 1, 253 + (l % 2), l % 128);
  bench.add_row("K exponents 253 and 254", k128, row);
  row = filled(0);
  for (int l = 0; l < kLanes; ++l) row[l] = bf16(0, 254, 0x7F);
  bench.add_row("K every lane at the largest value", k128, row);
  for (int l = 0; l < kLanes; ++l) row[l] = bf16(l & 1, 0, 1 + l % 127);
  bench.add_row("K subnormal lanes", k128, row);
  for (int l = 0; l < kLanes; ++l) row[l] = l % 3 == 0 ? 0xFFC1 : (l % 3 == 1 ? 0x7F80 : 0xFF80);
  bench.add_row("K non-finite lanes", k128, row);
  for (int l = 0; l < kLanes; ++l) row[l] = bf16(l & 1, 1 + l % 3, l % 128);
  bench.add_row("K tiny exponents", k128, row);
  const int k64 = bench.add_item(kKindK, false, false, 2);
  bench.add_row("K d 64 upper head masked", k64, random_lanes(bench.rng), true, 5);
  bench.add_row("K d 64 upper head masked, 0x7F62", k64, filled(0x7F62));
  const int q64 = bench.add_item(kKindQ, false, true, 3);
  row = filled(0x3F80);
  row[70] = bf16(1, 250, 3);
  bench.add_row("Q d 64 one large lane in the upper head", q64, row, true, 3);
  bench.add_row("Q d 64 every lane 0x7F62", q64, filled(0x7F62));
  const int v128 = bench.add_item(kKindV, true, true, 1);
  bench.add_row("V passes", v128, random_lanes(bench.rng));
  bench.add_row("V every lane 0x7F62", v128, filled(0x7F62));
  const int q64_masked = bench.add_item(kKindQ, false, false, 0);
  bench.add_row("Q d 64 upper head masked", q64_masked, random_lanes(bench.rng), true, 30);
  ok = bench.run() && ok;
  std::printf("directed rows: %llu rows, %llu with a rounding overflow, %d errors\n",
              (unsigned long long)bench.rows_checked, (unsigned long long)bench.overflow_rows, bench.failures);

  // Random rows: items of 1 to 6 rows, every kind, head dimension and tag, with bubbles
  // between rows and inside them, and long stretches back to back
  {
    const size_t first = bench.rows.size();
    for (int n = 0; n < 600; ++n) {
      const Kind kind = Kind(bench.rng() % 3);
      const bool d128 = bench.rng() & 1;
      const bool upper = d128 || (bench.rng() % 4 != 0);
      const int item = bench.add_item(kind, d128, upper, int(bench.rng() % kTags));
      const int count = 1 + int(bench.rng() % 6);
      const bool dense = n % 5 < 3;
      for (int r = 0; r < count; ++r) {
        const bool active = bench.rng() % 8 != 0;
        const int gap = dense ? 0 : (bench.rng() % 3 == 0 ? int(bench.rng() % 30) : 0);
        bench.add_row("random " + std::to_string(n) + "." + std::to_string(r), item, random_lanes(bench.rng),
                      active, gap);
        if (!dense) {
          Row& added = bench.rows.back();
          for (int b = 1; b < kBeats; ++b) added.gap[b] = bench.rng() % 5 == 0 ? int(bench.rng() % 4) : 0;
        }
      }
    }
    const uint64_t start = bench.cycle;
    ok = bench.run() && ok;
    std::printf("random rows: %zu rows in %llu cycles, %llu rows back to back, %llu with a rounding overflow, "
                "%d errors in all\n",
                bench.rows.size() - first, (unsigned long long)(bench.cycle - start),
                (unsigned long long)bench.back_to_back, (unsigned long long)bench.overflow_rows, bench.failures);
  }

  // Every word is checked in the cycle it is due, so a row that entered at one word per cycle
  // left each word exactly kLatency cycles after it entered.
  static_assert(kLeaveDelay + kBeats - 1 == kLatency, "latency at one word per cycle");
  std::printf("%llu rows entered at one word per cycle, each word out %llu cycles after it entered\n",
              (unsigned long long)bench.full_rate_rows, (unsigned long long)kLatency);

  bench.top->final();
  if (ok && bench.failures == 0) {
    std::printf("%llu words checked\nPASS\n", (unsigned long long)bench.beats_out);
    return 0;
  }
  std::printf("FAILED (%d errors)\n", bench.failures);
  return 1;
}
