// FMCU unit test: random QK and PV streams against the numerics reference.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vfmcu_tb_top.h"
#include "cit_numerics.h"
#include "verilated.h"

namespace {

constexpr int kDpus = 8;
constexpr int kLatency = 14;  // FMCU_LATENCY
constexpr int kSumBits = 14;  // P_CODE_SUM_W
constexpr int kRowWords = 32;

// SIDE FIELDS (mac_side_t, most significant first)
struct Side {
  unsigned op, tag, row_group, index, last_beat, first_tile, last_tile, bank, half_valid,
      key_valid, group;
  uint32_t exp_alpha;
  uint64_t pack() const {
    uint64_t v = op;
    v = (v << 2) | tag;
    v = (v << 4) | row_group;
    v = (v << 6) | index;
    v = (v << 1) | last_beat;
    v = (v << 1) | first_tile;
    v = (v << 1) | last_tile;
    v = (v << 1) | bank;
    v = (v << 2) | half_valid;
    v = (v << 1) | key_valid;
    v = (v << 2) | group;
    v = (v << 32) | exp_alpha;
    return v;
  }
};

struct Stationary {
  uint32_t data[kRowWords];
  uint16_t scale[4];
  uint32_t sum[4];  // PV: P code sums, {hi g1, hi g0, lo g1, lo g0} as the scales
};

struct Beat {
  bool pv;
  bool head_dim_128;
  int group;  // 32, 64 or 128
  uint32_t data[kRowWords];
  uint16_t scale[4];
  uint16_t mid[4];
  Side side;
};

struct Expected {
  uint64_t cycle;
  uint64_t side;
  uint32_t value[kDpus][2];
};

// Cases counted by the reference
struct Coverage {
  uint64_t pv_lanes = 0;
  uint64_t mid_zero_terms = 0;     // mid = +0, checked against group_term
  uint64_t mid_zero_flips = 0;     // of those, a -0 term that became +0
  uint64_t mid_large_terms = 0;    // |mid| at 2^119 or 2^118
  uint64_t sum_zero_terms = 0;     // c = 0 with a non-zero mid
  uint64_t qk_negative_zero = 0;   // QK scores of -0
};

int field(const uint32_t* words, int bit, int width, bool is_signed) {
  uint32_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int b = bit + i;
    v |= ((words[b / 32] >> (b % 32)) & 1u) << i;
  }
  if (is_signed && (v >> (width - 1))) return static_cast<int>(v) - (1 << width);
  return static_cast<int>(v);
}

void set_field(uint32_t* words, int bit, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    const int b = bit + i;
    words[b / 32] &= ~(1u << (b % 32));
    words[b / 32] |= ((value >> i) & 1u) << (b % 32);
  }
}

// REFERENCE (Scores and Output update sections of the numerics specification)
// With mid = +0 a group term equals group_term, except that -0 becomes +0. This holds for the
// scales that P quantization can give (u finite and not negative), so other scales are skipped.
void check_mid_zero(const int32_t* p, const uint16_t* p_scale, const int32_t* v,
                    const uint16_t* v_scale, const uint16_t* v_mid, int group, Coverage& cov,
                    uint64_t& errors) {
  const int width = group < 64 ? group : 64;
  for (int g = 0; g < 64 / width; ++g) {
    int32_t n = 0;
    uint32_t c = 0;
    for (int key = g * width; key < (g + 1) * width; ++key) {
      n += p[key] * v[key];
      c += static_cast<uint32_t>(p[key]);
    }
    const uint16_t exponent = (v_mid[g] >> 7) & 0xFF;
    if (exponent == 245 || exponent == 246) ++cov.mid_large_terms;
    if (c == 0 && (v_mid[g] & 0x7FFF) != 0) ++cov.sum_zero_terms;
    const uint32_t u =
        cit::fp_mul(cit::fp_i2f(static_cast<int32_t>(c)), cit::bf16_widen(p_scale[g]));
    if (v_mid[g] != 0 || (u >> 31) != 0 || cit::fp_is_nonfinite(u)) continue;
    const uint32_t plain = cit::group_term(n, p_scale[g], v_scale[g]);
    const uint32_t with_mid = cit::group_term_mid(n, c, p_scale[g], v_scale[g], v_mid[g]);
    const uint32_t want = plain == 0x80000000u ? 0u : plain;
    ++cov.mid_zero_terms;
    if (plain == 0x80000000u) ++cov.mid_zero_flips;
    if (with_mid != want) {
      if (errors < 20)
        std::printf("model: group_term_mid %08x with mid +0, group_term %08x\n", with_mid, plain);
      ++errors;
    }
  }
}

void reference(const Stationary* rows, const Beat& beat, uint32_t out[kDpus][2], Coverage& cov,
               uint64_t& errors) {
  for (int dpu = 0; dpu < kDpus; ++dpu) {
    const Stationary& row = rows[dpu];
    if (!beat.pv) {
      int32_t q[128], k[128];
      for (int lane = 0; lane < 128; ++lane) {
        q[lane] = field(row.data, 4 * lane, 4, true);
        k[lane] = field(beat.data, 8 * lane, 8, true);
      }
      uint32_t score[2] = {0, 0};
      cit::score_row(q, row.scale, k, beat.scale, beat.head_dim_128 ? 128 : 64, beat.group,
                     score);
      out[dpu][0] = score[0];
      out[dpu][1] = beat.head_dim_128 ? 0u : score[1];
      if (score[0] == 0x80000000u) ++cov.qk_negative_zero;
      if (!beat.head_dim_128 && score[1] == 0x80000000u) ++cov.qk_negative_zero;
    } else {
      for (int half = 0; half < 2; ++half) {
        int32_t p[64], v[64];
        for (int key = 0; key < 64; ++key) {
          p[key] = field(row.data, 512 * half + 8 * key, 8, false);
          v[key] = field(beat.data, 256 * half + 4 * key, 4, true);
        }
        const uint16_t p_scale[2] = {row.scale[2 * half], row.scale[2 * half + 1]};
        const uint16_t v_scale[2] = {beat.scale[2 * half], beat.scale[2 * half + 1]};
        const uint16_t v_mid[2] = {beat.mid[2 * half], beat.mid[2 * half + 1]};
        out[dpu][half] = cit::pv_lane_mid(p, p_scale, v, v_scale, v_mid, beat.group);
        check_mid_zero(p, p_scale, v, v_scale, v_mid, beat.group, cov, errors);
        ++cov.pv_lanes;
      }
    }
  }
}

// STIMULUS
class Generator {
 public:
  explicit Generator(uint32_t seed) : rng_(seed) {}

  uint32_t next(uint32_t n) { return static_cast<uint32_t>(rng_() % n); }
  bool chance(int percent) { return next(100) < static_cast<uint32_t>(percent); }

  // V middle: +0 often, 2^118 and 2^119 (the largest below the 2^120 bound), and any sign.
  uint16_t mid() {
    const uint32_t pick = next(100);
    if (pick < 25) return 0x0000;
    if (pick < 27) return 0x8000;
    if (pick < 29) return static_cast<uint16_t>(next(0x80));  // subnormal, read as zero
    if (pick < 39)
      return static_cast<uint16_t>((chance(50) ? 0x8000 : 0) | ((245 + next(2)) << 7) | next(128));
    if (pick < 40) return static_cast<uint16_t>(0x7F80 | (chance(50) ? 0 : 1 + next(0x7F)));
    const uint32_t exponent = 90 + next(100);
    return static_cast<uint16_t>((chance(50) ? 0x8000 : 0) | (exponent << 7) | next(128));
  }

  uint16_t scale() {
    const uint32_t pick = next(100);
    if (pick < 4) return 0x0000;                          // all-zero group
    if (pick < 6) return static_cast<uint16_t>(next(0x80));  // subnormal, read as zero
    if (pick < 7) return static_cast<uint16_t>(0x7E00 + next(0x80));  // overflow territory
    if (pick < 9) return static_cast<uint16_t>(((1 + next(30)) << 7) | next(128));  // flush territory
    if (pick < 10) return static_cast<uint16_t>(0x7F80 | (chance(50) ? 0 : 1 + next(0x7F)));  // Inf, NaN
    if (pick < 11) return static_cast<uint16_t>(0x8000 | ((110 + next(30)) << 7) | next(128));  // negative
    const uint32_t exponent = 110 + next(30);
    return static_cast<uint16_t>((exponent << 7) | next(128));
  }

  // Fills width-bit codes at stride bits; mode picks special groups of 32 codes.
  void codes(uint32_t* words, int base, int count, int width, bool is_signed) {
    for (int start = 0; start < count; start += 32) {
      const uint32_t mode = next(10);
      const int lo = is_signed ? -(1 << (width - 1)) : 0;
      const int hi = is_signed ? (1 << (width - 1)) - 1 : (1 << width) - 1;
      const int equal = lo + static_cast<int>(next(static_cast<uint32_t>(hi - lo + 1)));
      for (int i = start; i < start + 32 && i < count; ++i) {
        int v;
        switch (mode) {
          case 0: v = 0; break;
          case 1: v = equal; break;
          case 2: v = hi; break;
          case 3: v = chance(50) ? lo : lo + 1; break;  // K at -128 and -127, INT4 at -8, -7
          case 4: v = chance(50) ? hi : -hi; break;
          default: v = lo + static_cast<int>(next(static_cast<uint32_t>(hi - lo + 1)));
        }
        set_field(words, base + width * i, width, static_cast<uint32_t>(v) & ((1u << width) - 1));
      }
    }
  }

  void random_words(uint32_t* words) {
    for (int i = 0; i < kRowWords; ++i) words[i] = static_cast<uint32_t>(rng_());
  }

  Stationary stationary(bool pv) {
    Stationary row;
    random_words(row.data);  // unused bits carry noise
    if (pv) {
      codes(row.data, 0, 64, 8, false);
      codes(row.data, 512, 64, 8, false);
      if (chance(10)) {
        for (int key = 0; key < 64; ++key) set_field(row.data, 512 * next(2) + 8 * key, 8, 0);
      }
    } else {
      codes(row.data, 0, 128, 4, true);
      if (chance(10)) {
        for (int lane = 0; lane < 128; ++lane) set_field(row.data, 4 * lane, 4, 0);
      }
    }
    for (auto& s : row.scale) s = scale();
    if (!pv && chance(10)) {
      for (auto& s : row.scale) s |= 0x8000;
    }
    for (auto& s : row.sum) s = 0;
    return row;
  }

  void beat_data(Beat& beat) {
    random_words(beat.data);
    if (beat.pv) {
      codes(beat.data, 0, 128, 4, true);
    } else {
      codes(beat.data, 0, 128, 8, true);
    }
    for (auto& s : beat.scale) s = scale();
    for (auto& m : beat.mid) m = beat.pv ? mid() : static_cast<uint16_t>(rng_());
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

// P code sums of each head half and key group, as the P quantizer writes them
void set_sums(Stationary& row, int group) {
  for (int half = 0; half < 2; ++half) {
    uint32_t sums[2] = {0, 0};
    for (int key = 0; key < 64; ++key) {
      const int g = (group == 32 && key >= 32) ? 1 : 0;
      sums[g] += static_cast<uint32_t>(field(row.data, 512 * half + 8 * key, 8, false));
    }
    row.sum[2 * half] = sums[0];
    row.sum[2 * half + 1] = sums[1];
  }
}

struct Op {
  bool pv;
  bool head_dim_128;
  int group;
  int beats;
  Stationary rows[kDpus];
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vfmcu_tb_top>(context.get());

  Generator gen(20261220u);
  const int kOps = 400;
  const int kResetOp = 150;

  uint64_t cycle = 0;
  uint64_t checked = 0;
  uint64_t errors = 0;
  std::deque<Expected> expected;
  Coverage cov;

  auto tick = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
  };

  auto clear_inputs = [&]() {
    top->load_valid = 0;
    top->beat_valid = 0;
    top->beat_swap = 0;
  };

  auto check_outputs = [&]() {
    const bool want = !expected.empty() && expected.front().cycle == cycle;
    if (top->result_valid != want) {
      if (errors < 20)
        std::printf("cycle %llu: result_valid %d, expected %d\n",
                    static_cast<unsigned long long>(cycle), top->result_valid, want);
      ++errors;
    }
    if (!want) return;
    const Expected& e = expected.front();
    if (top->result_side != e.side) {
      if (errors < 20)
        std::printf("cycle %llu: side %014llx, expected %014llx\n",
                    static_cast<unsigned long long>(cycle),
                    static_cast<unsigned long long>(top->result_side),
                    static_cast<unsigned long long>(e.side));
      ++errors;
    }
    for (int dpu = 0; dpu < kDpus; ++dpu) {
      for (int half = 0; half < 2; ++half) {
        const uint32_t got = top->result_value[dpu * 2 + half];
        if (got != e.value[dpu][half]) {
          if (errors < 20)
            std::printf("cycle %llu: dpu %d half %d value %08x, expected %08x\n",
                        static_cast<unsigned long long>(cycle), dpu, half, got,
                        e.value[dpu][half]);
          ++errors;
        }
      }
    }
    ++checked;
    expected.pop_front();
  };

  // Reset from random state
  clear_inputs();
  top->rst_n = 0;
  for (int i = 0; i < 4; ++i) tick();
  top->rst_n = 1;

  Stationary active[kDpus];
  Stationary shadow[kDpus];
  Op current{};
  Op next{};
  int current_left = 0;
  int next_loaded = 0;
  bool have_next = false;
  int ops_started = 0;
  int counts[2][2][3] = {};

  auto make_op = [&]() {
    Op op;
    op.pv = gen.chance(50);
    op.head_dim_128 = gen.chance(50);
    const int g = static_cast<int>(gen.next(3));
    op.group = 32 << g;
    op.beats = gen.chance(30) ? 64 : 1 + static_cast<int>(gen.next(20));
    for (auto& row : op.rows) {
      row = gen.stationary(op.pv);
      if (op.pv) {
        set_sums(row, op.group);
      } else {
        for (auto& s : row.sum) s = gen.next(1u << kSumBits);  // QK ignores them
      }
    }
    counts[op.pv][op.head_dim_128][g]++;
    return op;
  };

  auto group_code = [](int group) { return group == 32 ? 0u : group == 64 ? 1u : 2u; };

  while (ops_started < kOps || current_left > 0 || !expected.empty()) {
    clear_inputs();

    // Mid-traffic reset: in-flight results are dropped and the rows must be reloaded.
    if (ops_started == kResetOp && current_left == 0 && have_next && next_loaded == kDpus) {
      top->rst_n = 0;
      tick();
      tick();
      top->rst_n = 1;
      expected.clear();
      if (top->result_valid) {
        std::printf("result_valid high right after reset\n");
        ++errors;
      }
      next_loaded = 0;
      ++ops_started;  // the reset stands in for one op
      check_outputs();
      tick();
      continue;
    }

    // Beat
    bool send = false;
    bool swap = false;
    if (current_left == 0 && have_next && next_loaded == kDpus && gen.chance(80)) {
      swap = true;
      send = true;
    } else if (current_left > 0 && gen.chance(85)) {
      send = true;
    }

    if (send) {
      if (swap) {
        for (int d = 0; d < kDpus; ++d) shadow[d] = next.rows[d];
        current = next;
        current_left = next.beats;
        have_next = false;
        ++ops_started;
        for (int d = 0; d < kDpus; ++d) active[d] = shadow[d];
      }
      Beat beat;
      beat.pv = current.pv;
      beat.head_dim_128 = current.head_dim_128;
      beat.group = current.group;
      gen.beat_data(beat);
      beat.side.op = current.pv ? 1u : 0u;
      beat.side.tag = gen.next(4);
      beat.side.row_group = gen.next(16);
      beat.side.index = gen.next(64);
      beat.side.last_beat = current_left == 1;
      beat.side.first_tile = gen.next(2);
      beat.side.last_tile = gen.next(2);
      beat.side.bank = gen.next(2);
      beat.side.half_valid = gen.next(4);
      beat.side.key_valid = gen.next(2);
      beat.side.group = group_code(current.group);
      beat.side.exp_alpha = static_cast<uint32_t>(gen.rng()());

      top->beat_valid = 1;
      top->beat_swap = swap;
      top->beat_head_dim_128 = beat.head_dim_128;
      for (int w = 0; w < kRowWords; ++w) top->beat_data[w] = beat.data[w];
      top->beat_scales = 0;
      for (int s = 3; s >= 0; --s) top->beat_scales = (top->beat_scales << 16) | beat.scale[s];
      top->beat_mids = 0;
      for (int s = 3; s >= 0; --s) top->beat_mids = (top->beat_mids << 16) | beat.mid[s];
      top->beat_side = beat.side.pack();

      Expected e;
      e.cycle = cycle + kLatency;
      e.side = beat.side.pack();
      reference(active, beat, e.value, cov, errors);
      expected.push_back(e);
      --current_left;
    }

    if (!have_next && ops_started < kOps) {
      next = make_op();
      have_next = true;
      next_loaded = 0;
    }

    // Shadow load
    if (have_next && next_loaded < kDpus && gen.chance(60)) {
      top->load_valid = 1;
      top->load_op = next.pv;
      top->load_dpu = static_cast<uint8_t>(next_loaded);
      for (int w = 0; w < kRowWords; ++w) top->load_data[w] = next.rows[next_loaded].data[w];
      top->load_scales = 0;
      for (int s = 3; s >= 0; --s)
        top->load_scales = (top->load_scales << 16) | next.rows[next_loaded].scale[s];
      top->load_sums = 0;
      for (int s = 3; s >= 0; --s)
        top->load_sums = (top->load_sums << kSumBits) | next.rows[next_loaded].sum[s];
    }

    if (top->load_valid) ++next_loaded;

    top->eval();
    check_outputs();
    tick();
  }

  for (int i = 0; i < 20; ++i) {
    clear_inputs();
    top->eval();
    check_outputs();
    tick();
  }

  std::printf("fmcu: %llu results checked over %llu cycles, %llu errors\n",
              static_cast<unsigned long long>(checked), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(errors));
  std::printf("  PV lanes %llu, terms with mid +0 %llu (-0 to +0 %llu), mid near 2^119 %llu, "
              "c = 0 with a mid %llu; QK scores of -0 %llu\n",
              static_cast<unsigned long long>(cov.pv_lanes),
              static_cast<unsigned long long>(cov.mid_zero_terms),
              static_cast<unsigned long long>(cov.mid_zero_flips),
              static_cast<unsigned long long>(cov.mid_large_terms),
              static_cast<unsigned long long>(cov.sum_zero_terms),
              static_cast<unsigned long long>(cov.qk_negative_zero));
  const bool covered = cov.mid_zero_flips > 0 && cov.mid_large_terms > 0 &&
                       cov.sum_zero_terms > 0 && cov.qk_negative_zero > 0;
  if (!covered) {
    std::printf("a required case was not reached\n");
    ++errors;
  }
  const char* op_name[2] = {"QK", "PV"};
  for (int pv = 0; pv < 2; ++pv)
    for (int d = 0; d < 2; ++d)
      std::printf("  %s d=%d: g32 %d, g64 %d, g128 %d ops\n", op_name[pv], d ? 128 : 64,
                  counts[pv][d][0], counts[pv][d][1], counts[pv][d][2]);
  top->final();
  if (errors != 0 || checked == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
