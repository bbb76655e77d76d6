#include "axi_memory.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace cit {

namespace {
constexpr unsigned kBeatBytes = 32;
constexpr int kCreditLimit = 2 * kBeatBytes;
constexpr unsigned kMaxReads = 32;
constexpr unsigned kMaxWrites = 16;
}  // namespace

void AxiMemory::reset() {
  out_ = AxiDrive{};
  reads_.clear();
  read_current_ = -1;
  reads_outstanding_ = 0;
  read_credit_ = 0;
  write_data_.clear();
  write_ahead_.clear();
  write_order_ = WriteOrderCounts{};
  write_responses_.clear();
  write_current_ = -1;
  writes_outstanding_ = 0;
  write_credit_ = 0;
}

uint32_t AxiMemory::inject(uint64_t address, unsigned beats, bool write, unsigned* response) {
  const uint64_t bytes = uint64_t(beats) * kBeatBytes;
  for (ErrorRange& range : errors) {
    if ((write ? !range.on_write : !range.on_read) || range.remaining == 0) continue;
    if (address < range.end && address + bytes > range.begin) {
      if (range.remaining > 0) --range.remaining;
      *response = range.response;
      const uint32_t every = (beats >= 32 ? 0u : 1u << beats) - 1;
      if (write || !range.per_beat) return every;
      uint32_t mask = 0;
      for (unsigned beat = 0; beat < beats; ++beat) {
        const uint64_t begin = address + uint64_t(beat) * kBeatBytes;
        if (begin < range.end && begin + kBeatBytes > range.begin) mask |= 1u << beat;
      }
      return mask;
    }
  }
  *response = 0;
  return 0;
}

void AxiMemory::check_request(const char* channel, uint64_t address, unsigned len, unsigned size,
                              unsigned burst, unsigned cache, unsigned prot) {
  char text[200];
  auto report = [&](const char* what) {
    std::snprintf(text, sizeof text, "%s burst at 0x%010llx len %u: %s", channel,
                  static_cast<unsigned long long>(address), len, what);
    if (on_protocol_error) on_protocol_error(text);
  };
  if (size != 5) report("size is not 5");
  if (burst != 1) report("burst is not INCR");
  if (len > 7) report("more than 8 beats");
  if (cache != 3) report("cache is not 0011");
  if (prot != 0) report("prot is not 000");
  if (address % kBeatBytes) report("address not aligned to 32 bytes");
  if ((address & 0xFFFu) + (len + 1) * kBeatBytes > 4096) report("crosses a 4 KB boundary");
}

void AxiMemory::choose_read(uint64_t cycle) {
  // A burst in progress continues unless interleaving is allowed
  std::vector<unsigned> ready_ids;
  for (auto& [id, queue] : reads_) {
    if (queue.empty() || queue.front().ready_cycle > cycle) continue;
    if (!config.interleave && queue.front().sent > 0) {
      ready_ids.assign(1, id);
      break;
    }
    ready_ids.push_back(id);
  }
  if (ready_ids.empty()) return;
  unsigned pick = ready_ids[0];
  if (config.reorder) {
    pick = ready_ids[random_() % ready_ids.size()];
  } else {
    uint64_t oldest = UINT64_MAX;
    for (unsigned id : ready_ids) {
      if (reads_[id].front().ready_cycle < oldest) {
        oldest = reads_[id].front().ready_cycle;
        pick = id;
      }
    }
  }
  const ReadBurst& burst = reads_[pick].front();
  read_current_ = static_cast<int>(pick);
  out_.rvalid = true;
  out_.rid = pick;
  const bool error = (burst.error_beats >> burst.sent) & 1u;
  out_.rresp = error ? burst.response : 0;
  out_.rlast = burst.sent + 1 == burst.beats;
  const uint64_t beat_address = (burst.address & ~uint64_t(kBeatBytes - 1)) + kBeatBytes * burst.sent;
  // EXOKAY carries good data, so only the response can tell it from OKAY
  if (error && burst.response != 1) {
    std::memset(out_.rdata, 0xEE, kBeatBytes);
  } else {
    memory_->read_block(beat_address, out_.rdata, kBeatBytes);
  }
}

void AxiMemory::choose_write_response(uint64_t cycle) {
  std::vector<unsigned> ready_ids;
  for (auto& [id, queue] : write_responses_) {
    if (!queue.empty() && queue.front().ready_cycle <= cycle) ready_ids.push_back(id);
  }
  if (ready_ids.empty()) return;
  unsigned pick = ready_ids[0];
  if (config.reorder) {
    pick = ready_ids[random_() % ready_ids.size()];
  } else {
    uint64_t oldest = UINT64_MAX;
    for (unsigned id : ready_ids) {
      if (write_responses_[id].front().info.serial < oldest) {
        oldest = write_responses_[id].front().info.serial;
        pick = id;
      }
    }
  }
  write_current_ = static_cast<int>(pick);
  out_.bvalid = true;
  out_.bid = pick;
  out_.bresp = write_responses_[pick].front().info.response;
}

void AxiMemory::bind_write_beats(uint64_t cycle) {
  while (!write_data_.empty() && !write_ahead_.empty()) {
    WriteBurst& burst = write_data_.front();
    const WriteBeat& beat = write_ahead_.front();
    const bool first = burst.received == 0;
    if (beat.cycle < burst.address_cycle) {
      if (!write_order_.beats_ahead_of_address++) write_order_.first_ahead_cycle = beat.cycle;
      write_order_.bursts_ahead_of_address += first;
    } else if (first && beat.cycle == burst.address_cycle) {
      if (!write_order_.bursts_with_address++) write_order_.first_with_address_cycle = beat.cycle;
    }

    const bool last = burst.received + 1 == burst.info.beats;
    if (beat.last != last && on_protocol_error) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "write burst at 0x%010llx len %u: wlast does not match the burst length, %s on beat %u of %u",
                    static_cast<unsigned long long>(burst.info.address), burst.info.beats - 1,
                    beat.last ? "high" : "low", burst.received + 1, burst.info.beats);
      on_protocol_error(text);
    }
    const uint64_t address = burst.info.address + kBeatBytes * burst.received;
    if (!burst.info.error || burst.info.response == 1) memory_->write_block(address, beat.data, kBeatBytes);
    if (on_write_beat) on_write_beat(burst.info, burst.received, beat.data);
    ++burst.received;
    write_ahead_.pop_front();

    if (last) {
      burst.ready_cycle = cycle + config.write_latency +
                          (config.latency_jitter ? random_() % config.latency_jitter : 0);
      write_responses_[burst.info.id].push_back(burst);
      write_data_.pop_front();
    }
  }
}

const AxiDrive& AxiMemory::drive(uint64_t cycle) {
  read_credit_ = std::min<int>(read_credit_ + config.read_bytes_per_cycle, kCreditLimit);
  write_credit_ = std::min<int>(write_credit_ + config.write_bytes_per_cycle, kCreditLimit);

  out_.arready = !chance(config.ready_stall_percent);
  out_.awready = !chance(config.ready_stall_percent) && !chance(config.aw_stall_percent);
  const bool w_room = !write_data_.empty() || write_ahead_.size() < config.write_ahead_beats;
  out_.wready = w_room && write_credit_ >= static_cast<int>(kBeatBytes) && !chance(config.ready_stall_percent);

  // A presented beat or response holds until it is taken
  if (read_current_ < 0) {
    out_.rvalid = false;
    if (read_credit_ >= static_cast<int>(kBeatBytes) && !chance(config.valid_stall_percent)) {
      choose_read(cycle);
    }
  }
  if (write_current_ < 0) {
    out_.bvalid = false;
    if (!chance(config.valid_stall_percent)) choose_write_response(cycle);
  }
  return out_;
}

void AxiMemory::commit(const AxiSample& in, uint64_t cycle) {
  // READ ADDRESS
  if (in.arvalid && out_.arready) {
    check_request("read", in.araddr, in.arlen, in.arsize, in.arburst, in.arcache, in.arprot);
    const unsigned beats = in.arlen + 1;
    unsigned response = 0;
    const uint32_t error_beats = inject(in.araddr, beats, false, &response);
    ReadBurst burst{in.arid, in.araddr, beats, 0,
                    cycle + config.read_latency +
                        (config.latency_jitter ? random_() % config.latency_jitter : 0),
                    error_beats, response, read_serial_++};
    reads_[in.arid].push_back(burst);
    if (++reads_outstanding_ > kMaxReads && on_protocol_error) {
      on_protocol_error("more than 32 reads outstanding");
    }
    if (on_read_request) on_read_request(in.araddr, beats, burst.serial);
  }

  // READ DATA
  if (out_.rvalid && in.rready) {
    auto& queue = reads_[out_.rid];
    ReadBurst& burst = queue.front();
    ++burst.sent;
    read_credit_ -= kBeatBytes;
    if (burst.sent == burst.beats) {
      const uint64_t serial = burst.serial;
      queue.pop_front();
      --reads_outstanding_;
      if (on_read_done) on_read_done(serial);
    }
    read_current_ = -1;
    out_.rvalid = false;
  }

  // WRITE ADDRESS
  if (in.awvalid && out_.awready) {
    check_request("write", in.awaddr, in.awlen, in.awsize, in.awburst, in.awcache, in.awprot);
    WriteBurst burst{};
    burst.info.serial = write_serial_++;
    burst.info.id = in.awid;
    burst.info.address = in.awaddr;
    burst.info.beats = in.awlen + 1;
    burst.info.error = inject(in.awaddr, burst.info.beats, true, &burst.info.response) != 0;
    burst.address_cycle = cycle;
    write_data_.push_back(burst);
    if (++writes_outstanding_ > kMaxWrites && on_protocol_error) {
      on_protocol_error("more than 16 writes outstanding");
    }
    if (on_write_request) on_write_request(burst.info);
  }

  // WRITE DATA
  // Every beat waits in order for an AW, taken on this edge or earlier, so the n-th W burst
  // belongs to the n-th AW whichever channel was accepted first.
  if (in.wvalid && out_.wready) {
    if (in.wstrb != 0xFFFFFFFFu && on_protocol_error) on_protocol_error("write strobes not all ones");
    WriteBeat beat{};
    std::memcpy(beat.data, in.wdata, kBeatBytes);
    beat.last = in.wlast;
    beat.cycle = cycle;
    write_ahead_.push_back(beat);
    write_credit_ -= kBeatBytes;
  }
  bind_write_beats(cycle);

  // WRITE ORDER COUNTS
  ++write_order_.cycles;
  write_order_.awready_low_cycles += !out_.awready;
  write_order_.wready_low_cycles += !out_.wready;
  write_order_.peak_held_beats = std::max(write_order_.peak_held_beats, held_write_beats());

  // WRITE RESPONSE
  if (out_.bvalid && in.bready) {
    auto& queue = write_responses_[out_.bid];
    const WriteBurstInfo info = queue.front().info;
    queue.pop_front();
    --writes_outstanding_;
    write_current_ = -1;
    out_.bvalid = false;
    if (on_write_response) on_write_response(info);
  }
}

}  // namespace cit
