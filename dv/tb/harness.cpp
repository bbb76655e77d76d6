#include "harness.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <stdexcept>

#include "Vcit_top.h"
#include "cit_numerics.h"
#include "verilated.h"

namespace cit {

namespace {

constexpr unsigned kBeatBytes = 32;
constexpr unsigned kRecordBytes = 32;
constexpr unsigned kMaxMessages = 40;
constexpr uint64_t kCores = 4;
constexpr uint64_t kTileCycles = 2048;

double now_seconds() {
  using clock = std::chrono::steady_clock;
  return std::chrono::duration<double>(clock::now().time_since_epoch()).count();
}

uint64_t row_bytes(const OutputRow& row) {
  return row.values.empty() ? row.bytes.size() : 2 * row.values.size();
}

uint8_t expected_byte(const OutputRow& row, uint64_t offset) {
  if (row.values.empty()) return row.bytes[offset];
  return static_cast<uint8_t>(row.values[offset / 2] >> (8 * (offset % 2)));
}

uint16_t to_bf16(double value) {
  const float f = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &f, sizeof bits);
  return fp_bf16(bits);
}

}  // namespace

Harness::Harness(const std::string& name, uint64_t seed)
    : axi(&memory, seed * 7919 + 1), random(seed), name_(name) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 100000) + 1);
  // Checker failures are counted and reported by finish() instead of stopping
  context_->errorLimit(1000000);
  set_stream_monitor(&stream_monitor);
  top_ = std::make_unique<Vcit_top>(context_.get(), "top");
  model_options.skip_built = CIT_HAS_SKIP;
  model_options.zero_threshold = CIT_HAS_SKIP ? kZeroThresholdReset : 0;
  model_options.windowing_built = CIT_HAS_STA;
  model_options.int8_output_built = CIT_HAS_INT8OUT;

  axi.on_read_request = [this](uint64_t address, unsigned beats, uint64_t serial) {
    on_read_request(address, beats, serial);
  };
  axi.on_read_done = [this](uint64_t serial) { on_read_done(serial); };
  axi.on_write_request = [this](const WriteBurstInfo& info) { on_write_request(info); };
  axi.on_write_beat = [this](const WriteBurstInfo& info, unsigned beat, const uint8_t* data) {
    on_write_beat(info, beat, data);
  };
  axi.on_write_response = [this](const WriteBurstInfo& info) { on_write_response(info); };
  axi.on_protocol_error = [this](const std::string& text) { fail("AXI protocol: " + text); };
  start_seconds_ = now_seconds();
  reset();
}

Harness::~Harness() {
  top_->final();
  set_stream_monitor(nullptr);
}

void Harness::fail(const std::string& message) {
  ++failures_;
  if (failures_ <= static_cast<int>(kMaxMessages)) {
    std::printf("[%s] FAIL at cycle %llu: %s\n", name_.c_str(),
                static_cast<unsigned long long>(cycle_), message.c_str());
  }
}

// CLOCK
void Harness::tick() {
  Vcit_top& top = *top_;
  top.clk = 0;
  top.eval();

  // Memory outputs
  const AxiDrive drive = axi.drive(cycle_);
  top.m_axi_arready = drive.arready;
  top.m_axi_awready = drive.awready;
  top.m_axi_wready = drive.wready;
  top.m_axi_rvalid = drive.rvalid;
  top.m_axi_rid = drive.rid;
  top.m_axi_rresp = drive.rresp;
  top.m_axi_rlast = drive.rlast;
  for (unsigned word = 0; word < 8; ++word) {
    uint32_t value;
    std::memcpy(&value, drive.rdata + 4 * word, 4);
    top.m_axi_rdata[word] = value;
  }
  top.m_axi_bvalid = drive.bvalid;
  top.m_axi_bid = drive.bid;
  top.m_axi_bresp = drive.bresp;

  // AXI4-Lite outputs
  top.s_axil_awvalid = axil_aw_ && !axil_aw_done_;
  top.s_axil_awaddr = axil_addr_;
  top.s_axil_awprot = 0;
  top.s_axil_wvalid = axil_w_ && !axil_w_done_;
  top.s_axil_wdata = axil_wdata_;
  top.s_axil_wstrb = axil_wstrb_;
  top.s_axil_bready = axil_bready_ && random() % 100 >= axil_stall_percent;
  top.s_axil_arvalid = axil_ar_ && !axil_ar_done_;
  top.s_axil_araddr = axil_raddr_;
  top.s_axil_arprot = 0;
  top.s_axil_rready = axil_rready_ && random() % 100 >= axil_stall_percent;
  top.eval();

  if (in_reset_ && cycle_ > 0) {
    const std::pair<const char*, bool> outputs[] = {
        {"s_axil_awready", top.s_axil_awready}, {"s_axil_wready", top.s_axil_wready},
        {"s_axil_bvalid", top.s_axil_bvalid},   {"s_axil_arready", top.s_axil_arready},
        {"s_axil_rvalid", top.s_axil_rvalid},   {"m_axi_awvalid", top.m_axi_awvalid},
        {"m_axi_wvalid", top.m_axi_wvalid},     {"m_axi_bready", top.m_axi_bready},
        {"m_axi_arvalid", top.m_axi_arvalid},   {"m_axi_rready", top.m_axi_rready},
        {"irq", top.irq}};
    for (auto [signal, high] : outputs) {
      if (high) fail(std::string(signal) + " is high during reset");
    }
  }

  // Sample the manager port
  AxiSample sample{};
  sample.arvalid = top.m_axi_arvalid;
  sample.arid = top.m_axi_arid;
  sample.araddr = top.m_axi_araddr;
  sample.arlen = top.m_axi_arlen;
  sample.arsize = top.m_axi_arsize;
  sample.arburst = top.m_axi_arburst;
  sample.arcache = top.m_axi_arcache;
  sample.arprot = top.m_axi_arprot;
  sample.awvalid = top.m_axi_awvalid;
  sample.awid = top.m_axi_awid;
  sample.awaddr = top.m_axi_awaddr;
  sample.awlen = top.m_axi_awlen;
  sample.awsize = top.m_axi_awsize;
  sample.awburst = top.m_axi_awburst;
  sample.awcache = top.m_axi_awcache;
  sample.awprot = top.m_axi_awprot;
  sample.wvalid = top.m_axi_wvalid;
  for (unsigned word = 0; word < 8; ++word) {
    const uint32_t value = top.m_axi_wdata[word];
    std::memcpy(sample.wdata + 4 * word, &value, 4);
  }
  sample.wstrb = top.m_axi_wstrb;
  sample.wlast = top.m_axi_wlast;
  sample.rready = top.m_axi_rready;
  sample.bready = top.m_axi_bready;

  const bool aw_taken = top.s_axil_awvalid && top.s_axil_awready;
  const bool w_taken = top.s_axil_wvalid && top.s_axil_wready;
  const bool b_taken = top.s_axil_bvalid && top.s_axil_bready;
  const bool ar_taken = top.s_axil_arvalid && top.s_axil_arready;
  const bool r_taken = top.s_axil_rvalid && top.s_axil_rready;
  const uint32_t rdata = top.s_axil_rdata;
  const unsigned bresp = top.s_axil_bresp;
  const unsigned rresp = top.s_axil_rresp;
  if (top.s_axil_bvalid && !axil_bready_ && !in_reset_) fail("AXI4-Lite write response without request");
  if (top.s_axil_rvalid && !axil_rready_ && !in_reset_) fail("AXI4-Lite read data without request");

  top.clk = 1;
  top.eval();
  context_->timeInc(1);

  // Commit handshakes
  // Nothing is accepted during reset, which the check above reports
  if (!in_reset_) axi.commit(sample, cycle_);
  if (in_reset_) {
    ++cycle_;
    return;
  }
  if (sample.rready && drive.rvalid) monitor_read_bytes += kBeatBytes;
  if (sample.wvalid && drive.wready) monitor_write_bytes += kBeatBytes;
  if (aw_taken) axil_aw_done_ = true;
  if (w_taken) axil_w_done_ = true;
  if (ar_taken) axil_ar_done_ = true;
  if (b_taken) {
    axil_b_done_ = true;
    axil_resp_ = bresp;
  }
  if (r_taken) {
    axil_r_done_ = true;
    axil_rdata_ = rdata;
    axil_resp_ = rresp;
  }
  if (top.irq && !last_irq_) ++irq_rise_count;
  last_irq_ = top.irq;
  ++cycle_;

  check_watchdogs();
}

// WATCHDOGS
// Progress is a handshake that moves a pending job on: the first fetch of its descriptor, a read of
// its inputs, a write of its outputs or its record. A descriptor fetched again, register accesses
// and clock cycles are not progress, so a block that polls or refetches in a loop is still caught.
void Harness::check_watchdogs() {
  while (first_pending_ < jobs.size() && jobs[first_pending_]->done) ++first_pending_;
  if (first_pending_ == jobs.size()) {
    pending_since_ = cycle_;
    oldest_ = nullptr;
    return;
  }

  const uint64_t idle = cycle_ - std::max(progress_cycle_, pending_since_);
  peak_idle_ = std::max(peak_idle_, idle);
  if (idle > watchdog_idle_cycles) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "idle watchdog: no progress for %llu cycles with jobs pending, the last at cycle %llu",
                  static_cast<unsigned long long>(watchdog_idle_cycles),
                  static_cast<unsigned long long>(std::max(progress_cycle_, pending_since_)));
    fail(text);
    throw WatchdogExpired("idle watchdog");
  }

  // The clock of a job starts when every job ahead of it is done
  const Job* oldest = jobs[first_pending_].get();
  if (oldest != oldest_) {
    oldest_ = oldest;
    oldest_since_ = cycle_;
  }
  const uint64_t budget = watchdog_job_cycles ? watchdog_job_cycles : oldest->budget_cycles;
  const uint64_t used = cycle_ - oldest_since_;
  const double share = static_cast<double>(used) / static_cast<double>(budget);
  if (share > peak_job_share_) {
    peak_job_share_ = share;
    peak_job_cycles_ = used;
    peak_job_budget_ = budget;
  }
  if (used > budget) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "job watchdog: job 0x%x (ring index %u) not done %llu cycles after the jobs ahead of it",
                  oldest->descriptor.job_id(), oldest->ring_index, static_cast<unsigned long long>(budget));
    fail(text);
    throw WatchdogExpired("job watchdog");
  }
}

// Bound of a job from its shape and the memory settings at submission. Its expected cycles add the
// compute of its busiest core to its bytes at the memory's rate and a few round trips per query
// tile, so they are above the measured cycles of every job. A core takes 2,048 cycles for a KV
// tile against a query block of 128 tokens at d = 128, or of two heads at d = 64. A windowed
// query tile of 64 tokens is counted as a whole block.
uint64_t Harness::job_budget(const Job& job) const {
  if (watchdog_job_cycles) return watchdog_job_cycles;
  const Descriptor& d = job.descriptor;
  uint64_t expected = 0;
  if (job.expected.status != kStatusInvalid) {
    const uint64_t heads = d.heads();
    const uint64_t head_pairs = d.head_dim() == 128 ? heads : (heads + 1) / 2;
    const uint64_t row_bytes = 2 * uint64_t(d.head_dim());
    uint64_t query_blocks = (d.query_tokens() + 127) / 128;
    uint64_t key_tiles = (d.key_tokens() + 63) / 64;
    if (d.windowed()) {
      const WindowShape shape = d.window_shape();
      query_blocks = 1;
      key_tiles = 1;
      for (unsigned axis = 0; axis < 3; ++axis) {
        const uint64_t tiles = (shape.grid[axis] + (1u << shape.tile_log2[axis]) - 1) >> shape.tile_log2[axis];
        query_blocks *= tiles;
        key_tiles *= std::min<uint64_t>(tiles, shape.window[axis]);
      }
    }
    const uint64_t rounds = (head_pairs * query_blocks + kCores - 1) / kCores;
    const uint64_t compute = rounds * key_tiles * kTileCycles;
    const uint64_t read_bytes = heads * d.query_tokens() * row_bytes + rounds * key_tiles * 2 * 64 * 2 * 128;
    const uint64_t write_bytes = heads * d.query_tokens() * row_bytes;
    auto rate = [](unsigned bytes_per_cycle, unsigned stall_percent) {
      const uint64_t bytes = std::min(bytes_per_cycle, kBeatBytes) * (100 - std::min(stall_percent, 90u)) / 100;
      return std::max<uint64_t>(bytes, 1);
    };
    const MemoryConfig& settings = axi.config;
    const unsigned stall = std::max(settings.ready_stall_percent, settings.valid_stall_percent);
    const uint64_t trip = settings.read_latency + settings.write_latency + 2 * settings.latency_jitter;
    expected = compute + read_bytes / rate(settings.read_bytes_per_cycle, stall) +
               write_bytes / rate(settings.write_bytes_per_cycle, stall) + 4 * (rounds + 1) * trip;
  }
  return watchdog_job_floor + watchdog_job_factor * expected;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Harness::reset(unsigned cycles) {
  // A falling edge on rst_n starts the asynchronous reset. Flops whose reset
  // comes from a synchronizer that starts low see no edge, so the output
  // check waits for the first rising clock edge of the initial reset.
  top_->rst_n = 1;
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  axi.reset();
  for (unsigned i = 0; i < cycles; ++i) tick();
  top_->rst_n = 1;
  in_reset_ = false;
  if (initial_reset_) initial_assertion_errors_ = context_->errorCount();
  initial_reset_ = false;
  monitor_read_bytes = monitor_write_bytes = 0;
  run(3);
}

void Harness::assert_reset(unsigned cycles) {
  top_->rst_n = 0;
  in_reset_ = true;
  axi.reset();
  axil_aw_ = axil_w_ = axil_ar_ = axil_bready_ = axil_rready_ = false;
  for (auto& job : jobs) {
    if (!job->done) {
      job->done = true;
      job->abandoned = true;
    }
  }
  record_writes_.clear();
  output_writes_.clear();
  input_reads_.clear();
  stream_monitor.reset();
  rebuild_ranges();
  // Model the asynchronous assertion: the block sees reset before the next edge
  top_->eval();
  for (unsigned i = 0; i < cycles; ++i) tick();
  top_->rst_n = 1;
  in_reset_ = false;
  monitor_read_bytes = monitor_write_bytes = 0;
  ring_tail_ = 0;
}

// AXI4-LITE DRIVER
void Harness::reg_write(uint32_t offset, uint32_t data, uint32_t strobe) {
  // Address and data start on independent random cycles
  const unsigned aw_delay = random() % 3, w_delay = random() % 3;
  write_register(offset, data, strobe, aw_delay, w_delay);
}

void Harness::reg_write_prompt(uint32_t offset, uint32_t data) { write_register(offset, data, 0xF, 0, 0); }

void Harness::write_register(uint32_t offset, uint32_t data, uint32_t strobe, unsigned aw_delay, unsigned w_delay) {
  axil_addr_ = offset;
  axil_wdata_ = data;
  axil_wstrb_ = strobe;
  axil_aw_done_ = axil_w_done_ = axil_b_done_ = false;

  for (uint64_t wait = 0; !(axil_aw_done_ && axil_w_done_); ++wait) {
    axil_aw_ = wait >= aw_delay;
    axil_w_ = wait >= w_delay;
    reg_write_cycle = cycle_;
    tick();
    if (wait > 1000) {
      fail("AXI4-Lite write to 0x" + std::to_string(offset) + " not accepted");
      break;
    }
  }
  axil_aw_ = axil_w_ = false;
  axil_bready_ = true;
  for (uint64_t wait = 0; !axil_b_done_; ++wait) {
    tick();
    if (wait > 1000) {
      fail("AXI4-Lite write response missing");
      break;
    }
  }
  axil_bready_ = false;
  if (axil_resp_ != 0) fail("AXI4-Lite write response not OKAY");
}

uint32_t Harness::reg_read(uint32_t offset) {
  unsigned edges;
  return reg_read_timed(offset, &edges);
}

uint32_t Harness::reg_read_timed(uint32_t offset, unsigned* edges) {
  axil_raddr_ = offset;
  axil_ar_done_ = axil_r_done_ = false;
  axil_ar_ = true;
  *edges = 0;
  while (!axil_ar_done_) {
    tick();
    ++*edges;
    if (*edges > 1000) {
      fail("AXI4-Lite read address not accepted");
      break;
    }
  }
  axil_ar_ = false;
  axil_rready_ = true;
  for (uint64_t wait = 0; !axil_r_done_; ++wait) {
    tick();
    if (wait > 1000) {
      fail("AXI4-Lite read data missing");
      break;
    }
  }
  axil_rready_ = false;
  if (axil_resp_ != 0) fail("AXI4-Lite read response not OKAY");
  return axil_rdata_;
}

uint64_t Harness::reg_read64(uint32_t offset_lo) {
  const uint64_t low = reg_read(offset_lo);
  const uint64_t high = reg_read(offset_lo + 4);
  return (high << 32) | low;
}

// RING
void Harness::setup_ring(uint64_t ring_base, unsigned log2_entries, uint64_t comp_base) {
  ring_base_ = ring_base;
  ring_log2_ = log2_entries;
  comp_base_ = comp_base;
  ring_tail_ = 0;
  reg_write(kRegRingBaseLo, static_cast<uint32_t>(ring_base));
  reg_write(kRegRingBaseHi, static_cast<uint32_t>(ring_base >> 32));
  reg_write(kRegRingSize, log2_entries);
  reg_write(kRegCompBaseLo, static_cast<uint32_t>(comp_base));
  reg_write(kRegCompBaseHi, static_cast<uint32_t>(comp_base >> 32));
  reg_write(kRegIrqEnable, 0xF);
  reg_write(kRegCtrl, 1);
  rebuild_ranges();
}

Job& Harness::submit(const Descriptor& descriptor, bool ring_doorbell) {
  // A full ring holds one entry less than its size, so wait for room
  const unsigned entries = 1u << ring_log2_;
  auto in_flight = [this] {
    unsigned count = 0;
    for (auto& job : jobs) count += !job->done;
    return count;
  };
  if (in_flight() >= entries - 1) {
    if (ring_doorbell) doorbell();
    wait_for([&] { return in_flight() < entries - 1; }, 50'000'000);
  }
  auto job = std::make_unique<Job>();
  job->descriptor = descriptor;
  job->ring_index = ring_tail_;
  job->sequence = sequence_++;
  job->submit_cycle = cycle_;
  for (unsigned word = 0; word < 16; ++word) {
    memory.write32(ring_base_ + 64ull * ring_tail_ + 4 * word, descriptor.word[word]);
  }
  job->expected = run_job(memory, descriptor, model_options);
  job->rows_written.assign(job->expected.rows.size(), 0);
  job->budget_cycles = job_budget(*job);
  ring_tail_ = (ring_tail_ + 1) & ((1u << ring_log2_) - 1);
  jobs.push_back(std::move(job));
  rebuild_ranges();
  if (ring_doorbell) doorbell();
  return *jobs.back();
}

void Harness::doorbell() { reg_write(kRegRingTail, ring_tail_); }

bool Harness::wait_for(const std::function<bool()>& condition, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!condition()) {
    if (cycle_ >= end) return false;
    tick();
  }
  return true;
}

bool Harness::wait_idle(uint64_t limit) {
  const bool idle = wait_for(
      [this] {
        for (auto& job : jobs) {
          if (!job->done) return false;
        }
        return true;
      },
      limit);
  if (!idle) {
    for (auto& job : jobs) {
      if (!job->done) {
        char text[160];
        std::snprintf(text, sizeof text, "job 0x%x (ring index %u) did not complete within the cycle limit",
                      job->descriptor.job_id(), job->ring_index);
        fail(text);
      }
    }
  }
  return idle;
}

bool Harness::in_ring(uint64_t address, unsigned bytes) const {
  const uint64_t end = ring_base_ + (64ull << ring_log2_);
  return ring_log2_ && address >= ring_base_ && address + bytes <= end;
}

bool Harness::in_completion_area(uint64_t address) const {
  const uint64_t end = comp_base_ + (uint64_t(kRecordBytes) << ring_log2_);
  return ring_log2_ && address >= comp_base_ && address < end;
}

// SCOREBOARD
void Harness::rebuild_ranges() {
  output_spans_.clear();
  read_spans_.clear();
  for (auto& job : jobs) {
    if (job->done) continue;
    for (size_t row = 0; row < job->expected.rows.size(); ++row) {
      const OutputRow& out = job->expected.rows[row];
      output_spans_.push_back({out.address, out.address + row_bytes(out), job.get(), row});
    }
    for (const AddressRange& range : job_read_ranges(job->descriptor)) {
      read_spans_.push_back({range.begin, range.end, job.get()});
    }
  }
  std::sort(output_spans_.begin(), output_spans_.end(),
            [](const OutputSpan& a, const OutputSpan& b) { return a.begin < b.begin; });
  std::sort(read_spans_.begin(), read_spans_.end(),
            [](const ReadSpan& a, const ReadSpan& b) { return a.begin < b.begin; });
}

Job* Harness::job_for_output(uint64_t address, size_t* row) {
  auto it = std::upper_bound(output_spans_.begin(), output_spans_.end(), address,
                             [](uint64_t value, const OutputSpan& span) { return value < span.begin; });
  // Jobs may share an output tensor, so look at every span starting at the same place
  Job* found = nullptr;
  while (it != output_spans_.begin()) {
    --it;
    if (address + kBeatBytes <= it->end && address >= it->begin) {
      if (!found || it->job->sequence < found->sequence) {
        found = it->job;
        *row = it->row;
      }
    } else if (it->end <= address && found) {
      break;
    }
    if (address - it->begin > (1u << 20)) break;
  }
  return found;
}

void Harness::on_read_done(uint64_t serial) {
  auto read = input_reads_.find(serial);
  if (read == input_reads_.end()) return;
  if (read->second->pending_reads) --read->second->pending_reads;
  input_reads_.erase(read);
  progress();
}

void Harness::on_read_request(uint64_t address, unsigned beats, uint64_t serial) {
  const unsigned bytes = beats * kBeatBytes;
  if (in_ring(address, bytes)) {
    if (beats != 2 || (address - ring_base_) % 64) fail("descriptor fetch is not one aligned 2-beat burst");
    const unsigned index = static_cast<unsigned>((address - ring_base_) / 64);
    for (auto& job : jobs) {
      if (!job->done && job->ring_index == index && job->descriptor_read_cycle == UINT64_MAX) {
        job->descriptor_read_cycle = cycle_;
        progress();
        break;
      }
    }
    return;
  }
  auto it = std::upper_bound(read_spans_.begin(), read_spans_.end(), address,
                             [](uint64_t value, const ReadSpan& span) { return value < span.begin; });
  Job* found = nullptr;
  for (int back = 0; back < 64 && it != read_spans_.begin(); ++back) {
    --it;
    if (address >= it->begin && address + bytes <= it->end) {
      if (!found || it->job->sequence < found->sequence) found = it->job;
    }
  }
  if (!found) {
    char text[160];
    std::snprintf(text, sizeof text,
                  "read of %u bytes at 0x%010llx outside every descriptor and input tensor row",
                  bytes, static_cast<unsigned long long>(address));
    fail(text);
    return;
  }
  if (found->first_data_read_cycle == UINT64_MAX) found->first_data_read_cycle = cycle_;
  ++found->pending_reads;
  input_reads_[serial] = found;
  progress();
}

void Harness::on_write_request(const WriteBurstInfo& info) {
  if (in_completion_area(info.address)) {
    const unsigned index = static_cast<unsigned>((info.address - comp_base_) / kRecordBytes);
    if (info.beats != 1 || info.address % kRecordBytes) {
      fail("completion record write is not one aligned 32-byte beat");
    }
    Job* job = nullptr;
    for (auto& candidate : jobs) {
      if (!candidate->done && !candidate->record_seen) {
        job = candidate.get();
        break;
      }
    }
    if (!job || job->ring_index != index) {
      fail("completion record for ring index " + std::to_string(index) +
           " written out of ring order or for no job");
      return;
    }
    job->record_seen = true;
    job->record_request_cycle = cycle_;
    record_writes_[info.serial] = job;
    progress();

    // Every output write and input read of the job must have its response before the record
    if (job->pending_writes) {
      fail("record of ring index " + std::to_string(index) + " written with " +
           std::to_string(job->pending_writes) + " output bursts still without a response");
    }
    if (job->pending_reads) {
      fail("record of ring index " + std::to_string(index) + " written with " +
           std::to_string(job->pending_reads) + " input bursts still outstanding");
    }
    return;
  }

  size_t row = 0;
  Job* job = job_for_output(info.address, &row);
  if (!job) {
    char text[160];
    std::snprintf(text, sizeof text, "write burst at 0x%010llx outside every output row",
                  static_cast<unsigned long long>(info.address));
    fail(text);
    return;
  }
  if (job->record_seen) fail("output write after the job's record");
  ++job->pending_writes;
  output_writes_[info.serial] = job;
  progress();
}

void Harness::on_write_beat(const WriteBurstInfo& info, unsigned beat, const uint8_t* data) {
  const uint64_t address = info.address + uint64_t(kBeatBytes) * beat;
  progress();
  auto record = record_writes_.find(info.serial);
  if (record != record_writes_.end()) {
    check_record(*record->second, data);
    return;
  }
  if (output_writes_.find(info.serial) == output_writes_.end()) return;
  size_t row = 0;
  Job* job = job_for_output(address, &row);
  if (!job) {
    char text[160];
    std::snprintf(text, sizeof text, "write beat at 0x%010llx outside every output row",
                  static_cast<unsigned long long>(address));
    fail(text);
    return;
  }
  const OutputRow& expected = job->expected.rows[row];
  const uint64_t offset = address - expected.address;
  if (job->rows_written[row] * kBeatBytes >= row_bytes(expected)) {
    fail("output row written more than once");
  }
  ++job->rows_written[row];
  job->bytes_written += kBeatBytes;
  if (job->expect_bus_error || job->expected.status != kStatusOk) return;
  const bool int8 = expected.values.empty();
  const unsigned step = int8 ? 1 : 2;
  for (unsigned byte = 0; byte < kBeatBytes; byte += step) {
    uint32_t seen = data[byte], want = expected_byte(expected, offset + byte);
    if (!int8) {
      seen |= data[byte + 1] << 8;
      want |= expected_byte(expected, offset + byte + 1) << 8;
    }
    if (seen == want) continue;
    ++job->mismatches;
    if (job->mismatches <= 8) {
      char text[220];
      std::snprintf(text, sizeof text,
                    "job 0x%x output at 0x%010llx (row %zu, token %u, head %u, byte %llu): seen 0x%0*x expected 0x%0*x",
                    job->descriptor.job_id(), static_cast<unsigned long long>(address + byte), row,
                    expected.token, expected.head, static_cast<unsigned long long>(offset + byte),
                    int8 ? 2 : 4, seen, int8 ? 2 : 4, want);
      fail(text);
    } else {
      ++failures_;
    }
  }
}

void Harness::on_write_response(const WriteBurstInfo& info) {
  progress();
  auto record = record_writes_.find(info.serial);
  if (record != record_writes_.end()) {
    Job& job = *record->second;
    record_writes_.erase(record);
    job.done = true;
    job.record_cycle = cycle_;
    job.output_hash_at_record = output_hash(job);
    if (info.error && job.record_expected) fail("record write failed unexpectedly");
    stream_monitor.job_finished(job, job.record_status == kStatusOk && job.expected.status == kStatusOk &&
                                         !job.expect_bus_error);
    rebuild_ranges();
    return;
  }
  auto output = output_writes_.find(info.serial);
  if (output != output_writes_.end()) {
    Job& job = *output->second;
    --job.pending_writes;
    job.last_output_cycle = cycle_;
    output_writes_.erase(output);
  }
}

void Harness::check_record(Job& job, const uint8_t* data) {
  uint32_t seen[8];
  std::memcpy(seen, data, sizeof seen);
  job.record_status = static_cast<int>(seen[1] & 0xFFu);
  int status = job.expected.status;
  bool nonfinite = job.expected.nonfinite;
  uint32_t mask = 0xFFFFFFFFu;
  if (job.expect_bus_error) {
    status = kStatusBusError;
    mask = ~(1u << 8);  // the data of the failed burst is not defined
  }
  // An aborted record keeps the non-finite bit as seen up to the abort
  if (job.must_abort || (job.may_abort && job.record_status == kStatusAborted)) {
    status = kStatusAborted;
    mask = job.expected.nonfinite || job.expect_bus_error ? ~(1u << 8) : 0xFFFFFFFFu;
    nonfinite = false;
  }
  if (status == kStatusOk && job.record_status == kStatusOk) check_output(job);
  const auto want = completion_record(job.descriptor.job_id(), status, nonfinite, job.ring_index);
  for (unsigned word = 0; word < 8; ++word) {
    const uint32_t word_mask = word == 1 ? mask : 0xFFFFFFFFu;
    if ((seen[word] & word_mask) != (want[word] & word_mask)) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "record of ring index %u word %u: seen 0x%08x expected 0x%08x%s", job.ring_index,
                    word, seen[word], want[word],
                    job.expected.status == kStatusInvalid
                        ? (" (invalid: " + job.expected.invalid_reason + ")").c_str()
                        : "");
      fail(text);
    }
  }
}

void Harness::check_output(Job& job) {
  unsigned missing = 0;
  for (size_t row = 0; row < job.expected.rows.size(); ++row) {
    if (job.rows_written[row] * kBeatBytes != row_bytes(job.expected.rows[row])) ++missing;
  }
  if (missing) {
    char text[160];
    std::snprintf(text, sizeof text, "job 0x%x: record written while %u of %zu output rows are incomplete",
                  job.descriptor.job_id(), missing, job.expected.rows.size());
    fail(text);
  }
}

// TENSORS
uint64_t Harness::allocate_bytes(uint64_t bytes) {
  const uint64_t base = allocator_;
  allocator_ += (bytes + 4095 + 4096) / 4096 * 4096;  // a guard page between tensors
  return base;
}

TensorLayout Harness::allocate(unsigned heads, int head_dim, unsigned query_length,
                               unsigned key_length, uint64_t token_pad, uint64_t head_pad) {
  TensorLayout layout{};
  layout.token_stride = 2 * head_dim + token_pad;
  layout.q_head_stride = (query_length * layout.token_stride + head_pad + 255) / 256 * 256;
  layout.kv_head_stride = (key_length * layout.token_stride + head_pad + 255) / 256 * 256;
  layout.q = allocate_bytes(heads * layout.q_head_stride);
  layout.k = allocate_bytes(heads * layout.kv_head_stride);
  layout.v = allocate_bytes(heads * layout.kv_head_stride);
  layout.o = allocate_bytes(heads * layout.q_head_stride);
  return layout;
}

void Harness::fill_tensor(uint64_t base, unsigned heads, unsigned tokens, int head_dim,
                          uint64_t token_stride, uint64_t head_stride,
                          const std::function<uint16_t(unsigned, unsigned, unsigned)>& value) {
  for (unsigned head = 0; head < heads; ++head) {
    for (unsigned token = 0; token < tokens; ++token) {
      for (int column = 0; column < head_dim; ++column) {
        memory.write16(base + head * head_stride + token * token_stride + 2 * column,
                       value(head, token, column));
      }
    }
  }
}

void Harness::fill_gaussian(uint64_t base, unsigned heads, unsigned tokens, int head_dim,
                            uint64_t token_stride, uint64_t head_stride, double sigma,
                            double mean) {
  std::normal_distribution<double> normal(mean, sigma);
  fill_tensor(base, heads, tokens, head_dim, token_stride, head_stride,
              [&](unsigned, unsigned, unsigned) { return to_bf16(normal(random)); });
}

Descriptor Harness::dense_descriptor(const TensorLayout& layout, unsigned heads, int head_dim,
                                     int group, unsigned query_length, unsigned key_length) {
  Descriptor descriptor;
  descriptor.set_dense(heads, head_dim, group, query_length, key_length);
  descriptor.word[1] = static_cast<uint32_t>(0xC170000u + sequence_);
  descriptor.set_address(0, layout.q);
  descriptor.set_address(1, layout.k);
  descriptor.set_address(2, layout.v);
  descriptor.set_address(3, layout.o);
  descriptor.word[12] = static_cast<uint32_t>(layout.token_stride);
  descriptor.word[13] = static_cast<uint32_t>(layout.q_head_stride);
  descriptor.word[14] = static_cast<uint32_t>(layout.kv_head_stride);
  return descriptor;
}

Descriptor Harness::windowed_descriptor(const TensorLayout& layout, unsigned heads, int head_dim,
                                        int group, const WindowShape& shape) {
  Descriptor descriptor = dense_descriptor(layout, heads, head_dim, group, 64, 64);
  descriptor.set_windowed(heads, head_dim, group, shape);
  return descriptor;
}

// Output tensor of a job, every head, filled with one byte value
void Harness::fill_output(const Descriptor& descriptor, uint8_t value) {
  const uint64_t bytes = descriptor.heads() * descriptor.q_head_stride();
  for (uint64_t byte = 0; byte < bytes; ++byte) memory.write8(descriptor.address(3) + byte, value);
}

// After fill_output: bytes outside the rows keep the fill, and each beat of a row holds either the
// fill or its expected bytes (a row that an aborted job never wrote)
void Harness::check_output_untouched(const Job& job, uint8_t value, bool rows_complete, bool check_rows) {
  const Descriptor& d = job.descriptor;
  const uint64_t base = d.address(3);
  const uint64_t bytes = d.heads() * d.q_head_stride();
  std::vector<uint8_t> inside(bytes, 0);
  unsigned wrong_rows = 0, missing_rows = 0;
  for (const OutputRow& row : job.expected.rows) {
    const uint64_t length = row_bytes(row);
    for (uint64_t byte = 0; byte < length; ++byte) {
      if (row.address + byte >= base && row.address + byte - base < bytes) inside[row.address + byte - base] = 1;
    }
    if (!check_rows) continue;
    for (uint64_t beat = 0; beat < length; beat += kBeatBytes) {
      bool fill = true, same = true;
      for (uint64_t byte = beat; byte < std::min<uint64_t>(beat + kBeatBytes, length); ++byte) {
        const uint8_t seen = memory.read8(row.address + byte);
        fill &= seen == value;
        same &= seen == expected_byte(row, byte);
      }
      if (!same && (rows_complete || !fill)) {
        ++wrong_rows;
        missing_rows += fill;
        break;
      }
    }
  }
  uint64_t touched = 0, first = 0;
  for (uint64_t byte = 0; byte < bytes; ++byte) {
    if (inside[byte] || memory.read8(base + byte) == value) continue;
    if (!touched++) first = base + byte;
  }
  char text[200];
  if (wrong_rows) {
    std::snprintf(text, sizeof text, "job 0x%x: %u output rows differ in memory (%u not written)", d.job_id(),
                  wrong_rows, missing_rows);
    fail(text);
  }
  if (touched) {
    std::snprintf(text, sizeof text, "job 0x%x: %llu bytes of the output tensor outside its rows changed, first at 0x%010llx",
                  d.job_id(), static_cast<unsigned long long>(touched), static_cast<unsigned long long>(first));
    fail(text);
  }
}

uint64_t Harness::output_hash(const Job& job) const {
  const Descriptor& d = job.descriptor;
  const uint64_t base = d.address(3);
  const uint64_t bytes = d.heads() * d.q_head_stride();
  uint64_t hash = 0xCBF29CE484222325ull;
  for (uint64_t byte = 0; byte < bytes; ++byte) hash = (hash ^ memory.read8(base + byte)) * 0x100000001B3ull;
  return hash;
}

// COUNTERS
static uint64_t union_length(std::vector<std::pair<uint64_t, uint64_t>> spans) {
  std::sort(spans.begin(), spans.end());
  uint64_t total = 0, end = 0;
  for (auto [begin, finish] : spans) {
    if (finish <= end) continue;
    total += finish - std::max(begin, end);
    end = finish;
  }
  return total;
}

bool Harness::check_counters() {
  const uint64_t read = reg_read64(kRegPerfRdLo);
  const uint64_t written = reg_read64(kRegPerfWrLo);
  const uint64_t busy = reg_read64(kRegPerfBusyLo);
  const uint64_t mac = reg_read64(kRegPerfMacLo);

  // Jobs in flight: at least from the first data read to the last output
  // response, at most from the descriptor read to the record response.
  std::vector<std::pair<uint64_t, uint64_t>> inner, outer;
  for (auto& job : jobs) {
    if (job->abandoned || !job->done) continue;
    if (job->first_data_read_cycle != UINT64_MAX && job->last_output_cycle) {
      inner.push_back({job->first_data_read_cycle, job->last_output_cycle});
    }
    if (job->descriptor_read_cycle != UINT64_MAX) {
      outer.push_back({job->descriptor_read_cycle, job->record_cycle + 16});
    }
  }
  const uint64_t lower = union_length(inner);
  const uint64_t upper = union_length(outer);
  bool good = true;
  char text[240];
  if (read != monitor_read_bytes) {
    std::snprintf(text, sizeof text, "PERF_RD %llu, monitor counted %llu bytes read",
                  (unsigned long long)read, (unsigned long long)monitor_read_bytes);
    fail(text);
    good = false;
  }
  if (written != monitor_write_bytes) {
    std::snprintf(text, sizeof text, "PERF_WR %llu, monitor counted %llu bytes written",
                  (unsigned long long)written, (unsigned long long)monitor_write_bytes);
    fail(text);
    good = false;
  }
  if (busy < lower || busy > upper) {
    std::snprintf(text, sizeof text, "PERF_BUSY %llu outside the monitor's bounds [%llu, %llu]",
                  (unsigned long long)busy, (unsigned long long)lower, (unsigned long long)upper);
    fail(text);
    good = false;
  }
  if (mac > 4 * busy) {
    std::snprintf(text, sizeof text, "PERF_MAC %llu above four times PERF_BUSY %llu",
                  (unsigned long long)mac, (unsigned long long)busy);
    fail(text);
    good = false;
  }
  std::printf("[%s] counters: read %llu written %llu busy %llu (monitor %llu..%llu) mac %llu\n",
              name_.c_str(), (unsigned long long)read, (unsigned long long)written,
              (unsigned long long)busy, (unsigned long long)lower, (unsigned long long)upper,
              (unsigned long long)mac);
  return good;
}

void Harness::report_rate() const {
  const double seconds = now_seconds() - start_seconds_;
  std::printf("[%s] %llu cycles in %.1f s: %.0f cycles/s\n", name_.c_str(),
              static_cast<unsigned long long>(cycle_), seconds, cycle_ / std::max(seconds, 1e-9));
}

int Harness::finish() {
  const int assertion_errors = context_->errorCount() - initial_assertion_errors_;
  if (assertion_errors > 0) {
    fail(std::to_string(assertion_errors) + " assertion failures in the design's checkers");
  }
  if (initial_assertion_errors_ > 0) {
    std::printf("[%s] note: %d assertion failures during the initial reset, before the first "
                "rising clock edge\n",
                name_.c_str(), initial_assertion_errors_);
    if (strict_initial_reset) fail("assertion failures during the initial reset");
  }
  if (stream_monitor.checked_jobs) {
    std::printf("[%s] key sets checked for %llu jobs, %llu query rows\n", name_.c_str(),
                static_cast<unsigned long long>(stream_monitor.checked_jobs),
                static_cast<unsigned long long>(stream_monitor.checked_queries));
  }
  std::printf("[%s] watchdogs: longest stretch without progress %llu of %llu cycles, "
              "oldest job pending %llu of its %llu cycles (%.0f%%)\n",
              name_.c_str(), static_cast<unsigned long long>(peak_idle_),
              static_cast<unsigned long long>(watchdog_idle_cycles), static_cast<unsigned long long>(peak_job_cycles_),
              static_cast<unsigned long long>(peak_job_budget_), 100 * peak_job_share_);
  report_rate();
  if (failures_) {
    std::printf("[%s] FAILED with %d failures\n", name_.c_str(), failures_);
    return 1;
  }
  std::printf("[%s] PASSED\n", name_.c_str());
  return 0;
}

}  // namespace cit
