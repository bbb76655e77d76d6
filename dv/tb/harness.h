#ifndef CIT_HARNESS_H
#define CIT_HARNESS_H

#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <functional>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "cit_memory.h"
#include "cit_model.h"
#include "stream_monitor.h"

class Vcit_top;
class VerilatedContext;

namespace cit {

#ifndef CIT_HAS_STA
#define CIT_HAS_STA 1
#endif
#ifndef CIT_HAS_SKIP
#define CIT_HAS_SKIP 1
#endif
#ifndef CIT_HAS_INT8OUT
#define CIT_HAS_INT8OUT 1
#endif

// REGISTER OFFSETS
enum Register : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegRingBaseLo = 0x010,
  kRegRingBaseHi = 0x014,
  kRegRingSize = 0x018,
  kRegRingHead = 0x01C,
  kRegRingTail = 0x020,
  kRegCompBaseLo = 0x024,
  kRegCompBaseHi = 0x028,
  kRegIrqStatus = 0x030,
  kRegIrqEnable = 0x034,
  kRegErrStatus = 0x038,
  kRegZeroThreshold = 0x03C,
  kRegFailedRecord = 0x040,
  kRegFailedJobId = 0x044,
  kRegAbort = 0x048,
  kRegPerfBusyLo = 0x050,
  kRegPerfMacLo = 0x058,
  kRegPerfRdLo = 0x060,
  kRegPerfWrLo = 0x068,
};

struct Job {
  Descriptor descriptor;
  unsigned ring_index = 0;
  uint64_t sequence = 0;
  JobResult expected;
  bool expect_bus_error = false;  // status 2 allowed, output unchecked
  bool record_expected = true;    // false when its record write is made to fail
  bool record_seen = false;
  bool done = false;
  uint64_t submit_cycle = 0;
  uint64_t record_cycle = 0;             // record write response
  uint64_t record_request_cycle = 0;     // record write address
  unsigned pending_writes = 0;           // output bursts without B
  uint64_t bytes_written = 0;
  std::vector<uint32_t> rows_written;    // beats written per expected row
  uint64_t mismatches = 0;
  bool abandoned = false;                // dropped by a reset
  uint64_t descriptor_read_cycle = UINT64_MAX;
  uint64_t first_data_read_cycle = UINT64_MAX;
  uint64_t last_output_cycle = 0;
  bool monitor_bound = false;            // started in the tile manager
  bool must_abort = false;               // record must say aborted
  bool may_abort = false;                // record says aborted or its own status
  int record_status = -1;                // status of the record seen
  unsigned pending_reads = 0;            // input bursts without their last beat
  unsigned last_tile_posts = 0;          // query halves posted their last KV tile
  uint64_t output_hash_at_record = 0;    // output tensor when the record had its response
  uint64_t budget_cycles = 0;            // job watchdog bound while it is the oldest pending job
};

class WatchdogExpired : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

struct TensorLayout {
  uint64_t q, k, v, o;
  uint64_t token_stride, q_head_stride, kv_head_stride;
};

class Harness {
 public:
  Harness(const std::string& name, uint64_t seed);
  ~Harness();

  // CLOCK AND RESET
  void tick();
  void run(uint64_t cycles);
  void reset(unsigned cycles = 8);
  void assert_reset(unsigned cycles);  // mid-traffic reset of block and memory
  uint64_t cycle() const { return cycle_; }

  // AXI4-LITE
  void reg_write(uint32_t offset, uint32_t data, uint32_t strobe = 0xF);
  // Address and data both valid from the next edge, for a write that must land in a chosen cycle.
  // With the block's AWREADY and WREADY high, they are taken at that edge.
  void reg_write_prompt(uint32_t offset, uint32_t data);
  uint32_t reg_read(uint32_t offset);
  uint64_t reg_read64(uint32_t offset_lo);
  // Starts a read in the very next cycle and returns how many rising edges
  // passed before the address was accepted.
  uint32_t reg_read_timed(uint32_t offset, unsigned* edges);

  // RING
  void setup_ring(uint64_t ring_base, unsigned log2_entries, uint64_t comp_base);
  Job& submit(const Descriptor& descriptor, bool ring_doorbell = true);
  void doorbell();
  bool wait_idle(uint64_t limit);          // all submitted jobs done
  bool wait_for(const std::function<bool()>& condition, uint64_t limit);

  // TENSORS
  TensorLayout allocate(unsigned heads, int head_dim, unsigned query_length,
                        unsigned key_length, uint64_t token_pad = 0, uint64_t head_pad = 0);
  uint64_t allocate_bytes(uint64_t bytes);
  void fill_tensor(uint64_t base, unsigned heads, unsigned tokens, int head_dim,
                   uint64_t token_stride, uint64_t head_stride,
                   const std::function<uint16_t(unsigned, unsigned, unsigned)>& value);
  void fill_gaussian(uint64_t base, unsigned heads, unsigned tokens, int head_dim,
                     uint64_t token_stride, uint64_t head_stride, double sigma, double mean);
  Descriptor dense_descriptor(const TensorLayout& layout, unsigned heads, int head_dim,
                              int group, unsigned query_length, unsigned key_length);
  Descriptor windowed_descriptor(const TensorLayout& layout, unsigned heads, int head_dim, int group,
                                 const WindowShape& shape);
  void fill_output(const Descriptor& descriptor, uint8_t value);
  void check_output_untouched(const Job& job, uint8_t value, bool rows_complete, bool check_rows = true);
  uint64_t output_hash(const Job& job) const;

  // ABORT
  void abort(unsigned ring_index) { reg_write(kRegAbort, ring_index); }
  void abort_prompt(unsigned ring_index) { reg_write_prompt(kRegAbort, ring_index); }

  // CHECKS
  void fail(const std::string& message);
  void count_failure() { ++failures_; }
  int failures() const { return failures_; }
  bool check_counters();
  void report_rate() const;
  int finish();

  SparseMemory memory;
  AxiMemory axi;
  ModelOptions model_options;
  std::mt19937_64 random;
  std::vector<std::unique_ptr<Job>> jobs;
  unsigned axil_stall_percent = 20;
  uint64_t reg_write_cycle = 0;  // edge that took the last of a write's address and data
  // WATCHDOGS
  // The idle watchdog fails a test whose pending jobs make no progress on the manager port for
  // watchdog_idle_cycles. The job watchdog fails the oldest pending job once it has been oldest for
  // more than its budget, which submit() sizes from the job's shape, or for watchdog_job_cycles if a
  // test sets it.
  uint64_t watchdog_idle_cycles = 200'000;
  uint64_t watchdog_job_cycles = 0;
  uint64_t watchdog_job_floor = 50'000;
  unsigned watchdog_job_factor = 4;
  uint64_t irq_rise_count = 0;
  bool strict_initial_reset = false;  // count checker failures before the first edge

  StreamMonitor stream_monitor{this};

  // Monitor counts since the last reset
  uint64_t monitor_read_bytes = 0;
  uint64_t monitor_write_bytes = 0;

 private:
  void sample_and_commit();
  void check_watchdogs();
  void progress() { progress_cycle_ = cycle_; }
  uint64_t job_budget(const Job& job) const;
  void write_register(uint32_t offset, uint32_t data, uint32_t strobe, unsigned aw_delay, unsigned w_delay);
  void on_write_request(const WriteBurstInfo& info);
  void on_write_beat(const WriteBurstInfo& info, unsigned beat, const uint8_t* data);
  void on_write_response(const WriteBurstInfo& info);
  void on_read_request(uint64_t address, unsigned beats, uint64_t serial);
  void on_read_done(uint64_t serial);
  void check_record(Job& job, const uint8_t* data);
  void check_output(Job& job);
  Job* job_for_output(uint64_t address, size_t* row);
  bool in_ring(uint64_t address, unsigned bytes) const;
  bool in_completion_area(uint64_t address) const;
  void rebuild_ranges();

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcit_top> top_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  bool initial_reset_ = true;
  int initial_assertion_errors_ = 0;
  int failures_ = 0;
  double start_seconds_ = 0;

  // Ring state
  uint64_t ring_base_ = 0;
  unsigned ring_log2_ = 0;
  uint64_t comp_base_ = 0;
  unsigned ring_tail_ = 0;
  uint64_t sequence_ = 0;
  uint64_t next_record_sequence_ = 0;
  uint64_t allocator_ = 0x12'0000'0000ull;

  // AXI4-Lite driver state
  bool axil_aw_ = false, axil_w_ = false, axil_ar_ = false, axil_bready_ = false,
       axil_rready_ = false;
  uint32_t axil_addr_ = 0, axil_wdata_ = 0, axil_wstrb_ = 0, axil_raddr_ = 0;
  bool axil_b_done_ = false, axil_r_done_ = false, axil_aw_done_ = false, axil_w_done_ = false,
       axil_ar_done_ = false;
  uint32_t axil_rdata_ = 0;
  unsigned axil_resp_ = 0;

  // Scoreboard lookups
  struct OutputSpan {
    uint64_t begin;
    uint64_t end;
    Job* job;
    size_t row;
  };
  std::vector<OutputSpan> output_spans_;  // sorted by begin
  struct ReadSpan {
    uint64_t begin;
    uint64_t end;
    Job* job;
  };
  std::vector<ReadSpan> read_spans_;
  std::map<uint64_t, Job*> record_writes_;  // write serial -> job
  std::map<uint64_t, Job*> output_writes_;  // write serial -> job
  std::map<uint64_t, Job*> input_reads_;    // read serial -> job
  bool last_irq_ = false;

  // Watchdog state, and the largest use of each bound for the report at the end
  uint64_t progress_cycle_ = 0;
  uint64_t pending_since_ = 0;
  size_t first_pending_ = 0;  // jobs ahead of it are done
  const Job* oldest_ = nullptr;
  uint64_t oldest_since_ = 0;
  uint64_t peak_idle_ = 0;
  uint64_t peak_job_cycles_ = 0;
  uint64_t peak_job_budget_ = 0;
  double peak_job_share_ = 0;
};

}  // namespace cit

#endif
