#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "top_common.h"

namespace cit {

namespace {

constexpr uint8_t kOutputFill = 0x5A;

// JOB SETUP
// Gaussian tensors and a descriptor, with the output area filled so that any write of an aborted
// job shows. The edit changes the tensors or the descriptor before the fill.
using JobEdit = std::function<void(const TensorLayout&, Descriptor&)>;

Descriptor prepare_job(Harness& h, const Shape& shape, const JobEdit& edit = nullptr) {
  const Tensors tensors = make_tensors(h, shape);
  Descriptor descriptor = descriptor_of(h, tensors);
  if (edit) edit(tensors.layout, descriptor);
  h.fill_output(descriptor, kOutputFill);
  return descriptor;
}

Job& submit_prepared(Harness& h, const Descriptor& descriptor, const std::string& text) {
  std::printf("  submit %s\n", text.c_str());
  return h.submit(descriptor);
}

Job& submit_abortable(Harness& h, const Shape& shape, const char* note = "") {
  const Descriptor descriptor = prepare_job(h, shape);
  return submit_prepared(h, descriptor, describe(shape) + (note[0] ? ", " : "") + note);
}

Job& submit_invalid(Harness& h) {
  const Descriptor descriptor = prepare_job(h, {1, 128, 64, 128, 128},
                                            [](const TensorLayout&, Descriptor& d) { d.word[0] |= 3u << 3; });
  return submit_prepared(h, descriptor, "invalid descriptor (group field 3)");
}

std::string job_name(const Job& job) {
  char text[64];
  std::snprintf(text, sizeof text, "job 0x%x (ring index %u)", job.descriptor.job_id(), job.ring_index);
  return text;
}

void abort_job(Harness& h, Job& job, bool must = true) {
  std::printf("  abort ring index %u at cycle %llu (%u reads and %u writes outstanding on the port)\n",
              job.ring_index, static_cast<unsigned long long>(h.cycle()), h.axi.outstanding_reads(),
              h.axi.outstanding_writes());
  job.must_abort = must;
  job.may_abort = !must;
  h.abort(job.ring_index);
}

// Records, output memory and data movement of every job of the test
void check_jobs(Harness& h, const std::vector<Job*>& jobs) {
  for (Job* job : jobs) {
    if (job->abandoned) continue;
    if (!job->done) {
      h.fail(job_name(*job) + " has no record");
      continue;
    }
    const bool aborted = job->record_status == kStatusAborted;
    if (job->must_abort && !aborted) h.fail(job_name(*job) + " record status " + std::to_string(job->record_status) + ", expected aborted");
    if (!job->must_abort && !job->may_abort && aborted) h.fail(job_name(*job) + " aborted without an abort");
    h.check_output_untouched(*job, kOutputFill, !aborted, !job->expect_bus_error);
    if (h.output_hash(*job) != job->output_hash_at_record) h.fail(job_name(*job) + " output tensor changed after its record");
  }
}

// The ring is idle with every descriptor started and the manager port has nothing outstanding.
// Slot, refcount and DMA tracker occupancy have no register, so they are checked only through
// the jobs that follow.
void check_quiet(Harness& h) {
  expect_register(h, kRegStatus, 0, "STATUS after the last record");
  const uint32_t head = h.reg_read(kRegRingHead);
  const uint32_t tail = h.reg_read(kRegRingTail);
  if (head != tail) h.fail("RING_HEAD " + std::to_string(head) + " differs from RING_TAIL " + std::to_string(tail));
  if (h.axi.outstanding_reads() || h.axi.outstanding_writes()) {
    h.fail(std::to_string(h.axi.outstanding_reads()) + " reads and " + std::to_string(h.axi.outstanding_writes()) +
           " writes outstanding on the manager port after the last record");
  }
}

// Four jobs after every drain has ended, so each job tag and its slots are used again
void run_next_jobs(Harness& h, std::vector<Job*>& jobs) {
  check_quiet(h);
  const Shape shapes[] = {{1, 128, 64, 128, 192}, {2, 64, 32, 128, 128}, {1, 128, 128, 192, 64}, {3, 64, 64, 64, 256}};
  for (const Shape& shape : shapes) jobs.push_back(&submit_abortable(h, shape, "after the drain"));
  finish_jobs(h, 10'000'000);
  check_quiet(h);
}

// End of a test: the next jobs, then every job's record and output, the error bits and the counters
void finish_test(Harness& h, std::vector<Job*>& jobs, uint32_t allowed_errors) {
  run_next_jobs(h, jobs);
  check_jobs(h, jobs);
  expect_clean_errors(h, allowed_errors);
  h.check_counters();
}

WindowShape window_shape(std::array<unsigned, 3> grid, std::array<unsigned, 2> tile_log2,
                         std::array<unsigned, 3> window, std::array<unsigned, 2> group_log2) {
  WindowShape shape;
  shape.grid = grid;
  shape.tile_log2 = {tile_log2[0], tile_log2[1], 6 - tile_log2[0] - tile_log2[1]};
  shape.window = window;
  shape.group_log2 = {group_log2[0], group_log2[1], 3 - group_log2[0] - group_log2[1]};
  return shape;
}

Job& submit_window(Harness& h, unsigned heads, int head_dim, int group, const WindowShape& shape, const char* note) {
  const unsigned tokens = shape.grid[0] * shape.grid[1] * shape.grid[2];
  TensorLayout layout = h.allocate(heads, head_dim, tokens, tokens);
  h.fill_gaussian(layout.q, heads, tokens, head_dim, layout.token_stride, layout.q_head_stride, 1.5, 0.2);
  h.fill_gaussian(layout.k, heads, tokens, head_dim, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
  h.fill_gaussian(layout.v, heads, tokens, head_dim, layout.token_stride, layout.kv_head_stride, 1.0, 0.1);
  Descriptor descriptor = h.windowed_descriptor(layout, heads, head_dim, group, shape);
  h.fill_output(descriptor, kOutputFill);
  std::printf("  submit windowed H=%u d=%d g=%d grid %ux%ux%u, %s\n", heads, head_dim, group, shape.grid[0],
              shape.grid[1], shape.grid[2], note);
  Job& job = h.submit(descriptor);
  if (job.expected.status == kStatusOk) {
    prepare_window_keys(h, job);
  } else {
    h.fail("model rejects windowed job: " + job.expected.invalid_reason);
  }
  return job;
}

bool tag_drained(Harness& h) { return h.stream_monitor.drained_tags_seen != 0; }

// TESTS

// Abort with reads and writes in flight under latency and stalls, then abort during the last
// tile's PV with nothing left to fetch; the jobs behind each run bit-exact
void test_abort_inflight(Harness& h) {
  start(h);
  h.axi.config.read_latency = 300;
  h.axi.config.write_latency = 250;
  h.axi.config.latency_jitter = 100;
  h.axi.config.ready_stall_percent = 20;
  h.axi.config.valid_stall_percent = 20;
  std::vector<Job*> jobs;
  Job& first = submit_abortable(h, {2, 128, 64, 1024, 512}, "to be aborted with traffic in flight");
  jobs.push_back(&first);
  jobs.push_back(&submit_abortable(h, {1, 64, 32, 200, 300}));
  jobs.push_back(&submit_abortable(h, {1, 128, 128, 256, 256}));
  if (!h.wait_for([&] { return first.bytes_written > 0 && h.axi.outstanding_writes() > 0 && first.pending_reads > 2; },
                  3'000'000)) {
    h.fail("the first job never had reads and writes in flight together");
  }
  abort_job(h, first);
  finish_jobs(h, 10'000'000);
  if (!tag_drained(h)) h.fail("no tag was drained for the abort of a running job");

  // One pass of four blocks and four tiles: abort once every query half has its last tile
  Job& last = submit_abortable(h, {1, 128, 64, 512, 256}, "to be aborted in its last tile");
  jobs.push_back(&last);
  jobs.push_back(&submit_abortable(h, {2, 64, 64, 130, 200}));
  if (!h.wait_for([&] { return last.last_tile_posts >= 8 && last.pending_reads == 0; }, 3'000'000)) {
    h.fail("the last tile of the job was never posted to every query half");
  }
  if (last.bytes_written) h.fail("output written before the last tile was computed");
  abort_job(h, last);
  finish_jobs(h, 10'000'000);
  finish_test(h, jobs, 0);
}

// Several queued jobs aborted before any is reached, one of them invalid; indices outside the
// range are ignored, so the descriptors later written there run normally
void test_abort_queue(Harness& h) {
  start(h, 3);
  h.reg_write(kRegCtrl, 0);
  std::vector<Job*> jobs;
  for (unsigned i = 0; i < 6; ++i) {
    if (i == 4) {
      jobs.push_back(&submit_invalid(h));
    } else {
      jobs.push_back(&submit_abortable(h, {1, 128, 32, 192, 128 + 64 * i}));
    }
  }
  for (unsigned index : {1u, 2u, 4u}) abort_job(h, *jobs[index]);
  std::printf("  abort ring index 7, past the tail\n");
  h.abort(7);
  h.reg_write(kRegCtrl, 1);
  finish_jobs(h, 10'000'000);
  for (unsigned index : {1u, 2u, 4u}) {
    const Job& job = *jobs[index];
    if (job.first_data_read_cycle != UINT64_MAX || job.bytes_written) h.fail(job_name(job) + " moved data after its abort");
  }

  // Index 3 has its record already; 7 was outside the range. Both run normally when reused.
  std::printf("  abort ring index 3, whose record is written\n");
  h.abort(3);
  for (unsigned i = 0; i < 5; ++i) jobs.push_back(&submit_abortable(h, {1, 64, 64, 128, 100 + 30 * i}));
  finish_jobs(h, 10'000'000);
  finish_test(h, jobs, 1u << 2);
}

// Aborts written around the cycle a job starts: each job is aborted, the job behind it is not
void test_abort_start(Harness& h) {
  start(h, 4);
  std::vector<Job*> jobs;
  for (unsigned step = 0; step < 8; ++step) {
    Job& target = submit_abortable(h, {1, 128, 64, 256, 512}, "to be aborted as it starts");
    jobs.push_back(&target);
    if (step < 4) {
      // From the descriptor fetch, a few cycles more each time
      h.wait_for([&] { return target.descriptor_read_cycle != UINT64_MAX; }, 1'000'000);
      h.run(3 * step);
    } else {
      // From the job's arrival at the tile manager
      h.wait_for([&] { return target.monitor_bound; }, 1'000'000);
      h.run(step - 4);
    }
    abort_job(h, target);
    jobs.push_back(&submit_abortable(h, {1, 64, 32, 128, 128}));
  }
  finish_jobs(h, 10'000'000);
  finish_test(h, jobs, 0);
}

// Aborts racing completion: after the last output write of a job, a little later each time
void test_abort_race(Harness& h) {
  start(h, 4);
  h.axi.config.write_latency = 60;
  std::vector<Job*> jobs;
  unsigned aborted = 0;
  for (unsigned step = 0; step < 8; ++step) {
    Job& target = submit_abortable(h, {1, 128, 64, 128, 128}, "abort racing its completion");
    jobs.push_back(&target);
    h.wait_for([&] { return !target.expected.rows.empty() && target.bytes_written >= 256 * target.expected.rows.size(); },
               2'000'000);
    h.run(10 * step);
    abort_job(h, target, false);
    jobs.push_back(&submit_abortable(h, {1, 128, 32, 64, 64}));
    h.wait_for([&] { return target.done; }, 2'000'000);
    aborted += target.record_status == kStatusAborted;
  }
  finish_jobs(h, 10'000'000);
  std::printf("  %u of 8 racing aborts took effect\n", aborted);
  finish_test(h, jobs, 0);
}

// Abort of a job a fenced job waits on, and abort of a job with a data bus error
void test_abort_fence(Harness& h) {
  start(h);
  std::vector<Job*> jobs;
  Job& producer = submit_abortable(h, {2, 128, 64, 1024, 256}, "waited on by a fence");
  jobs.push_back(&producer);
  const Descriptor fenced = prepare_job(h, {1, 128, 64, 256, 256}, [](const TensorLayout&, Descriptor& d) { d.word[0] |= 1; });
  Job& consumer = submit_prepared(h, fenced, "fenced job");
  jobs.push_back(&consumer);
  h.wait_for([&] { return producer.bytes_written > 0; }, 3'000'000);
  abort_job(h, producer);
  finish_jobs(h, 10'000'000);
  if (consumer.first_data_read_cycle < producer.record_request_cycle) h.fail("fenced job read data before the aborted record");

  // SLVERR on one K burst, then the abort of the same job
  const Descriptor broken = prepare_job(h, {1, 128, 64, 512, 512}, [&](const TensorLayout& layout, Descriptor&) {
    const uint64_t error_address = layout.k + 300 * layout.token_stride;
    h.axi.errors.push_back({error_address, error_address + 32, true, false, 1});
  });
  Job& failing = submit_prepared(h, broken, "job with a bus error, to be aborted");
  failing.expect_bus_error = true;
  jobs.push_back(&failing);
  jobs.push_back(&submit_abortable(h, {1, 64, 64, 200, 200}));
  if (!h.wait_for([&] { return h.axi.errors.back().remaining == 0; }, 3'000'000)) h.fail("the bus error was never injected");
  h.run(200);
  abort_job(h, failing);
  finish_jobs(h, 10'000'000);
  if (!(h.reg_read(kRegErrStatus) & (1u << 3))) h.fail("ERR_STATUS[3] not set by the bus error");
  finish_test(h, jobs, 1u << 3);
}

// Reset in the middle of an abort drain, then a clean job
void test_abort_reset(Harness& h) {
  start(h);
  h.axi.config.read_latency = 300;
  Job& target = submit_abortable(h, {2, 128, 64, 1024, 512}, "aborted, then reset while it drains");
  submit_abortable(h, {1, 128, 64, 256, 256});
  h.wait_for([&] { return target.bytes_written > 0 && target.pending_reads > 2; }, 3'000'000);
  abort_job(h, target);
  if (!h.wait_for([&] { return tag_drained(h); }, 20'000)) h.fail("no tag was drained after the abort");
  h.run(20);
  std::printf("  reset at cycle %llu during the drain\n", static_cast<unsigned long long>(h.cycle()));
  h.assert_reset(5);
  expect_register(h, kRegStatus, 0, "STATUS after reset");
  h.monitor_read_bytes = h.monitor_write_bytes = 0;
  start(h);
  std::vector<Job*> jobs;
  jobs.push_back(&submit_abortable(h, {1, 128, 64, 300, 200}));
  jobs.push_back(&submit_abortable(h, {3, 64, 32, 128, 128}));
  finish_jobs(h, 10'000'000);
  finish_test(h, jobs, 0);
}

// Abort of a windowed job once some query halves have their last KV tile, so its KV tiles are
// resident and shared; a windowed and a dense job follow
void test_abort_window(Harness& h) {
  start(h);
  use_window_key_sets(h);
  std::vector<Job*> jobs;
  // (4,4,4) tiles on an 8x8x16 grid, 2x2x4 tiles, window (2,2,2)
  Job& target = submit_window(h, 2, 128, 64, window_shape({8, 8, 16}, {2, 2}, {2, 2, 2}, {1, 1}),
                              "to be aborted with KV tiles resident");
  jobs.push_back(&target);
  if (!h.wait_for([&] { return target.last_tile_posts >= 2 || target.done; }, 5'000'000) || target.done) {
    h.fail("the windowed job never closed a query half before its end");
  }
  abort_job(h, target);
  // (2,4,8) tiles on a 4x8x16 grid, window (2,1,2), and a dense job behind
  jobs.push_back(&submit_window(h, 1, 128, 32, window_shape({4, 8, 16}, {1, 2}, {2, 1, 2}, {0, 1}), "after the abort"));
  jobs.push_back(&submit_abortable(h, {1, 128, 64, 256, 320}, "after the abort"));
  finish_jobs(h, 20'000'000);
  if (!tag_drained(h)) h.fail("no tag was drained for the abort of a running windowed job");
  finish_test(h, jobs, 0);
  if (h.stream_monitor.present && h.stream_monitor.checked_jobs == 0) h.fail("no key set was checked");
}


// Abort of an invalid descriptor after its start, two aborts of one queued job and an abort of the
// tail index, then every index used again after the ring wraps
void test_abort_edges(Harness& h) {
  start(h, 3);
  std::vector<Job*> jobs;
  Job& running = submit_abortable(h, {1, 128, 64, 256, 512}, "ahead of an invalid descriptor");
  jobs.push_back(&running);
  Job& started_invalid = submit_invalid(h);
  jobs.push_back(&started_invalid);
  jobs.push_back(&submit_abortable(h, {1, 64, 32, 128, 128}));

  // Its record waits behind the running job, so the abort lands between its start and its record
  if (!h.wait_for([&] { return h.reg_read(kRegRingHead) >= 2; }, 500'000)) h.fail("the invalid descriptor was never started");
  if (started_invalid.record_seen) std::printf("  note: the invalid descriptor's record was written before the abort\n");
  std::printf("  abort ring index %u after its start, at cycle %llu\n", started_invalid.ring_index,
              static_cast<unsigned long long>(h.cycle()));
  h.abort(started_invalid.ring_index);
  finish_jobs(h, 2'000'000);
  if (started_invalid.record_status != kStatusInvalid) {
    h.fail("invalid descriptor aborted after its start has record status " + std::to_string(started_invalid.record_status));
  }

  // Two aborts of one queued job, and the tail index, which lies outside the range
  h.reg_write(kRegCtrl, 0);
  Job& twice = submit_abortable(h, {1, 128, 32, 128, 128}, "aborted twice before its fetch");
  jobs.push_back(&twice);
  jobs.push_back(&submit_abortable(h, {1, 64, 64, 64, 128}));
  abort_job(h, twice);
  abort_job(h, twice);
  const uint32_t tail = h.reg_read(kRegRingTail);
  std::printf("  abort ring index %u, the tail\n", tail);
  h.abort(tail);
  h.reg_write(kRegCtrl, 1);
  finish_jobs(h, 2'000'000);
  if (twice.first_data_read_cycle != UINT64_MAX || twice.bytes_written) h.fail(job_name(twice) + " moved data after its abort");

  // The ring wraps, so the tail index and the aborted index hold new jobs
  for (unsigned i = 0; i < 8; ++i) jobs.push_back(&submit_abortable(h, {1, 64, 32, 64, 64 + 32 * (i % 3)}, "after the wrap"));
  finish_jobs(h, 2'000'000);
  check_quiet(h);
  check_jobs(h, jobs);
  expect_clean_errors(h, 1u << 2);
  h.check_counters();
}

// QUANTIZER ITEMS
// The quantizer's work and done streams carry no job, so items are told apart by the job that
// held their tag when the work was taken.
constexpr int kItemK = 1;
constexpr int kItemV = 2;
constexpr uint64_t kHangCycles = 50'000;

// Index in the monitor's list of the n-th item of one kind taken for a job, or -1
long find_item(const Harness& h, const Job& job, int kind, unsigned n) {
  const auto& items = h.stream_monitor.quant_items;
  for (size_t index = 0; index < items.size(); ++index) {
    if (items[index].job_sequence != job.sequence || items[index].kind != kind) continue;
    if (n-- == 0) return static_cast<long>(index);
  }
  return -1;
}

std::string item_state(const QuantItem& item, uint64_t at) {
  char text[96];
  if (item.done_cycle <= at) {
    std::snprintf(text, sizeof text, "done %llu cycles before", static_cast<unsigned long long>(at - item.done_cycle));
  } else if (item.ready_cycle <= at) {
    std::snprintf(text, sizeof text, "landed %llu cycles before, no done",
                  static_cast<unsigned long long>(at - item.ready_cycle));
  } else {
    std::snprintf(text, sizeof text, "%u of %u beats landed", item.landed, item.stage_beats);
  }
  return text;
}

// Some item of the job has landed in full and has not sent its done, so the quantizer holds it
bool quantizing(const Harness& h, const Job& job, uint64_t at) {
  for (const QuantItem& item : h.stream_monitor.quant_items) {
    if (item.job_sequence == job.sequence && item.ready_cycle <= at && item.done_cycle > at) return true;
  }
  return false;
}

// SWEEPS
void start_sweep(Harness& h, unsigned read_latency) {
  start(h);
  h.watchdog_idle_cycles = kHangCycles;
  h.axi.config.read_latency = read_latency;
}

// Cycles of tiles 1 to 3 in a run of the shape without an abort, from the start of each K item (its
// last beat landed, or its work taken) to the done of the V item of the same tile
bool time_tiles(Harness& h, std::vector<Job*>& jobs, const Shape& shape, uint64_t QuantItem::*item_start,
                const char* line, uint64_t (&window)[4]) {
  Job& reference = submit_abortable(h, shape, "reference for the sweep");
  jobs.push_back(&reference);
  finish_jobs(h, 2'000'000);
  for (unsigned tile = 1; tile < 4; ++tile) {
    const long k = find_item(h, reference, kItemK, tile);
    const long v = find_item(h, reference, kItemV, tile);
    if (k < 0 || v < 0 || h.stream_monitor.quant_items[v].done_cycle == UINT64_MAX) {
      h.fail("reference job has no K and V items of tile " + std::to_string(tile));
      return false;
    }
    window[tile] = h.stream_monitor.quant_items[v].done_cycle - h.stream_monitor.quant_items[k].*item_start;
    std::printf(line, tile, static_cast<unsigned long long>(window[tile]));
  }
  return true;
}

// Target of one step, with a job queued behind it and one after that
Job& submit_step(Harness& h, std::vector<Job*>& jobs, const Shape& shape, const Shape& behind, const Shape& after,
                 const char* note) {
  Job& target = submit_abortable(h, shape, note);
  jobs.push_back(&target);
  jobs.push_back(&submit_abortable(h, behind, "queued behind"));
  jobs.push_back(&submit_abortable(h, after, "after it"));
  return target;
}

// Aborts the target at anchor + offset, prints the K and V items of the tile at the abort's write
// response and finishes the jobs. Returns the cycle of that response.
uint64_t abort_tile_at(Harness& h, Job& target, unsigned tile, long k, uint64_t anchor, uint64_t offset,
                       const char* label) {
  h.wait_for([&] { return h.cycle() >= anchor + offset; }, offset + 1);
  abort_job(h, target);
  const uint64_t now = h.cycle();
  const long v = find_item(h, target, kItemV, tile);
  std::printf("  tile %u, %llu cycles after its %s: K %s, V %s\n", tile, static_cast<unsigned long long>(now - anchor),
              label, item_state(h.stream_monitor.quant_items[k], now).c_str(),
              v < 0 ? "not taken" : item_state(h.stream_monitor.quant_items[v], now).c_str());
  finish_jobs(h, 2'000'000);
  return now;
}

// Jobs queued behind and after the target of a sweep step, taken in turn
const Shape kBehind[] = {{1, 128, 64, 128, 128}, {1, 64, 32, 128, 128}, {3, 64, 64, 64, 64}};
const Shape kAfter[] = {{1, 64, 32, 64, 128}, {1, 128, 128, 64, 64}};

// Aborts swept over the cycles in which one KV tile of a running job is quantized, from its K
// item's last landed beat to its V item's done, with a job queued behind it and another after that.
// The window of each tile comes from a run of the same shape without an abort, so the sweep follows
// the quantizer's latency wherever it moves. Each target shape is a test of its own, so that the
// two sweeps run side by side.
void sweep_quantizing(Harness& h, const Shape& shape) {
  start_sweep(h, 120);
  std::vector<Job*> jobs;
  constexpr unsigned kSteps = 6;

  uint64_t window[4] = {0, 0, 0, 0};
  const char* line = "  tile %u: %llu cycles from the K item landed to the V item's done\n";
  if (!time_tiles(h, jobs, shape, &QuantItem::ready_cycle, line, window)) return;

  unsigned held = 0;
  for (unsigned step = 0; step < kSteps; ++step) {
    const unsigned tile = 1 + step % 3;
    const uint64_t offset = window[tile] * step / (kSteps - 1) + h.random() % 32;
    Job& target = submit_step(h, jobs, shape, kBehind[step % 3], kAfter[step % 2],
                              "to be aborted while a KV tile quantizes");
    long k = -1;
    auto landed = [&] {
      k = find_item(h, target, kItemK, tile);
      return (k >= 0 && h.stream_monitor.quant_items[k].ready_cycle != UINT64_MAX) || target.done;
    };
    if (!h.wait_for(landed, 2'000'000) || target.done) {
      h.fail("the K item of tile " + std::to_string(tile) + " never landed before the job ended");
      finish_jobs(h, 2'000'000);
      continue;
    }
    const uint64_t anchor = h.stream_monitor.quant_items[k].ready_cycle;
    const uint64_t now = abort_tile_at(h, target, tile, k, anchor, offset, "K item landed");
    held += quantizing(h, target, now);
  }
  std::printf("  %u of %u aborts found an item of the job landed and without its done\n", held, kSteps);
  if (held == 0) h.fail("no abort of " + describe(shape) + " met an item in the quantizer");
  finish_test(h, jobs, 0);
}

void test_abort_quantizing(Harness& h) { sweep_quantizing(h, {1, 128, 64, 128, 320}); }

void test_abort_quantizing_d64(Harness& h) { sweep_quantizing(h, {2, 64, 32, 128, 320}); }

// Aborts while K or V staging fetches are partly landed, each with a job queued behind whose K and
// V items take the staging slots once the drain has released them. Read data is held at the memory
// over most of the aborts, so the slots stay partly filled through the drain. The aborted jobs' V is
// large, so a lane maximum kept from them would change the next V scales of that slot. Which item
// takes a slot first is the tile manager's choice, so rounds go on, six to ten of them, until a V
// item has twice taken a slot that a V item left partly landed.
void test_abort_half_landed(Harness& h) {
  start_sweep(h, 150);
  h.axi.config.read_bytes_per_cycle = 16;
  std::vector<Job*> jobs;
  struct Round {
    int kind;
    unsigned eighths;  // landed part of the item, 0 for one beat and 8 for all but one
    bool hold;
  };
  const Round rounds[] = {{kItemV, 0, true}, {kItemV, 2, true}, {kItemV, 4, true}, {kItemV, 8, true},
                          {kItemK, 4, true}, {kItemV, 0, false}, {kItemV, 6, true}, {kItemV, 1, true},
                          {kItemK, 0, true}, {kItemV, 4, false}};
  const Shape targets[] = {{1, 128, 64, 128, 192}, {2, 64, 32, 128, 192}, {1, 128, 32, 64, 192}};
  const Shape nexts[] = {{1, 128, 32, 64, 256}, {2, 64, 64, 128, 256}, {1, 128, 128, 128, 256}, {1, 64, 32, 64, 192}};
  const unsigned read_rate = h.axi.config.read_bytes_per_cycle;
  constexpr unsigned kWanted = 2;
  unsigned v_after_v = 0, rounds_run = 0;

  for (unsigned round = 0; round < std::size(rounds) && (v_after_v < kWanted || round < 6); ++round, ++rounds_run) {
    const Round& r = rounds[round];
    const Shape& shape = targets[round % 3];
    const Descriptor descriptor = prepare_job(h, shape, [&](const TensorLayout& l, Descriptor&) {
      h.fill_gaussian(l.v, shape.heads, shape.key_length, shape.head_dim, l.token_stride, l.kv_head_stride, 300.0, 40.0);
    });
    Job& target = submit_prepared(h, descriptor, describe(shape) + " with large V, to be aborted with a " +
                                                     (r.kind == kItemV ? "V" : "K") + " item partly landed");
    jobs.push_back(&target);
    Job& next = submit_abortable(h, nexts[round % 4], "queued behind");
    jobs.push_back(&next);

    // The job behind takes staging slots for the Q items of its first block first, one per query half
    // with valid rows, so the abort waits until it has, and the slots the drain releases then go to its
    // K and V items
    const unsigned q_items = (nexts[round % 4].query_length + 63) / 64;
    if (!h.wait_for([&] { return find_item(h, next, 0, q_items - 1) >= 0 || target.done; }, 2'000'000) || target.done) {
      h.fail("round " + std::to_string(round) + ": the job behind took no staging slot before the job ended");
      finish_jobs(h, 2'000'000);
      continue;
    }
    long item = -1;
    auto partly_landed = [&] {
      for (unsigned n = 0;; ++n) {
        const long index = find_item(h, target, r.kind, n);
        if (index < 0) return target.done;
        const QuantItem& q = h.stream_monitor.quant_items[index];
        const unsigned want = r.eighths == 0 ? 1 : r.eighths == 8 ? q.stage_beats - 1 : q.stage_beats * r.eighths / 8;
        if (q.landed >= want && q.landed < q.stage_beats) {
          item = index;
          return true;
        }
      }
    };
    if (!h.wait_for(partly_landed, 2'000'000) || item < 0) {
      std::printf("  round %u: every item of the job had landed in full, no abort\n", round);
      finish_jobs(h, 2'000'000);
      continue;
    }
    if (r.hold) {
      h.axi.config.read_bytes_per_cycle = 0;
      h.run(64);
    }
    abort_job(h, target);

    // Every item of the job that is partly landed at the abort leaves its staging slot so
    struct Partial {
      int slot;
      int kind;
    };
    std::vector<Partial> partials;
    const size_t first_after = h.stream_monitor.quant_items.size();
    for (const QuantItem& q : h.stream_monitor.quant_items) {
      if (q.job_sequence != target.sequence || q.landed == 0 || q.landed >= q.stage_beats) continue;
      std::printf("  %c item in staging slot %d: %u of %u beats landed at the abort\n", "QKV"[q.kind & 3], q.stage_slot,
                  q.landed, q.stage_beats);
      partials.push_back({q.stage_slot, q.kind});
    }
    if (r.hold) {
      h.run(300);
      h.axi.config.read_bytes_per_cycle = read_rate;
    }
    finish_jobs(h, 2'000'000);

    // The item that took each such slot first
    for (const Partial& partial : partials) {
      const auto& items = h.stream_monitor.quant_items;
      size_t index = first_after;
      while (index < items.size() && items[index].stage_slot != partial.slot) ++index;
      if (index == items.size()) {
        std::printf("  staging slot %d not used again in the round\n", partial.slot);
        continue;
      }
      const QuantItem& q = items[index];
      std::printf("  staging slot %d, left by a %c item, taken next by a %c item of %s\n", partial.slot,
                  "QKV"[partial.kind & 3], "QKV"[q.kind & 3], q.job_sequence == next.sequence ? "the job behind" : "another job");
      v_after_v += partial.kind == kItemV && q.kind == kItemV;
    }
  }
  std::printf("  %u rounds, %u staging slots left partly landed by a V item and taken next by a V item\n", rounds_run,
              v_after_v);
  if (v_after_v == 0) h.fail("no V item took a staging slot that a V item of an aborted job left partly landed");
  jobs.push_back(&submit_abortable(h, {1, 64, 32, 128, 128}, "after the last round"));
  finish_jobs(h, 2'000'000);
  finish_test(h, jobs, 0);
}

// Aborts swept over a KV tile from its K item's work to its V item's done, landing included, ten
// steps timed from a run without an abort. The job has five KV tiles, so the swept tiles 1 to 3 are
// never its last.
void test_abort_landing(Harness& h) {
  start_sweep(h, 120);
  std::vector<Job*> jobs;
  const Shape shape{1, 128, 64, 128, 320};
  constexpr unsigned kSteps = 10;

  uint64_t window[4] = {0, 0, 0, 0};
  const char* line = "  tile %u: K and V items from work to done in %llu cycles\n";
  if (!time_tiles(h, jobs, shape, &QuantItem::accept_cycle, line, window)) return;

  for (unsigned step = 0; step < kSteps; ++step) {
    const unsigned tile = 1 + step % 3;
    const uint64_t offset = window[tile] * step / (kSteps - 1);
    Job& target = submit_step(h, jobs, shape, kBehind[step % 3], kAfter[step % 2],
                              "to be aborted while a KV tile lands or quantizes");
    long k = -1;
    if (!h.wait_for([&] { return (k = find_item(h, target, kItemK, tile)) >= 0 || target.done; }, 2'000'000) || k < 0) {
      h.fail("the K item of tile " + std::to_string(tile) + " never reached the quantizer");
      finish_jobs(h, 2'000'000);
      continue;
    }
    const uint64_t anchor = h.stream_monitor.quant_items[k].accept_cycle;
    abort_tile_at(h, target, tile, k, anchor, offset, "K work");
  }
  finish_test(h, jobs, 0);
}

// HAND-OVERS IN A DRAIN
const DrainRecord* drain_of_job(const Harness& h, const Job& job) {
  for (const DrainRecord& drain : h.stream_monitor.drains) {
    if (drain.job_sequence == job.sequence) return &drain;
  }
  return nullptr;
}

// Adds of one job's hand-overs, in the order the slot port took them
std::vector<SlotAdd> adds_of(const Harness& h, const Job& job) {
  std::vector<SlotAdd> adds;
  for (const SlotAdd& add : h.stream_monitor.slot_adds) {
    if (add.job_sequence == job.sequence) adds.push_back(add);
  }
  return adds;
}

// Events of a KV tile's K and V items, and whether the tile's hand-over waits for them. The V item's
// work starts once its beats have landed and the K item is done, and the hand-over follows its done.
struct TileEvent {
  int kind;
  uint64_t QuantItem::*cycle;
  const char* name;
  bool limits;
};
const TileEvent kTileEvents[] = {{kItemK, &QuantItem::accept_cycle, "K work", false},
                                 {kItemK, &QuantItem::ready_cycle, "K landed", false},
                                 {kItemV, &QuantItem::accept_cycle, "V work", false},
                                 {kItemV, &QuantItem::ready_cycle, "V landed", true},
                                 {kItemK, &QuantItem::done_cycle, "K done", true},
                                 {kItemV, &QuantItem::done_cycle, "V done", true}};
constexpr size_t kEventCount = std::size(kTileEvents);

// Cycle of an event of one of the job's tiles, UINT64_MAX until it has happened
uint64_t event_cycle(const Harness& h, const Job& job, unsigned tile, const TileEvent& event) {
  const long index = find_item(h, job, event.kind, tile);
  return index < 0 ? UINT64_MAX : h.stream_monitor.quant_items[index].*event.cycle;
}

// Index among the job's adds of the hand-over of a KV tile: the first add on the tile's KV slot after
// the done of both of its items, or -1
long handover_of(const Harness& h, const Job& job, unsigned tile) {
  const long k = find_item(h, job, kItemK, tile);
  const long v = find_item(h, job, kItemV, tile);
  if (k < 0 || v < 0) return -1;
  const QuantItem& key = h.stream_monitor.quant_items[k];
  const uint64_t done = std::max(key.done_cycle, h.stream_monitor.quant_items[v].done_cycle);
  if (done == UINT64_MAX) return -1;
  const std::vector<SlotAdd> adds = adds_of(h, job);
  for (size_t index = 0; index < adds.size(); ++index) {
    if (adds[index].slot == key.dest_slot && adds[index].cycle > done) return static_cast<long>(index);
  }
  return -1;
}

// AIMED ABORTS
// An abort aimed so that the drain bit rises a chosen number of cycles after the slot count add of a
// tile's hand-over. The add is predicted as the latest of the events it waits for, each plus the fewest
// cycles seen from it to the add. A run without an abort gives the first such leads and every step
// lowers them where it saw fewer. The V item's done comes two cycles ahead of the add, too late for the
// write, so the abort goes out with the prompt register write once the K item's done and the V item's
// last beat have been seen. Each step measures the delay from the write to the drain bit for the next.
// Memory and register accesses make no random stalls here.
struct HandoverAim {
  Shape shape;
  Shape behind;
  unsigned tile = 0;
  size_t add_index = 0;
  int64_t lead[kEventCount] = {};  // fewest cycles seen from each event to the add
  int64_t abort_delay = 3;         // cycles from the edge that takes the write to the rise, first guess
};

void quiet_ports(Harness& h) {
  h.axil_stall_percent = 0;
  h.axi.config.ready_stall_percent = 0;
  h.axi.config.valid_stall_percent = 0;
  h.axi.config.latency_jitter = 0;
}

void print_leads(const Harness& h, const Job& job, unsigned tile, uint64_t add) {
  std::printf("   ");
  for (size_t e = 0; e < kEventCount; ++e) {
    std::printf("%s %s %lld", e ? "," : "", kTileEvents[e].name,
                static_cast<long long>(add) - static_cast<long long>(event_cycle(h, job, tile, kTileEvents[e])));
  }
  std::printf("\n");
}

bool time_handover(Harness& h, std::vector<Job*>& jobs, HandoverAim& aim) {
  Job& reference = submit_abortable(h, aim.shape, "reference for the aim");
  jobs.push_back(&reference);
  jobs.push_back(&submit_abortable(h, aim.behind, "queued behind"));
  finish_jobs(h, 2'000'000);
  const long index = handover_of(h, reference, aim.tile);
  if (index < 0) {
    h.fail("reference job has no hand-over of tile " + std::to_string(aim.tile));
    return false;
  }
  const std::vector<SlotAdd> adds = adds_of(h, reference);
  const SlotAdd& add = adds[index];
  aim.add_index = static_cast<size_t>(index);
  std::printf("  tile %u: add %ld of %zu (slot %d, count %u), cycles to it from\n", aim.tile, index, adds.size(),
              add.slot, add.count);
  print_leads(h, reference, aim.tile, add.cycle);
  for (size_t e = 0; e < kEventCount; ++e) {
    aim.lead[e] = static_cast<int64_t>(add.cycle) - static_cast<int64_t>(event_cycle(h, reference, aim.tile, kTileEvents[e]));
  }
  return true;
}

// Submits a target and a job behind it and aborts the target so that its drain bit rises offset + 1
// cycles after the aimed add. Returns whether the job had a drain, which is copied out.
bool aimed_abort(Harness& h, std::vector<Job*>& jobs, HandoverAim& aim, int offset, const char* note,
                 DrainRecord& drain) {
  Job& target = submit_abortable(h, aim.shape, note);
  jobs.push_back(&target);
  jobs.push_back(&submit_abortable(h, aim.behind, "queued behind"));

  // The write is taken at the earliest in the cycle after the last event is seen
  bool usable[kEventCount];
  for (size_t e = 0; e < kEventCount; ++e) usable[e] = kTileEvents[e].limits && aim.lead[e] + offset >= aim.abort_delay;
  int64_t predicted = 0;
  auto happened = [&] {
    predicted = 0;
    for (size_t e = 0; e < kEventCount; ++e) {
      if (!usable[e]) continue;
      const uint64_t at = event_cycle(h, target, aim.tile, kTileEvents[e]);
      if (at == UINT64_MAX) return target.done;
      predicted = std::max(predicted, static_cast<int64_t>(at) + aim.lead[e]);
    }
    return true;
  };
  if (!h.wait_for(happened, 2'000'000) || target.done) {
    h.fail("the items of tile " + std::to_string(aim.tile) + " were not all seen before the job ended");
    finish_jobs(h, 2'000'000);
    return false;
  }
  const int64_t planned = predicted + offset + 1 - aim.abort_delay;
  h.wait_for([&] { return static_cast<int64_t>(h.cycle()) >= planned; }, 1'000'000);
  target.must_abort = true;
  h.abort_prompt(target.ring_index);
  const uint64_t taken = h.reg_write_cycle;
  finish_jobs(h, 2'000'000);

  bool found = false;
  for (const DrainRecord& record : h.stream_monitor.drains) {
    if (record.job_sequence != target.sequence) continue;
    drain = record;
    found = true;
  }
  if (!found) {
    h.fail("no drain for the abort of a running job");
    return false;
  }
  aim.abort_delay = static_cast<int64_t>(drain.rise_cycle) - static_cast<int64_t>(taken);
  const std::vector<SlotAdd> adds = adds_of(h, target);
  char where[48] = "before the add";
  if (adds.size() > aim.add_index) {
    const uint64_t add = adds[aim.add_index].cycle;
    for (size_t e = 0; e < kEventCount; ++e) {
      const int64_t seen = static_cast<int64_t>(add) - static_cast<int64_t>(event_cycle(h, target, aim.tile, kTileEvents[e]));
      aim.lead[e] = std::min(aim.lead[e], seen);
    }
    std::snprintf(where, sizeof where, "%+lld cycles from the add",
                  static_cast<long long>(drain.rise_cycle) - static_cast<long long>(add));
  }
  std::printf("  aim %+d: add predicted at cycle %lld, write taken at %llu (%+lld from the plan), drain rose %lld "
              "cycles later, %s; %u posts pushed in it, %u job ends (%u pushed in it)\n",
              offset, static_cast<long long>(predicted), static_cast<unsigned long long>(taken),
              static_cast<long long>(taken) - static_cast<long long>(planned), static_cast<long long>(aim.abort_delay),
              where, drain.late_posts, drain.job_ends, drain.job_ends_pushed);
  if (adds.size() > aim.add_index) print_leads(h, target, aim.tile, adds[aim.add_index].cycle);
  return true;
}

// Aim offsets, the cycle after the add first
const int kAimOffsets[] = {0, -1, 1, 0, -2, 2, 0, -1, 1, 0, -3, 3};

// A drain that rises in the cycle after the add of a job's last hand-over, so the posts of that
// hand-over and the job-end marker behind them are pushed in the drain (Microarchitecture, Tile
// manager)
void test_abort_job_end(Harness& h) {
  start_sweep(h, 120);
  quiet_ports(h);
  std::vector<Job*> jobs;
  HandoverAim aim;
  aim.shape = {1, 128, 64, 512, 128};
  aim.behind = {1, 64, 32, 128, 128};
  aim.tile = (aim.shape.key_length + 63) / 64 - 1;
  if (!time_handover(h, jobs, aim)) return;
  unsigned reached = 0, late = 0;
  for (int offset : kAimOffsets) {
    DrainRecord drain;
    if (!aimed_abort(h, jobs, aim, offset, "to be aborted at its last hand-over", drain)) continue;
    late += drain.late_posts > 0;
    reached += drain.job_ends_pushed > 0;
  }
  std::printf("  %zu aims: %u drains had posts pushed in them, %u took a job-end marker pushed after they began\n",
              std::size(kAimOffsets), late, reached);
  if (!reached) h.fail("no drain took a job-end marker pushed after it began");
  finish_test(h, jobs, 0);
}

// A drain that rises in the cycle after the add of a hand-over in the middle of a job, so the
// committed hand-over pushes its posts in the drain and the cores drop them
void test_abort_handover_posts(Harness& h) {
  start_sweep(h, 120);
  quiet_ports(h);
  std::vector<Job*> jobs;
  HandoverAim aim;
  aim.shape = {1, 64, 32, 128, 512};
  aim.behind = {1, 128, 32, 128, 128};
  aim.tile = 3;
  if (!time_handover(h, jobs, aim)) return;
  unsigned reached = 0;
  uint64_t posts = 0;
  // W beats taken ahead of their AW move the add by a few cycles from the prediction, so the
  // offsets are swept up to three times, until a drain takes such posts after at least 8 aims.
  size_t aims = 0;
  for (; aims < 3 * std::size(kAimOffsets) && (aims < 8 || !reached); ++aims) {
    DrainRecord drain;
    if (!aimed_abort(h, jobs, aim, kAimOffsets[aims % std::size(kAimOffsets)], "to be aborted at a hand-over of tile 3",
                     drain)) {
      continue;
    }
    reached += drain.late_posts > 0;
    posts += drain.late_posts;
  }
  std::printf("  %zu aims: %u drains had a committed hand-over push its posts in them, %llu such posts in all\n",
              aims, reached, static_cast<unsigned long long>(posts));
  if (!reached) h.fail("no committed hand-over pushed its posts in a drain");
  finish_test(h, jobs, 0);
}

// A drain that rises while a hand-over's slot count add is offered and not yet taken, so the add is
// taken in the drain and its posts go on to the cores (Microarchitecture, Tile manager). The slot
// port keeps an add waiting only when another operation takes it, which dense jobs, whose hand-overs
// are hundreds of cycles apart, hardly meet. Windowed jobs whose window covers the grid hand over
// hits back to back once the first group has made every tile resident, so each round aborts such a
// job at a different point of its hits until a drain takes a waiting add.
void test_abort_handover(Harness& h) {
  start(h);
  use_window_key_sets(h);
  h.axil_stall_percent = 0;
  std::vector<Job*> jobs;
  constexpr unsigned kRounds = 8;
  unsigned reached = 0, rounds = 0;
  for (; rounds < kRounds && reached < 2; ++rounds) {
    Job& target = submit_window(h, 1, 128, 64, window_shape({8, 8, 16}, {2, 2}, {8, 8, 8}, {0, 0}),
                                "whole grid, to be aborted among its hits");
    jobs.push_back(&target);
    jobs.push_back(&submit_abortable(h, {1, 128, 64, 128, 128}, "queued behind"));
    if (!CIT_HAS_STA) continue;

    // The first group fetches all 16 tiles, and every later add is a hit's
    const size_t before = h.stream_monitor.slot_adds.size();
    auto hits = [&] { return adds_of(h, target).size() >= 20 + 6 * rounds || target.done; };
    if (!h.wait_for(hits, 2'000'000) || target.done) {
      h.fail("round " + std::to_string(rounds) + ": the windowed job ended before its hits");
      finish_jobs(h, 2'000'000);
      continue;
    }
    h.run(h.random() % 64);
    abort_job(h, target);
    finish_jobs(h, 2'000'000);
    unsigned waited = 0;
    for (size_t index = before; index < h.stream_monitor.slot_adds.size(); ++index) {
      waited += h.stream_monitor.slot_adds[index].waited > 0;
    }
    const DrainRecord* drain = drain_of_job(h, target);
    if (!drain) {
      h.fail("no drain for the abort of a running windowed job");
      continue;
    }
    std::printf("  round %u: %u adds of the round kept waiting by the slot port; the drain took %u adds offered "
                "before it, %u posts on counts raised before it, %u job ends (%u pushed in it)\n",
                rounds, waited, drain->committed_adds, drain->paid_posts, drain->job_ends, drain->job_ends_pushed);
    reached += drain->committed_adds > 0;
  }
  finish_jobs(h, 2'000'000);
  if (!CIT_HAS_STA) {
    for (Job* job : jobs) {
      if (job->descriptor.windowed() && job->record_status != kStatusInvalid) h.fail("windowed job did not complete invalid");
    }
    std::printf("  windowed jobs completed invalid without the windowing build, no drain\n");
    h.check_counters();
    return;
  }
  std::printf("  %u of %u rounds had a drain take a slot count add offered before it began\n", reached, rounds);
  if (!reached) h.fail("no drain took a slot count add offered before it began");
  finish_test(h, jobs, 0);
}

// TAG REUSE
// Quantizer items of a job taken before a cycle, the items of them done before it, and the job's tag
struct ItemCounts {
  unsigned taken = 0;
  unsigned done = 0;
  int tag = -1;
};

ItemCounts count_items(const Harness& h, const Job& job, uint64_t before) {
  ItemCounts counts;
  for (const QuantItem& item : h.stream_monitor.quant_items) {
    if (item.job_sequence != job.sequence || item.accept_cycle >= before) continue;
    ++counts.taken;
    counts.done += item.done_cycle < before;
    counts.tag = item.tag;
  }
  return counts;
}

// An aborted job's items as its drain left them. Items run in order, so the item that ran when the
// drain began is the job's oldest item without a done, if it had landed and every older item of any
// job was done by then or never. The quantizer finishes or abandons that item, and one that never
// has its done was abandoned. The case is reached when the next done after the drain is the first
// done of the next job on the tag, with the kind and slot of the abandoned item.
struct ReuseCase {
  unsigned done = 0;  // done by the cycle the drain bit rose
  unsigned open = 0;  // never done
  const QuantItem* abandoned = nullptr;
  const QuantItem* next_first = nullptr;  // first done of the next job on the tag
  bool quiet = false;                     // no other job's done between the rise and it
  bool reused = false;
};

void print_items(const Harness& h, const Job& job, uint64_t drain_rise) {
  for (const QuantItem& item : h.stream_monitor.quant_items) {
    if (item.job_sequence != job.sequence) continue;
    char done[48] = "no done";
    if (item.done_cycle != UINT64_MAX) {
      std::snprintf(done, sizeof done, "done at cycle %llu%s", static_cast<unsigned long long>(item.done_cycle),
                    item.done_cycle > drain_rise ? " in the drain" : "");
    }
    std::printf("    tag %d %c item to slot %d, taken at cycle %llu, %s\n", item.tag, "QKV"[item.kind & 3],
                item.dest_slot, static_cast<unsigned long long>(item.accept_cycle), done);
  }
}

ReuseCase reuse_case(const Harness& h, const Job& job) {
  ReuseCase result;
  const DrainRecord* drain = drain_of_job(h, job);
  if (!drain) return result;
  const uint64_t rise = drain->rise_cycle;
  const auto& items = h.stream_monitor.quant_items;
  int tag = -1;
  bool blocked = false;  // an older item was still to be done at the rise
  uint64_t next = UINT64_MAX;
  for (const QuantItem& item : items) {
    if (item.job_sequence == job.sequence) {
      tag = item.tag;
      result.done += item.done_cycle <= rise;
      result.open += item.done_cycle == UINT64_MAX;
      if (item.done_cycle == UINT64_MAX && !result.abandoned && !blocked && item.ready_cycle <= rise) {
        result.abandoned = &item;
      }
    } else if (tag >= 0 && item.tag == tag && item.job_sequence != UINT64_MAX && item.job_sequence > job.sequence) {
      next = std::min(next, item.job_sequence);
    }
    blocked |= item.accept_cycle < rise && item.done_cycle > rise && item.done_cycle != UINT64_MAX;
    blocked |= item.job_sequence == job.sequence && item.done_cycle == UINT64_MAX;
  }

  for (const QuantItem& item : items) {
    if (item.job_sequence != next || item.done_cycle == UINT64_MAX) continue;
    if (!result.next_first || item.done_cycle < result.next_first->done_cycle) result.next_first = &item;
  }
  if (!result.next_first) return result;
  result.quiet = true;
  for (const QuantItem& item : items) {
    result.quiet &= item.job_sequence == job.sequence || item.done_cycle <= rise ||
                    item.done_cycle >= result.next_first->done_cycle;
  }
  result.reused = result.abandoned && result.quiet && result.abandoned->kind == result.next_first->kind &&
                  result.abandoned->dest_slot == result.next_first->dest_slot;
  return result;
}

// A job still reads when it has reads outstanding or has taken no K item yet
bool still_reading(const Harness& h, const Job& job) {
  return job.pending_reads > 0 || find_item(h, job, kItemK, 0) < 0;
}

// Four dense jobs aborted while they read, one at a time, then a job that takes the first job's tag
// again. The first is aborted at its first quantizer done with three more items taken, so its drain
// abandons the item behind that done, and the new job's first done has the kind and slot of it.
void test_abort_tag_reuse(Harness& h) {
  start(h, 1);
  std::vector<Job*> jobs;
  bool reading = true;

  Job& first = submit_abortable(h, {1, 64, 64, 132, 65}, "to be aborted at its first quantizer done");
  jobs.push_back(&first);
  auto first_done = [&] {
    const ItemCounts counts = count_items(h, first, h.cycle() + 1);
    return (counts.taken >= 4 && counts.done >= 1) || first.done;
  };
  if (!h.wait_for(first_done, 2'000'000) || first.done) {
    h.fail("the first job ended before four of its items were taken and one was done");
  } else {
    // The prompt write is taken at the next edge, so the drain rises a few cycles after the done
    const ItemCounts counts = count_items(h, first, h.cycle() + 1);
    std::printf("  abort ring index %u at cycle %llu, %llu cycles after the job's first read, %u of %u items done, "
                "%u reads outstanding, %s\n",
                first.ring_index, static_cast<unsigned long long>(h.cycle()),
                static_cast<unsigned long long>(h.cycle() - first.first_data_read_cycle), counts.done, counts.taken,
                first.pending_reads, find_item(h, first, kItemK, 0) < 0 ? "no K item taken" : "K items taken");
    reading &= still_reading(h, first);
    first.must_abort = true;
    h.abort_prompt(first.ring_index);
  }

  const Shape middle[] = {{1, 128, 64, 256, 256}, {2, 64, 32, 128, 192}, {1, 128, 128, 192, 128}};
  for (const Shape& shape : middle) {
    Job& job = submit_abortable(h, shape, "to be aborted while it reads");
    jobs.push_back(&job);
    auto busy = [&] { return (count_items(h, job, h.cycle() + 1).taken >= 2 && job.pending_reads > 0) || job.done; };
    if (!h.wait_for(busy, 2'000'000) || job.done) {
      h.fail(job_name(job) + " ended before it had two items taken and reads outstanding");
      continue;
    }
    reading &= still_reading(h, job);
    abort_job(h, job);
  }

  Job& reuse = submit_abortable(h, {1, 128, 64, 64, 80}, "expected on the first job's tag");
  jobs.push_back(&reuse);
  finish_jobs(h, 2'000'000);

  // The case: four drains, the first after a done with the next item abandoned, and the fifth job's
  // first done on the same tag, with that item's kind and slot, as the next done after the drain
  std::printf("  job tags:");
  for (const Job* job : jobs) std::printf(" %d", count_items(h, *job, UINT64_MAX).tag);
  std::printf("\n");
  const DrainRecord* first_drain = drain_of_job(h, first);
  const uint64_t rise = first_drain ? first_drain->rise_cycle : UINT64_MAX;
  std::printf("  items of the first job, drain at cycle %llu:\n", static_cast<unsigned long long>(rise));
  print_items(h, first, rise);
  std::printf("  items of the job on the reused tag, first read at cycle %llu:\n",
              static_cast<unsigned long long>(reuse.first_data_read_cycle));
  print_items(h, reuse, UINT64_MAX);
  const ReuseCase reached = reuse_case(h, first);
  if (!reading) h.fail("an aborted job had all of its reads done at its abort");
  for (size_t index = 0; index < 4; ++index) {
    if (!drain_of_job(h, *jobs[index])) h.fail("no drain for the abort of " + job_name(*jobs[index]));
  }
  if (count_items(h, reuse, UINT64_MAX).tag != count_items(h, first, UINT64_MAX).tag) {
    h.fail("the fifth job did not take the first job's tag");
  }
  if (!reached.done || !reached.abandoned) {
    h.fail("the first job's drain began with " + std::to_string(reached.done) + " items done and " +
           (reached.abandoned ? "one" : "none") + " running, expected both");
  } else {
    std::printf("  item abandoned by the drain: %c to slot %d, taken at cycle %llu\n", "QKV"[reached.abandoned->kind & 3],
                reached.abandoned->dest_slot, static_cast<unsigned long long>(reached.abandoned->accept_cycle));
  }
  if (!reached.quiet) h.fail("another job's done came between the first job's drain and the first done on its tag");
  if (!reached.reused) h.fail("the first done of the job on the reused tag differs from the abandoned item");
  finish_test(h, jobs, 0);
}

// Rounds of random dense jobs with random stalls. Each round starts four jobs on an idle block, so
// the tags come round, and aborts some of them while they run, the first after its first quantizer
// done. In a mixed round each of the other three is aborted or not, after a random count of its
// dones. In a quick round all three are aborted as soon as they have an item, before any done, so
// the next done is that of a job on a drained tag. Once every drain has ended, one to four jobs
// take those tags again, the first of them on an idle block, as the first job of the round was.
void test_abort_tag_reuse_random(Harness& h) {
  start(h, 3);
  std::vector<Job*> jobs;
  std::vector<Job*> aborted;
  auto pick = [&](unsigned count) { return static_cast<unsigned>(h.random() % count); };
  auto random_shape = [&] {
    return Shape{1 + pick(3), pick(2) ? 128 : 64, 32 << pick(3), 64 + pick(200), 64 + pick(260)};
  };
  constexpr unsigned kRounds = 8;

  for (unsigned round = 0; round < kRounds; ++round) {
    h.axi.config.read_latency = 20 + pick(280);
    h.axi.config.write_latency = 20 + pick(280);
    h.axi.config.read_bytes_per_cycle = 8 << pick(3);
    h.axi.config.ready_stall_percent = pick(30);
    h.axi.config.valid_stall_percent = pick(30);
    const bool quick = pick(2);
    std::printf("  round %u, %s\n", round, quick ? "quick" : "mixed");
    std::vector<std::pair<Job*, unsigned>> targets;  // job and the dones to wait for
    for (unsigned index = 0; index < 4; ++index) {
      const bool target = index == 0 || quick || pick(2);
      Job& job = submit_abortable(h, random_shape(), target ? "to be aborted" : "");
      jobs.push_back(&job);
      if (target) targets.push_back({&job, index == 0 ? 1 : quick ? 0 : pick(4)});
    }

    // Most aborts follow a done of the job by a few cycles, while the item behind it runs
    for (auto [target, dones] : targets) {
      auto aim = [&] {
        const ItemCounts counts = count_items(h, *target, h.cycle() + 1);
        return (counts.done >= dones && counts.taken > counts.done) || target->done;
      };
      h.wait_for(aim, 5'000'000);
      if (!target->done) h.run(quick || pick(4) ? pick(16) : pick(400));
      if (target->done) {
        std::printf("  %s ended before its abort, aimed after %u dones\n", job_name(*target).c_str(), dones);
        continue;
      }

      // A job with reads outstanding or no output written cannot complete within the write
      const bool must = target->pending_reads > 0 || target->bytes_written == 0;
      const ItemCounts counts = count_items(h, *target, h.cycle() + 1);
      std::printf("  %s: %u of %u items done\n", job_name(*target).c_str(), counts.done, counts.taken);
      abort_job(h, *target, must);
      aborted.push_back(target);
    }
    finish_jobs(h, 20'000'000);

    const unsigned count = 1 + pick(4);
    for (unsigned index = 0; index < count; ++index) jobs.push_back(&submit_abortable(h, random_shape(), "on a drained tag"));
    finish_jobs(h, 20'000'000);
  }

  unsigned drained = 0, abandoned = 0, reached = 0;
  for (const Job* job : aborted) {
    if (!drain_of_job(h, *job)) continue;
    ++drained;
    const ReuseCase result = reuse_case(h, *job);
    abandoned += result.abandoned != nullptr;
    reached += result.reused;
  }
  std::printf("  %zu aborts, %u drains, %u abandoned a running item, %u of those with the next done the first of a "
              "job on the tag and of that item's kind and slot\n",
              aborted.size(), drained, abandoned, reached);
  if (!reached) h.fail("no drain had its next done from a job on the tag with the abandoned item's kind and slot");
  finish_test(h, jobs, 0);
}

}  // namespace

void add_abort_tests(TestMap& tests) {
  tests["abort_inflight"] = test_abort_inflight;
  tests["abort_queue"] = test_abort_queue;
  tests["abort_start"] = test_abort_start;
  tests["abort_race"] = test_abort_race;
  tests["abort_fence"] = test_abort_fence;
  tests["abort_reset"] = test_abort_reset;
  tests["abort_window"] = test_abort_window;
  tests["abort_edges"] = test_abort_edges;
  tests["abort_quantizing"] = test_abort_quantizing;
  tests["abort_quantizing_d64"] = test_abort_quantizing_d64;
  tests["abort_half_landed"] = test_abort_half_landed;
  tests["abort_landing"] = test_abort_landing;
  tests["abort_job_end"] = test_abort_job_end;
  tests["abort_handover"] = test_abort_handover;
  tests["abort_handover_posts"] = test_abort_handover_posts;
  tests["abort_tag_reuse"] = test_abort_tag_reuse;
  tests["abort_tag_reuse_random"] = test_abort_tag_reuse_random;
}

}  // namespace cit
