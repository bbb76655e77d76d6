#ifndef CIT_AXI_MEMORY_H
#define CIT_AXI_MEMORY_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "cit_memory.h"

namespace cit {

struct MemoryConfig {
  unsigned read_latency = 200;
  unsigned write_latency = 200;
  unsigned read_bytes_per_cycle = 32;  // bandwidth cap per direction
  unsigned write_bytes_per_cycle = 32;
  unsigned ready_stall_percent = 15;  // AR, AW and W ready held low
  unsigned aw_stall_percent = 0;      // AW ready held low as well, so W runs ahead of its AW
  unsigned write_ahead_beats = 16;    // W beats held without their AW, 0 for W only after AW
  unsigned valid_stall_percent = 10;  // R and B valid held back
  bool reorder = true;                // responses across IDs in any order
  bool interleave = true;             // read beats of different IDs interleaved
  unsigned latency_jitter = 32;       // extra random latency per burst
};

struct ErrorRange {
  uint64_t begin;
  uint64_t end;  // exclusive
  bool on_read;
  bool on_write;
  int remaining;  // bursts still to fail, -1 for every burst
  unsigned response = 2;  // SLVERR, or 3 DECERR, or 1 EXOKAY (data still moves)
  bool per_beat = false;  // reads: only the beats inside the range get the response
};

// Signals the memory drives into the manager port
struct AxiDrive {
  bool arready = false;
  bool awready = false;
  bool wready = false;
  bool rvalid = false;
  unsigned rid = 0;
  uint8_t rdata[32] = {};
  unsigned rresp = 0;
  bool rlast = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
};

// Signals sampled from the manager port before the rising edge
struct AxiSample {
  bool arvalid, awvalid, wvalid, rready, bready;
  unsigned arid, arlen, arsize, arburst, arcache, arprot;
  uint64_t araddr;
  unsigned awid, awlen, awsize, awburst, awcache, awprot;
  uint64_t awaddr;
  uint8_t wdata[32];
  uint32_t wstrb;
  bool wlast;
};

// Write channel order since the last reset
struct WriteOrderCounts {
  uint64_t cycles = 0;
  uint64_t awready_low_cycles = 0;
  uint64_t wready_low_cycles = 0;
  uint64_t bursts_with_address = 0;     // first W beat on the edge of its AW
  uint64_t bursts_ahead_of_address = 0; // first W beat before its AW
  uint64_t beats_ahead_of_address = 0;
  uint64_t first_with_address_cycle = 0;
  uint64_t first_ahead_cycle = 0;
  unsigned peak_held_beats = 0;
};

struct WriteBurstInfo {
  uint64_t serial;
  unsigned id;
  uint64_t address;
  unsigned beats;
  bool error;
  unsigned response;  // BRESP of the burst
};

class AxiMemory {
 public:
  AxiMemory(SparseMemory* memory, uint64_t seed) : memory_(memory), random_(seed) {}

  MemoryConfig config;
  std::vector<ErrorRange> errors;

  // Observers for the scoreboard
  std::function<void(uint64_t address, unsigned beats, uint64_t serial)> on_read_request;
  std::function<void(uint64_t serial)> on_read_done;  // last beat taken
  std::function<void(const WriteBurstInfo&)> on_write_request;
  std::function<void(const WriteBurstInfo&, unsigned beat, const uint8_t* data)> on_write_beat;
  std::function<void(const WriteBurstInfo&)> on_write_response;
  std::function<void(const std::string&)> on_protocol_error;

  void reset();
  const AxiDrive& drive(uint64_t cycle);    // outputs for this cycle
  void commit(const AxiSample& sample, uint64_t cycle);  // handshakes at the edge

  unsigned outstanding_reads() const { return reads_outstanding_; }
  unsigned outstanding_writes() const { return writes_outstanding_; }
  unsigned held_write_beats() const { return static_cast<unsigned>(write_ahead_.size()); }
  const WriteOrderCounts& write_order() const { return write_order_; }
  void clear_write_order() { write_order_ = WriteOrderCounts{}; }

 private:
  struct ReadBurst {
    unsigned id;
    uint64_t address;
    unsigned beats;
    unsigned sent;
    uint64_t ready_cycle;
    uint32_t error_beats;  // bit per beat
    unsigned response;
    uint64_t serial;
  };
  struct WriteBurst {
    WriteBurstInfo info;
    unsigned received;
    uint64_t ready_cycle;
    uint64_t address_cycle;
  };
  struct WriteBeat {
    uint8_t data[32];
    bool last;
    uint64_t cycle;
  };

  bool chance(unsigned percent) { return percent && random_() % 100 < percent; }
  // Beats of a burst that get an error response, and that response
  uint32_t inject(uint64_t address, unsigned beats, bool write, unsigned* response);
  void check_request(const char* channel, uint64_t address, unsigned len, unsigned size,
                     unsigned burst, unsigned cache, unsigned prot);
  void choose_read(uint64_t cycle);
  void choose_write_response(uint64_t cycle);
  void bind_write_beats(uint64_t cycle);

  SparseMemory* memory_;
  std::mt19937_64 random_;
  AxiDrive out_;

  std::map<unsigned, std::deque<ReadBurst>> reads_;  // per ID, in order
  int read_current_ = -1;                            // ID whose beat is presented
  unsigned reads_outstanding_ = 0;
  int read_credit_ = 0;

  std::deque<WriteBurst> write_data_;                 // AW accepted, data pending
  std::deque<WriteBeat> write_ahead_;                 // W accepted, AW pending
  WriteOrderCounts write_order_;
  std::map<unsigned, std::deque<WriteBurst>> write_responses_;
  int write_current_ = -1;
  unsigned writes_outstanding_ = 0;
  int write_credit_ = 0;
  uint64_t write_serial_ = 0;
  uint64_t read_serial_ = 0;
};

}  // namespace cit

#endif
