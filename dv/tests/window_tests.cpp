#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>
#include <unistd.h>

#include "top_common.h"

namespace cit {

namespace {

struct WindowCase {
  unsigned heads;
  int head_dim;
  int group;
  WindowShape shape;
};

WindowShape window_shape(std::array<unsigned, 3> grid, std::array<unsigned, 2> tile_log2,
                         std::array<unsigned, 3> window, std::array<unsigned, 2> group_log2) {
  WindowShape shape;
  shape.grid = grid;
  shape.tile_log2 = {tile_log2[0], tile_log2[1], 6 - tile_log2[0] - tile_log2[1]};
  shape.window = window;
  shape.group_log2 = {group_log2[0], group_log2[1], 3 - group_log2[0] - group_log2[1]};
  return shape;
}

std::string describe_window(const WindowCase& c) {
  const WindowShape& s = c.shape;
  char text[200];
  std::snprintf(text, sizeof text,
                "H=%u d=%d g=%d grid %ux%ux%u tile %ux%ux%u window %ux%ux%u group %ux%ux%u", c.heads,
                c.head_dim, c.group, s.grid[0], s.grid[1], s.grid[2], 1u << s.tile_log2[0],
                1u << s.tile_log2[1], 1u << s.tile_log2[2], s.window[0], s.window[1], s.window[2],
                1u << s.group_log2[0], 1u << s.group_log2[1], 1u << s.group_log2[2]);
  return text;
}

// The model's key set of every query token, summed per KV tile of its window
ExpectedKeys model_keys(const Job& job) {
  ExpectedKeys expected;
  expected.source = "model";
  const WindowGeometry geometry = window_geometry(job.descriptor);
  const unsigned tokens = geometry.token_count();
  const unsigned tiles = geometry.tile_count();
  std::vector<uint32_t> tile_keys(tiles);
  std::vector<uint64_t> tile_hash(tiles);
  for (unsigned tile = 0; tile < tiles; ++tile) {
    for (unsigned token : geometry.tile_tokens(tile)) {
      ++tile_keys[tile];
      tile_hash[tile] += key_hash(token);
    }
  }
  expected.keys.assign(tokens, 0);
  expected.hash.assign(tokens, 0);
  std::vector<uint8_t> covered(tokens, 0);
  for (unsigned tile = 0; tile < tiles; ++tile) {
    uint32_t keys = 0;
    uint64_t hash = 0;
    for (unsigned kv : window_kv_tiles(geometry, tile)) {
      keys += tile_keys[kv];
      hash += tile_hash[kv];
    }
    for (unsigned token : geometry.tile_tokens(tile)) {
      expected.keys[token] = keys;
      expected.hash[token] = hash;
      ++covered[token];
    }
  }
  expected.valid = std::all_of(covered.begin(), covered.end(), [](uint8_t count) { return count == 1; });
  if (!expected.valid) expected.source = "model tiles do not cover every token once";

  // The per-token form of the model must agree where it is small enough to list
  if (expected.valid && static_cast<uint64_t>(tokens) * tokens <= (uint64_t(1) << 24)) {
    const auto sets = window_key_sets(geometry);
    for (unsigned token = 0; token < tokens && expected.valid; ++token) {
      uint64_t hash = 0;
      for (unsigned key : sets[token]) hash += key_hash(key);
      if (sets[token].size() != expected.keys[token] || hash != expected.hash[token]) {
        expected.valid = false;
        expected.source = "model key sets disagree with its window tiles at token " + std::to_string(token);
      }
    }
  }
  return expected;
}

// Every windowed job is also compared with the NumPy key sets when the script is reachable
ExpectedKeys checked_keys(Harness& h, const Job& job);

Job& submit_window(Harness& h, const WindowCase& c, bool int8_out = false, bool fence = false) {
  const unsigned tokens = c.shape.grid[0] * c.shape.grid[1] * c.shape.grid[2];
  TensorLayout layout = h.allocate(c.heads, c.head_dim, tokens, tokens);
  h.fill_gaussian(layout.q, c.heads, tokens, c.head_dim, layout.token_stride, layout.q_head_stride, 1.5, 0.2);
  h.fill_gaussian(layout.k, c.heads, tokens, c.head_dim, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
  h.fill_gaussian(layout.v, c.heads, tokens, c.head_dim, layout.token_stride, layout.kv_head_stride, 1.0, 0.1);
  Descriptor descriptor = h.windowed_descriptor(layout, c.heads, c.head_dim, c.group, c.shape);
  descriptor.set_int8_output(int8_out);
  if (fence) descriptor.word[0] |= 1;
  std::printf("  submit windowed %s%s%s\n", describe_window(c).c_str(), int8_out ? " INT8" : "",
              fence ? " fence" : "");
  Job& job = h.submit(descriptor);
  // Without the windowing build every windowed job is invalid, which the caller checks.
  if (job.expected.status == kStatusOk) {
    prepare_window_keys(h, job);
  } else if (CIT_HAS_STA) {
    h.fail("model rejects windowed job: " + job.expected.invalid_reason);
  }
  return job;
}

void window_setup(Harness& h) { use_window_key_sets(h); }

void finish_window(Harness& h, uint64_t limit) {
  finish_jobs(h, limit);
  expect_clean_errors(h, 0);
  h.check_counters();
  std::printf("[keys] %llu jobs, %llu query rows with their key sets checked\n",
              static_cast<unsigned long long>(h.stream_monitor.checked_jobs),
              static_cast<unsigned long long>(h.stream_monitor.checked_queries));
  if (h.stream_monitor.present && h.stream_monitor.checked_jobs == 0) h.fail("no key set was checked");
}

// NUMPY KEY SETS
// window_keysets.py writes one bit row per query token: bit k is set when the token attends to key k
ExpectedKeys numpy_keys(const Job& job) {
  ExpectedKeys expected;
  expected.source = "numpy";
  const char* python = std::getenv("CIT_PYTHON");
  const char* scripts = std::getenv("CIT_SCRIPTS");
  if (!python || !scripts) {
    expected.source = "NumPy key sets not checked: CIT_PYTHON or CIT_SCRIPTS is not set";
    return expected;
  }
  const Descriptor& d = job.descriptor;
  // Tests run in parallel in one folder, so the file name carries the process id
  const std::string path =
      "keysets_" + std::to_string(getpid()) + "_" + std::to_string(job.sequence) + ".bin";
  char command[700];
  std::snprintf(command, sizeof command, "%s %s/window_keysets.py --shape %u %u %u %u %u %u %u %u %u --out %s",
                python, scripts, d.grid_t(), d.grid_h(), d.grid_w(), 1u << d.tile_log2_t(),
                1u << d.tile_log2_h(), 1u << d.tile_log2_w(), d.window_t(), d.window_h(), d.window_w(),
                path.c_str());
  const int status = std::system(command);
  FILE* file = status == 0 ? std::fopen(path.c_str(), "rb") : nullptr;
  if (!file) {
    expected.source = "NumPy key sets not checked: window_keysets.py exit " + std::to_string(status);
    return expected;
  }
  char magic[8] = {};
  uint32_t tokens = 0;
  const bool header = std::fread(magic, 1, 8, file) == 8 && std::fread(&tokens, 4, 1, file) == 1 &&
                      std::string(magic, 8) == "CITKEYS1" && tokens == d.grid_tokens();
  const size_t row_bytes = (tokens + 7) / 8;
  std::vector<uint8_t> row(row_bytes);
  std::vector<uint64_t> hashes(tokens);
  for (uint32_t key = 0; key < tokens; ++key) hashes[key] = key_hash(key);
  expected.keys.assign(tokens, 0);
  expected.hash.assign(tokens, 0);
  bool complete = header;
  for (uint32_t token = 0; complete && token < tokens; ++token) {
    if (std::fread(row.data(), 1, row_bytes, file) != row_bytes) {
      complete = false;
      break;
    }
    for (size_t byte = 0; byte < row_bytes; ++byte) {
      for (unsigned bit = 0; row[byte] >> bit; ++bit) {
        if (!((row[byte] >> bit) & 1)) continue;
        const size_t key = 8 * byte + bit;
        if (key >= tokens) {
          complete = false;
          break;
        }
        ++expected.keys[token];
        expected.hash[token] += hashes[key];
      }
    }
  }
  std::fclose(file);
  std::remove(path.c_str());
  expected.valid = complete;
  if (!complete) expected.source = "NumPy key set file " + path + " is malformed";
  return expected;
}

ExpectedKeys checked_keys(Harness& h, const Job& job) {
  ExpectedKeys model = model_keys(job);
  ExpectedKeys numpy = numpy_keys(job);
  if (!numpy.valid) {
    h.fail(numpy.source);
    return model;
  }
  if (model.valid && (model.keys != numpy.keys || model.hash != numpy.hash)) {
    unsigned token = 0;
    while (token < model.keys.size() && model.keys[token] == numpy.keys[token] && model.hash[token] == numpy.hash[token]) {
      ++token;
    }
    h.fail("model and NumPy key sets differ, first at query token " + std::to_string(token) + " (" +
           std::to_string(model.keys[token]) + " and " + std::to_string(numpy.keys[token]) + " keys)");
  }
  model.source = "model and numpy";
  return model;
}

// TESTS

// One job per tile shape family, windows of 1 and 8 tiles, partial tiles and several group shapes
void test_window_tiles(Harness& h) {
  start(h);
  window_setup(h);
  const WindowCase cases[] = {
      {1, 128, 64, window_shape({4, 16, 16}, {0, 3}, {1, 1, 1}, {1, 1})},    // (1,8,8), window 1
      {1, 128, 32, window_shape({5, 12, 20}, {1, 2}, {2, 2, 2}, {0, 1})},    // (2,4,8), partial T, W
      {1, 128, 128, window_shape({8, 12, 8}, {2, 2}, {2, 8, 1}, {1, 2})},    // (4,4,4), H window 8
      {1, 128, 64, window_shape({16, 16, 3}, {3, 3}, {1, 1, 8}, {0, 0})},    // (8,8,1), W window 8
      {1, 128, 32, window_shape({100, 2, 3}, {6, 0}, {8, 1, 1}, {3, 0})},    // (64,1,1), partial T
  };
  for (const WindowCase& c : cases) submit_window(h, c);
  finish_window(h, 20'000'000);
}

// Window (2,4,4) of (4,4,4) tiles: Sliding and Edge tiles in W, clamped windows in T and H
void test_window_244(Harness& h) {
  start(h);
  window_setup(h);
  WindowCase c{1, 128, 64, window_shape({8, 16, 20}, {2, 2}, {2, 4, 4}, {0, 1})};
  Descriptor probe;
  probe.set_windowed(c.heads, c.head_dim, c.group, c.shape);
  const MinimumBytes minimum = minimum_bytes(probe);
  const auto& best = minimum.members[minimum.best].group_log2;
  c.shape.group_log2 = {best[0], best[1], best[2]};
  submit_window(h, c);
  finish_window(h, 30'000'000);
}

// Partial tiles in every dimension and grids smaller than the window
void test_window_edges(Harness& h) {
  start(h);
  window_setup(h);
  const WindowCase cases[] = {
      {1, 128, 64, window_shape({5, 10, 20}, {1, 2}, {2, 4, 4}, {1, 1})},    // 3x3x3 tiles, all partial
      {1, 128, 32, window_shape({3, 9, 10}, {0, 3}, {8, 8, 8}, {0, 3})},     // 3x2x2 tiles, window above grid
      {1, 128, 128, window_shape({7, 7, 9}, {2, 2}, {1, 2, 3}, {2, 0})},     // 2x2x3 tiles, all partial
      {2, 128, 64, window_shape({2, 5, 40}, {0, 0}, {1, 3, 1}, {0, 0})},     // (1,1,64) tiles, partial W
  };
  for (const WindowCase& c : cases) submit_window(h, c);
  finish_window(h, 20'000'000);
}

// d = 64 with an odd head count, each group size
void test_window_d64(Harness& h) {
  start(h);
  window_setup(h);
  const WindowCase cases[] = {
      {3, 64, 32, window_shape({8, 8, 12}, {2, 2}, {2, 2, 2}, {1, 1})},
      {3, 64, 64, window_shape({4, 12, 16}, {1, 2}, {1, 3, 2}, {0, 2})},
      {1, 64, 128, window_shape({6, 8, 16}, {0, 3}, {3, 1, 2}, {2, 1})},
  };
  for (const WindowCase& c : cases) submit_window(h, c);
  finish_window(h, 20'000'000);
}

// Windowed and dense jobs with fences in one ring, under latency, bandwidth caps and stalls
void test_window_mixed(Harness& h) {
  start(h, 3);
  window_setup(h);
  h.axi.config.read_latency = 150;
  h.axi.config.write_latency = 100;
  h.axi.config.latency_jitter = 120;
  h.axi.config.read_bytes_per_cycle = 16;
  h.axi.config.write_bytes_per_cycle = 8;
  h.axi.config.ready_stall_percent = 25;
  h.axi.config.valid_stall_percent = 25;
  submit_window(h, {1, 128, 64, window_shape({8, 8, 16}, {2, 2}, {2, 2, 2}, {1, 1})});
  submit_shape(h, {2, 64, 32, 200, 150});
  submit_window(h, {2, 64, 128, window_shape({4, 8, 8}, {1, 2}, {2, 1, 1}, {1, 0})}, false, true);
  submit_shape(h, {1, 128, 64, 130, 300});
  submit_window(h, {1, 128, 32, window_shape({3, 16, 16}, {0, 3}, {2, 2, 2}, {0, 0})});
  {
    Descriptor fenced = descriptor_of(h, make_tensors(h, {1, 128, 128, 256, 64}));
    fenced.word[0] |= 1;
    std::printf("  submit H=1 d=128 g=128 Lq=256 Lk=64 fence\n");
    h.submit(fenced);
  }
  submit_window(h, {1, 64, 64, window_shape({8, 4, 8}, {2, 1}, {1, 2, 3}, {0, 1})});
  finish_window(h, 30'000'000);
}

// A window that covers the whole grid of 32 tiles, two more than the KV slots
void test_window_whole(Harness& h) {
  start(h);
  window_setup(h);
  h.watchdog_job_cycles = 1'500'000;
  WindowCase c{1, 128, 64, window_shape({8, 16, 16}, {2, 2}, {8, 8, 8}, {1, 1})};
  if (const char* value = std::getenv("CIT_WHOLE_GRID")) {
    // The full-size case: 32x32x32 tokens, 512 tiles
    if (std::atoi(value)) c.shape.grid = {32, 32, 32};
    h.watchdog_job_cycles = 400'000'000;
  }
  submit_window(h, c);
  finish_window(h, h.watchdog_job_cycles + 1000);
}

// KV SLOT USE
// Without the windowing build every windowed job completes invalid, and a test checks only that.
bool windowed_built(Harness& h, const std::vector<Job*>& jobs) {
  if (CIT_HAS_STA) return true;
  for (const Job* job : jobs) {
    if (!job->descriptor.windowed()) continue;
    if (job->record_status != kStatusInvalid) h.fail("windowed job without the windowing build did not complete invalid");
    if (job->first_data_read_cycle != UINT64_MAX || job->bytes_written) h.fail("windowed job without the windowing build moved data");
  }
  std::printf("  windowed jobs completed invalid without the windowing build\n");
  return false;
}

void report_slots(const Harness& h) {
  const StreamMonitor& m = h.stream_monitor;
  std::printf("[slots] %u of %u KV slots held at most, %u held or unread, %llu released before the end of their unit, "
              "%llu adds on a KV slot whose earlier posts were not all read, at most %u posts of one slot unread, %llu of %zu adds kept "
              "waiting by the slot port, %llu tiles fetched again (%llu while the earlier copy had posts queued)\n",
              m.kv_slots_held_peak, kNumKvSlots, m.kv_slots_busy_peak, static_cast<unsigned long long>(m.kv_unit_releases),
              static_cast<unsigned long long>(m.adds_on_unread_slots), m.unread_posts_peak,
              static_cast<unsigned long long>(m.adds_waited), m.slot_adds.size(),
              static_cast<unsigned long long>(m.kv_refetches), static_cast<unsigned long long>(m.refetches_while_posted));
}

// Hits on tiles whose earlier posts are not yet read, on lines of (1,8,8) tiles along T. With windows
// of 2 and 3 tiles and groups of 8 query tiles, the last tiles of one group's box open the next
// group's box one or two visits later, but the cores have read them by then, because the next
// group's query blocks are quantized first. With windows of 5 and 6 tiles and groups clipped to 4
// query tiles, consecutive boxes share 5 to 7 tiles, each served to both halves of two cores, so the
// hits run ahead of the cores. A shared tile is posted to at most two cores per group, so a hit fits
// beside two earlier posts in the slot count.
void test_window_queued_hits(Harness& h) {
  start(h);
  window_setup(h);
  std::vector<Job*> jobs;
  jobs.push_back(&submit_window(h, {1, 128, 64, window_shape({24, 8, 8}, {0, 3}, {2, 1, 1}, {3, 0})}));
  jobs.push_back(&submit_window(h, {2, 64, 32, window_shape({16, 8, 8}, {0, 3}, {3, 1, 1}, {3, 0})}));
  jobs.push_back(&submit_window(h, {1, 128, 64, window_shape({16, 8, 8}, {0, 3}, {6, 1, 1}, {2, 1})}));
  jobs.push_back(&submit_window(h, {2, 64, 32, window_shape({16, 8, 8}, {0, 3}, {5, 1, 1}, {2, 1})}));
  finish_jobs(h, 2'000'000);
  if (!windowed_built(h, jobs)) return;
  finish_window(h, 1000);
  report_slots(h);
  if (h.stream_monitor.present && h.stream_monitor.adds_on_unread_slots == 0) {
    h.fail("no resident tile was hit while its earlier posts were unread");
  }
}

// Reuse beyond the residency: 3x3x6 tiles of (4,4,4) with a window of (2,2,2), so a group's union
// box is 24 tiles and the misses over the groups fill every residency entry. Optimal replacement then
// evicts tiles that a later group visits again, and the misses after an eviction take the KV reserve
// while the cores still read the victims.
void test_window_reuse(Harness& h) {
  start(h);
  window_setup(h);
  std::vector<Job*> jobs;
  WindowCase c{1, 128, 64, window_shape({12, 12, 24}, {2, 2}, {2, 2, 2}, {0, 0})};
  Descriptor probe;
  probe.set_windowed(c.heads, c.head_dim, c.group, c.shape);
  const MinimumBytes minimum = minimum_bytes(probe);
  const MemberBytes& best = minimum.members[minimum.best];
  c.shape.group_log2 = {best.group_log2[0], best.group_log2[1], best.group_log2[2]};
  std::printf("  model: %llu KV misses per unit over %u tiles with %u slots\n",
              static_cast<unsigned long long>(best.kv_misses), window_geometry(probe).tile_count(), kNumKvSlots);
  jobs.push_back(&submit_window(h, c));
  finish_jobs(h, 3'000'000);
  if (!windowed_built(h, jobs)) return;
  finish_window(h, 1000);
  report_slots(h);
  const StreamMonitor& m = h.stream_monitor;
  if (m.present) {
    // A tile fetched again was evicted while still in use, which a miss does only when no residency
    // entry is free
    if (m.kv_refetches == 0) h.fail("no evicted tile was fetched again, so the residency never held every entry");
    if (m.kv_slots_busy_peak != kNumKvSlots) h.fail("the KV reserve was never taken: no cycle had every KV slot held or unread");
  }
}

// A window that covers the whole grid: 2x2x4 tiles of (4,4,4), the last T tile half full, and a
// window of (8,8,8), so every group visits all 16 tiles and every visit after the first group is a
// hit, so the tile manager runs ahead of the cores on hits.
void test_window_cover(Harness& h) {
  start(h);
  window_setup(h);
  std::vector<Job*> jobs;
  jobs.push_back(&submit_window(h, {1, 128, 64, window_shape({6, 8, 16}, {2, 2}, {8, 8, 8}, {0, 0})}));
  jobs.push_back(&submit_window(h, {2, 64, 32, window_shape({5, 8, 8}, {1, 3}, {8, 8, 8}, {1, 0})}));
  finish_jobs(h, 3'000'000);
  if (!windowed_built(h, jobs)) return;
  finish_window(h, 1000);
  report_slots(h);
}

// Aborts of a windowed job with KV fetches in flight: one while the residency still fills, one once
// every residency entry has been held and misses evict, each followed by a windowed and a dense job
void test_window_abort_misses(Harness& h) {
  start(h);
  window_setup(h);
  h.axi.config.read_latency = 250;
  std::vector<Job*> jobs;
  const WindowShape shape = window_shape({12, 12, 24}, {2, 2}, {2, 2, 2}, {0, 0});
  for (unsigned round = 0; round < 2; ++round) {
    const TensorLayout layout = h.allocate(1, 128, 12 * 12 * 24, 12 * 12 * 24);
    h.fill_gaussian(layout.q, 1, 12 * 12 * 24, 128, layout.token_stride, layout.q_head_stride, 1.5, 0.2);
    h.fill_gaussian(layout.k, 1, 12 * 12 * 24, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
    h.fill_gaussian(layout.v, 1, 12 * 12 * 24, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.1);
    const Descriptor descriptor = h.windowed_descriptor(layout, 1, 128, 64, shape);
    h.fill_output(descriptor, 0x5A);
    std::printf("  submit windowed 12x12x24 tokens, (4,4,4) tiles, window (2,2,2), to be aborted\n");
    Job& target = h.submit(descriptor);
    jobs.push_back(&target);
    if (!CIT_HAS_STA) continue;
    prepare_window_keys(h, target);

    // KV items of the job taken by the quantizer and without their done, and a read of the job outstanding
    auto misses_in_flight = [&] {
      unsigned open = 0;
      for (const QuantItem& item : h.stream_monitor.quant_items) {
        open += item.job_sequence == target.sequence && item.kind != 0 && item.done_cycle == UINT64_MAX;
      }
      return open > 0 && target.pending_reads > 0;
    };
    // Tiles of the job fetched again. Each was evicted while still in use, which a miss does only
    // when every residency entry is held.
    const uint64_t refetches_before = h.stream_monitor.kv_refetches;
    auto refetches = [&] { return h.stream_monitor.kv_refetches - refetches_before; };
    auto ready = [&] {
      if (target.done) return true;
      if (round == 0) return target.last_tile_posts >= 4 && misses_in_flight();
      return refetches() > 0 && misses_in_flight();
    };
    if (!h.wait_for(ready, 3'000'000) || target.done) {
      h.fail("round " + std::to_string(round) + ": the job ended before the abort point");
      continue;
    }
    if (round == 0 && refetches() > 0) h.fail("round 0: a tile was fetched again before the abort point");
    unsigned open = 0;
    for (const QuantItem& item : h.stream_monitor.quant_items) {
      open += item.job_sequence == target.sequence && item.kind != 0 && item.done_cycle == UINT64_MAX;
    }
    std::printf("  abort at cycle %llu with %u KV items in the quantizer or landing, %u reads of the job outstanding, "
                "%u KV slots held, %u held or unread, %llu tiles of the job fetched again\n",
                static_cast<unsigned long long>(h.cycle()), open, target.pending_reads, h.stream_monitor.kv_slots_held,
                h.stream_monitor.kv_slots_busy, static_cast<unsigned long long>(refetches()));
    target.must_abort = true;
    h.abort(target.ring_index);
    jobs.push_back(&submit_window(h, {1, 128, 32, window_shape({4, 8, 16}, {1, 2}, {2, 1, 2}, {0, 1})}));
    jobs.push_back(&submit_shape(h, {1, 128, 64, 256, 192}));
    finish_jobs(h, 5'000'000);
    if (target.record_status != kStatusAborted) h.fail("aborted windowed job has record status " + std::to_string(target.record_status));
    h.check_output_untouched(target, 0x5A, false);
  }
  finish_jobs(h, 5'000'000);
  if (!windowed_built(h, jobs)) return;
  if (h.stream_monitor.present && !h.stream_monitor.drained_tags_seen) h.fail("no tag was drained");
  finish_window(h, 1000);
  report_slots(h);
}

// Minimal build: windowed and INT8-output descriptors complete with status invalid and move no data
void test_options_invalid(Harness& h) {
  start(h);
  std::vector<Job*> rejected;
  rejected.push_back(&submit_window(h, {1, 128, 64, window_shape({4, 8, 16}, {2, 2}, {2, 2, 2}, {1, 1})}));
  submit_shape(h, {1, 128, 64, 128, 128});
  rejected.push_back(&submit_window(h, {3, 64, 32, window_shape({8, 8, 8}, {0, 3}, {1, 1, 1}, {0, 0})}));
  {
    Tensors t = make_tensors(h, {2, 128, 32, 200, 100});
    Descriptor d = descriptor_of(h, t);
    d.set_int8_output(true);
    std::printf("  submit INT8 output H=2 d=128 g=32 Lq=200 Lk=100\n");
    rejected.push_back(&h.submit(d));
  }
  submit_shape(h, {2, 64, 64, 100, 200});
  finish_jobs(h, 5'000'000);
  for (Job* job : rejected) {
    const bool expected_invalid = job->descriptor.windowed() ? !CIT_HAS_STA : !CIT_HAS_INT8OUT;
    if (expected_invalid && job->expected.status != kStatusInvalid) h.fail("model accepts a descriptor of an option not built");
    if (job->record_status != job->expected.status) h.fail("record status differs from the model");
    if (expected_invalid && (job->first_data_read_cycle != UINT64_MAX || job->bytes_written)) {
      h.fail("a descriptor of an option not built moved data");
    }
  }
  h.check_counters();
}

// Target 2: 16x32x32 grid, (4,4,4) tiles, window (2,4,4), d = 128, 8 heads, 200-cycle memory
void test_perf_window(Harness& h) {
  h.axi.config.ready_stall_percent = 0;
  h.axi.config.valid_stall_percent = 0;
  h.axi.config.latency_jitter = 0;
  h.axi.config.read_latency = 200;
  h.axi.config.write_latency = 200;
  unsigned heads = 8;
  if (const char* value = std::getenv("CIT_PERF_HEADS")) heads = std::atoi(value);
  start(h);
  window_setup(h);
  WindowCase c{heads, 128, 64, window_shape({16, 32, 32}, {2, 2}, {2, 4, 4}, {0, 0})};
  // A smaller grid for analysis runs; the target is measured on the full grid only
  if (const char* value = std::getenv("CIT_PERF_GRID_T")) c.shape.grid[0] = std::atoi(value);
  if (const char* value = std::getenv("CIT_PERF_GRID_W")) c.shape.grid[2] = std::atoi(value);
  Descriptor probe;
  probe.set_windowed(c.heads, c.head_dim, c.group, c.shape);
  const MinimumBytes minimum = minimum_bytes(probe);
  const auto& best = minimum.members[minimum.best].group_log2;
  c.shape.group_log2 = {best[0], best[1], best[2]};
  for (const MemberBytes& member : minimum.members) {
    std::printf("[perf_window] member %ux%ux%u: %llu KV misses per unit, %llu bytes\n", 1u << member.group_log2[0],
                1u << member.group_log2[1], 1u << member.group_log2[2],
                static_cast<unsigned long long>(member.kv_misses), static_cast<unsigned long long>(member.bytes));
  }
  const uint64_t read_before = h.reg_read64(kRegPerfRdLo);
  Job& job = submit_window(h, c);
  finish_jobs(h, 400'000'000);

  const uint64_t busy = h.reg_read64(kRegPerfBusyLo);
  const uint64_t mac = h.reg_read64(kRegPerfMacLo);
  // Descriptor fetch and record are not part of the minimum
  const uint64_t read = h.reg_read64(kRegPerfRdLo) - read_before - 64;
  const double utilization = busy ? mac / (4.0 * busy) : 0.0;
  const double byte_ratio = minimum.minimum ? double(read) / minimum.minimum : 0.0;

  // Quantizer service time: from the later of its last landed beat and the previous item's done
  uint64_t service = 0, tiles = 0, previous_done = 0, first_accept = UINT64_MAX, last_done = 0;
  // Service split by whether the item's data landed before or after the previous item's done
  uint64_t queued_service = 0, queued_items = 0, cold_service = 0, cold_items = 0;
  std::vector<QuantItem> items = h.stream_monitor.quant_items;
  std::sort(items.begin(), items.end(), [](const QuantItem& a, const QuantItem& b) { return a.done_cycle < b.done_cycle; });
  unsigned unfinished = 0;
  for (const QuantItem& item : items) {
    if (item.done_cycle == UINT64_MAX || item.ready_cycle == UINT64_MAX) {
      ++unfinished;
      continue;
    }
    const uint64_t begin = std::max(item.ready_cycle, previous_done);
    if (item.kind != 0) {
      const uint64_t item_service = item.done_cycle - std::min(begin, item.done_cycle);
      service += item_service;
      if (item.ready_cycle > previous_done) {
        cold_service += item_service;
        ++cold_items;
      } else {
        queued_service += item_service;
        ++queued_items;
      }
    }
    tiles += item.kind == 1;
    previous_done = item.done_cycle;
    first_accept = std::min(first_accept, item.accept_cycle);
    last_done = std::max(last_done, item.done_cycle);
  }
  const double per_tile = tiles ? double(service) / tiles : 0.0;

  std::printf("[perf_window] %s group from the model's best member\n", describe_window(c).c_str());
  std::printf("[perf_window] PERF_BUSY %llu PERF_MAC %llu utilization %.2f%% (target 80%%)\n",
              (unsigned long long)busy, (unsigned long long)mac, 100.0 * utilization);
  std::printf("[perf_window] PERF_RD %llu bytes of data, minimum %llu, ratio %.4f (target 1.15), compulsory %llu\n",
              (unsigned long long)read, (unsigned long long)minimum.minimum, byte_ratio,
              (unsigned long long)minimum.compulsory);
  std::printf("[perf_window] quantizer: %llu KV tiles, %.1f cycles per KV tile of service (budget 1024), "
              "%llu items unmatched, span %llu cycles\n",
              (unsigned long long)tiles, per_tile, (unsigned long long)unfinished,
              (unsigned long long)(last_done > first_accept ? last_done - first_accept : 0));
  std::printf("[perf_window] quantizer K and V items: %llu queued behind the previous one, %.1f cycles each; "
              "%llu started cold, %.1f cycles each\n",
              (unsigned long long)queued_items, queued_items ? double(queued_service) / queued_items : 0.0,
              (unsigned long long)cold_items, cold_items ? double(cold_service) / cold_items : 0.0);
  if (job.record_status != kStatusOk) h.fail("target 2 job did not complete OK");
  if (utilization < 0.80) h.fail("target 2 missed: utilization below 80%");
  if (byte_ratio > 1.15 || read == 0) h.fail("target 2 missed: bytes read above 1.15 times the minimum");
  if (tiles == 0 || per_tile > 1024.0) h.fail("quantizer above 1,024 cycles per d = 128 KV tile");
  h.check_counters();
}

}  // namespace

void prepare_window_keys(Harness& h, const Job& job) {
  h.stream_monitor.expected_cache[job.sequence] = checked_keys(h, job);
}

void use_window_key_sets(Harness& h) {
  h.stream_monitor.expected_keys = [&h](const Job& job) { return checked_keys(h, job); };
}

void add_window_tests(TestMap& tests) {
  tests["window_tiles"] = test_window_tiles;
  tests["window_244"] = test_window_244;
  tests["window_edges"] = test_window_edges;
  tests["window_d64"] = test_window_d64;
  tests["window_mixed"] = test_window_mixed;
  tests["window_whole"] = test_window_whole;
  tests["window_queued_hits"] = test_window_queued_hits;
  tests["window_reuse"] = test_window_reuse;
  tests["window_cover"] = test_window_cover;
  tests["window_abort_misses"] = test_window_abort_misses;
  tests["options_invalid"] = test_options_invalid;
  tests["perf_window"] = test_perf_window;
}

}  // namespace cit
