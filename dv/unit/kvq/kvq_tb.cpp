// Quantizer unit test: queued Q, K and V items against the model's rotation, group quantization and V middles,
// with service times.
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

#include "cit_numerics.h"
#include "verilated.h"

// The build with KVQ_WITH_GBUF joins the quantizer to the global buffer and runs the timed
// streams with four cores copying KV slots through the buffer.
#ifdef KVQ_WITH_GBUF
#include "Vcit_kvq_gbuf_tb.h"
using Top = Vcit_kvq_gbuf_tb;
#else
#include "Vcit_kvq.h"
using Top = Vcit_kvq;
#endif

#ifndef KVQ_READ_LATENCY
#define KVQ_READ_LATENCY 4
#endif

namespace {

// GLOBAL BUFFER MAP (cit_pkg)
constexpr int kWords = 16384;
constexpr int kStageSlots = 4;
constexpr int kStageSlotWords = 512;
constexpr int kQBase = 2048;
constexpr int kQSlotWords = 288;
constexpr int kKvBase = kQBase + 4 * kQSlotWords;
constexpr int kKvSlotWords = 432;
constexpr int kFirstQSlot = 4;
constexpr int kFirstKvSlot = 8;
constexpr int kKvSlots = 30;
constexpr int kCores = 4;
constexpr int kCoreReturnDepth = 8;  // a core's return queue, which bounds its reads in flight
constexpr int kTileKeys = 64;
constexpr int kLanes = 128;
constexpr int kTileReads = 512;
constexpr int kVOffset = 256;
constexpr int kVScaleOffset = 400;
constexpr int kVMidOffset = 416;

// Service budgets: a queued item beyond its reads, a KV tile whose items are queued, and a KV
// tile whose V lands after its K is done, which adds the V start and the K pipeline tail
constexpr uint64_t kItemOverhead = 16;
constexpr uint64_t kTileBudget = 1024;
constexpr uint64_t kColdTileBudget = 1024 + 64;

// Drain timing of the quantizer (Microarchitecture, Quantizer): the DMA may land one beat of a
// draining tag up to 5 (NUM_CORES + 1) + 1 cycles into the drain, and the drop follows a cycle later
constexpr int kLateLanding = 5 * (kCores + 1) + 1;
constexpr int kDropDelay = kLateLanding + 1;

enum Kind { kKindQ = 0, kKindK = 1, kKindV = 2 };

using Word = std::array<uint16_t, 16>;

int slot_base(int slot) {
  if (slot < kFirstQSlot) return slot * kStageSlotWords;
  if (slot < kFirstKvSlot) return kQBase + (slot - kFirstQSlot) * kQSlotWords;
  return kKvBase + (slot - kFirstKvSlot) * kKvSlotWords;
}

// PORT PACKING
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

template <typename T>
void put_word(T& target, int lsb, const Word& word) {
  for (int f = 0; f < 16; ++f) put_bits(target, lsb + 16 * f, 16, word[f]);
}

template <typename T>
Word get_word(const T& source, int lsb) {
  Word word;
  for (int f = 0; f < 16; ++f) word[f] = uint16_t(get_bits(source, lsb + 16 * f, 16));
  return word;
}

// ITEMS
struct Item {
  Kind kind = kKindK;
  bool head_dim_128 = true;
  int group = 128;  // 32, 64 or 128
  int rows = 64;
  bool upper_active = true;  // second head at d = 64
  int tag = 0;
  int dest_slot = kFirstKvSlot;
  bool dest_upper = false;
  bool queued_pair = false;  // V of a timed K and V pair
  // Filled when scheduled
  int stage_slot = -1;
  int stage_gen = 0;
  std::vector<std::pair<int, Word>> beats;  // landed beats
  std::map<int, Word> expected;             // destination word to its contents
  uint64_t work_cycle = 0, ready_cycle = UINT64_MAX, done_cycle = UINT64_MAX;
  uint64_t first_read = 0, last_read = 0;
  // Abort drain: never sent, or sent before or during a drain of its tag, landing given up
  bool skipped = false, droppable = false, abandoned = false;
  bool read_when_drained = false;  // its tag was drained after it had read some words
  bool hold_landing = false;       // lands nothing until its tag is drained
  int land_after_read = -1;        // lands nothing until this many cycles after the timed first read
  bool read_seen = false;
  int stage_beats = 0;
  size_t landed = 0;
};

bool lane_active(const Item& item, int lane) {
  if (item.head_dim_128) return true;
  return lane < 64 || item.upper_active;
}

void set_field(Word& word, int bit, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    const int b = bit + i;
    const uint16_t mask = uint16_t(1u << (b % 16));
    if ((value >> i) & 1) {
      word[b / 16] |= mask;
    } else {
      word[b / 16] &= uint16_t(~mask);
    }
  }
}

// Random BF16 data with a spread of exponents, equal groups and the odd non-finite value
uint16_t random_bf16(std::mt19937& rng, int style) {
  std::uniform_int_distribution<int> pick(0, 999);
  const int p = pick(rng);
  if (style == 1) return 0x3F80;  // all equal
  if (style == 2) return 0x0000;  // all zero
  if (p < 3) return 0x7F80;       // infinity
  if (p < 5) return 0xFFC1;       // NaN
  if (p < 40) return uint16_t(rng() & 0x8000);
  const uint16_t sign = uint16_t(rng() & 0x8000);
  const int exponent = 100 + int(rng() % 40);
  return uint16_t(sign | (exponent << 7) | (rng() & 0x7F));
}

// Skewed V lanes: large offsets, a single element at 2^121, constant lanes and tiny values
uint16_t skewed_bf16(std::mt19937& rng, int style, int key, uint16_t base) {
  switch (style) {
    case 0:  // offset far above the spread
      return uint16_t((base & 0xFF80) | (rng() & 0x7F));
    case 1:  // one element at 2^121
      return key == int(base & 63) ? uint16_t(0x7C00 | (base & 0x8000)) : uint16_t((rng() & 0x807F) | 0x3F00);
    case 2:  // constant
      return base;
    case 3:  // tiny, with subnormals and the flush edge of the halving
      return uint16_t((rng() & 0x8000) | ((rng() % 3) << 7) | (rng() & 0x7F));
    case 4:  // bounds at and below 2^120
      return uint16_t((rng() & 0x8000) | ((245 + rng() % 3) << 7) | (rng() & 0x7F));
    default:  // non-finite elements among offset values
      return rng() % 8 == 0 ? uint16_t(0x7F80 | (rng() & 0x8040)) : uint16_t((base & 0xFF80) | (rng() & 0x7F));
  }
}

// Builds the staging tile, its landing beats and the expected destination words.
void prepare(Item& item, std::vector<Word>& memory, std::mt19937& rng) {
  std::vector<std::array<uint16_t, kLanes>> tile(kTileKeys);
  const int style = int(rng() % 16);
  for (int r = 0; r < kTileKeys; ++r) {
    for (int l = 0; l < kLanes; ++l) tile[r][l] = random_bf16(rng, style == 0 ? 1 : (style == 1 ? 2 : 0));
  }
  if (item.kind == kKindV && style >= 8) {
    for (int l = 0; l < kLanes; ++l) {
      const int lane_style = int(rng() % 8);
      if (lane_style >= 6) continue;
      const uint16_t base = uint16_t((rng() & 0x8000) | ((60 + rng() % 180) << 7) | (rng() & 0x7F));
      for (int r = 0; r < kTileKeys; ++r) tile[r][l] = skewed_bf16(rng, lane_style, r, base);
    }
  }

  // Staging contents: masked rows and lanes keep stale values and never land
  const int base = slot_base(item.stage_slot);
  item.beats.clear();
  for (int r = 0; r < kTileKeys; ++r) {
    for (int w = 0; w < 8; ++w) {
      Word word;
      for (int f = 0; f < 16; ++f) word[f] = tile[r][16 * w + f];
      const bool lands = r < item.rows && lane_active(item, 16 * w);
      if (lands) {
        item.beats.push_back({base + 8 * r + w, word});
      } else {
        for (int f = 0; f < 16; ++f) word[f] = uint16_t(rng());
        memory[base + 8 * r + w] = word;
      }
    }
  }
  item.stage_beats = int(item.beats.size());

  // Expected words from the model
  const cit::QuantFormat format =
      item.kind == kKindQ ? cit::kQuantQ : (item.kind == kKindK ? cit::kQuantK : cit::kQuantV);
  const int dest = slot_base(item.dest_slot);
  item.expected.clear();
  auto word_at = [&](int address) -> Word& {
    auto found = item.expected.find(address);
    if (found == item.expected.end()) found = item.expected.emplace(address, Word{}).first;
    return found->second;
  };

  if (item.kind != kKindV) {
    const int d = item.head_dim_128 ? 128 : 64;
    const int width = std::min(item.group, d);
    const int scale_base = item.kind == kKindK ? 384 : 256;
    const int shift = cit::rotation_shift(format, d);
    for (int r = 0; r < kTileKeys; ++r) {
      const int row = item.kind == kKindQ ? r + (item.dest_upper ? 64 : 0) : r;
      // Each head of the row is rotated before its groups are quantized
      uint8_t row_valid[kLanes];
      uint16_t rotated[kLanes];
      for (int l = 0; l < kLanes; ++l) row_valid[l] = r < item.rows && lane_active(item, l);
      for (int head = 0; head < kLanes / d; ++head) {
        cit::rotate_head(&tile[r][head * d], &row_valid[head * d], d, shift, &rotated[head * d], nullptr);
      }
      for (int g = 0; g < kLanes / width; ++g) {
        uint16_t x[128];
        uint8_t valid[128];
        int32_t q[128];
        for (int i = 0; i < width; ++i) {
          const int l = g * width + i;
          x[i] = rotated[l];
          valid[i] = row_valid[l];
        }
        const uint16_t scale = cit::quantize_group_bf16(format, x, valid, width, q, nullptr);
        for (int i = 0; i < width; ++i) {
          const int l = g * width + i;
          if (item.kind == kKindK) {
            set_field(word_at(dest + 4 * row + l / 32), 8 * (l % 32), 8, uint32_t(q[i]) & 0xFF);
          } else {
            set_field(word_at(dest + 2 * row + l / 64), 4 * (l % 64), 4, uint32_t(q[i]) & 0xF);
          }
        }
        set_field(word_at(dest + scale_base + row / 4), 16 * ((row % 4) * 4 + g), 16, scale);
      }
    }
  } else {
    const int width = std::min(item.group, 64);
    for (int l = 0; l < kLanes; ++l) {
      Word& lane_word = word_at(dest + kVOffset + l);
      for (int kg = 0; kg < kTileKeys / width; ++kg) {
        uint16_t x[64];
        uint8_t valid[64];
        int32_t q[64];
        uint16_t mid = 0;
        for (int i = 0; i < width; ++i) {
          const int k = kg * width + i;
          x[i] = tile[k][l];
          valid[i] = k < item.rows && lane_active(item, l);
        }
        const uint16_t scale = cit::quantize_v_group_mid(x, valid, width, &mid, q, nullptr);
        for (int i = 0; i < width; ++i) set_field(lane_word, 4 * (kg * width + i), 4, uint32_t(q[i]) & 0xF);
        set_field(word_at(dest + kVScaleOffset + l / 8), 16 * ((l % 8) * 2 + kg), 16, scale);
        set_field(word_at(dest + kVMidOffset + l / 8), 16 * ((l % 8) * 2 + kg), 16, mid);
      }
    }
  }
}

// BENCH
struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Top> top;
  std::mt19937 rng;
  std::vector<Word> memory = std::vector<Word>(kWords);
  uint64_t cycle = 0;
  int failures = 0;

  // Ready probabilities in percent
  int read_ready = 100, write_ready = 100, dec_ready = 100, land_rate = 100;
  // The staging decrement port stays low until this cycle
  uint64_t dec_stall_until = 0;
  // Items that may land ahead of the oldest open one; 0 for no limit
  size_t land_lead = 0;
  // Staging slots in use, and an item whose tag is drained once half of its beats have landed
  int stage_limit = kStageSlots;
  size_t half_drain_item = SIZE_MAX;
  bool drain_request = false;
  // Drains of one tag each, raised when the given number of items are done
  std::deque<size_t> drain_points;
  // Drains of the tag of an item that is part-way through its reads
  std::deque<size_t> read_drains;
  size_t reading_item = SIZE_MAX;
  int reading_offset = 0;
  bool draining = false;
  int drain_tag = 0;
  uint64_t drain_cycle = 0, drained_cycles = 0;
  // One more beat of the half-landed item, landed this many cycles into its drain, with values
  // far outside every tile so that a count or bound taken after the slot's clear shows up
  int late_landing = -1;
  bool late_pending = false;
  uint64_t late_cycle = 0;
  std::pair<int, Word> late_beat;
  size_t late_landed = 0;
  // A drain timed from the first read of an item, at an offset from the drain whose first
  // allowed drop meets that item's staging decrement. The drained tag is the next item's.
  size_t timed_reader = SIZE_MAX;
  int timed_offset = 0;
  bool timed_armed = false;
  uint64_t timed_first = UINT64_MAX, timed_last = UINT64_MAX;
  // Drains of an item's tag a number of cycles after its tile has landed
  std::deque<std::pair<size_t, int>> landed_drains;

  std::deque<std::pair<uint64_t, int>> returns;  // due cycle, address

  // Core read streams: each core copies whole KV slots in address order, one word per cycle
  // while its return queue has room, with a pause of up to core_pause cycles between slots
  bool core_traffic = false;
  int core_pause = 64;
  std::array<bool, kCores> core_valid{};
  std::array<int, kCores> core_base{}, core_word{}, core_wait{}, core_inflight{};
  uint64_t core_reads = 0, core_cycles = 0;
  // Cycles in which the quantizer's read or write, or a landing beat, waited for the buffer
  uint64_t read_waits = 0, write_waits = 0, land_waits = 0;
  std::vector<Item> items;
  size_t next_work = 0, next_land = 0, next_done = 0, next_dec = 0;
  size_t land_beat = 0, landing_item = 0;
  size_t reads = 0;
  std::array<bool, kStageSlots> stage_busy{};
  std::array<int, kStageSlots> stage_gen{};
  std::deque<size_t> land_order;  // items with a staging slot, in work order
  std::map<int, std::deque<size_t>> pending_writes;  // destination word to the items that owe it
  std::deque<size_t> dec_expected;

  Bench(int argc, char** argv, uint32_t seed) : context(new VerilatedContext), rng(seed) {
    context->commandArgs(argc, argv);
    top.reset(new Top(context.get()));
  }

  void fail(const std::string& message) {
    if (failures < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
    ++failures;
  }

  bool chance(int percent) { return int(rng() % 100) < percent; }

  void reset() {
    top->rst_n = 0;
    top->clk = 0;
    top->stmu_kvq_work_valid = 0;
    top->dma_kvq_land_valid = 0;
#ifdef KVQ_WITH_GBUF
    top->core_gbuf_rd_valid = 0;
#else
    top->gbuf_kvq_rd_ready = 0;
    top->gbuf_kvq_rdata_valid = 0;
    top->gbuf_kvq_wr_ready = 0;
#endif
    top->gbuf_kvq_dec_ready = 0;
    top->cmd_unit_drain = 0;
    for (int i = 0; i < 4; ++i) {
      top->eval();
      top->clk = 1;
      top->eval();
      top->clk = 0;
    }
    top->rst_n = 1;
    top->eval();
  }

  // Allocates staging slots in work order; the work goes out before its beats land.
  void schedule() {
    while (next_work < items.size() && land_order.size() < kStageSlots * 2) {
      Item& item = items[next_work];
      if (item.stage_slot >= 0) break;
      int slot = -1;
      for (int s = 0; s < stage_limit; ++s) {
        if (!stage_busy[s]) {
          slot = s;
          break;
        }
      }
      if (slot < 0) break;
      stage_busy[slot] = true;
      stage_gen[slot] = (stage_gen[slot] + 1) & 0xF;
      item.stage_slot = slot;
      item.stage_gen = stage_gen[slot];
      prepare(item, memory, rng);
      land_order.push_back(next_work);
      break;
    }
  }

  // The tile manager sends nothing of a draining tag, and the DMA gives up its unlanded beats.
  void start_drain(int tag) {
    draining = true;
    drain_tag = tag;
    drain_cycle = cycle;
    drained_cycles = 0;
    for (size_t i = next_done; i < next_work; ++i) items[i].droppable |= items[i].tag == drain_tag;
    if (late_landing >= 0 && landing_item < items.size()) {
      const Item& item = items[landing_item];
      if (item.tag == tag && item.landed > 0 && item.landed < item.beats.size()) {
        Word word;
        for (int f = 0; f < 16; ++f) word[f] = uint16_t(((f & 1) ? 0xFA00 : 0x7A00) | f);
        late_pending = true;
        late_cycle = cycle + uint64_t(late_landing);
        late_beat = {item.beats[item.landed].first, word};
      }
    }
  }

  void drive_drain() {
    if (!draining && drain_request) {
      drain_request = false;
      start_drain(items[half_drain_item].tag);
    } else if (!draining && !drain_points.empty() && next_done >= drain_points.front() && next_done + 1 < next_work) {
      drain_points.pop_front();
      start_drain(items[next_done + 1].tag);
    } else if (!draining && !read_drains.empty() && reading_item == read_drains.front() &&
               reading_offset >= kTileReads / 4 && reading_item + 1 < next_work) {
      read_drains.pop_front();
      items[reading_item].read_when_drained = true;
      start_drain(items[reading_item].tag);
    } else if (!draining && timed_armed && timed_first != UINT64_MAX &&
               cycle == timed_first + uint64_t(kTileReads + KVQ_READ_LATENCY - kDropDelay + timed_offset)) {
      timed_armed = false;
      start_drain(items[timed_reader + 1].tag);
    } else if (!draining && !landed_drains.empty() && items[landed_drains.front().first].ready_cycle != UINT64_MAX &&
               cycle == items[landed_drains.front().first].ready_cycle + landed_drains.front().second) {
      const size_t index = landed_drains.front().first;
      landed_drains.pop_front();
      start_drain(items[index].tag);
    } else if (draining && cycle > drain_cycle + 40 && drained_cycles >= 2) {
      draining = false;
    }
    top->cmd_unit_drain = draining ? uint8_t(1u << drain_tag) : 0;
    for (size_t index : land_order) {
      Item& item = items[index];
      if (draining && item.tag == drain_tag && index < next_work && item.ready_cycle == UINT64_MAX) {
        item.abandoned = true;
      }
    }
    while (draining && next_work < items.size() && items[next_work].tag == drain_tag) {
      Item& item = items[next_work];
      item.skipped = true;
      if (item.stage_slot >= 0) {
        stage_busy[item.stage_slot] = false;
        for (auto it = land_order.begin(); it != land_order.end(); ++it) {
          if (*it == next_work) {
            land_order.erase(it);
            break;
          }
        }
      }
      ++next_work;
    }
  }

  void drive_work() {
    if (next_work < items.size() && items[next_work].stage_slot >= 0) {
      const Item& item = items[next_work];
      top->stmu_kvq_work_valid = 1;
      auto& w = top->stmu_kvq_work;
      put_bits(w, 0, 1, item.dest_upper);
      put_bits(w, 1, 6, item.dest_slot);
      put_bits(w, 7, 2, item.head_dim_128 ? 3 : (item.upper_active ? 3 : 1));
      const uint64_t rows_mask = item.rows >= 64 ? ~0ull : ((1ull << item.rows) - 1);
      put_bits(w, 9, 64, rows_mask);
      put_bits(w, 73, 10, item.stage_beats);
      put_bits(w, 83, 4, item.stage_gen);
      put_bits(w, 87, 6, item.stage_slot);
      put_bits(w, 93, 2, item.group == 32 ? 0 : (item.group == 64 ? 1 : 2));
      put_bits(w, 95, 1, item.head_dim_128);
      put_bits(w, 96, 2, item.kind);
      put_bits(w, 98, 2, item.tag);
    } else {
      top->stmu_kvq_work_valid = 0;
    }
  }

  void drive_land() {
    top->dma_kvq_land_valid = 0;
    if (late_pending && cycle == late_cycle) {
      late_pending = false;
      ++late_landed;
      top->dma_kvq_land_valid = 1;
      put_bits(top->dma_kvq_land, 256, 14, late_beat.first);
      put_word(top->dma_kvq_land, 0, late_beat.second);
      memory[late_beat.first] = late_beat.second;
      return;
    }
    if (land_order.empty() || !chance(land_rate)) return;
#ifdef KVQ_WITH_GBUF
    // The buffer's ready is a flop, so a beat is offered only when it will be taken.
    if (!top->gbuf_dma_wr_ready) return;
#endif
    // Beats land in work order, one item after the other
    for (size_t index : land_order) {
      Item& item = items[index];
      if (item.ready_cycle != UINT64_MAX || item.abandoned) continue;
      if (index >= next_work || (land_lead != 0 && index >= next_done + land_lead)) return;
      if (item.hold_landing) return;
      if (item.land_after_read >= 0 &&
          (timed_first == UINT64_MAX || cycle < timed_first + uint64_t(item.land_after_read))) {
        return;
      }
      if (land_beat != 0 && index != landing_item) land_beat = 0;
      landing_item = index;
      if (item.beats.empty()) {
        item.ready_cycle = cycle;
        continue;
      }
      const auto& beat = item.beats[land_beat];
      top->dma_kvq_land_valid = 1;
      put_bits(top->dma_kvq_land, 256, 14, beat.first);
      put_word(top->dma_kvq_land, 0, beat.second);
      memory[beat.first] = beat.second;
      ++item.landed;
      if (index == half_drain_item && item.landed == item.beats.size() / 2) drain_request = true;
      if (++land_beat == item.beats.size()) {
        land_beat = 0;
        item.ready_cycle = cycle + 1;
      }
      return;
    }
  }

#ifdef KVQ_WITH_GBUF
  void start_core_slot(int core) {
    core_base[core] = slot_base(kFirstKvSlot + int(rng() % kKvSlots));
    core_word[core] = 0;
    core_wait[core] = int(rng() % (core_pause + 1));
  }

  void drive_cores() {
    uint64_t valid = 0, request = 0;
    for (int c = 0; c < kCores; ++c) {
      if (!core_valid[c] && core_traffic) {
        if (core_wait[c] > 0) {
          --core_wait[c];
        } else if (core_inflight[c] < kCoreReturnDepth) {
          core_valid[c] = true;
        }
      }
      if (core_valid[c]) valid |= 1u << c;
      request |= uint64_t(core_base[c] + core_word[c]) << (14 * c);
    }
    top->core_gbuf_rd_valid = uint8_t(valid);
    top->core_gbuf_rd_req = request;
  }

  void observe_cores() {
    for (int c = 0; c < kCores; ++c) {
      if (core_valid[c] && ((top->gbuf_core_rd_ready >> c) & 1)) {
        core_valid[c] = false;
        ++core_inflight[c];
        ++core_reads;
        if (++core_word[c] == kKvSlotWords) start_core_slot(c);
      }
      if ((top->gbuf_core_rdata_valid >> c) & 1) --core_inflight[c];
    }
    if (!core_traffic) return;
    ++core_cycles;
    read_waits += top->kvq_gbuf_rd_valid && !top->gbuf_kvq_rd_ready;
    write_waits += top->kvq_gbuf_wr_valid && !top->gbuf_kvq_wr_ready;
    land_waits += !top->gbuf_dma_wr_ready;
  }
#endif

  void step() {
    // Inputs of this cycle
    while (next_done < next_work && items[next_done].skipped) ++next_done;
    schedule();
    drive_drain();
    drive_work();
    drive_land();
    top->gbuf_kvq_dec_ready = cycle >= dec_stall_until && chance(dec_ready);
#ifdef KVQ_WITH_GBUF
    drive_cores();
#else
    top->gbuf_kvq_rd_ready = chance(read_ready);
    top->gbuf_kvq_wr_ready = chance(write_ready);
    top->gbuf_kvq_rdata_valid = 0;
    if (!returns.empty() && returns.front().first == cycle) {
      top->gbuf_kvq_rdata_valid = 1;
      put_word(top->gbuf_kvq_rdata, 0, memory[returns.front().second]);
      returns.pop_front();
    }
#endif
    top->eval();
#ifdef KVQ_WITH_GBUF
    observe_cores();
#endif

    // Handshakes
    const bool work_taken = top->stmu_kvq_work_valid && top->kvq_stmu_work_ready;
    if (top->kvq_gbuf_rd_valid && top->gbuf_kvq_rd_ready) {
#ifndef KVQ_WITH_GBUF
      returns.push_back({cycle + KVQ_READ_LATENCY, int(top->kvq_gbuf_rd_req)});
#endif
      Item& reader = items[reads / kTileReads];
      if (reads % kTileReads == 0) reader.first_read = cycle;
      reader.last_read = cycle;
      ++reads;
      // The reader is the latest item sent with the staging slot of the address
      const int address = int(top->kvq_gbuf_rd_req);
      for (size_t i = next_work; i-- > next_done;) {
        if (!items[i].skipped && items[i].stage_slot == address / kStageSlotWords) {
          reading_item = i;
          reading_offset = address % kStageSlotWords;
          items[i].read_seen = true;
          if (i == timed_reader) {
            if (reading_offset == 0) timed_first = cycle;
            if (reading_offset == kTileReads - 1) timed_last = cycle;
          }
          break;
        }
      }
    }
    if (top->kvq_gbuf_wr_valid && top->gbuf_kvq_wr_ready) check_write();
    if (top->kvq_gbuf_dec_valid && top->gbuf_kvq_dec_ready) check_dec();
    if (top->kvq_stmu_done_valid) check_done();
    drained_cycles = draining && ((top->kvq_stmu_drained >> drain_tag) & 1) ? drained_cycles + 1 : 0;

    top->clk = 1;
    top->eval();
    top->clk = 0;
    ++cycle;

    if (work_taken) {
      items[next_work].work_cycle = cycle;
      dec_expected.push_back(next_work);
      for (const auto& entry : items[next_work].expected) pending_writes[entry.first].push_back(next_work);
      ++next_work;
    }
  }

  void check_write() {
    const int address = int(get_bits(top->kvq_gbuf_wr_req, 256, 14));
    const Word data = get_word(top->kvq_gbuf_wr_req, 0);
    auto found = pending_writes.find(address);
    if (found == pending_writes.end()) {
      fail("write of word " + std::to_string(address) + " that no open item expects");
      return;
    }
    const size_t index = found->second.front();
    const Item& item = items[index];
    const Word& expected = item.expected.at(address);
    if (data != expected) {
      char text[160];
      int f = 0;
      while (f < 15 && data[f] == expected[f]) ++f;
      std::snprintf(text, sizeof text, "item %zu kind %d word %d field %d: 0x%04x, expected 0x%04x", index,
                    item.kind, address - slot_base(item.dest_slot), f, data[f], expected[f]);
      fail(text);
    }
    found->second.pop_front();
    if (found->second.empty()) pending_writes.erase(found);
  }

  // A drop may release its slot ahead of the item before it, so decrements are matched by slot.
  void check_dec() {
    const int slot = int(get_bits(&top->kvq_gbuf_dec, 4, 6));
    const int gen = int(get_bits(&top->kvq_gbuf_dec, 0, 4));
    for (auto it = dec_expected.begin(); it != dec_expected.end(); ++it) {
      const Item& item = items[*it];
      if (item.stage_slot != slot) continue;
      if (gen != item.stage_gen) fail("staging decrement with a stale generation");
      if (it != dec_expected.begin() && !item.droppable) fail("staging decrement out of order");
      stage_busy[item.stage_slot] = false;
      dec_expected.erase(it);
      return;
    }
    fail("staging decrement without an item");
  }

  void check_done() {
    const int done = int(top->kvq_stmu_done);
    if (next_done >= next_work) {
      fail("done without an item");
      return;
    }
    if (draining && ((done >> 8) & 3) == drain_tag) fail("done message of a draining tag");
    // A drained item sends no done; its writes were made or dropped before the next done.
    while (next_done + 1 < next_work && items[next_done].droppable &&
           done != ((items[next_done].tag << 8) | (items[next_done].kind << 6) | items[next_done].dest_slot)) {
      for (const auto& entry : items[next_done].expected) {
        auto found = pending_writes.find(entry.first);
        if (found != pending_writes.end() && found->second.front() == next_done) {
          found->second.pop_front();
          if (found->second.empty()) pending_writes.erase(found);
        }
      }
      ++next_done;
      while (next_done < next_work && items[next_done].skipped) ++next_done;
    }
    Item& item = items[next_done];
    const int expected = (item.tag << 8) | (item.kind << 6) | item.dest_slot;
    if (done != expected) fail("done message out of work order");
    for (const auto& entry : item.expected) {
      auto found = pending_writes.find(entry.first);
      if (found != pending_writes.end() && found->second.front() == next_done) {
        fail("done before word " + std::to_string(entry.first - slot_base(item.dest_slot)) + " was written");
        break;
      }
    }
    item.done_cycle = cycle;
    while (!land_order.empty() && land_order.front() <= next_done) land_order.pop_front();
    ++next_done;
  }

  bool run(uint64_t limit) {
    const uint64_t end = cycle + limit;
    while (next_done < items.size() && cycle < end) step();
    for (int i = 0; i < 64; ++i) step();
    if (next_done < items.size()) {
      fail("items not done within the cycle limit");
      for (size_t i = next_done; i < std::min(items.size(), next_done + 6); ++i) {
        const Item& item = items[i];
        std::printf("  item %zu kind %d tag %d slot %d sent %d skipped %d droppable %d abandoned %d ready %llu reads %llu\n",
                    i, item.kind, item.tag, item.stage_slot, int(i < next_work), item.skipped, item.droppable,
                    item.abandoned, (unsigned long long)item.ready_cycle, (unsigned long long)item.first_read);
      }
      std::printf("  drain %d tag %d decrements open %zu\n", draining, drain_tag, dec_expected.size());
    }
    if (!pending_writes.empty()) fail(std::to_string(pending_writes.size()) + " expected words not written");
    if (!dec_expected.empty()) fail("staging decrements missing");
    return failures == 0;
  }
};

// SEQUENCES
Item make_item(Kind kind, bool d128, int group, int rows, bool upper, int slot, int tag) {
  Item item;
  item.kind = kind;
  item.head_dim_128 = d128;
  item.group = group;
  item.rows = rows;
  item.upper_active = upper;
  item.dest_slot = slot;
  item.tag = tag;
  return item;
}

// Service time of an item, as the target run counts it: from the later of its landing and the
// previous item's done. The first two tiles of a stream are its start-up and are left out.
bool measure(Bench& bench, size_t first, const char* name, bool queued_only) {
  const uint64_t budget = queued_only ? kTileBudget : kColdTileBudget;
  uint64_t previous_done = bench.items[first].work_cycle;
  uint64_t queued_total = 0, queued_items = 0, tile_total = 0, tiles = 0, tile_worst = 0;
  uint64_t tile_service = 0;
  // Tiles whose two items had landed by the last read of the item before each, so that neither
  // waited for data
  uint64_t ahead_total = 0, ahead_tiles = 0;
  bool tile_ahead = false;
  for (size_t i = first; i < bench.items.size(); ++i) {
    const Item& item = bench.items[i];
    const uint64_t begin = std::max(item.ready_cycle, previous_done);
    const uint64_t service = item.done_cycle - std::min(begin, item.done_cycle);
    if (std::getenv("KVQ_TRACE")) {
      std::printf("item %zu kind %d ready %llu reads %llu..%llu previous %llu done %llu service %llu\n", i,
                  item.kind, (unsigned long long)item.ready_cycle, (unsigned long long)item.first_read,
                  (unsigned long long)item.last_read, (unsigned long long)previous_done,
                  (unsigned long long)item.done_cycle, (unsigned long long)service);
    }
    previous_done = item.done_cycle;
    if (i < first + 4) continue;
    if (item.ready_cycle <= begin && begin == bench.items[i - 1].done_cycle) {
      ++queued_items;
      queued_total += service;
    }
    const bool ahead = item.ready_cycle <= bench.items[i - 1].last_read + 1;
    tile_service = item.kind == kKindK ? service : tile_service + service;
    tile_ahead = item.kind == kKindK ? ahead : tile_ahead && ahead;
    if (item.kind == kKindV) {
      ++tiles;
      tile_total += tile_service;
      tile_worst = std::max(tile_worst, tile_service);
      if (tile_ahead) {
        ++ahead_tiles;
        ahead_total += tile_service;
      }
    }
  }
  const double per_item = queued_items ? double(queued_total) / queued_items : 0.0;
  const double per_tile = tiles ? double(tile_total) / tiles : 0.0;
  const double per_ahead = ahead_tiles ? double(ahead_total) / ahead_tiles : 0.0;
  std::printf("%s stream: %llu KV tiles, %.1f cycles of service per tile (budget %llu), worst tile %llu; "
              "%llu tiles landed ahead, %.1f cycles each; %llu items queued behind the previous one, "
              "%.1f cycles each\n",
              name, (unsigned long long)tiles, per_tile, (unsigned long long)budget,
              (unsigned long long)tile_worst, (unsigned long long)ahead_tiles, per_ahead,
              (unsigned long long)queued_items, per_item);
  bool ok = true;
#ifdef KVQ_WITH_GBUF
  // Landing beats share the banks too, so the DMA cannot stay a tile ahead of the reads for a
  // whole stream. The queued budget is checked on the tiles that did land ahead.
  const double checked = queued_only ? per_ahead : per_tile;
  if (queued_only && ahead_tiles < tiles / 2) {
    bench.fail(std::string(name) + ": fewer than half of the tiles landed ahead");
    ok = false;
  }
#else
  const double checked = per_tile;
#endif
  if (checked > budget) {
    bench.fail(std::string(name) + ": KV tile service above its budget");
    ok = false;
  }
  if (queued_only && per_item > kTileReads + kItemOverhead) {
    bench.fail(std::string(name) + ": queued item service above its reads and overhead");
    ok = false;
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  const char* seed_text = std::getenv("KVQ_SEED");
  Bench bench(argc, argv, seed_text ? uint32_t(std::strtoul(seed_text, nullptr, 10)) : 11u);
  bench.reset();
  std::printf("kvq unit test, read latency %d\n", KVQ_READ_LATENCY);

  // Timed streams of K and V pairs over both head dimensions and every group size: first with
  // every tile landed well ahead, then with each tile landing while the item before it reads
  struct Shape {
    bool d128;
    int group;
    int rows;
    bool upper;
  };
  const std::vector<Shape> shapes = {
      {true, 128, 64, true}, {true, 64, 64, true},  {true, 32, 64, true},  {false, 64, 64, true},
      {false, 32, 64, true}, {false, 128, 64, false}, {true, 128, 37, true}, {true, 32, 5, true},
      {false, 64, 23, false}, {false, 32, 64, false}, {true, 64, 1, true},  {false, 128, 50, true},
      {true, 32, 36, true},   {false, 64, 36, true},  {true, 32, 48, true},  {false, 32, 48, false},
  };
  int kv_slot = kFirstKvSlot;
  int tag = 0;
  bool ok = true;
#ifdef KVQ_WITH_GBUF
  // Four cores copy KV slots through the buffer for the whole of the timed streams.
  bench.core_traffic = true;
  for (int c = 0; c < kCores; ++c) {
    bench.start_core_slot(c);
    bench.core_word[c] = int(bench.rng() % kKvSlotWords);
  }
  const char* stream_names[2] = {"queued, four cores copying", "just in time, four cores copying"};
#else
  const char* stream_names[2] = {"queued", "just in time"};
#endif
  for (int stream = 0; stream < 2 && ok; ++stream) {
    bench.land_lead = stream == 0 ? 0 : 2;
    const size_t first = bench.items.size();
    for (int pass = 0; pass < 2; ++pass) {
      for (const Shape& shape : shapes) {
        bench.items.push_back(make_item(kKindK, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, tag));
        bench.items.push_back(make_item(kKindV, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, tag));
        kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
        tag = (tag + 1) & 3;
      }
    }
    ok = bench.run(4'000'000);
    if (ok) ok = measure(bench, first, stream_names[stream], stream == 0);
  }
#ifdef KVQ_WITH_GBUF
  std::printf("core reads: %.2f words per cycle over %llu cycles; cycles waiting for the buffer: "
              "quantizer reads %llu, quantizer writes %llu, landing %llu\n",
              bench.core_cycles ? double(bench.core_reads) / double(bench.core_cycles) : 0.0,
              (unsigned long long)bench.core_cycles, (unsigned long long)bench.read_waits,
              (unsigned long long)bench.write_waits, (unsigned long long)bench.land_waits);
  bench.top->final();
  if (ok && bench.failures == 0) {
    std::printf("PASS\n");
    return 0;
  }
  std::printf("FAILED (%d errors)\n", bench.failures);
  return 1;
#else

  // Q halves and mixed kinds under backpressure, checked for data only
  if (ok) {
    bench.land_lead = 0;
    bench.read_ready = 70;
    bench.write_ready = 60;
    bench.dec_ready = 50;
    bench.land_rate = 60;
    const size_t first = bench.items.size();
    for (int i = 0; i < 16; ++i) {
      const Shape& shape = shapes[(i * 5) % shapes.size()];
      const int q_slot = kFirstQSlot + (i / 2) % 4;
      Item q = make_item(kKindQ, shape.d128, shape.group, shape.rows, shape.upper, q_slot, i & 3);
      q.dest_upper = (i & 1) != 0;
      bench.items.push_back(q);
      if (i % 3 == 2) {
        bench.items.push_back(make_item(kKindV, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, i & 3));
        kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      }
      if (i % 4 == 1) {
        bench.items.push_back(make_item(kKindK, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, i & 3));
      }
    }
    ok = bench.run(4'000'000);
    std::printf("backpressure stream: %zu items\n", bench.items.size() - first);
  }

  // Drains of one tag at a time, at different points of K and V pairs and Q halves, the second
  // time with a slow decrement port so that drops meet a full decrement queue
  for (const int dec_ready : {70, 10}) {
    if (!ok) break;
    bench.read_ready = 90;
    bench.write_ready = 80;
    bench.dec_ready = dec_ready;
    bench.land_rate = 90;
    const size_t first = bench.items.size();
    for (int i = 0; i < 14; ++i) {
      const Shape& shape = shapes[(i * 7) % shapes.size()];
      const int pair_tag = i & 3;
      bench.items.push_back(make_item(kKindK, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, pair_tag));
      bench.items.push_back(make_item(kKindV, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, pair_tag));
      kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      if (i % 3 == 1) {
        Item q = make_item(kKindQ, shape.d128, shape.group, shape.rows, shape.upper, kFirstQSlot + i % 4, pair_tag);
        q.dest_upper = (i & 1) != 0;
        bench.items.push_back(q);
      }
    }
    bench.drain_points = {first + 2, first + 9, first + 15, first + 22};
    ok = bench.run(4'000'000);
    size_t dropped = 0;
    for (size_t i = first; i < bench.items.size(); ++i) {
      dropped += bench.items[i].skipped || (bench.items[i].droppable && bench.items[i].done_cycle == UINT64_MAX);
    }
    std::printf("drain stream, decrement ready %d%%: %zu items, %zu not sent or dropped\n", dec_ready,
                bench.items.size() - first, dropped);
    if (ok && (dropped == 0 || !bench.drain_points.empty())) {
      bench.fail("the drains dropped no item");
      ok = false;
    }
  }

  // A drain right after a long stall of the staging decrement port, which holds every staging
  // slot: the drained tag's items are sent, dropped and decremented once the port moves again
  if (ok) {
    bench.read_ready = 100;
    bench.write_ready = 100;
    bench.dec_ready = 100;
    bench.land_rate = 100;
    const size_t first = bench.items.size();
    // Tag 1 is drained, and tag 2 follows so that its done messages retire the dropped items
    for (int i = 0; i < 10; ++i) {
      const Shape& shape = shapes[(i * 3 + 1) % shapes.size()];
      bench.items.push_back(make_item(i % 2 == 0 ? kKindK : kKindV, shape.d128, shape.group, shape.rows, shape.upper,
                                      kv_slot, i / 4));
      if (i % 2 == 1) kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
    }
    bench.dec_stall_until = bench.cycle + 20'000;
    bench.drain_points = {first + 3};
    ok = bench.run(4'000'000);
    bench.dec_stall_until = 0;
    std::printf("stalled decrement drain stream: %zu items\n", bench.items.size() - first);
  }

  // Drains of the tag of an item that is part-way through its reads, with an item of another tag
  // queued behind it: the item reads to the end with its writes and done dropped, and the items
  // behind it complete
  if (ok) {
    bench.read_ready = 100;
    bench.write_ready = 80;
    bench.dec_ready = 80;
    bench.land_rate = 100;
    const size_t first = bench.items.size();
    const std::vector<Kind> kinds = {kKindK, kKindV, kKindQ, kKindK, kKindV, kKindQ, kKindK, kKindV, kKindK, kKindV};
    const std::vector<int> tags = {0, 1, 0, 2, 0, 3, 0, 0, 2, 0};
    for (int i = 0; i < int(kinds.size()); ++i) {
      const Shape& shape = shapes[(i * 3) % shapes.size()];
      const int item_tag = tags[i];
      const int slot = kinds[i] == kKindQ ? kFirstQSlot + i % 4 : kv_slot;
      Item item = make_item(kinds[i], shape.d128, shape.group, shape.rows, shape.upper, slot, item_tag);
      item.dest_upper = kinds[i] == kKindQ && (i & 1) != 0;
      bench.items.push_back(item);
      if (kinds[i] == kKindV) kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
    }
    // A V item on its way to the corner turn, a Q item and a K item, each of a tag of its own
    bench.read_drains = {first + 1, first + 5, first + 8};
    ok = bench.run(4'000'000);
    size_t reading_drops = 0;
    for (size_t i = first; i < bench.items.size(); ++i) {
      const Item& item = bench.items[i];
      if (!item.read_when_drained) continue;
      if (item.done_cycle != UINT64_MAX) {
        bench.fail("item " + std::to_string(i) + " sent its done after its tag was drained");
        ok = false;
      }
      ++reading_drops;
    }
    std::printf("drain while reading stream: %zu items, %zu drained part-way through their reads\n",
                bench.items.size() - first, reading_drops);
    if (ok && (reading_drops != 3 || !bench.read_drains.empty())) {
      bench.fail("the drains while reading did not all take place");
      ok = false;
    }
  }

  // A full K and V pair of the job to be aborted, then a V and K pair of the next job. Returns
  // the aborted V item.
  auto push_abort_round = [&](const Shape& shape, int old_tag, int new_tag) {
    const size_t aborted = bench.items.size() + 1;
    bench.items.push_back(make_item(kKindK, shape.d128, shape.group, 64, shape.upper, kv_slot, old_tag));
    bench.items.push_back(make_item(kKindV, shape.d128, shape.group, 64, shape.upper, kv_slot, old_tag));
    kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
    bench.items.push_back(make_item(kKindV, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, new_tag));
    bench.items.push_back(make_item(kKindK, shape.d128, shape.group, shape.rows, shape.upper, kv_slot, new_tag));
    kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
    return aborted;
  };

  // An abort while a V tile is half landed, then a V item of the next job in the same staging
  // slot, which must see neither the old beats in its count nor the old values in its bounds
  if (ok) {
    bench.read_ready = 100;
    bench.write_ready = 100;
    bench.dec_ready = 100;
    bench.land_rate = 25;
    bench.stage_limit = 1;
    const size_t first = bench.items.size();
    for (int round = 0; round < 4 && ok; ++round) {
      const Shape& shape = shapes[(round * 5 + 2) % shapes.size()];
      const int old_tag = (2 * round) & 3;
      const int new_tag = (2 * round + 1) & 3;
      const size_t aborted = push_abort_round(shape, old_tag, new_tag);
      bench.half_drain_item = aborted;
      ok = bench.run(200'000);
      const Item& old_item = bench.items[aborted];
      const Item& new_item = bench.items[aborted + 1];
      if (ok && (!old_item.abandoned || old_item.landed == 0 || old_item.landed >= old_item.beats.size() ||
                 new_item.stage_slot != old_item.stage_slot || new_item.done_cycle == UINT64_MAX)) {
        bench.fail("half-landed abort case did not reuse the staging slot for the next job's V item");
        ok = false;
      }
    }
    std::printf("half-landed abort stream: %zu items\n", bench.items.size() - first);
  }

  // The same aborts with one more beat of the old tile landed as late into the drain as the DMA
  // can land it, with values far outside the next tile: the next job's V item in the slot must
  // count none of it and take none of its values into its bounds
  if (ok) {
    bench.land_rate = 25;
    bench.stage_limit = 1;
    bench.late_landing = kLateLanding;
    bench.late_landed = 0;
    const size_t first = bench.items.size();
    const int rounds = 6;
    for (int round = 0; round < rounds && ok; ++round) {
      const Shape& shape = shapes[(round * 3 + 1) % shapes.size()];
      const int old_tag = (2 * round + 1) & 3;
      const int new_tag = (2 * round + 2) & 3;
      const size_t aborted = push_abort_round(shape, old_tag, new_tag);
      bench.half_drain_item = aborted;
      ok = bench.run(200'000);
      const Item& old_item = bench.items[aborted];
      const Item& new_item = bench.items[aborted + 1];
      if (ok && (!old_item.abandoned || new_item.stage_slot != old_item.stage_slot ||
                 new_item.done_cycle == UINT64_MAX || bench.late_landed != size_t(round + 1))) {
        bench.fail("late-beat abort case did not land its late beat or reuse the staging slot");
        ok = false;
      }
    }
    bench.late_landing = -1;
    bench.half_drain_item = SIZE_MAX;
    std::printf("late-beat abort stream: %zu items, %zu beats landed %d cycles into their drain\n",
                bench.items.size() - first, bench.late_landed, kLateLanding);
  }

  // Drains whose first allowed drop falls from 8 cycles before to 8 cycles after the staging
  // decrement of the item ahead, so that one drop meets that decrement push
  if (ok) {
    bench.land_rate = 100;
    bench.stage_limit = kStageSlots;
    const size_t first = bench.items.size();
    for (int offset = -8; offset <= 8 && ok; ++offset) {
      // A dropped item's words are given up only at the next done, so each item has its own slot
      const size_t reader = bench.items.size();
      for (int i = 0; i < 3; ++i) {
        Item item = make_item(kKindK, i != 1 || offset % 2 == 0, i == 2 ? 32 : 128, i == 2 ? 40 : 64, true, kv_slot, i);
        item.hold_landing = i == 1;
        bench.items.push_back(item);
        kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      }
      bench.timed_reader = reader;
      bench.timed_offset = offset;
      bench.timed_armed = true;
      bench.timed_first = UINT64_MAX;
      bench.timed_last = UINT64_MAX;
      ok = bench.run(200'000);
      if (ok && (bench.timed_armed || bench.timed_last != bench.timed_first + kTileReads - 1 ||
                 bench.items[reader + 1].done_cycle != UINT64_MAX || bench.items[reader + 1].read_seen)) {
        bench.fail("sweep case at offset " + std::to_string(offset) +
                   " did not drop the held item with the reads ahead back to back");
        ok = false;
      }
    }
    bench.timed_reader = SIZE_MAX;
    std::printf("drop sweep stream: %zu items, drains at 17 offsets around a staging decrement push\n",
                bench.items.size() - first);
  }

  // Drains of a V item's tag while its scale steps run, with another job's V item waiting behind
  // it. The dropped item lands shortly before the K item ahead ends its reads, so the waiting
  // item would start its scales and read at once if the old steps did not hold it back. A drain
  // in the cycle of the landing would stop the scales from starting, so the first is 2 cycles on.
  if (ok) {
    const size_t first = bench.items.size();
    const std::vector<int> delays = {2, 8, 16, 24, 32, 40, 48};
    for (size_t round = 0; round < delays.size() && ok; ++round) {
      const bool d128 = round % 2 == 0;
      const size_t reader = bench.items.size();
      bench.items.push_back(make_item(kKindK, true, 128, 64, true, kv_slot, 0));
      kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      // Five rows land in 40 beats at most, ending the drain delay and 3 cycles before the last read
      Item dropped = make_item(kKindV, d128, 32, 5, true, kv_slot, 1);
      dropped.land_after_read = kTileReads - 40 - (delays[round] + kDropDelay + 3);
      bench.items.push_back(dropped);
      kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      bench.items.push_back(make_item(kKindV, !d128, 32, 2 + int(round % 3), true, kv_slot, 2));
      bench.items.push_back(make_item(kKindK, !d128, 32, 2 + int(round % 3), true, kv_slot, 2));
      kv_slot = kv_slot + 1 < kFirstKvSlot + kKvSlots ? kv_slot + 1 : kFirstKvSlot;
      bench.timed_reader = reader;
      bench.timed_first = UINT64_MAX;
      bench.landed_drains = {{reader + 1, delays[round]}};
      ok = bench.run(200'000);
      const Item& old_item = bench.items[reader + 1];
      if (ok && (!bench.landed_drains.empty() || old_item.done_cycle != UINT64_MAX || old_item.read_seen ||
                 bench.items[reader + 2].done_cycle == UINT64_MAX)) {
        bench.fail("scale-step drain case " + std::to_string(round) + " did not drop its V item before its reads");
        ok = false;
      }
    }
    bench.timed_reader = SIZE_MAX;
    std::printf("scale-step drain stream: %zu items, V items drained 2 to 48 cycles after landing\n",
                bench.items.size() - first);
  }

  bench.top->final();
  if (ok && bench.failures == 0) {
    std::printf("PASS\n");
    return 0;
  }
  std::printf("FAILED (%d errors)\n", bench.failures);
  return 1;
#endif
}
