// Unit testbench of the tile manager in windowed mode: post streams against
// the Traversal rules, slot balance and DRAM bytes against the optimal replay.
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vcit_stmu_tb_top.h"
#include "verilated.h"

namespace {

constexpr int kCores = 4;
constexpr int kKvSlots = 30;
constexpr int kSlots = 38;

struct Shape {
  int t, h, w;
};

struct Job {
  int heads = 1;
  bool d128 = true;
  Shape grid{8, 8, 8};
  Shape tile_log2{0, 3, 3};
  Shape window{3, 1, 1};
  Shape group_log2{3, 0, 0};
  uint64_t q_base = 0x1000000000ull, k_base = 0x2000000000ull, v_base = 0x3000000000ull,
           o_base = 0x4000000000ull;
  uint32_t token_stride = 256;
  uint32_t q_head_stride = 0, kv_head_stride = 0;
};

int dim(const Shape& s, int d) { return d == 0 ? s.t : (d == 1 ? s.h : s.w); }

struct Tile {
  int c[3];
  bool operator<(const Tile& o) const {
    return std::tie(c[0], c[1], c[2]) < std::tie(o.c[0], o.c[1], o.c[2]);
  }
  bool operator==(const Tile& o) const {
    return c[0] == o.c[0] && c[1] == o.c[1] && c[2] == o.c[2];
  }
};

// SPECIFICATION MODEL
struct Geometry {
  int n[3], w[3], s[3], g[3], extent[3], grid[3];
  explicit Geometry(const Job& job) {
    for (int d = 0; d < 3; d++) {
      grid[d] = dim(job.grid, d);
      s[d] = 1 << dim(job.tile_log2, d);
      n[d] = (grid[d] + s[d] - 1) / s[d];
      w[d] = dim(job.window, d);
      g[d] = 1 << dim(job.group_log2, d);
      extent[d] = std::min(w[d], n[d]);
    }
  }
  int start(int d, int i) const {
    if (n[d] < w[d]) return 0;
    int x = i - (w[d] - 1) / 2;
    return std::clamp(x, 0, n[d] - w[d]);
  }
  int valid(int d, int i) const { return std::min(s[d], grid[d] - i * s[d]); }
  int rows(const Tile& t) const { return valid(0, t.c[0]) * valid(1, t.c[1]) * valid(2, t.c[2]); }
  bool in_window(const Tile& q, const Tile& x) const {
    for (int d = 0; d < 3; d++) {
      int lo = start(d, q.c[d]);
      if (x.c[d] < lo || x.c[d] > lo + extent[d] - 1) return false;
    }
    return true;
  }
  bool is_first(const Tile& q, const Tile& x) const {
    for (int d = 0; d < 3; d++)
      if (x.c[d] != start(d, q.c[d])) return false;
    return true;
  }
  bool is_last(const Tile& q, const Tile& x) const {
    for (int d = 0; d < 3; d++)
      if (x.c[d] != start(d, q.c[d]) + extent[d] - 1) return false;
    return true;
  }
  bool same_window(const Tile& a, const Tile& b) const {
    for (int d = 0; d < 3; d++)
      if (start(d, a.c[d]) != start(d, b.c[d])) return false;
    return true;
  }
};

struct Pair {
  Tile a, b;
  bool has_b;
};

struct GroupPlan {
  std::vector<Pair> pairs;
  std::vector<Tile> box;
};

std::vector<GroupPlan> plan_unit(const Geometry& geo) {
  std::vector<GroupPlan> groups;
  int ng[3];
  for (int d = 0; d < 3; d++) ng[d] = (geo.n[d] + geo.g[d] - 1) / geo.g[d];
  for (int a = 0; a < ng[0]; a++)
    for (int b = 0; b < ng[1]; b++)
      for (int c = 0; c < ng[2]; c++) {
        int gi[3] = {a, b, c};
        std::vector<Tile> list;
        int lo[3], hi[3];
        for (int d = 0; d < 3; d++) {
          lo[d] = gi[d] * geo.g[d];
          hi[d] = std::min(lo[d] + geo.g[d], geo.n[d]) - 1;
        }
        for (int i = lo[0]; i <= hi[0]; i++)
          for (int j = lo[1]; j <= hi[1]; j++)
            for (int k = lo[2]; k <= hi[2]; k++) list.push_back(Tile{{i, j, k}});
        GroupPlan plan;
        std::vector<bool> paired(list.size(), false);
        for (size_t i = 0; i < list.size(); i++) {
          if (paired[i]) continue;
          for (size_t j = i + 1; j < list.size(); j++) {
            if (!paired[j] && geo.same_window(list[i], list[j])) {
              paired[i] = paired[j] = true;
              plan.pairs.push_back(Pair{list[i], list[j], true});
              break;
            }
          }
        }
        int open = -1;
        for (size_t i = 0; i < list.size(); i++) {
          if (paired[i]) continue;
          if (open < 0) {
            open = static_cast<int>(i);
          } else {
            plan.pairs.push_back(Pair{list[open], list[i], true});
            open = -1;
          }
        }
        if (open >= 0) plan.pairs.push_back(Pair{list[open], list[open], false});
        int blo[3], bhi[3];
        for (int d = 0; d < 3; d++) {
          blo[d] = geo.start(d, list.front().c[d]);
          bhi[d] = geo.start(d, list.back().c[d]) + geo.extent[d] - 1;
        }
        for (int i = blo[0]; i <= bhi[0]; i++)
          for (int j = blo[1]; j <= bhi[1]; j++)
            for (int k = blo[2]; k <= bhi[2]; k++) plan.box.push_back(Tile{{i, j, k}});
        groups.push_back(plan);
      }
  return groups;
}

// Optimal replacement over one unit's visits; returns KV rows fetched
int64_t optimal_rows(const Geometry& geo, const std::vector<GroupPlan>& groups) {
  std::vector<Tile> visits;
  for (const auto& g : groups)
    for (const auto& t : g.box) visits.push_back(t);
  std::vector<size_t> next(visits.size(), SIZE_MAX);
  std::map<Tile, size_t> seen;
  for (size_t i = visits.size(); i-- > 0;) {
    auto it = seen.find(visits[i]);
    next[i] = it == seen.end() ? SIZE_MAX : it->second;
    seen[visits[i]] = i;
  }
  std::map<Tile, size_t> cache;  // tile -> next use
  int64_t rows = 0;
  for (size_t i = 0; i < visits.size(); i++) {
    auto it = cache.find(visits[i]);
    if (it == cache.end()) {
      rows += geo.rows(visits[i]);
      if (static_cast<int>(cache.size()) == kKvSlots) {
        auto victim = cache.begin();
        for (auto c = cache.begin(); c != cache.end(); ++c)
          if (c->second > victim->second) victim = c;
        cache.erase(victim);
      }
    }
    cache[visits[i]] = next[i];
  }
  return rows;
}

int64_t query_rows(const Geometry& geo) {
  int64_t rows = 0;
  for (int i = 0; i < geo.n[0]; i++)
    for (int j = 0; j < geo.n[1]; j++)
      for (int k = 0; k < geo.n[2]; k++) rows += geo.rows(Tile{{i, j, k}});
  return rows;
}

// BIT ACCESS ON WIDE PORTS
template <typename T>
uint64_t bits(const T& value, int lo, int width) {
  uint64_t out = 0;
  for (int b = 0; b < width; b++) {
    int bit = lo + b;
    uint64_t v;
    if constexpr (sizeof(T) <= 8) {
      v = (static_cast<uint64_t>(value) >> bit) & 1u;
    } else {
      v = (value[bit / 32] >> (bit % 32)) & 1u;
    }
    out |= v << b;
  }
  return out;
}

struct Expected {
  int kind;  // 0 Q, 1 KV, 2 job end
  int unit;
  Tile a, b;
  bool has_b;
  int serve, first, last;
};

struct Delayed {
  uint64_t due;
  int slot, gen;
};

struct Work {
  int kind, stage, gen, dest;
  int beats;
  uint64_t accepted;
  uint64_t landed = 0;
  uint64_t done = UINT64_MAX;
};

// Timed mode: the quantizer, memory and cores take their cycles at d = 128 instead of random
// handshakes, so the run gives an estimate of multiplier use and of how far fetches run ahead.
struct Timing {
  bool on = false;
  uint64_t read_latency = 200;
  uint64_t kv_item = 675;      // K or V item of the quantizer
  uint64_t q_item = 600;       // query half
  uint64_t kv_copy = 400;      // core intake copy of a KV tile
  uint64_t q_copy = 260;
  uint64_t half_cycles = 1024; // QK and PV of one query half on one KV tile
};

struct CoreTiming {
  uint64_t intake_free = 0;
  uint64_t last_end = 0;
  std::deque<uint64_t> kv_ends;  // processing ends of the last two KV tiles
  std::deque<uint64_t> block_ends;
  uint64_t blocks = 0;
  uint64_t busy = 0;
};

int run(const Job& job, uint64_t seed, const Timing& timing) {
  Geometry geo(job);
  auto groups = plan_unit(geo);
  int units = job.d128 ? job.heads : (job.heads + 1) / 2;
  int d = job.d128 ? 128 : 64;

  // Expected posts per core
  std::array<std::deque<Expected>, kCores> expect;
  for (int u = 0; u < units; u++) {
    for (const auto& g : groups) {
      for (size_t p = 0; p < g.pairs.size(); p++)
        expect[p].push_back(Expected{0, u, g.pairs[p].a, g.pairs[p].b, g.pairs[p].has_b, 0, 0, 0});
      for (const auto& x : g.box) {
        for (size_t p = 0; p < g.pairs.size(); p++) {
          Expected e{1, u, x, x, false, 0, 0, 0};
          for (int half = 0; half < 2; half++) {
            if (half == 1 && !g.pairs[p].has_b) continue;
            const Tile& q = half ? g.pairs[p].b : g.pairs[p].a;
            if (geo.in_window(q, x)) {
              e.serve |= 1 << half;
              if (geo.is_first(q, x)) e.first |= 1 << half;
              if (geo.is_last(q, x)) e.last |= 1 << half;
            }
          }
          if (e.serve) expect[p].push_back(e);
        }
      }
    }
  }
  for (int c = 0; c < kCores; c++) expect[c].push_back(Expected{2, 0, {}, {}, false, 0, 0, 0});

  // Tile start offsets in bytes
  auto tile_offset = [&](const Tile& t) {
    uint64_t row_stride = uint64_t{job.token_stride} * job.grid.w;
    uint64_t plane_stride = row_stride * job.grid.h;
    return uint64_t(t.c[0] * geo.s[0]) * plane_stride + uint64_t(t.c[1] * geo.s[1]) * row_stride +
           uint64_t(t.c[2] * geo.s[2]) * job.token_stride;
  };
  std::map<uint64_t, std::pair<int, Tile>> k_address;  // lower head address -> unit, tile
  std::map<uint64_t, Tile> any_address;  // every head of Q, K and V -> tile
  for (int u = 0; u < units; u++)
    for (int i = 0; i < geo.n[0]; i++)
      for (int j = 0; j < geo.n[1]; j++)
        for (int k = 0; k < geo.n[2]; k++) {
          Tile t{{i, j, k}};
          int head = job.d128 ? u : 2 * u;
          k_address[job.k_base + uint64_t(head) * job.kv_head_stride + tile_offset(t)] = {u, t};
          for (int h = 0; h < job.heads; h++) {
            any_address[job.q_base + uint64_t(h) * job.q_head_stride + tile_offset(t)] = t;
            any_address[job.k_base + uint64_t(h) * job.kv_head_stride + tile_offset(t)] = t;
            any_address[job.v_base + uint64_t(h) * job.kv_head_stride + tile_offset(t)] = t;
          }
        }

  auto top = std::make_unique<Vcit_stmu_tb_top>();
  std::mt19937_64 rng(seed);
  auto chance = [&](int percent) { return static_cast<int>(rng() % 100) < percent; };

  // Job ports
  uint32_t row_stride = job.token_stride * job.grid.w;
  uint32_t plane_stride = row_stride * job.grid.h;
  top->job_tag = 1;
  top->job_windowed = 1;
  top->job_head_dim_128 = job.d128;
  top->job_heads = job.heads;
  top->job_q_len = 64;
  top->job_kv_len = 64;
  top->job_grid = ((job.grid.t - 1) << 16) | ((job.grid.h - 1) << 8) | (job.grid.w - 1);
  top->job_tile_log2 = (job.tile_log2.t << 6) | (job.tile_log2.h << 3) | job.tile_log2.w;
  top->job_window = ((job.window.t - 1) << 6) | ((job.window.h - 1) << 3) | (job.window.w - 1);
  top->job_group_log2 = (job.group_log2.t << 4) | (job.group_log2.h << 2) | job.group_log2.w;
  top->job_q_base = job.q_base;
  top->job_k_base = job.k_base;
  top->job_v_base = job.v_base;
  top->job_o_base = job.o_base;
  top->job_token_stride = job.token_stride;
  top->job_q_head_stride = job.q_head_stride;
  top->job_kv_head_stride = job.kv_head_stride;
  top->job_row_stride = row_stride;
  top->job_plane_stride = plane_stride;

  std::array<int, kSlots> stage_kind{}, stage_dest{};
  std::array<std::pair<int, Tile>, kSlots> slot_tile{};
  std::array<int, kSlots> stage_left{};
  std::deque<Work> works;
  std::array<std::deque<Delayed>, kCores> core_decs;
  std::array<uint64_t, kCores> core_busy_until{};
  std::array<CoreTiming, kCores> cores_timed{};
  uint64_t port_free = 0;
  uint64_t quantizer_free = 0;
  int64_t bytes = 0;
  int errors = 0;
  bool job_sent = false;
  std::array<bool, kCores> ended{};
  uint64_t cycle = 0;
  uint64_t end_cycle = 0;
  bool drained_before = false;
  const uint64_t kLimit = 20000000;

  auto fail = [&](const char* what, int core) {
    if (errors < 10) std::printf("  cycle %llu core %d: %s\n", (unsigned long long)cycle, core, what);
    errors++;
  };

  top->rst_n = 0;
  top->clk = 0;
  top->eval();
  for (int i = 0; i < 4; i++) {
    top->clk = !top->clk;
    top->eval();
  }
  top->rst_n = 1;

  while (cycle < kLimit) {
    // INPUTS FOR THIS CYCLE
    top->job_valid = !job_sent;
    top->rd_ready = timing.on ? 1 : chance(80);
    top->work_ready = timing.on ? works.size() < 5 : chance(80);
    top->post_ready = 0;
    for (int c = 0; c < kCores; c++)
      if (timing.on ? cycle >= cores_timed[c].intake_free : chance(60)) top->post_ready |= 1 << c;
    top->done_valid = 0;
    top->kvq_dec_valid = 0;
    if (timing.on && !works.empty() && works.front().beats <= 0 &&
        works.front().done == UINT64_MAX) {
      Work& w = works.front();
      uint64_t start = std::max({cycle, w.landed, quantizer_free});
      w.done = start + (w.kind == 0 ? timing.q_item : timing.kv_item);
      quantizer_free = w.done;
    }
    bool item_finished = !works.empty() && works.front().beats <= 0 &&
        (timing.on ? cycle >= works.front().done : cycle >= works.front().accepted + 30);
    if (item_finished) {
      top->done_valid = 1;
      top->kvq_dec_valid = 1;
      top->kvq_dec_slot = works.front().stage;
      top->kvq_dec_gen = works.front().gen;
      works.pop_front();
    }
    top->core_dec_valid = 0;
    for (int c = 0; c < kCores; c++) {
      if (!core_decs[c].empty() && core_decs[c].front().due <= cycle) {
        top->core_dec_valid |= 1 << c;
        top->core_dec_slot = (top->core_dec_slot & ~(0x3Fu << (6 * c))) |
                             (uint32_t(core_decs[c].front().slot) << (6 * c));
        top->core_dec_gen = (top->core_dec_gen & ~(0xFu << (4 * c))) |
                            (uint32_t(core_decs[c].front().gen) << (4 * c));
        core_decs[c].pop_front();
      }
    }
    top->eval();

    // OBSERVE HANDSHAKES
    if (top->job_valid && top->job_ready) job_sent = true;
    if (top->work_valid && top->work_ready) {
      Work w{int(top->work_kind), int(top->work_stage_slot), int(top->work_stage_gen),
             int(top->work_dest_slot), int(top->work_stage_beats), cycle};
      stage_kind[w.stage] = w.kind;
      stage_dest[w.stage] = w.dest;
      stage_left[w.stage] = w.beats;
      works.push_back(w);
    }
    if (top->rd_valid && top->rd_ready) {
      uint64_t c0 = bits(top->rd_counts, 0, 7), c1 = bits(top->rd_counts, 7, 7),
               c2 = bits(top->rd_counts, 14, 7);
      int beats = int(c0 * c1 * c2 * top->rd_elem_beats);
      bytes += int64_t(beats) * 32;
      int stage = top->rd_dest_slot;
      uint64_t landed = std::max(cycle, port_free) + beats;
      port_free = landed;
      for (auto& w : works)
        if (w.stage == stage && w.beats > 0) {
          w.beats -= beats;
          w.landed = std::max(w.landed, landed + timing.read_latency);
          break;
        }
      {
        auto it = any_address.find(top->rd_addr);
        if (it == any_address.end()) {
          fail("read at an address that starts no tile of Q, K or V", -1);
        } else {
          const Tile& t = it->second;
          if (int(c0) != geo.valid(2, t.c[2]) || int(c1) != geo.valid(1, t.c[1]) ||
              int(c2) != geo.valid(0, t.c[0]) ||
              bits(top->rd_strides, 32, 32) != row_stride ||
              bits(top->rd_strides, 64, 32) != plane_stride)
            fail("read counts or strides do not match the tile", -1);
        }
      }
      if (stage_kind[stage] == 1 && top->rd_dest_word_offset == 0) {
        auto it = k_address.find(top->rd_addr);
        if (it == k_address.end()) {
          fail("K read at an address that starts no tile", -1);
        } else {
          slot_tile[stage_dest[stage]] = it->second;
          const Tile& t = it->second.second;
          if (int(c0) != geo.valid(2, t.c[2]) || int(c1) != geo.valid(1, t.c[1]) ||
              int(c2) != geo.valid(0, t.c[0]))
            fail("K read counts do not match the tile", -1);
        }
      }
    }
    for (int c = 0; c < kCores; c++) {
      if (!((top->post_valid >> c) & 1) || !((top->post_ready >> c) & 1)) continue;
      int kind = int(bits(top->post_kind, 2 * c, 2));
      int slot = int(bits(top->post_slot, 6 * c, 6));
      int gen = int(bits(top->post_gen, 4 * c, 4));
      if (expect[c].empty()) {
        fail("post beyond the expected stream", c);
        continue;
      }
      Expected e = expect[c].front();
      expect[c].pop_front();
      if (kind != e.kind) {
        char text[96];
        std::snprintf(text, sizeof text, "post kind %d, expected %d", kind, e.kind);
        fail(text, c);
        continue;
      }
      uint64_t delay = 10 + rng() % 40;
      core_busy_until[c] = std::max(core_busy_until[c], cycle) + delay;
      // Timed core: a copy needs a free local buffer (two K and V tiles, two query blocks), its
      // slot is decremented when the copy ends, and tiles run one after another.
      uint64_t timed_dec = 0;
      if (timing.on) {
        CoreTiming& core = cores_timed[c];
        uint64_t copy_start = cycle;
        if (kind == 0) {
          // The block before last must have ended to free its Q bank
          if (core.blocks++ > 0) core.block_ends.push_back(core.last_end);
          if (core.block_ends.size() > 2) core.block_ends.pop_front();
          if (core.block_ends.size() == 2) copy_start = std::max(copy_start, core.block_ends.front());
          timed_dec = copy_start + timing.q_copy;
        } else if (kind == 1) {
          int halves = int(bits(top->post_serve, 2 * c, 2));
          halves = (halves & 1) + (halves >> 1);
          if (core.kv_ends.size() >= 2) copy_start = std::max(copy_start, core.kv_ends.front());
          timed_dec = copy_start + timing.kv_copy;
          uint64_t run = uint64_t(halves) * timing.half_cycles;
          uint64_t end = std::max(timed_dec, core.last_end) + run;
          core.last_end = end;
          core.busy += run;
          core.kv_ends.push_back(end);
          if (core.kv_ends.size() > 2) core.kv_ends.pop_front();
        }
        core.intake_free = std::max(cycle + 1, timed_dec);
      }
      if (kind == 0) {
        int head = job.d128 ? e.unit : 2 * e.unit;
        uint64_t base = job.o_base + uint64_t(head) * job.q_head_stride;
        uint64_t lo0 = bits(top->post_out0_lo, 64 * c, 40);
        uint64_t lo1 = bits(top->post_out1_lo, 64 * c, 40);
        uint64_t shape0 = bits(top->post_out0_shape, 21 * c, 21);
        uint64_t shape1 = bits(top->post_out1_shape, 21 * c, 21);
        int qv = int(bits(top->post_qhalf_valid, 2 * c, 2));
        uint64_t want0 = (uint64_t(geo.rows(e.a)) << 14) | (geo.valid(2, e.a.c[2]) << 7) |
                         geo.valid(1, e.a.c[1]);
        if (lo0 != base + tile_offset(e.a) || shape0 != want0) fail("query half 0 rows", c);
        if (qv != (e.has_b ? 3 : 1)) fail("query half valid", c);
        if (e.has_b) {
          uint64_t want1 = (uint64_t(geo.rows(e.b)) << 14) | (geo.valid(2, e.b.c[2]) << 7) |
                           geo.valid(1, e.b.c[1]);
          if (lo1 != base + tile_offset(e.b) || shape1 != want1) fail("query half 1 rows", c);
        } else if ((shape1 >> 14) != 0) {
          fail("empty query half with rows", c);
        }
        core_decs[c].push_back(Delayed{timing.on ? timed_dec : cycle + 10, slot, gen});
      } else if (kind == 1) {
        auto held = slot_tile[slot];
        if (held.first != e.unit || !(held.second == e.a)) {
          char text[160];
          std::snprintf(text, sizeof text, "KV slot %d holds tile (%d,%d,%d) unit %d, expected (%d,%d,%d) unit %d",
                        slot, held.second.c[0], held.second.c[1], held.second.c[2], held.first,
                        e.a.c[0], e.a.c[1], e.a.c[2], e.unit);
          fail(text, c);
        }
        int serve = int(bits(top->post_serve, 2 * c, 2));
        int first = int(bits(top->post_first, 2 * c, 2));
        int last = int(bits(top->post_last, 2 * c, 2));
        if (serve != e.serve || first != e.first || last != e.last) {
          char text[96];
          std::snprintf(text, sizeof text, "flags s%d f%d l%d, expected s%d f%d l%d", serve, first,
                        last, e.serve, e.first, e.last);
          fail(text, c);
        }
        uint64_t keys = bits(top->post_key_valid, 64 * c, 64);
        int rows = geo.rows(e.a);
        uint64_t want = rows >= 64 ? ~0ull : ((1ull << rows) - 1);
        if (keys != want) fail("key mask", c);
        core_decs[c].push_back(Delayed{timing.on ? timed_dec : core_busy_until[c], slot, gen});
      } else {
        ended[c] = true;
      }
    }

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;

    bool all_ended = ended[0] && ended[1] && ended[2] && ended[3];
    if (all_ended && end_cycle == 0) end_cycle = cycle;
    bool drained = works.empty();
    for (int c = 0; c < kCores; c++) drained = drained && core_decs[c].empty();
    // The slot allocator applies a decrement a cycle after its handshake.
    if (all_ended && drained && drained_before && cycle > end_cycle + 200) break;
    drained_before = drained;
  }

  if (cycle >= kLimit) {
    fail("timeout", -1);
    std::printf("  left: cores %zu %zu %zu %zu, work %zu, job sent %d\n", expect[0].size(),
                expect[1].size(), expect[2].size(), expect[3].size(), works.size(), int(job_sent));
  }
  uint64_t busy = top->slot_busy;
  if (busy != 0) {
    char text[96];
    std::snprintf(text, sizeof text, "slots still held or counted at the end: %llx",
                  (unsigned long long)busy);
    fail(text, -1);
  }
  for (int c = 0; c < kCores; c++)
    if (!expect[c].empty()) fail("posts missing", c);

  // Bytes against the optimal replay of the same group shape
  int64_t kv_rows = optimal_rows(geo, groups);
  int64_t minimum = (kv_rows * 2 + query_rows(geo)) * 2 * d * job.heads;
  double ratio = double(bytes) / double(minimum);
  std::printf("  %llu cycles, read %lld bytes, optimal replay %lld bytes, ratio %.4f\n",
              (unsigned long long)end_cycle, (long long)bytes, (long long)minimum, ratio);
  if (ratio > 1.15) fail("DRAM bytes above 1.15 times the optimal replay", -1);
  if (timing.on) {
    uint64_t busy = 0;
    for (const auto& core : cores_timed) busy += core.busy;
    std::printf("  timed: %llu busy cycles of %llu core cycles, utilization %.2f%%\n",
                (unsigned long long)busy, (unsigned long long)(kCores * end_cycle),
                end_cycle ? 100.0 * double(busy) / double(kCores * end_cycle) : 0.0);
  }
  std::printf("  waits: victim %u (its slot not granted %u), count room %u, KV allocation %u "
              "cycles\n",
              top->wait_victim_cycles, top->wait_ungranted_cycles, top->wait_room_cycles,
              top->wait_alloc_cycles);
  top->final();
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  struct Case {
    const char* name;
    Job job;
    bool timed = false;
    bool named_only = false;
  };
  std::vector<Case> cases;
  {
    Job j;  // T-only window over 8 planes
    cases.push_back({"t_window", j});
  }
  {
    Job j;
    j.heads = 3;
    j.d128 = false;
    j.grid = {5, 12, 20};
    j.tile_log2 = {1, 2, 3};
    j.window = {2, 3, 3};
    j.group_log2 = {1, 1, 1};
    j.q_head_stride = 0x100000;
    j.kv_head_stride = 0x100000;
    cases.push_back({"partial_d64_odd_heads", j});
  }
  {
    Job j;
    j.grid = {16, 16, 16};
    j.tile_log2 = {2, 2, 2};
    j.window = {3, 3, 3};
    j.group_log2 = {0, 1, 2};
    cases.push_back({"cube_window_3", j});
  }
  {
    Job j;  // edge tiles share windows
    j.grid = {6, 8, 40};
    j.tile_log2 = {0, 3, 3};
    j.window = {5, 1, 4};
    j.group_log2 = {1, 0, 2};
    cases.push_back({"edge_pairs", j});
  }
  {
    Job j;  // window larger than the grid
    j.grid = {3, 9, 9};
    j.tile_log2 = {0, 3, 3};
    j.window = {8, 8, 8};
    j.group_log2 = {1, 1, 1};
    cases.push_back({"window_over_grid", j});
  }
  {
    Job j;  // every window is the whole grid of 512 tiles
    j.grid = {32, 32, 32};
    j.tile_log2 = {2, 2, 2};
    j.window = {8, 8, 8};
    j.group_log2 = {1, 1, 1};
    cases.push_back({"whole_grid_512", j});
  }
  {
    Job j;  // whole-grid windows over 24 resident tiles, every post to four cores
    j.heads = 2;
    j.grid = {4, 16, 24};
    j.tile_log2 = {0, 3, 3};
    j.window = {8, 8, 8};
    j.group_log2 = {2, 1, 0};
    j.q_head_stride = 0x100000;
    j.kv_head_stride = 0x100000;
    cases.push_back({"whole_grid_resident", j});
  }
  {
    Job j;  // (64,1,1) tiles
    j.grid = {130, 3, 5};
    j.tile_log2 = {6, 0, 0};
    j.window = {8, 2, 3};
    j.group_log2 = {0, 1, 2};
    cases.push_back({"long_t_tiles", j});
  }
  {
    Job j;  // (8,8,1) tiles, d = 64 pair
    j.heads = 2;
    j.d128 = false;
    j.grid = {17, 6, 6};
    j.tile_log2 = {3, 3, 0};
    j.window = {4, 4, 4};
    j.group_log2 = {1, 1, 1};
    j.q_head_stride = 0x200000;
    j.kv_head_stride = 0x200000;
    cases.push_back({"column_tiles_d64", j});
  }
  {
    Job j;  // one W row of two tiles
    j.grid = {1, 1, 100};
    j.tile_log2 = {0, 0, 6};
    j.window = {2, 2, 2};
    j.group_log2 = {0, 0, 3};
    cases.push_back({"row_tiles", j});
  }
  {
    Job j;
    j.grid = {3, 40, 7};
    j.tile_log2 = {0, 5, 1};
    j.window = {2, 2, 4};
    j.group_log2 = {1, 2, 0};
    cases.push_back({"tall_tiles", j});
  }
  {
    Job j;
    j.grid = {20, 3, 9};
    j.tile_log2 = {4, 1, 1};
    j.window = {2, 1, 3};
    j.group_log2 = {3, 0, 0};
    cases.push_back({"deep_tiles", j});
  }
  // Timed runs of the target shape: (4,4,4) tiles, window (2,4,4), d = 128, one head, with the
  // model's best group. The full grid runs only when it is named, because it is long.
  {
    Job j;
    j.grid = {4, 32, 32};
    j.tile_log2 = {2, 2, 2};
    j.window = {2, 4, 4};
    j.group_log2 = {0, 1, 2};
    cases.push_back({"timed_4x32x32", j, true});
  }
  {
    Job j;
    j.grid = {16, 32, 32};
    j.tile_log2 = {2, 2, 2};
    j.window = {2, 4, 4};
    j.group_log2 = {0, 2, 1};
    cases.push_back({"timed_16x32x32", j, true, true});
  }
  std::string only;
  Timing timing;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+case=", 0) == 0) only = arg.substr(6);
    if (arg.rfind("+kv_item=", 0) == 0) timing.kv_item = std::stoull(arg.substr(9));
  }
  int failed = 0;
  for (const auto& c : cases) {
    if (only.empty() ? c.named_only : only != c.name) continue;
    std::printf("%s\n", c.name);
    timing.on = c.timed;
    int errors = run(c.job, seed, timing);
    std::printf("  %s\n", errors ? "FAIL" : "PASS");
    failed += errors != 0;
  }
  std::printf("stmu unit: %s\n", failed ? "FAIL" : "PASS");
  return failed ? 1 : 0;
}
