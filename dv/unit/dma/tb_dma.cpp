#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vcit_dma.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

// PARAMETERS FROM THE SPECIFICATION
constexpr int kNumCores = 4;
constexpr int kNumClients = kNumCores + 1;
constexpr int kCmdClient = kNumCores;
constexpr int kNumTags = 4;
constexpr int kRdTrackers = 32;
constexpr int kWrTrackers = 16;
constexpr int kBeatBytes = 32;
constexpr int kPageBytes = 4096;
constexpr int kMaxBurstBeats = 8;
constexpr int kStageRowWords = 8;
constexpr int kGbufAddrBits = 14;
constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;

constexpr uint64_t kCmdFetchBase = 0x80'0000'0000ull;
constexpr uint64_t kCoreWriteBase = 0x40'0000'0000ull;
constexpr uint64_t kCmdWriteBase = 0x60'0000'0000ull;

// Slot bases from the global buffer map
uint32_t slot_base(int slot) {
  if (slot < 4) return slot * 512;
  if (slot < 8) return 2048 + (slot - 4) * 288;
  return 2048 + 4 * 288 + (slot - 8) * 432;
}

using Word = std::array<uint32_t, 8>;

uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

Word pattern_word(uint64_t key) {
  Word word;
  for (int i = 0; i < 8; i++) word[i] = static_cast<uint32_t>(mix64(key * 8 + i));
  return word;
}

// BIT PACKING OF PORTS
void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      words[pos / 32] |= mask;
    } else {
      words[pos / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    value |= static_cast<uint64_t>((words[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

void put_word(uint32_t* words, int lsb, const Word& word) {
  for (int i = 0; i < 8; i++) put_bits(words, lsb + 32 * i, 32, word[i]);
}

Word get_word(const uint32_t* words, int lsb) {
  Word word;
  for (int i = 0; i < 8; i++) word[i] = static_cast<uint32_t>(get_bits(words, lsb + 32 * i, 32));
  return word;
}

// dma_wr_beat_t: tag, addr, beats, last, data
constexpr int kWrBeatBits = 2 + 40 + 4 + 1 + 256;

struct ReadRequest {
  int tag = 0;
  uint64_t addr = 0;
  int elem_beats = 8;
  int count0 = 1, count1 = 1, count2 = 1;
  uint32_t stride0 = 0, stride1 = 0, stride2 = 0;
  int dest_slot = 0;
  int dest_word_offset = 0;
};

struct Burst {
  uint64_t addr;
  int beats;
};

struct Landing {
  Word data;
  int tag;
};

// Elements of a request with their landing words
struct Element {
  uint64_t addr;
  uint32_t land;
};

std::vector<Element> expand(const ReadRequest& req) {
  std::vector<Element> elements;
  uint32_t n = 0;
  for (int i2 = 0; i2 < req.count2; i2++) {
    for (int i1 = 0; i1 < req.count1; i1++) {
      for (int i0 = 0; i0 < req.count0; i0++) {
        uint64_t addr = (req.addr + uint64_t{req.stride0} * i0 + uint64_t{req.stride1} * i1 +
                         uint64_t{req.stride2} * i2) & kAddrMask;
        uint32_t land = (slot_base(req.dest_slot) + n * kStageRowWords + req.dest_word_offset) &
                        ((1u << kGbufAddrBits) - 1);
        elements.push_back({addr, land});
        n++;
      }
    }
  }
  return elements;
}

// Bursts: elements split at 4 KB, then contiguous pieces merged up to 8 beats in one page
std::vector<Burst> expected_bursts(const ReadRequest& req) {
  std::vector<Burst> bursts;
  bool open = false;
  Burst current{0, 0};
  for (const Element& element : expand(req)) {
    uint64_t addr = element.addr;
    int remaining = req.elem_beats;
    bool element_start = true;
    while (remaining > 0) {
      int room = static_cast<int>((kPageBytes - (addr % kPageBytes)) / kBeatBytes);
      int beats = remaining < room ? remaining : room;
      uint64_t open_end = current.addr + uint64_t(current.beats) * kBeatBytes;
      bool merge = open && element_start && addr == open_end && (open_end % kPageBytes) != 0 &&
                   current.beats + beats <= kMaxBurstBeats;
      if (merge) {
        current.beats += beats;
      } else {
        if (open) bursts.push_back(current);
        current = {addr, beats};
        open = true;
      }
      addr += uint64_t(beats) * kBeatBytes;
      remaining -= beats;
      element_start = false;
    }
  }
  if (open) bursts.push_back(current);
  return bursts;
}

struct WriteBurst {
  int client;
  int serial;
  int tag;
  uint64_t addr;
  int beats;
  std::vector<Word> data;
};

class Testbench {
 public:
  Testbench(uint64_t seed, uint64_t trace_from) : rng_(seed), trace_from_(trace_from) {
    top_ = std::make_unique<Vcit_dma>();
#if VM_TRACE
    if (trace_from_) {
      Verilated::traceEverOn(true);
      trace_ = std::make_unique<VerilatedVcdC>();
      top_->trace(trace_.get(), 99);
      trace_->open("dma.vcd");
    }
#endif
  }
  ~Testbench() {
#if VM_TRACE
    if (trace_) trace_->close();
#endif
  }

  int run();

 private:
  // RANDOM HELPERS
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void fail(const std::string& what) {
    std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    errors_++;
    if (errors_ > 20) {
      std::printf("too many errors\n");
      std::exit(1);
    }
  }

  Word memory_read(uint64_t addr) {
    auto it = memory_.find(addr);
    return it == memory_.end() ? pattern_word(addr / kBeatBytes) : it->second;
  }

  // TRAFFIC SETS
  void directed_reads(std::deque<ReadRequest>& out);
  void random_reads(std::deque<ReadRequest>& out, int count);
  void load_set(int reads, int random_read_count, int fetches, int bursts_per_client);

  // CYCLE
  void drive();
  void sample();
  void step();
  void reset_model();
  bool set_done() const;
  bool run_set(const char* name, uint64_t limit, uint64_t reset_at);
  void check_reset_outputs();
  void start_drain(int tag);
  bool draining(int tag) const { return drain_tag_ == tag; }

  std::mt19937_64 rng_;
  uint64_t trace_from_ = 0;
  std::unique_ptr<Vcit_dma> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool in_reset_ = false;

  std::unordered_map<uint64_t, Word> memory_;

  // Read client: queued requests and the one presented
  std::deque<ReadRequest> read_queue_;
  bool read_valid_ = false;
  ReadRequest read_current_;
  std::map<uint32_t, Landing> landing_expect_;
  struct ExpectedAr {
    uint64_t addr;
    int beats;
    int tag;
  };
  std::deque<ExpectedAr> ar_expect_;
  std::array<int64_t, kNumTags> read_outstanding_{};
  std::array<int, kNumTags> read_zero_run_{};
  uint64_t landed_beats_ = 0;

  // Descriptor fetch client
  int fetches_left_ = 0;
  int fetch_serial_ = 0;
  bool fetch_valid_ = false;
  uint64_t fetch_addr_ = 0;
  int fetch_beats_ = 0;
  struct FetchBeat {
    uint64_t addr;
    bool last;
  };
  std::deque<FetchBeat> fetch_expect_;
  std::unordered_map<uint64_t, bool> fetch_beat_error_;
  bool fetch_ready_ = false;

  // Write clients
  std::array<std::deque<WriteBurst>, kNumClients> write_queue_;
  std::array<bool, kNumClients> write_valid_{};
  std::array<int, kNumClients> write_beat_{};
  std::array<int, kNumClients> write_serial_{};
  std::unordered_map<uint64_t, WriteBurst> write_by_addr_;
  std::array<int64_t, kNumTags> write_outstanding_{};
  std::array<int, kNumTags> write_zero_run_{};
  // cit_cmd writes in the order the client sent them, and the responses the memory gave
  std::deque<uint64_t> cmd_write_order_;
  std::unordered_map<uint64_t, bool> cmd_write_error_;

  // AXI memory model
  struct ReadBurst {
    int id;
    uint64_t addr;
    int len;
    int beat;
    uint64_t ready_cycle;
    bool job;
    int tag;
  };
  std::map<int, ReadBurst> read_bursts_;
  bool r_valid_ = false;
  int r_id_ = 0;
  Word r_data_{};
  int r_resp_ = 0;
  bool r_last_ = false;
  struct WriteAddr {
    int id;
    uint64_t addr;
    int len;
    std::vector<Word> beats;
  };
  std::deque<WriteAddr> write_addrs_;
  struct WriteResponse {
    int id;
    uint64_t ready_cycle;
    int resp;
    uint64_t addr;
  };
  std::vector<WriteResponse> write_responses_;
  std::array<bool, 64> write_id_busy_{};
  bool b_valid_ = false;
  WriteResponse b_current_{};
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false, gbuf_ready_ = false;

  // Error accounting per tag and direction. Reports of one kind may merge, so a report must
  // follow every injected error within kErrorLatency cycles and reports never outnumber errors.
  static constexpr uint64_t kErrorLatency = 64;
  std::array<std::array<std::deque<uint64_t>, 2>, kNumTags> error_unreported_{};
  std::array<std::array<uint64_t, 2>, kNumTags> error_injected_{};
  std::array<std::array<uint64_t, 2>, kNumTags> error_reports_{};

  // Counters
  uint64_t r_beats_ = 0, w_beats_ = 0, rd_beat_pulses_ = 0, wr_beat_pulses_ = 0;
  uint64_t ar_count_ = 0;
  int reads_outstanding_axi_ = 0;
  int max_reads_outstanding_ = 0;
  int max_writes_outstanding_ = 0;
  bool read_interleaved_ = false;
  int last_r_id_ = -1;
  bool last_r_done_ = true;

  // Abort drain: the drained tag, the set cycles at which drains start, and the ARs of the
  // tag that may still issue because their trackers were taken before the drain
  int drain_tag_ = -1;
  std::deque<std::pair<uint64_t, int>> drain_plan_;
  uint64_t set_start_ = 0;
  std::vector<ExpectedAr> drain_optional_ar_;
  int drains_done_ = 0;
  bool land_stalled_ = false;  // a landing offered and not taken in the last cycle
  uint32_t land_stalled_addr_ = 0;
  uint64_t drain_discarded_ars_ = 0;
  uint64_t drain_discarded_beats_ = 0;

  // Stall probabilities of the current set
  double p_ar_ = 0.7, p_aw_ = 0.7, p_w_ = 0.8, p_r_ = 0.8, p_b_ = 0.7, p_gbuf_ = 0.8;
  double p_read_error_ = 0.02, p_write_error_ = 0.04;
  int r_latency_min_ = 4, r_latency_max_ = 60, b_latency_min_ = 2, b_latency_max_ = 40;
  double p_read_offer_ = 0.5, p_write_offer_ = 0.6, p_write_continue_ = 0.8;
};

void Testbench::directed_reads(std::deque<ReadRequest>& out) {
  ReadRequest req;
  // Contiguous half rows merge in pairs
  req = ReadRequest{};
  req.tag = 0;
  req.addr = 0x1'0000'0000ull;
  req.elem_beats = 4;
  req.count0 = 16;
  req.stride0 = 128;
  req.dest_slot = 0;
  out.push_back(req);
  // Full rows ending on a page boundary: 4 KB split
  req = ReadRequest{};
  req.tag = 1;
  req.addr = 0x1'0000'2000ull - 3 * 32;
  req.elem_beats = 8;
  req.count0 = 8;
  req.stride0 = 256;
  req.dest_slot = 1;
  out.push_back(req);
  // d = 64 heads: two requests into one staging slot, word offsets 0 and 4
  for (int head = 0; head < 2; head++) {
    req = ReadRequest{};
    req.tag = 2;
    req.addr = 0x2'0000'0000ull + head * 0x10'0000ull;
    req.elem_beats = 4;
    req.count0 = 64;
    req.stride0 = 256;
    req.dest_slot = 2;
    req.dest_word_offset = head * 4;
    out.push_back(req);
  }
  // Two-beat elements merging four at a time across a page boundary
  req = ReadRequest{};
  req.tag = 3;
  req.addr = 0x1'0000'5000ull - 5 * 32;
  req.elem_beats = 2;
  req.count0 = 12;
  req.stride0 = 64;
  req.dest_slot = 3;
  req.dest_word_offset = 2;
  out.push_back(req);
  // Single beats merging eight at a time
  req = ReadRequest{};
  req.tag = 0;
  req.addr = 0x1'0000'7000ull + 32;
  req.elem_beats = 1;
  req.count0 = 20;
  req.stride0 = 32;
  req.dest_slot = 0;
  req.dest_word_offset = 7;
  out.push_back(req);
  // 3D walk, contiguous across the inner boundary, far apart outside
  req = ReadRequest{};
  req.tag = 1;
  req.addr = 0x3'0000'0000ull;
  req.elem_beats = 4;
  req.count0 = 4;
  req.stride0 = 128;
  req.count1 = 3;
  req.stride1 = 512;
  req.count2 = 2;
  req.stride2 = 0x10'0000;
  req.dest_slot = 1;
  out.push_back(req);
  // Large strides exercise the full product width
  req = ReadRequest{};
  req.tag = 2;
  req.addr = 0x0'0040'0000ull;
  req.elem_beats = 8;
  req.count0 = 3;
  req.stride0 = 0xFFFF'FF00u;
  req.count1 = 2;
  req.stride1 = 0x8000'0000u;
  req.count2 = 3;
  req.stride2 = 0x4000'0100u;
  req.dest_slot = 3;
  out.push_back(req);
  // Q and KV slots
  req = ReadRequest{};
  req.tag = 3;
  req.addr = 0x0'0050'0000ull;
  req.elem_beats = 8;
  req.count0 = 5;
  req.stride0 = 384;
  req.dest_slot = 6;
  out.push_back(req);
  req.dest_slot = 37;  // the last KV slot
  req.count0 = 7;
  out.push_back(req);
  // One element
  req = ReadRequest{};
  req.tag = 0;
  req.addr = 0x0'0060'0FE0ull;
  req.elem_beats = 3;
  req.dest_slot = 2;
  req.dest_word_offset = 5;
  out.push_back(req);
}

void Testbench::random_reads(std::deque<ReadRequest>& out, int count) {
  for (int i = 0; i < count; i++) {
    ReadRequest req;
    req.tag = pick(0, kNumTags - 1);
    int kind = pick(0, 9);
    req.elem_beats = kind < 3 ? 8 : kind < 6 ? 4 : kind < 8 ? pick(1, 2) : pick(3, 7);
    req.count0 = pick(1, 12);
    req.count1 = pick(1, 3);
    req.count2 = pick(1, 2);
    while (req.count0 * req.count1 * req.count2 > 64) req.count0 = pick(1, 12);
    bool contiguous = chance(0.5);
    req.stride0 = contiguous ? req.elem_beats * kBeatBytes : pick(0, 96) * kBeatBytes;
    req.stride1 = chance(0.4) ? req.count0 * req.stride0 : pick(0, 512) * kBeatBytes;
    req.stride2 = chance(0.3) ? req.count1 * req.stride1 : uint32_t(pick(0, 0x7FFFFF)) * 32u;
    req.addr = (uint64_t(pick(0, 0xFFFFF)) * kPageBytes + pick(0, 127) * kBeatBytes) & 0x3F'FFFF'FFFFull;
    req.dest_slot = chance(0.8) ? pick(0, 3) : pick(4, 37);
    req.dest_word_offset = pick(0, kStageRowWords - req.elem_beats);
    out.push_back(req);
  }
}

void Testbench::load_set(int reads, int random_read_count, int fetches, int bursts_per_client) {
  if (reads) directed_reads(read_queue_);
  random_reads(read_queue_, random_read_count);
  fetches_left_ = fetches;
  for (int client = 0; client < kNumClients; client++) {
    int count = client == kCmdClient ? bursts_per_client / 4 + 1 : bursts_per_client;
    for (int i = 0; i < count; i++) {
      WriteBurst burst;
      burst.client = client;
      burst.serial = write_serial_[client]++;
      burst.tag = client == kCmdClient ? 0 : pick(0, kNumTags - 1);
      burst.beats = client == kCmdClient ? (chance(0.8) ? 1 : pick(1, 8)) : (chance(0.5) ? 8 : pick(1, 8));
      int offset = pick(0, kMaxBurstBeats - burst.beats);
      uint64_t base = client == kCmdClient ? kCmdWriteBase : kCoreWriteBase + (uint64_t(client) << 32);
      burst.addr = base + uint64_t(burst.serial) * 256 + offset * kBeatBytes;
      for (int beat = 0; beat < burst.beats; beat++) {
        burst.data.push_back(pattern_word(mix64(0x5000 + client) ^ (uint64_t(burst.serial) << 8) ^ beat));
      }
      write_queue_[client].push_back(burst);
    }
  }
}

// DRIVE INPUTS FOR THIS CYCLE
void Testbench::drive() {
  Vcit_dma& top = *top_;

  if (in_reset_) {
    top.stmu_dma_rd_valid = 0;
    top.cmd_dma_rd_valid = 0;
    top.cmd_dma_rdata_ready = 0;
    top.gbuf_dma_wr_ready = 0;
    top.core_dma_wr_valid = 0;
    top.cmd_dma_wr_valid = 0;
    top.m_axi_arready = 0;
    top.m_axi_awready = 0;
    top.m_axi_wready = 0;
    top.m_axi_rvalid = 0;
    top.m_axi_bvalid = 0;
    top.cmd_unit_drain = 0;
    return;
  }

  if (drain_tag_ < 0 && !drain_plan_.empty() && cycle_ - set_start_ >= drain_plan_.front().first) {
    start_drain(drain_plan_.front().second);
    drain_plan_.pop_front();
  }
  top.cmd_unit_drain = drain_tag_ < 0 ? 0 : 1u << drain_tag_;

  // Staging read requests, held back while their landing words overlap pending ones
  if (!read_valid_ && !read_queue_.empty()) {
    const ReadRequest& next = read_queue_.front();
    bool overlap = false;
    for (const Element& element : expand(next)) {
      for (int beat = 0; beat < next.elem_beats && !overlap; beat++) {
        if (landing_expect_.count((element.land + beat) & ((1u << kGbufAddrBits) - 1))) overlap = true;
      }
    }
    if (!overlap && chance(p_read_offer_)) {
      read_current_ = next;
      read_queue_.pop_front();
      read_valid_ = true;
    }
  }
  top.stmu_dma_rd_valid = read_valid_;
  {
    uint32_t* w = top.stmu_dma_rd_req.data();
    const ReadRequest& r = read_current_;
    put_bits(w, 0, 3, r.dest_word_offset);
    put_bits(w, 3, 6, r.dest_slot);
    put_bits(w, 9, 32, r.stride2);
    put_bits(w, 41, 7, r.count2);
    put_bits(w, 48, 32, r.stride1);
    put_bits(w, 80, 7, r.count1);
    put_bits(w, 87, 32, r.stride0);
    put_bits(w, 119, 7, r.count0);
    put_bits(w, 126, 4, r.elem_beats);
    put_bits(w, 130, 40, r.addr);
    put_bits(w, 170, 2, r.tag);
  }

  // Descriptor fetches
  if (!fetch_valid_ && fetches_left_ > 0 && chance(0.2)) {
    fetch_valid_ = true;
    fetches_left_--;
    fetch_serial_++;
    if (chance(0.7)) {
      fetch_addr_ = kCmdFetchBase + uint64_t(fetch_serial_) * 64;
      fetch_beats_ = 2;
    } else {
      fetch_beats_ = pick(1, 8);
      fetch_addr_ = kCmdFetchBase + 0x100'0000 + uint64_t(fetch_serial_) * 256 +
                    pick(0, 8 - fetch_beats_) * kBeatBytes;
    }
  }
  top.cmd_dma_rd_valid = fetch_valid_;
  top.cmd_dma_rd_req = (uint64_t(fetch_addr_) << 4) | uint64_t(fetch_beats_);
  fetch_ready_ = chance(0.7);
  top.cmd_dma_rdata_ready = fetch_ready_;

  // Landing port backpressure
  gbuf_ready_ = chance(p_gbuf_);
  top.gbuf_dma_wr_ready = gbuf_ready_;

  // Write clients; valid may drop between beats
  uint32_t core_valid = 0;
  for (int client = 0; client < kNumClients; client++) {
    if (!write_valid_[client] && !write_queue_[client].empty() && chance(p_write_offer_)) write_valid_[client] = true;
    uint32_t* w = client == kCmdClient ? top.cmd_dma_wr_beat.data() : top.core_dma_wr_beat.data();
    int base = client == kCmdClient ? 0 : client * kWrBeatBits;
    if (write_valid_[client]) {
      const WriteBurst& burst = write_queue_[client].front();
      int beat = write_beat_[client];
      put_word(w, base, burst.data[beat]);
      put_bits(w, base + 256, 1, beat == burst.beats - 1);
      put_bits(w, base + 257, 4, burst.beats);
      put_bits(w, base + 261, 40, burst.addr);
      put_bits(w, base + 301, 2, burst.tag);
      if (client != kCmdClient) core_valid |= 1u << client;
    } else {
      // Idle payload is garbage on purpose
      put_bits(w, base + 256, 1, chance(0.5));
      put_bits(w, base + 261, 40, 0x1234567ull * pick(0, 99));
    }
  }
  top.core_dma_wr_valid = core_valid;
  top.cmd_dma_wr_valid = write_valid_[kCmdClient];

  // Memory model: address channels
  ar_ready_ = chance(p_ar_);
  aw_ready_ = chance(p_aw_);
  top.m_axi_arready = ar_ready_;
  top.m_axi_awready = aw_ready_;
  bool w_open = false;
  for (const WriteAddr& aw : write_addrs_) {
    if (int(aw.beats.size()) <= aw.len) w_open = true;
  }
  w_ready_ = w_open && chance(p_w_);
  top.m_axi_wready = w_ready_;

  // Read data: any ready burst, switching bursts between beats
  if (!r_valid_ && chance(p_r_)) {
    std::vector<int> ready;
    for (const auto& entry : read_bursts_) {
      if (entry.second.ready_cycle <= cycle_) ready.push_back(entry.first);
    }
    if (!ready.empty()) {
      ReadBurst& burst = read_bursts_[ready[pick(0, int(ready.size()) - 1)]];
      r_valid_ = true;
      r_id_ = burst.id;
      uint64_t addr = burst.addr + uint64_t(burst.beat) * kBeatBytes;
      r_data_ = memory_read(addr);
      r_resp_ = chance(p_read_error_) ? (chance(0.5) ? 2 : 3) : 0;
      r_last_ = burst.beat == burst.len;
    }
  }
  top.m_axi_rvalid = r_valid_;
  top.m_axi_rid = r_id_;
  put_word(top.m_axi_rdata.data(), 0, r_data_);
  top.m_axi_rresp = r_resp_;
  top.m_axi_rlast = r_last_;

  // Write responses in any order
  if (!b_valid_ && chance(p_b_)) {
    std::vector<int> ready;
    for (int i = 0; i < int(write_responses_.size()); i++) {
      if (write_responses_[i].ready_cycle <= cycle_) ready.push_back(i);
    }
    if (!ready.empty()) {
      int index = ready[pick(0, int(ready.size()) - 1)];
      b_current_ = write_responses_[index];
      write_responses_.erase(write_responses_.begin() + index);
      b_valid_ = true;
    }
  }
  top.m_axi_bvalid = b_valid_;
  top.m_axi_bid = b_current_.id;
  top.m_axi_bresp = b_current_.resp;
}

void Testbench::check_reset_outputs() {
  Vcit_dma& top = *top_;
  if (top.m_axi_awvalid || top.m_axi_wvalid || top.m_axi_bready || top.m_axi_arvalid ||
      top.m_axi_rready || top.dma_stmu_rd_ready || top.dma_cmd_rd_ready || top.dma_cmd_rdata_valid ||
      top.dma_gbuf_wr_valid || top.dma_core_wr_ready || top.dma_cmd_wr_ready || top.dma_cmd_bresp_valid ||
      top.dma_cmd_err_valid) {
    fail("valid or ready output high during reset");
  }
}

// OBSERVE THE CYCLE BEFORE THE EDGE
void Testbench::sample() {
  Vcit_dma& top = *top_;
  if (in_reset_) {
    check_reset_outputs();
    return;
  }

  // Status flags reflect handshakes of earlier cycles
  for (int tag = 0; tag < kNumTags; tag++) {
    bool wr_idle = (top.dma_cmd_wr_idle >> tag) & 1;
    bool rd_idle = (top.dma_cmd_rd_idle >> tag) & 1;
    if (wr_idle && write_outstanding_[tag] != 0) fail("wr_idle high with writes outstanding, tag " + std::to_string(tag));
    if (rd_idle && read_outstanding_[tag] != 0) fail("rd_idle high with reads outstanding, tag " + std::to_string(tag));
    // A draining tag still owes its issued reads, which the testbench no longer expects to land
    if (draining(tag)) {
      int axi_reads = 0;
      for (const auto& entry : read_bursts_) axi_reads += entry.second.job && entry.second.tag == tag;
      if (rd_idle && axi_reads != 0) fail("rd_idle high during a drain with reads outstanding, tag " + std::to_string(tag));
      if (rd_idle && wr_idle) {
        drain_tag_ = -1;
        drain_optional_ar_.clear();
        drains_done_++;
      }
    }
    write_zero_run_[tag] = write_outstanding_[tag] == 0 ? write_zero_run_[tag] + 1 : 0;
    read_zero_run_[tag] = read_outstanding_[tag] == 0 && !draining(tag) ? read_zero_run_[tag] + 1 : 0;
    // A pending error report may hold the flag low for a few cycles
    if (!wr_idle && write_zero_run_[tag] > 16) fail("wr_idle low with nothing outstanding, tag " + std::to_string(tag));
    if (!rd_idle && read_zero_run_[tag] > 16) fail("rd_idle low with nothing outstanding, tag " + std::to_string(tag));
    // The error of a tag is reported before the tag shows idle
    if (wr_idle && !error_unreported_[tag][1].empty()) fail("wr_idle high before the write error was reported, tag " + std::to_string(tag));
    if (rd_idle && !error_unreported_[tag][0].empty()) fail("rd_idle high before the read error was reported, tag " + std::to_string(tag));
  }

  if (top.dma_cmd_err_valid) {
    int tag = (top.dma_cmd_err >> 1) & 3;
    int write = top.dma_cmd_err & 1;
    error_reports_[tag][write]++;
    if (error_reports_[tag][write] > error_injected_[tag][write]) {
      fail("error report without an injected error, tag " + std::to_string(tag) + " write " + std::to_string(write));
    }
    error_unreported_[tag][write].clear();
  }
  for (int tag = 0; tag < kNumTags; tag++) {
    for (int write = 0; write < 2; write++) {
      const std::deque<uint64_t>& pending = error_unreported_[tag][write];
      if (!pending.empty() && pending.front() + kErrorLatency < cycle_) {
        fail("injected error not reported within the latency bound");
        error_unreported_[tag][write].clear();
      }
    }
  }
  if (top.dma_cmd_bresp_valid) {
    if (cmd_write_order_.empty()) {
      fail("cmd write response without a cmd write");
    } else {
      auto it = cmd_write_error_.find(cmd_write_order_.front());
      if (it == cmd_write_error_.end()) {
        fail("cmd write response ahead of its B (out of cmd order)");
      } else {
        if (bool(top.dma_cmd_bresp_error) != it->second) fail("cmd write response error flag");
        cmd_write_error_.erase(it);
      }
      cmd_write_order_.pop_front();
    }
  }
  rd_beat_pulses_ += top.dma_cmd_rd_beat;
  wr_beat_pulses_ += top.dma_cmd_wr_beat;

  // Staging read request
  if (top.stmu_dma_rd_valid && top.dma_stmu_rd_ready && draining(read_current_.tag)) {
    // Offered before the drain, so it is taken and then dropped
    for (const Burst& burst : expected_bursts(read_current_)) {
      drain_optional_ar_.push_back({burst.addr, burst.beats, read_current_.tag});
    }
    read_valid_ = false;
  } else if (top.stmu_dma_rd_valid && top.dma_stmu_rd_ready) {
    const ReadRequest& req = read_current_;
    for (const Element& element : expand(req)) {
      for (int beat = 0; beat < req.elem_beats; beat++) {
        uint32_t land = (element.land + beat) & ((1u << kGbufAddrBits) - 1);
        if (landing_expect_.count(land)) fail("testbench overlap in landing words");
        landing_expect_[land] = {memory_read(element.addr + uint64_t(beat) * kBeatBytes), req.tag};
        read_outstanding_[req.tag]++;
      }
    }
    for (const Burst& burst : expected_bursts(req)) ar_expect_.push_back({burst.addr, burst.beats, req.tag});
    read_valid_ = false;
  }

  // Descriptor fetch request
  if (top.cmd_dma_rd_valid && top.dma_cmd_rd_ready) {
    for (int beat = 0; beat < fetch_beats_; beat++) {
      fetch_expect_.push_back({fetch_addr_ + uint64_t(beat) * kBeatBytes, beat == fetch_beats_ - 1});
    }
    fetch_valid_ = false;
  }

  // Fetched data, in request order
  if (top.dma_cmd_rdata_valid && fetch_ready_) {
    const uint32_t* w = top.dma_cmd_rdata.data();
    if (fetch_expect_.empty()) {
      fail("descriptor data without a fetch");
    } else {
      FetchBeat expect = fetch_expect_.front();
      fetch_expect_.pop_front();
      if (get_word(w, 2) != memory_read(expect.addr)) fail("descriptor data mismatch");
      if (bool(get_bits(w, 1, 1)) != expect.last) fail("descriptor last flag");
      auto it = fetch_beat_error_.find(expect.addr);
      if (it == fetch_beat_error_.end()) {
        fail("descriptor beat delivered before the memory sent it");
      } else {
        if (bool(get_bits(w, 0, 1)) != it->second) fail("descriptor error flag");
        fetch_beat_error_.erase(it);
      }
    }
  }

  // Landing port
  land_stalled_ = top.dma_gbuf_wr_valid && !gbuf_ready_;
  land_stalled_addr_ = static_cast<uint32_t>(get_bits(top.dma_gbuf_wr_req.data(), 256, kGbufAddrBits));
  if (top.dma_gbuf_wr_valid && gbuf_ready_) {
    const uint32_t* w = top.dma_gbuf_wr_req.data();
    uint32_t addr = static_cast<uint32_t>(get_bits(w, 256, kGbufAddrBits));
    auto it = landing_expect_.find(addr);
    if (it == landing_expect_.end()) {
      fail("landing at an unexpected or already written word " + std::to_string(addr));
    } else {
      if (get_word(w, 0) != it->second.data) fail("landing data mismatch at word " + std::to_string(addr));
      read_outstanding_[it->second.tag]--;
      landing_expect_.erase(it);
      landed_beats_++;
    }
  }

  // Write client beats
  uint32_t core_ready = top.dma_core_wr_ready;
  for (int client = 0; client < kNumClients; client++) {
    bool ready = client == kCmdClient ? top.dma_cmd_wr_ready : ((core_ready >> client) & 1);
    if (!(write_valid_[client] && ready)) continue;
    WriteBurst& burst = write_queue_[client].front();
    if (write_beat_[client] == 0) {
      if (client == kCmdClient) {
        cmd_write_order_.push_back(burst.addr);
      } else {
        write_outstanding_[burst.tag]++;
      }
      write_by_addr_[burst.addr] = burst;
    }
    write_beat_[client]++;
    write_valid_[client] = chance(p_write_continue_);
    if (write_beat_[client] == burst.beats) {
      write_beat_[client] = 0;
      write_queue_[client].pop_front();
      write_valid_[client] = false;
    }
    if (write_queue_[client].empty()) write_valid_[client] = false;
  }

  // AR
  if (top.m_axi_arvalid && ar_ready_) {
    uint64_t addr = top.m_axi_araddr;
    int len = top.m_axi_arlen;
    int id = top.m_axi_arid;
    ar_count_++;
    if (top.m_axi_arsize != 5 || top.m_axi_arburst != 1 || top.m_axi_arcache != 3 || top.m_axi_arprot != 0) {
      fail("AR attributes");
    }
    if (len >= kMaxBurstBeats) fail("AR longer than 8 beats");
    if ((addr % kPageBytes) + uint64_t(len + 1) * kBeatBytes > kPageBytes) fail("AR crosses 4 KB");
    if (read_bursts_.count(id)) fail("AR ID already outstanding");
    if (id >= kRdTrackers) fail("AR ID beyond the read trackers");
    ReadBurst burst{id, addr, len, 0, cycle_ + pick(r_latency_min_, r_latency_max_), false, 0};
    if (addr >= kCmdFetchBase) {
      bool found = false;
      for (const FetchBeat& beat : fetch_expect_) {
        if (beat.addr == addr) found = true;
      }
      if (!found) fail("AR in the descriptor area without a fetch");
    } else if (drain_tag_ >= 0 && [&] {
                 for (auto it = drain_optional_ar_.begin(); it != drain_optional_ar_.end(); ++it) {
                   if (it->addr == addr && it->beats == len + 1) {
                     drain_optional_ar_.erase(it);
                     return true;
                   }
                 }
                 return false;
               }()) {
      // Its tracker was taken before the drain
      burst.job = true;
      burst.tag = drain_tag_;
    } else if (ar_expect_.empty()) {
      fail("AR without a staging request");
    } else {
      ExpectedAr expect = ar_expect_.front();
      ar_expect_.pop_front();
      if (expect.addr != addr || expect.beats != len + 1) {
        char text[160];
        std::snprintf(text, sizeof text, "AR 0x%llx len %d, expected 0x%llx beats %d",
                      static_cast<unsigned long long>(addr), len,
                      static_cast<unsigned long long>(expect.addr), expect.beats);
        fail(text);
      }
      burst.job = true;
      burst.tag = expect.tag;
    }
    read_bursts_[id] = burst;
    reads_outstanding_axi_++;
    if (reads_outstanding_axi_ > max_reads_outstanding_) max_reads_outstanding_ = reads_outstanding_axi_;
  }

  // R
  if (r_valid_ && top.m_axi_rready) {
    ReadBurst& burst = read_bursts_[r_id_];
    uint64_t addr = burst.addr + uint64_t(burst.beat) * kBeatBytes;
    r_beats_++;
    if (!last_r_done_ && last_r_id_ != r_id_) read_interleaved_ = true;
    last_r_id_ = r_id_;
    if (burst.job && draining(burst.tag)) drain_discarded_beats_++;
    if (burst.job) {
      if (r_resp_ >= 2) {
        error_unreported_[burst.tag][0].push_back(cycle_);
        error_injected_[burst.tag][0]++;
      }
    } else {
      fetch_beat_error_[addr] = r_resp_ >= 2;
    }
    burst.beat++;
    last_r_done_ = burst.beat > burst.len;
    if (burst.beat > burst.len) {
      read_bursts_.erase(r_id_);
      reads_outstanding_axi_--;
    }
    r_valid_ = false;
  }

  // AW
  if (top.m_axi_awvalid && aw_ready_) {
    uint64_t addr = top.m_axi_awaddr;
    int len = top.m_axi_awlen;
    int id = top.m_axi_awid;
    if (top.m_axi_awsize != 5 || top.m_axi_awburst != 1 || top.m_axi_awcache != 3 || top.m_axi_awprot != 0) {
      fail("AW attributes");
    }
    if (len >= kMaxBurstBeats) fail("AW longer than 8 beats");
    if ((addr % kPageBytes) + uint64_t(len + 1) * kBeatBytes > kPageBytes) fail("AW crosses 4 KB");
    if (id >= 64 || write_id_busy_[id]) fail("AW ID already outstanding");
    if (id >= 64) id = 63;
    write_id_busy_[id] = true;
    write_addrs_.push_back({id, addr, len, {}});
    int open = 0;
    for (bool busy : write_id_busy_) open += busy;
    if (open > max_writes_outstanding_) max_writes_outstanding_ = open;
    if (open > kWrTrackers) fail("more than 16 writes outstanding");
  }

  // W: beats belong to the oldest address without all its beats
  if (top.m_axi_wvalid && w_ready_) {
    w_beats_++;
    if (top.m_axi_wstrb != 0xFFFFFFFFu) fail("write strobes");
    for (WriteAddr& aw : write_addrs_) {
      if (int(aw.beats.size()) > aw.len) continue;
      aw.beats.push_back(get_word(top.m_axi_wdata.data(), 0));
      bool final_beat = int(aw.beats.size()) == aw.len + 1;
      if (bool(top.m_axi_wlast) != final_beat) fail("wlast does not match awlen");
      if (final_beat) {
        auto it = write_by_addr_.find(aw.addr);
        if (it == write_by_addr_.end()) {
          fail("write burst to an address no client sent");
        } else {
          const WriteBurst& burst = it->second;
          if (burst.beats != aw.len + 1) fail("write burst length differs from the client burst");
          for (int beat = 0; beat < int(aw.beats.size()) && beat < burst.beats; beat++) {
            if (aw.beats[beat] != burst.data[beat]) {
              fail("write data differs from the client burst (interleaved or lost beat)");
              break;
            }
            memory_[aw.addr + uint64_t(beat) * kBeatBytes] = aw.beats[beat];
          }
        }
        write_responses_.push_back({aw.id, cycle_ + pick(b_latency_min_, b_latency_max_), chance(p_write_error_) ? 2 : 0, aw.addr});
      }
      break;
    }
    while (!write_addrs_.empty() && int(write_addrs_.front().beats.size()) > write_addrs_.front().len) {
      write_addrs_.pop_front();
    }
  }

  // B
  if (b_valid_ && top.m_axi_bready) {
    write_id_busy_[b_current_.id] = false;
    auto it = write_by_addr_.find(b_current_.addr);
    if (it != write_by_addr_.end()) {
      const WriteBurst& burst = it->second;
      if (burst.client == kCmdClient) {
        cmd_write_error_[burst.addr] = b_current_.resp >= 2;
      } else {
        write_outstanding_[burst.tag]--;
        if (b_current_.resp >= 2) {
          error_unreported_[burst.tag][1].push_back(cycle_);
          error_injected_[burst.tag][1]++;
        }
      }
      write_by_addr_.erase(it);
    }
    b_valid_ = false;
  }
}

// The tag's clients stop: queued requests and writes are withdrawn, a request or write burst
// already offered is completed, and nothing of the tag may land from now on.
void Testbench::start_drain(int tag) {
  drain_tag_ = tag;
  std::deque<ReadRequest> kept;
  for (const ReadRequest& req : read_queue_) {
    if (req.tag != tag) kept.push_back(req);
  }
  read_queue_.swap(kept);
  // A landing already offered keeps its handshake and still lands
  read_outstanding_[tag] = 0;
  for (auto it = landing_expect_.begin(); it != landing_expect_.end();) {
    bool offered = land_stalled_ && it->first == land_stalled_addr_;
    if (it->second.tag == tag && offered) read_outstanding_[tag] = 1;
    it = it->second.tag == tag && !offered ? landing_expect_.erase(it) : std::next(it);
  }
  std::deque<ExpectedAr> ar_kept;
  for (const ExpectedAr& ar : ar_expect_) {
    if (ar.tag == tag) {
      drain_optional_ar_.push_back(ar);
      drain_discarded_ars_++;
    } else {
      ar_kept.push_back(ar);
    }
  }
  ar_expect_.swap(ar_kept);
  for (int client = 0; client < kNumCores; client++) {
    std::deque<WriteBurst> writes;
    for (size_t i = 0; i < write_queue_[client].size(); i++) {
      const WriteBurst& burst = write_queue_[client][i];
      bool offered = i == 0 && (write_beat_[client] > 0 || write_valid_[client]);
      if (burst.tag != tag || offered) writes.push_back(burst);
    }
    write_queue_[client].swap(writes);
  }
}

void Testbench::step() {
  Vcit_dma& top = *top_;
  drive();
  top.clk = 0;
  top.eval();
#if VM_TRACE
  if (trace_ && cycle_ >= trace_from_) trace_->dump(cycle_ * 10 + 5);
#endif
  sample();
  top.clk = 1;
  top.eval();
#if VM_TRACE
  if (trace_ && cycle_ >= trace_from_) trace_->dump(cycle_ * 10 + 10);
#endif
  cycle_++;
}

// Reset drops every transaction of the memory model and every client expectation
void Testbench::reset_model() {
  read_queue_.clear();
  read_valid_ = false;
  landing_expect_.clear();
  ar_expect_.clear();
  read_outstanding_.fill(0);
  fetches_left_ = 0;
  fetch_valid_ = false;
  fetch_expect_.clear();
  fetch_beat_error_.clear();
  for (int client = 0; client < kNumClients; client++) {
    write_queue_[client].clear();
    write_valid_[client] = false;
    write_beat_[client] = 0;
  }
  write_by_addr_.clear();
  write_outstanding_.fill(0);
  cmd_write_order_.clear();
  cmd_write_error_.clear();
  read_bursts_.clear();
  r_valid_ = false;
  write_addrs_.clear();
  write_responses_.clear();
  write_id_busy_.fill(false);
  b_valid_ = false;
  reads_outstanding_axi_ = 0;
  for (auto& tag : error_unreported_) {
    for (auto& kind : tag) kind.clear();
  }
  for (auto& tag : error_injected_) tag.fill(0);
  for (auto& tag : error_reports_) tag.fill(0);
  last_r_done_ = true;
}

bool Testbench::set_done() const {
  bool writes_idle = true;
  for (int client = 0; client < kNumClients; client++) {
    if (!write_queue_[client].empty()) writes_idle = false;
  }
  return drain_tag_ < 0 && drain_plan_.empty() && read_queue_.empty() && !read_valid_ &&
         landing_expect_.empty() && ar_expect_.empty() &&
         fetches_left_ == 0 && !fetch_valid_ && fetch_expect_.empty() && writes_idle &&
         write_by_addr_.empty() && cmd_write_order_.empty() && read_bursts_.empty() &&
         write_addrs_.empty() && write_responses_.empty() && !b_valid_ && !r_valid_;
}

bool Testbench::run_set(const char* name, uint64_t limit, uint64_t reset_at) {
  uint64_t start = cycle_;
  set_start_ = cycle_;
  uint64_t landed_start = landed_beats_;
  uint64_t r_start = r_beats_, w_start = w_beats_, rd_pulse_start = rd_beat_pulses_, wr_pulse_start = wr_beat_pulses_;
  uint64_t ar_start = ar_count_;
  while (!set_done()) {
    if (reset_at && cycle_ - start == reset_at) return true;
    if (cycle_ - start > limit) {
      fail(std::string("watchdog: set ") + name + " did not finish");
      std::printf("  pending: reads %zu landing %zu ar %zu fetch %zu bursts %zu responses %zu\n",
                  read_queue_.size(), landing_expect_.size(), ar_expect_.size(), fetch_expect_.size(),
                  write_by_addr_.size(), write_responses_.size());
      std::printf("  fetches left %d, fetch valid %d, read valid %d, cmd writes %zu, axi reads %zu, aw %zu\n",
                  fetches_left_, int(fetch_valid_), int(read_valid_), cmd_write_order_.size(),
                  read_bursts_.size(), write_addrs_.size());
      for (int client = 0; client < kNumClients; client++) {
        std::printf("  client %d: %zu bursts, valid %d, beat %d\n", client, write_queue_[client].size(),
                    int(write_valid_[client]), write_beat_[client]);
      }
      return false;
    }
    step();
  }
  for (int i = 0; i < 20; i++) step();
  for (int tag = 0; tag < kNumTags; tag++) {
    for (int write = 0; write < 2; write++) {
      if (!error_unreported_[tag][write].empty()) fail("injected error never reported");
    }
    if (!((top_->dma_cmd_wr_idle >> tag) & 1) || !((top_->dma_cmd_rd_idle >> tag) & 1)) fail("idle flag low after the set");
  }
  if (r_beats_ - r_start != rd_beat_pulses_ - rd_pulse_start) fail("rd_beat pulses differ from R beats");
  if (w_beats_ - w_start != wr_beat_pulses_ - wr_pulse_start) fail("wr_beat pulses differ from W beats");
  std::printf("set %-10s %6llu cycles, %5llu beats landed, %4llu AR, %5llu W beats, max reads %d, max writes %d\n",
              name, static_cast<unsigned long long>(cycle_ - start),
              static_cast<unsigned long long>(landed_beats_ - landed_start),
              static_cast<unsigned long long>(ar_count_ - ar_start),
              static_cast<unsigned long long>(w_beats_ - w_start), max_reads_outstanding_, max_writes_outstanding_);
  return true;
}

int Testbench::run() {
  Vcit_dma& top = *top_;

  // Power-on reset; rst_n starts high so that its fall resets the flops
  top.rst_n = 1;
  top.clk = 1;
  top.eval();
  in_reset_ = true;
  top.rst_n = 0;
  for (int i = 0; i < 5; i++) step();
  in_reset_ = false;
  top.rst_n = 1;

  // Directed and random reads, fetches and writes with random stalls
  load_set(1, 60, 12, 30);
  run_set("mixed", 200000, 0);

  // Saturation: fast memory, no landing stalls, many small elements
  p_ar_ = 1.0;
  p_r_ = 1.0;
  p_gbuf_ = 1.0;
  p_aw_ = 1.0;
  p_w_ = 1.0;
  p_b_ = 1.0;
  load_set(0, 80, 4, 40);
  run_set("fast", 200000, 0);
  if (max_reads_outstanding_ < kRdTrackers) fail("read trackers never all busy");

  // Slow memory: every tracker fills
  r_latency_min_ = 150;
  r_latency_max_ = 400;
  b_latency_min_ = 150;
  b_latency_max_ = 400;
  load_set(0, 40, 4, 40);
  run_set("slow", 200000, 0);
  if (max_writes_outstanding_ < kWrTrackers) fail("write trackers never all busy");
  r_latency_min_ = 4;
  r_latency_max_ = 60;
  b_latency_min_ = 2;
  b_latency_max_ = 40;

  // Throughput: one AR per cycle for single-beat elements, W back to back across clients
  {
    p_read_offer_ = 1.0;
    p_write_offer_ = 1.0;
    p_write_continue_ = 1.0;
    p_read_error_ = 0.0;
    p_write_error_ = 0.0;
    r_latency_min_ = 4;
    r_latency_max_ = 12;
    for (int i = 0; i < 16; i++) {
      ReadRequest req;
      req.tag = i % kNumTags;
      req.addr = 0x7'0000'0000ull + uint64_t(i) * 0x40'0000ull;
      req.elem_beats = 1;
      req.count0 = 64;
      req.stride0 = kPageBytes;
      req.dest_slot = i % 4;
      req.dest_word_offset = i / 4;
      read_queue_.push_back(req);
    }
    for (int client = 0; client < kNumCores; client++) {
      for (int i = 0; i < 32; i++) {
        WriteBurst burst;
        burst.client = client;
        burst.serial = write_serial_[client]++;
        burst.tag = client;
        burst.beats = 8;
        burst.addr = kCoreWriteBase + (uint64_t(client) << 32) + uint64_t(burst.serial) * 256;
        for (int beat = 0; beat < 8; beat++) burst.data.push_back(pattern_word(mix64(client) ^ (uint64_t(burst.serial) << 8) ^ beat));
        write_queue_[client].push_back(burst);
      }
    }
    uint64_t start = cycle_;
    uint64_t ar_start = ar_count_;
    uint64_t w_start = w_beats_;
    run_set("throughput", 100000, 0);
    uint64_t cycles = cycle_ - start - 20;
    uint64_t ars = ar_count_ - ar_start;
    uint64_t w_beats = w_beats_ - w_start;
    std::printf("  %llu AR and %llu W beats in %llu cycles\n", static_cast<unsigned long long>(ars),
                static_cast<unsigned long long>(w_beats), static_cast<unsigned long long>(cycles));
    if (ars != 1024) fail("single-beat elements were merged or lost");
    if (cycles > 1024 + 1024 / 8 + 100) fail("AR issue or W stream below one per cycle");
    p_read_offer_ = 0.5;
    p_write_offer_ = 0.6;
    p_write_continue_ = 0.8;
    r_latency_min_ = 4;
    r_latency_max_ = 60;
  }

  // Heavy stalls everywhere
  p_ar_ = 0.3;
  p_r_ = 0.4;
  p_gbuf_ = 0.3;
  p_aw_ = 0.3;
  p_w_ = 0.4;
  p_b_ = 0.3;
  p_read_error_ = 0.1;
  p_write_error_ = 0.1;
  load_set(1, 30, 8, 15);
  run_set("stalls", 300000, 0);

  // Reset in mid traffic, then a request in the first cycle after it
  p_ar_ = 0.7;
  p_r_ = 0.8;
  p_gbuf_ = 0.8;
  p_aw_ = 0.7;
  p_w_ = 0.8;
  p_b_ = 0.7;
  p_read_error_ = 0.02;
  p_write_error_ = 0.04;
  load_set(1, 40, 8, 20);
  run_set("interrupted", 200000, 1500);
  if (set_done()) fail("traffic finished before the mid-traffic reset");
  in_reset_ = true;
  top.rst_n = 0;
  for (int i = 0; i < 4; i++) step();
  reset_model();
  in_reset_ = false;
  top.rst_n = 1;
  {
    ReadRequest req;
    req.tag = 2;
    req.addr = 0x5'0000'0F80ull;
    req.elem_beats = 8;
    req.count0 = 6;
    req.stride0 = 256;
    req.dest_slot = 1;
    read_queue_.push_back(req);
    read_current_ = req;
    read_queue_.pop_front();
    read_valid_ = true;
    fetch_valid_ = true;
    fetch_serial_++;
    fetch_addr_ = kCmdFetchBase + uint64_t(fetch_serial_) * 64;
    fetch_beats_ = 2;
  }
  load_set(1, 40, 8, 20);
  for (int client = 0; client < kNumClients; client++) write_valid_[client] = true;
  run_set("after-reset", 200000, 0);

  // Abort drains of one tag at a time in mixed traffic, then the tag reused
  load_set(1, 60, 8, 30);
  drain_plan_ = {{300, 1}, {1200, 3}, {2500, 0}, {3000, 2}};
  run_set("drain", 200000, 0);
  std::printf("  %d drains, %llu queued ARs and %llu R beats of draining tags\n", drains_done_,
              static_cast<unsigned long long>(drain_discarded_ars_),
              static_cast<unsigned long long>(drain_discarded_beats_));
  if (drains_done_ != 4) fail("a drain never reached idle");
  if (drain_discarded_beats_ == 0) fail("no read beat arrived during a drain");
  load_set(1, 30, 4, 15);
  run_set("after-drain", 200000, 0);

  if (!read_interleaved_) fail("R beats of different IDs never interleaved");
  top.final();
  if (errors_) {
    std::printf("FAIL: %d errors\n", errors_);
    return 1;
  }
  std::printf("PASS: %llu cycles\n", static_cast<unsigned long long>(cycle_));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t trace_from = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+trace=", 0) == 0) trace_from = std::stoull(arg.substr(7));
  }
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  Testbench bench(seed, trace_from);
  return bench.run();
}
