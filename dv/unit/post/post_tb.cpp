// Post unit test: BF16 and INT8 rows, windowed row addresses and query halves in either order.
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vpost_tb_top.h"
#include "cit_numerics.h"
#include "verilated.h"

namespace {

constexpr int kRows = 128;
constexpr int kLanes = 128;
constexpr int kRowGroupRows = 8;
constexpr int kHalfRowGroups = 8;
constexpr int kBufs = 2;
constexpr uint64_t kAddrMask = (1ull << 40) - 1;
#ifndef POST_HAS_INT8OUT
#define POST_HAS_INT8OUT 1
#endif
constexpr bool kHasInt8 = POST_HAS_INT8OUT != 0;

uint32_t float_bits(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}

struct Half {
  uint64_t addr_lo = 0, addr_hi = 0;
  int rows = 0, run_w = 64, run_h = 1;
};

struct Block {
  bool job_end = false;
  int job = 0;
  int tag = 0;
  int bank = 0;
  bool d128 = false;
  unsigned half_valid = 1;
  unsigned qhalf_valid = 3;
  Half out[2];
  uint32_t token_stride = 0, row_stride = 0, plane_stride = 0;
  bool int8 = false;
  int group = 0;  // 0: 32, 1: 64, 2: 128
  int order[2] = {0, 1};
  std::vector<uint32_t> o;  // [row][lane]
  std::vector<uint32_t> l;  // [row][half]
};

struct Burst {
  int job = 0;
  int tag = 0;
  uint64_t addr = 0;
  std::vector<std::array<uint8_t, 32>> beats;
};

// One final row group as the RFU sends it
struct RowGroup {
  int block = 0;
  int row_group = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : top_(new Vpost_tb_top(context)), rng_(seed) {
    top_->rst_n = 0;
    idle();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }
  ~Bench() { top_->final(); }

  uint32_t next(uint32_t n) { return static_cast<uint32_t>(rng_() % n); }
  bool chance(int percent) { return next(100) < static_cast<uint32_t>(percent); }

  // STIMULUS
  uint32_t random_value() {
    const uint32_t kind = next(100);
    if (kind < 3) return 0;
    if (kind < 4) return 0x80000000u;
    if (kind < 5) return next(2) ? 0x7F800000u : 0xFF800000u;
    if (kind < 6) return 0x7FC00000u;
    if (kind < 7) return next(0x00800000u);  // subnormal
    const uint32_t sign = next(2) << 31;
    const uint32_t exponent = 100 + next(50);
    return sign | (exponent << 23) | next(1u << 23);
  }

  void add_block(bool allow_windowed, bool int8_full = false) {
    Block b;
    b.job = job_;
    b.tag = tag_;
    b.bank = bank_;
    bank_ ^= 1;
    b.d128 = chance(50);
    b.half_valid = b.d128 ? 1u : (chance(70) ? 3u : 1u);
    b.int8 = kHasInt8 && (int8_full || chance(50));
    b.group = static_cast<int>(next(3));
    const bool windowed = allow_windowed && !int8_full && chance(60);
    b.qhalf_valid = windowed ? 1u + next(3) : 3u;
    const int d_bytes = b.d128 ? 256 : 128;
    b.token_stride = static_cast<uint32_t>(d_bytes * (1 + next(3)));
    const uint64_t base = (static_cast<uint64_t>(next(1u << 24)) << 8) | (1ull << 36);
    if (windowed) {
      for (int h = 0; h < 2; ++h) {
        Half& half = b.out[h];
        half.run_w = 1 + static_cast<int>(next(8));
        half.run_h = 1 + static_cast<int>(next(8));
        half.rows = static_cast<int>(next(65));
        half.addr_lo = (base + static_cast<uint64_t>(next(4096)) * 256) & kAddrMask;
        half.addr_hi = (half.addr_lo + (1ull << 20)) & kAddrMask;
      }
      b.row_stride = b.token_stride * static_cast<uint32_t>(8 + next(8));
      b.plane_stride = b.row_stride * static_cast<uint32_t>(8 + next(8));
      b.order[0] = static_cast<int>(next(2));
      b.order[1] = 1 - b.order[0];
    } else {
      const int rows = int8_full || chance(70) ? kRows : static_cast<int>(next(kRows + 1));
      for (int h = 0; h < 2; ++h) {
        Half& half = b.out[h];
        half.run_w = 64;
        half.run_h = 1;
        half.rows = rows > 64 * h ? (rows - 64 * h > 64 ? 64 : rows - 64 * h) : 0;
        half.addr_lo = (base + static_cast<uint64_t>(64 * h) * b.token_stride) & kAddrMask;
        half.addr_hi = (half.addr_lo + (1ull << 20)) & kAddrMask;
      }
      b.row_stride = b.token_stride * 64;
      b.plane_stride = b.row_stride;
    }
    b.o.resize(kRows * kLanes);
    b.l.resize(kRows * 2);
    for (auto& v : b.o) v = random_value();
    for (auto& v : b.l) v = float_bits(static_cast<float>(1.0 + next(1000) / 7.0));
    const int index = static_cast<int>(blocks_.size());
    for (int k = 0; k < 2; ++k) {
      const int h = b.order[k];
      if (!((b.qhalf_valid >> h) & 1u)) continue;
      for (int rg = 0; rg < kHalfRowGroups; ++rg) {
        finals_.push_back({index, h * kHalfRowGroups + rg});
      }
    }
    expect_block(b);
    blocks_.push_back(b);
    block_stream_.push_back(index);
  }

  void add_job_end() {
    Block marker;
    marker.job_end = true;
    marker.job = job_;
    marker.tag = tag_;
    markers_.push_back({expected_.size(), job_});
    blocks_.push_back(marker);
    block_stream_.push_back(static_cast<int>(blocks_.size()) - 1);
    tag_ = (tag_ + 1) & 3;
    ++job_;
  }

  // REFERENCE
  static void put16(std::vector<uint8_t>& bytes, int at, uint16_t v) {
    bytes[at] = static_cast<uint8_t>(v);
    bytes[at + 1] = static_cast<uint8_t>(v >> 8);
  }

  void expect_row(const Block& b, int row, int head, uint64_t addr) {
    const int d = b.d128 ? 128 : 64;
    const int first_lane = b.d128 ? 0 : 64 * head;
    const uint32_t recip = cit::fp_recip(b.l[row * 2 + (b.d128 ? 0 : head)]);
    std::vector<uint32_t> x(d);
    for (int c = 0; c < d; ++c) x[c] = cit::fp_mul(b.o[row * kLanes + first_lane + c], recip);
    std::vector<uint8_t> bytes;
    if (b.int8) {
      const int g = 32 << b.group;
      const int width = g < d ? g : d;
      bytes.assign(d + 32, 0);
      std::vector<int32_t> q(d);
      for (int group = 0; group < d / width; ++group) {
        const uint16_t scale = cit::quantize_group(cit::kQuantK, &x[group * width], nullptr, width,
                                                   &q[group * width]);
        put16(bytes, d + 2 * group, scale);
      }
      for (int c = 0; c < d; ++c) bytes[c] = static_cast<uint8_t>(q[c]);
    } else {
      bytes.assign(2 * d, 0);
      for (int c = 0; c < d; ++c) put16(bytes, 2 * c, cit::fp_bf16(x[c]));
    }
    Burst burst;
    burst.job = b.job;
    burst.tag = b.tag;
    burst.addr = addr;
    burst.beats.resize(bytes.size() / 32);
    for (size_t beat = 0; beat < burst.beats.size(); ++beat) {
      std::memcpy(burst.beats[beat].data(), &bytes[beat * 32], 32);
    }
    expected_.push_back(burst);
  }

  void expect_block(const Block& b) {
    for (int k = 0; k < 2; ++k) {
      const int h = b.order[k];
      if (!((b.qhalf_valid >> h) & 1u)) continue;
      const Half& half = b.out[h];
      for (int n = 0; n < half.rows; ++n) {
        const uint64_t offset =
            static_cast<uint64_t>(n % half.run_w) * b.token_stride +
            static_cast<uint64_t>((n / half.run_w) % half.run_h) * b.row_stride +
            static_cast<uint64_t>(n / (half.run_w * half.run_h)) * b.plane_stride;
        const int row = 64 * h + n;
        expect_row(b, row, 0, (half.addr_lo + offset) & kAddrMask);
        if (!b.d128 && (b.half_valid & 2u)) expect_row(b, row, 1, (half.addr_hi + offset) & kAddrMask);
      }
    }
  }

  // SIMULATION
  void idle() {
    top_->block_valid = 0;
    top_->l_valid = 0;
    top_->o_valid = 0;
    top_->wr_ready = 0;
    top_->drain_tags = 0;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  void drive_block() {
    if (block_stream_.empty()) return;
    const Block& b = blocks_[block_stream_.front()];
    top_->block_valid = 1;
    top_->block_job_end = b.job_end;
    top_->block_tag = b.tag;
    top_->block_bank = b.bank;
    top_->block_head_dim_128 = b.d128;
    top_->block_half_valid = b.half_valid;
    top_->block_qhalf_valid = b.qhalf_valid;
    top_->block_addr_lo_0 = b.out[0].addr_lo;
    top_->block_addr_hi_0 = b.out[0].addr_hi;
    top_->block_rows_0 = b.out[0].rows;
    top_->block_run_w_0 = b.out[0].run_w;
    top_->block_run_h_0 = b.out[0].run_h;
    top_->block_addr_lo_1 = b.out[1].addr_lo;
    top_->block_addr_hi_1 = b.out[1].addr_hi;
    top_->block_rows_1 = b.out[1].rows;
    top_->block_run_w_1 = b.out[1].run_w;
    top_->block_run_h_1 = b.out[1].run_h;
    top_->block_token_stride = b.token_stride;
    top_->block_row_stride = b.row_stride;
    top_->block_plane_stride = b.plane_stride;
    top_->block_int8_out = b.int8;
    top_->block_group = b.group;
  }

  static void set_wide(VlWide<16>& port, const uint32_t* words) {
    for (int w = 0; w < 16; ++w) port[w] = words[w];
  }

  // Final values: the row sums first, then 64 lanes with random gaps
  void drive_finals() {
    if (lane_ < 0) {
      if (finals_.empty() || credits_ == 0 || gap_ > 0) {
        if (gap_ > 0) --gap_;
        return;
      }
      const RowGroup& rg = finals_.front();
      if (rg.block >= accepted_blocks_) return;
      const Block& b = blocks_[rg.block];
      uint32_t words[16];
      for (int r = 0; r < kRowGroupRows; ++r) {
        for (int half = 0; half < 2; ++half) {
          words[2 * r + half] = b.l[(rg.row_group * kRowGroupRows + r) * 2 + half];
        }
      }
      top_->l_valid = 1;
      top_->l_bank = b.bank;
      top_->l_row_group = rg.row_group;
      set_wide(top_->l_data, words);
      --credits_;
      lane_ = 0;
      gap_ = 2;
      return;
    }
    if (gap_ > 0) {
      --gap_;
      return;
    }
    if (chance(10)) return;
    const RowGroup& rg = finals_.front();
    const Block& b = blocks_[rg.block];
    uint32_t words[16];
    for (int r = 0; r < kRowGroupRows; ++r) {
      for (int half = 0; half < 2; ++half) {
        words[2 * r + half] = b.o[(rg.row_group * kRowGroupRows + r) * kLanes + 64 * half + lane_];
      }
    }
    top_->o_valid = 1;
    top_->o_bank = b.bank;
    top_->o_row_group = rg.row_group;
    top_->o_lane = lane_;
    set_wide(top_->o_data, words);
    if (++lane_ == 64) {
      lane_ = -1;
      finals_.pop_front();
      gap_ = static_cast<int>(next(40));
    }
  }

  // RESET BETWEEN ROW GROUPS
  // Keeps the first row groups of the last block and returns the bursts they write
  size_t keep_row_groups(int count) {
    const Block& b = blocks_.back();
    finals_.resize(static_cast<size_t>(count));
    const int rows_per_group = kRowGroupRows * (!b.d128 && (b.half_valid & 2u) ? 2 : 1);
    return observed_ + static_cast<size_t>(count * rows_per_group);
  }

  // Asserts rst_n between clock edges, holds it for some cycles and releases it before a rising
  // edge. Whatever Post held is lost, so the bench forgets the unwritten rows and starts again with
  // every credit, as the core does after its own reset.
  void reset_pulse(int low_cycles) {
    idle();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < low_cycles; ++i) tick();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    block_stream_.clear();
    finals_.clear();
    accepted_blocks_ = static_cast<int>(blocks_.size());
    block_shown_ = false;
    credits_ = kBufs;
    lane_ = -1;
    gap_ = 0;
    bank_ = 0;
    expected_.resize(observed_);
    beat_ = 0;
    markers_.resize(markers_seen_);
  }

  bool writes_idle() const { return beat_ == 0 && !top_->wr_valid; }

  // ABORT
  // The bench plays the core: once a job's tag drains it sends no more of the job's blocks and
  // starts none of its row groups, and it lowers the drain once Post reports the tag drained.
  void start_abort() {
    if (abort_job_ >= 0 || finals_.empty() || lane_ >= 0) return;
    const Block& b = blocks_[finals_.front().block];
    abort_job_ = b.job;
    abort_tag_ = b.tag;
    aborted_.resize(job_ + 1, false);
    aborted_[abort_job_] = true;
    ++aborts;
  }

  void drive_abort() {
    if (abort_job_ < 0) return;
    top_->drain_tags = 1u << abort_tag_;
    // A block already shown to Post stays until it is taken.
    std::deque<int> stream;
    for (size_t k = 0; k < block_stream_.size(); ++k) {
      const int index = block_stream_[k];
      if ((k == 0 && block_shown_) || blocks_[index].job != abort_job_) stream.push_back(index);
    }
    block_stream_.swap(stream);
    std::deque<RowGroup> finals;
    for (size_t k = 0; k < finals_.size(); ++k) {
      const bool started = k == 0 && lane_ >= 0;
      if (started || blocks_[finals_[k].block].job != abort_job_) finals.push_back(finals_[k]);
    }
    finals_.swap(finals);
  }

  void end_abort() {
    if (abort_job_ < 0) return;
    if ((top_->drained >> abort_tag_) & 1u) {
      if (++drained_cycles_ > 2) {
        abort_job_ = -1;
        drained_cycles_ = 0;
      }
    }
  }

  bool is_aborted(int job) const { return job < static_cast<int>(aborted_.size()) && aborted_[job]; }

  // Bursts of an aborted job may be missing; skip them until the observed burst matches.
  void skip_aborted(int tag, uint64_t addr) {
    while (observed_ < expected_.size() && is_aborted(expected_[observed_].job) &&
           (expected_[observed_].tag != tag || expected_[observed_].addr != addr)) {
      ++observed_;
      ++skipped;
    }
  }

  void check_write() {
    if (!(top_->wr_valid && top_->wr_ready)) return;
    if (beat_ == 0) skip_aborted(static_cast<int>(top_->wr_tag), top_->wr_addr);
    if (observed_ >= expected_.size()) {
      error("write beyond the expected rows");
      return;
    }
    const Burst& burst = expected_[observed_];
    std::array<uint8_t, 32> data;
    for (int w = 0; w < 8; ++w) {
      const uint32_t word = top_->wr_data[w];
      for (int k = 0; k < 4; ++k) data[4 * w + k] = static_cast<uint8_t>(word >> (8 * k));
    }
    const bool last = beat_ + 1 == static_cast<int>(burst.beats.size());
    if (top_->wr_tag != static_cast<unsigned>(burst.tag) || top_->wr_addr != burst.addr ||
        top_->wr_beats != burst.beats.size() || top_->wr_last != last) {
      std::printf("burst %zu beat %d: tag %u addr %010llx beats %u last %u, expected tag %d "
                  "addr %010llx beats %zu last %d\n",
                  observed_, beat_, top_->wr_tag, static_cast<unsigned long long>(top_->wr_addr),
                  top_->wr_beats, top_->wr_last, burst.tag,
                  static_cast<unsigned long long>(burst.addr), burst.beats.size(), last);
      error("write header mismatch");
    }
    if (data != burst.beats[beat_]) {
      std::printf("burst %zu beat %d data:", observed_, beat_);
      for (int k = 31; k >= 0; --k) std::printf("%02x", data[k]);
      std::printf("\n  expected:            ");
      for (int k = 31; k >= 0; --k) std::printf("%02x", burst.beats[beat_][k]);
      std::printf("\n");
      error("write data mismatch");
    }
    if (last) {
      beat_ = 0;
      ++observed_;
    } else {
      ++beat_;
    }
  }

  void skip_aborted_markers() {
    while (markers_seen_ < markers_.size() && is_aborted(markers_[markers_seen_].job)) {
      ++markers_seen_;
    }
  }

  void check_job_end() {
    skip_aborted_markers();
    if (!top_->jobend_valid) return;
    if (markers_seen_ >= markers_.size()) {
      error("job end without a marker");
      return;
    }
    skip_aborted(-1, 0);
    if (observed_ != markers_[markers_seen_].bursts) {
      std::printf("job end at burst %zu, expected after %zu\n", observed_,
                  markers_[markers_seen_].bursts);
      error("job end before its rows");
    }
    ++markers_seen_;
  }

  bool done() {
    if (!(block_stream_.empty() && finals_.empty() && lane_ < 0 && abort_job_ < 0)) return false;
    skip_aborted(-1, 0);
    skip_aborted_markers();
    return observed_ == expected_.size() && markers_seen_ == markers_.size();
  }

  void step(int ready_percent, int abort_percent = 0) {
    idle();
    if (abort_percent > 0 && next(10000) < static_cast<uint32_t>(abort_percent)) start_abort();
    drive_abort();
    drive_block();
    drive_finals();
    top_->wr_ready = chance(ready_percent);
    top_->eval();
    block_shown_ = top_->block_valid && !top_->block_ready;
    if (top_->block_valid && top_->block_ready) {
      block_stream_.pop_front();
      ++accepted_blocks_;
    }
    check_write();
    check_job_end();
    if (top_->credit) ++credits_;
    end_abort();
    tick();
  }

  void error(const char* what) {
    if (errors < 10) std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    ++errors;
  }

  int errors = 0;
  int aborts = 0;
  size_t skipped = 0;
  size_t bursts() const { return observed_; }
  uint64_t cycles() const { return cycle_; }
  int credits() const { return credits_; }

 private:
  std::unique_ptr<Vpost_tb_top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int tag_ = 0;
  int bank_ = 0;
  std::vector<Block> blocks_;
  std::deque<int> block_stream_;
  int accepted_blocks_ = 0;
  bool block_shown_ = false;
  std::deque<RowGroup> finals_;
  int credits_ = kBufs;
  int lane_ = -1;
  int gap_ = 0;
  std::vector<Burst> expected_;
  size_t observed_ = 0;
  int beat_ = 0;
  struct Marker {
    size_t bursts;
    int job;
  };
  std::vector<Marker> markers_;
  size_t markers_seen_ = 0;
  int job_ = 0;
  int abort_job_ = -1;
  int abort_tag_ = 0;
  int drained_cycles_ = 0;
  std::vector<bool> aborted_;
};

int run(VerilatedContext* context, const char* name, uint32_t seed, int blocks, bool windowed,
        int ready_percent, int abort_percent = 0) {
  Bench bench(context, seed);
  for (int block = 0; block < blocks; ++block) {
    bench.add_block(windowed);
    if (bench.chance(30) || block == blocks - 1) bench.add_job_end();
  }
  uint64_t limit = 400000;
  while (!bench.done() && bench.cycles() < limit && bench.errors == 0) {
    bench.step(ready_percent, abort_percent);
  }
  if (!bench.done() && bench.errors == 0) bench.error("timed out");
  for (int i = 0; i < 50; ++i) bench.step(100);
  if (bench.credits() != kBufs) bench.error("buffer credits not all returned");
  std::printf("%s: %zu row bursts (%zu dropped by %d aborts) in %llu cycles, %d errors\n", name,
              bench.bursts() - bench.skipped, bench.skipped, bench.aborts,
              static_cast<unsigned long long>(bench.cycles()), bench.errors);
  return bench.errors;
}

// A row group of INT8 output completes, Post is reset with nothing in flight, and the next block's
// first row group starts filling a few cycles after the reset. Every row of that block must still be
// bit-exact. The sweep covers both row group buffers (the count of row groups before the reset), the
// wait before the reset and the wait after it, so the first fill lands inside the reciprocal latency.
int run_reset_between_row_groups(VerilatedContext* context, uint32_t seed) {
  if (!kHasInt8) {
    std::printf("reset between row groups: not run, this build has no INT8 output\n");
    return 0;
  }
  const int waits_before[] = {0, 3, 20};
  const int waits_after[] = {0, 1, 2, 3, 5, 8, 12};
  int failures = 0;
  int cases = 0;
  size_t bursts = 0;
  for (int groups = 1; groups <= 2 * kHalfRowGroups; ++groups) {
    for (const int before : waits_before) {
      for (const int after : waits_after) {
        Bench bench(context, seed + static_cast<uint32_t>(cases));
        ++cases;

        // first block, cut after its row groups
        bench.add_block(false, true);
        const size_t target = bench.keep_row_groups(groups);
        uint64_t limit = bench.cycles() + 40000;
        while ((bench.bursts() < target || !bench.writes_idle()) && bench.cycles() < limit && !bench.errors) {
          bench.step(90);
        }
        if (bench.bursts() != target) bench.error("rows before the reset not written");
        for (int i = 0; i < before; ++i) bench.step(100);
        const size_t before_reset = bench.bursts();
        bench.reset_pulse(3);

        // next block, filled right after the reset
        for (int i = 0; i < after; ++i) bench.step(100);
        bench.add_block(false, true);
        bench.add_job_end();
        limit = bench.cycles() + 40000;
        while (!bench.done() && bench.cycles() < limit && bench.errors == 0) bench.step(90);
        if (!bench.done() && bench.errors == 0) bench.error("timed out");
        for (int i = 0; i < 50; ++i) bench.step(100);
        if (bench.credits() != kBufs) bench.error("buffer credits not all returned");
        bursts += bench.bursts() - before_reset;
        if (bench.errors) {
          std::printf("reset between row groups: %d row groups, reset %d cycles after the last write, "
                      "next fill %d cycles after the reset: %d errors\n",
                      groups, before, after, bench.errors);
          ++failures;
        }
      }
    }
  }
  std::printf("reset between row groups: %d cases, %zu row bursts after the resets, %d failing cases\n", cases,
              bursts, failures);
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int failures = 0;
  failures += run(context.get(), "dense", 11, 24, false, 90);
  failures += run(context.get(), "windowed", 12, 40, true, 90);
  failures += run(context.get(), "stalled writes", 13, 24, true, 30);
  failures += run(context.get(), "aborts", 14, 60, true, 70, 4);
  failures += run_reset_between_row_groups(context.get(), 1500);
  std::printf("%s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
