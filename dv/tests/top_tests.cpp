#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "cit_numerics.h"
#include "harness.h"
#include "top_common.h"
#include "verilated.h"

using namespace cit;

namespace {

// TESTS

// Registers, two jobs held back by CTRL.enable, counters
void test_smoke(Harness& h) {
  h.strict_initial_reset = true;
  expect_register(h, kRegId, 0x43495430u, "ID");
  const uint32_t job_tags = 4u << 4;
  expect_register(h, kRegBuild,
                  job_tags | (CIT_HAS_STA ? 1u : 0u) | (CIT_HAS_SKIP ? 2u : 0u) | (CIT_HAS_INT8OUT ? 4u : 0u),
                  "BUILD");
  expect_register(h, kRegPerfRdLo + 4, 0, "PERF_RD_HI before any _LO read");
  expect_register(h, 0x048, 0, "reserved abort offset");
  expect_register(h, kRegStatus, 0, "STATUS");
  expect_register(h, kRegZeroThreshold, CIT_HAS_SKIP ? kZeroThresholdReset : 0, "ZERO_THRESHOLD");
  expect_register(h, 0x07C, 0, "unmapped offset");
  h.reg_write(0x07C, 0xFFFFFFFFu);
  expect_register(h, kRegRingHead, 0, "RING_HEAD");

  // Byte strobes on an RW field
  h.reg_write(kRegIrqEnable, 0x0000000Fu);
  h.reg_write(kRegIrqEnable, 0x00000000u, 0x2);
  expect_register(h, kRegIrqEnable, 0xF, "IRQ_ENABLE after a strobed write");

  // With enable clear nothing is fetched
  start(h);
  h.reg_write(kRegCtrl, 0);
  const uint64_t read_before = h.monitor_read_bytes;
  submit_shape(h, {1, 128, 64, 64, 64});
  submit_shape(h, {1, 64, 32, 64, 64});
  h.run(3000);
  if (h.monitor_read_bytes != read_before) h.fail("descriptor fetched while CTRL.enable is clear");
  expect_register(h, kRegRingHead, 0, "RING_HEAD while disabled");
  expect_register(h, kRegCtrl, 0, "CTRL");
  h.reg_write(kRegCtrl, 1);
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, 2, "RING_HEAD");
  expect_register(h, kRegStatus, 0, "STATUS when idle");
  if (!(h.reg_read(kRegIrqStatus) & 1)) h.fail("IRQ_STATUS[0] not set after records");
  if (h.irq_rise_count == 0) h.fail("irq never asserted");
  h.reg_write(kRegIrqStatus, 0xF);
  expect_register(h, kRegIrqStatus, 0, "IRQ_STATUS after W1C");
  expect_clean_errors(h, 0);
  h.check_counters();
}

// d = 128 shapes in one ring
void test_shapes_d128(Harness& h) {
  start(h);
  const Shape shapes[] = {
      {1, 128, 32, 64, 64},    {2, 128, 64, 130, 200},  {1, 128, 128, 257, 129},
      {3, 128, 32, 100, 333},  {1, 128, 64, 640, 64},   {1, 128, 128, 64, 700},
      {2, 128, 64, 513, 191},  {1, 128, 32, 1000, 120},
  };
  for (const Shape& shape : shapes) submit_shape(h, shape, 1.5);
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// d = 64 shapes: odd head counts, all group sizes, 64 heads, in a ring of
// four entries that wraps
void test_shapes_d64(Harness& h) {
  start(h, 2);
  const Shape shapes[] = {
      {1, 64, 32, 64, 64},    {3, 64, 64, 150, 100},  {5, 64, 128, 70, 257},
      {2, 64, 32, 300, 130},  {64, 64, 64, 64, 64},   {7, 64, 32, 129, 65},
  };
  for (const Shape& shape : shapes) submit_shape(h, shape, 1.5, shape.heads == 3 ? 128 : 0);
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Independent lengths from 64 to 4,096
void test_lengths(Harness& h) {
  start(h);
  h.axi.config.read_latency = 120;
  const Shape shapes[] = {
      {1, 128, 64, 64, 4096}, {1, 128, 32, 4096, 64}, {1, 64, 128, 4033, 100},
      {2, 64, 64, 200, 2049},
  };
  for (const Shape& shape : shapes) submit_shape(h, shape);
  finish_jobs(h, 40'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Groups that are all equal or all zero, a max that jumps in the last tile,
// and d = 64 heads whose row maxima move differently
void test_corners(Harness& h) {
  start(h);

  // All-equal and all-zero groups in Q, K and V
  {
    const Shape shape{1, 128, 32, 130, 130};
    Tensors t = make_tensors(h, shape);
    const TensorLayout& l = t.layout;
    for (unsigned token = 0; token < 130; ++token) {
      for (int column = 0; column < 32; ++column) {
        h.memory.write16(l.q + token * l.token_stride + 2 * column, bf16_of(-0.75));
        h.memory.write16(l.k + token * l.token_stride + 2 * (32 + column), 0);
        h.memory.write16(l.k + token * l.token_stride + 2 * (64 + column), bf16_of(2.5));
        h.memory.write16(l.v + token * l.token_stride + 2 * (96 + column), 0);
      }
      for (int column = 0; column < 128; ++column) {
        if (token < 40) h.memory.write16(l.v + token * l.token_stride + 2 * column, bf16_of(1.25));
      }
    }
    // BF16 subnormals read as zero
    for (int column = 0; column < 128; column += 3) {
      h.memory.write16(l.q + 9 * l.token_stride + 2 * column, 0x0041u);
      h.memory.write16(l.k + 11 * l.token_stride + 2 * column, 0x8023u);
      h.memory.write16(l.v + 13 * l.token_stride + 2 * column, 0x007Fu);
    }
    // Whole rows of zeros
    for (int column = 0; column < 128; ++column) {
      h.memory.write16(l.q + 5 * l.token_stride + 2 * column, 0);
      h.memory.write16(l.k + 7 * l.token_stride + 2 * column, 0x8000u);
    }
    std::printf("  submit equal and zero groups\n");
    h.submit(descriptor_of(h, t));
  }

  // Row maxima that jump in the last tile: key 300 aligns with every query
  {
    const Shape shape{1, 128, 64, 128, 301};
    Tensors t = make_tensors(h, shape, 0.5);
    const TensorLayout& l = t.layout;
    for (unsigned token = 0; token < 128; ++token) {
      for (int column = 0; column < 128; ++column) {
        h.memory.write16(l.q + token * l.token_stride + 2 * column, bf16_of(column % 2 ? 1.0 : 0.5));
      }
    }
    for (int column = 0; column < 128; ++column) {
      h.memory.write16(l.k + 300 * l.token_stride + 2 * column, bf16_of(column % 2 ? 3.0 : 2.0));
      h.memory.write16(l.k + 290 * l.token_stride + 2 * column, bf16_of(column % 2 ? 2.0 : 1.0));
    }
    std::printf("  submit max jump in the last tile\n");
    h.submit(descriptor_of(h, t));
  }

  // d = 64 pairs: head 0 maxima found in tile 0, head 1 maxima grow every tile
  for (int group : {32, 64, 128}) {
    const Shape shape{3, 64, group, 192, 256};
    Tensors t = make_tensors(h, shape, 0.5);
    const TensorLayout& l = t.layout;
    for (unsigned token = 0; token < 256; ++token) {
      for (int column = 0; column < 64; ++column) {
        const double head0 = token == 3 ? 4.0 : 0.1 * ((token + column) % 7) - 0.3;
        const double head1 = 0.02 * token * (column % 3 == 0 ? 1.0 : 0.5);
        h.memory.write16(l.k + 0 * l.kv_head_stride + token * l.token_stride + 2 * column, bf16_of(head0));
        h.memory.write16(l.k + 1 * l.kv_head_stride + token * l.token_stride + 2 * column, bf16_of(head1));
      }
    }
    for (unsigned token = 0; token < 192; ++token) {
      for (int column = 0; column < 64; ++column) {
        h.memory.write16(l.q + 0 * l.q_head_stride + token * l.token_stride + 2 * column, bf16_of(0.5 + 0.01 * column));
        h.memory.write16(l.q + 1 * l.q_head_stride + token * l.token_stride + 2 * column,
                         bf16_of(column % 3 == 0 ? 1.5 : 0.25));
      }
    }
    std::printf("  submit d=64 heads with different max movement, g=%d\n", group);
    h.submit(descriptor_of(h, t));
  }

  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 0);
}

// Large values and Inf in the last K and V tile of a job. Values near the
// FP32 maximum make the scores and PV terms overflow.
Job& submit_poisoned(Harness& h, double large_k, double large_v) {
  const Shape first{2, 128, 64, 128, 256};
  Tensors a = make_tensors(h, first);
  const TensorLayout& la = a.layout;
  for (unsigned head = 0; head < 2; ++head) {
    for (unsigned token = 192; token < 256; ++token) {
      for (int column = 0; column < 128; ++column) {
        const uint64_t offset = head * la.kv_head_stride + token * la.token_stride + 2 * column;
        const bool infinite = (token + column) % 17 == 0;
        h.memory.write16(la.k + offset, infinite ? kBf16PosInf : bf16_of(large_k * ((column % 2) ? 1 : -1)));
        h.memory.write16(la.v + offset, infinite ? kBf16NegInf : bf16_of(-large_v));
      }
    }
  }
  Job& poisoned = h.submit(descriptor_of(h, a));
  if (!poisoned.expected.nonfinite) h.fail("model did not flag the Inf inputs");
  return poisoned;
}

// Cross-attention with Lk = 226 whose memory past key 226 holds Inf
void submit_cross(Harness& h) {
  for (int group : {32, 128}) {
    const Shape cross{2, 128, group, 700, 226};
    Tensors c = make_tensors(h, cross);
    const TensorLayout& lc = c.layout;
    for (unsigned head = 0; head < 2; ++head) {
      const uint64_t end = lc.k + head * lc.kv_head_stride + 226 * lc.token_stride;
      for (uint64_t byte = 0; byte + 2 <= lc.kv_head_stride - 226 * lc.token_stride; byte += 2) {
        h.memory.write16(end + byte, kBf16PosInf);
        h.memory.write16(end - lc.k + lc.v + byte, kBf16NegInf);
      }
    }
    Job& job = h.submit(descriptor_of(h, c));
    if (job.expected.nonfinite) h.fail("model flagged masked rows as non-finite");
  }
  const Shape cross64{3, 64, 64, 300, 226};
  h.submit(descriptor_of(h, make_tensors(h, cross64)));
}

// A job that leaves large values and Inf in staging, then cross-attention
void test_cross_inf(Harness& h) {
  start(h);
  submit_poisoned(h, 1.0e30, 1.0e30);
  submit_cross(h);
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 1u << 4);
  if (!(h.reg_read(kRegErrStatus) & (1u << 4))) h.fail("ERR_STATUS[4] not set by Inf inputs");
}

// Values near the FP32 maximum, so scores and PV terms overflow to infinity
void test_overflow(Harness& h) {
  start(h);
  submit_poisoned(h, 3.0e38, 2.5e38);
  submit_cross(h);
  finish_jobs(h, 20'000'000);
  expect_clean_errors(h, 1u << 4);
}

// Blocks that end every four tiles across several passes
void test_multipass(Harness& h) {
  start(h);
  submit_shape(h, {1, 128, 64, 1100, 226});
  submit_shape(h, {2, 64, 32, 640, 226});
  submit_shape(h, {1, 128, 128, 1536, 130});
  finish_jobs(h, 30'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Out-of-order responses that span the two requests of a d = 64 tile
void test_reorder_d64(Harness& h) {
  h.axi.config.latency_jitter = 400;
  h.axi.config.read_latency = 50;
  h.axi.config.valid_stall_percent = 30;
  h.axi.config.ready_stall_percent = 30;
  start(h);
  submit_shape(h, {2, 64, 32, 256, 320});
  submit_shape(h, {4, 64, 128, 130, 200});
  h.axi.config.read_bytes_per_cycle = 8;
  h.axi.config.write_bytes_per_cycle = 8;
  submit_shape(h, {3, 64, 64, 128, 128});
  finish_jobs(h, 30'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Invalid descriptors and a data bus error in the middle of a ring
void test_errors(Harness& h) {
  start(h);
  submit_shape(h, {1, 128, 64, 128, 128});

  const Shape good{1, 128, 64, 128, 130};
  std::vector<std::pair<const char*, std::function<void(Descriptor&)>>> broken = {
      {"zero heads", [](Descriptor& d) { d.word[0] &= ~(0x7Fu << 8); }},
      {"65 heads", [](Descriptor& d) { d.word[0] = (d.word[0] & ~(0x7Fu << 8)) | (65u << 8); }},
      {"group field 3", [](Descriptor& d) { d.word[0] |= 3u << 3; }},
      {"query length 63", [](Descriptor& d) { d.word[2] = (d.word[2] & 0xFFFF0000u) | 62u; }},
      {"key length 63", [](Descriptor& d) { d.word[2] = (d.word[2] & 0xFFFFu) | (62u << 16); }},
      {"K base not 256-aligned", [](Descriptor& d) { d.word[6] += 128; }},
      {"O base not 256-aligned", [](Descriptor& d) { d.word[10] += 32; }},
      {"KV head stride", [](Descriptor& d) { d.word[14] += 128; }},
      {"token stride below 2d", [](Descriptor& d) { d.word[12] = 128; }},
      {"token stride not a multiple of 2d", [](Descriptor& d) { d.word[12] = 384; }},
      {"windowed mode", [](Descriptor& d) { d.word[0] |= 2u; }},
  };
  // INT8 output is valid in a build that has it
  if (!CIT_HAS_INT8OUT) broken.push_back({"INT8 output", [](Descriptor& d) { d.word[0] |= 1u << 5; }});
  // Windowed geometry checks; 0x1807'0700 is a 1 x 8 x 8 grid of 1 x 8 x 8 tiles
  if (CIT_HAS_STA) {
    const std::vector<std::pair<const char*, std::function<void(Descriptor&)>>> windowed = {
        {"tile log2 extents add to 7", [](Descriptor& d) { d.word[3] = 0x1C07'0700u; }},
        {"group log2 extents add to 4", [](Descriptor& d) { d.word[0] |= (2u << 25) | (2u << 27); }},
        {"63 grid tokens", [](Descriptor& d) { d.word[3] = 0x1808'0600u; }},
        {"33,024 grid tokens", [](Descriptor& d) { d.word[3] = 0x1880'7F01u; }},
        {"H * W * token stride of 2^32", [](Descriptor& d) { d.word[3] = 0x187F'7F00u; d.word[12] = 1u << 18; }},
    };
    for (const auto& [name, edit] : windowed) {
      broken.push_back({name, [edit = edit](Descriptor& d) {
                          d.word[0] |= 2u;
                          d.word[3] = 0x1807'0700u;
                          edit(d);
                        }});
    }
  }
  for (auto& [name, edit] : broken) {
    Descriptor descriptor = descriptor_of(h, make_tensors(h, good));
    edit(descriptor);
    Job& job = h.submit(descriptor);
    std::printf("  submit invalid: %s\n", name);
    if (job.expected.status != kStatusInvalid) h.fail(std::string("model accepts ") + name);
  }
  submit_shape(h, good);
  finish_jobs(h, 10'000'000);
  if (!(h.reg_read(kRegErrStatus) & (1u << 2))) h.fail("ERR_STATUS[2] not set by invalid descriptors");
  if (!(h.reg_read(kRegIrqStatus) & (1u << 2))) h.fail("IRQ_STATUS[2] not set by invalid descriptors");
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);

  // Data bus error on one K burst of the second job
  const Shape shape{2, 128, 64, 256, 512};
  Tensors broken_job = make_tensors(h, shape);
  const uint64_t error_address = broken_job.layout.k + broken_job.layout.kv_head_stride + 300 * broken_job.layout.token_stride;
  h.axi.errors.push_back({error_address, error_address + 32, true, false, 1});
  submit_shape(h, {1, 128, 32, 128, 256});
  Job& failing = h.submit(descriptor_of(h, broken_job));
  failing.expect_bus_error = true;
  submit_shape(h, {2, 64, 64, 200, 300});
  submit_shape(h, {1, 128, 128, 128, 64});
  finish_jobs(h, 20'000'000);
  if (h.axi.errors.back().remaining != 0) h.fail("the bus error was never injected");
  if (!(h.reg_read(kRegErrStatus) & (1u << 3))) h.fail("ERR_STATUS[3] not set by the bus error");
  if (!(h.reg_read(kRegIrqStatus) & (1u << 3))) h.fail("IRQ_STATUS[3] not set by the bus error");
  if (h.reg_read(kRegStatus) & 2) h.fail("ring halted after a data bus error");
}

// Exactly one per-tag failed-record entry may be valid, and it must equal record and name job_id.
// The entry is then cleared, and read back with check_clear.
void expect_one_tag_record(Harness& h, uint32_t record, uint32_t job_id, bool check_clear) {
  unsigned entries = 0;
  for (uint32_t tag = 0; tag < 4; ++tag) {
    const uint32_t entry = h.reg_read(0x080 + 8 * tag);
    if (!(entry & 1)) continue;
    ++entries;
    if (entry != record) h.fail("FAILED_RECORD_" + std::to_string(tag) + " differs from FAILED_RECORD");
    expect_register(h, 0x084 + 8 * tag, job_id, "FAILED_JOB_ID of the tag");
    h.reg_write(0x080 + 8 * tag, 1);
    if (check_clear) expect_register(h, 0x080 + 8 * tag, entry & ~1u, "FAILED_RECORD of the tag after W1C");
  }
  if (entries != 1) h.fail(std::to_string(entries) + " per-tag failed records valid, expected 1");
}

// Descriptor fetch error and completion write error: halt, head, failed record, restart
void test_ring_halt(Harness& h) {
  start(h, 4);

  // Fetch error on the descriptor at ring index 3
  h.axi.errors.push_back({kRingBase + 3 * 64, kRingBase + 4 * 64, true, false, 1});
  for (unsigned i = 0; i < 5; ++i) submit_shape(h, {1, 128, 64, 128, 128 + 64 * (i % 2)});
  h.wait_for([&] { return h.jobs[0]->done && h.jobs[1]->done && h.jobs[2]->done; }, 10'000'000);
  if (!h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 2'000'000)) {
    h.fail("ring did not halt after a descriptor fetch error");
  }
  h.run(2000);
  for (int i = 3; i < 5; ++i) {
    if (h.jobs[i]->record_seen) h.fail("record written for a job past the failed fetch");
  }
  expect_register(h, kRegRingHead, 3, "RING_HEAD after the fetch error");
  if (!(h.reg_read(kRegErrStatus) & 1)) h.fail("ERR_STATUS[0] not set by the fetch error");
  if (!(h.reg_read(kRegIrqStatus) & 2)) h.fail("IRQ_STATUS[1] not set by the halt");
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
  h.reg_write(kRegCtrl, 3);  // restart
  finish_jobs(h, 10'000'000);
  if (h.reg_read(kRegStatus) & 2) h.fail("still halted after restart");
  expect_register(h, kRegRingHead, 5, "RING_HEAD after restart");

  // Completion write error on ring index 6
  h.axi.errors.push_back({kCompBase + 6 * 32, kCompBase + 7 * 32, false, true, 1});
  for (unsigned i = 0; i < 4; ++i) {
    Job& job = submit_shape(h, {1, 64, 32, 128, 64 + 64 * i});
    if (job.ring_index == 6) job.record_expected = false;
  }
  h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 10'000'000);
  h.run(5000);
  if (!(h.reg_read(kRegStatus) & 2)) h.fail("ring did not halt after a completion write error");
  const Job& failed = *h.jobs[6];
  const uint32_t record = h.reg_read(kRegFailedRecord);
  const uint32_t want = 1u | (uint32_t(failed.expected.status) << 8) |
                        (failed.expected.nonfinite ? 1u << 16 : 0u) | (6u << 20);
  if (record != want) {
    char text[96];
    std::snprintf(text, sizeof text, "FAILED_RECORD 0x%08x, expected 0x%08x", record, want);
    h.fail(text);
  }
  expect_register(h, kRegFailedJobId, failed.descriptor.job_id(), "FAILED_JOB_ID");

  // Exactly one per-tag entry holds the failed record
  expect_one_tag_record(h, want, failed.descriptor.job_id(), true);
  h.reg_write(kRegFailedRecord, 1);
  if (h.reg_read(kRegFailedRecord) & 1) h.fail("FAILED_RECORD valid bit not cleared by W1C");
  if (!(h.reg_read(kRegErrStatus) & 2)) h.fail("ERR_STATUS[1] not set by the record write error");
  unsigned head = h.reg_read(kRegRingHead);
  unsigned first_not_started = 9;
  for (unsigned i = 7; i < 9; ++i) {
    if (!h.jobs[i]->record_seen) {
      first_not_started = i;
      break;
    }
  }
  if (head != first_not_started) {
    h.fail("RING_HEAD " + std::to_string(head) + " after the record error, first job without a record is " +
           std::to_string(first_not_started));
  }
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
  h.reg_write(kRegCtrl, 3);
  finish_jobs(h, 10'000'000);
  expect_register(h, kRegRingHead, 9, "RING_HEAD after the second restart");
}

// A run of invalid descriptors behind one doorbell, so several records wait for their write
// responses at once, then a valid job
void test_record_burst(Harness& h) {
  start(h);
  h.axi.config.write_latency = 400;
  const Shape good{1, 128, 64, 128, 128};
  for (unsigned i = 0; i < 6; ++i) {
    Descriptor descriptor = descriptor_of(h, make_tensors(h, good));
    descriptor.word[0] |= 3u << 3;  // group field 3 is invalid
    Job& job = h.submit(descriptor, false);
    if (job.expected.status != kStatusInvalid) h.fail("model accepts group field 3");
  }
  submit_shape(h, good);
  finish_jobs(h, 10'000'000);
}

// Two jobs in flight whose completion writes both fail: each keeps its own failed-record entry
void test_record_errors(Harness& h) {
  start(h, 4);
  h.axi.errors.push_back({kCompBase + 1 * 32, kCompBase + 3 * 32, false, true, -1});
  for (unsigned i = 0; i < 4; ++i) {
    Job& job = submit_shape(h, {1, 128, 64, 256, 1024});
    if (job.ring_index == 1 || job.ring_index == 2) job.record_expected = false;
  }
  if (!h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 10'000'000)) {
    h.fail("ring did not halt after two completion write errors");
  }
  h.run(5000);
  if (!(h.reg_read(kRegErrStatus) & 2)) h.fail("ERR_STATUS[1] not set by the record write errors");

  // Both failed records must be readable in the per-tag entries
  bool seen[2] = {false, false};
  for (uint32_t tag = 0; tag < 4; ++tag) {
    const uint32_t record = h.reg_read(0x080 + 8 * tag);
    if (!(record & 1)) continue;
    const unsigned index = record >> 20;
    if (index != 1 && index != 2) {
      h.fail("failed-record entry names ring index " + std::to_string(index));
      continue;
    }
    const Job& failed = *h.jobs[index];
    const uint32_t want = 1u | (uint32_t(failed.expected.status) << 8) |
                          (failed.expected.nonfinite ? 1u << 16 : 0u) | (index << 20);
    if (record != want) h.fail("failed-record entry of ring index " + std::to_string(index) + " has wrong fields");
    expect_register(h, 0x084 + 8 * tag, failed.descriptor.job_id(), "FAILED_JOB_ID entry");
    seen[index - 1] = true;
    h.reg_write(0x080 + 8 * tag, 1);
  }
  if (!seen[0] || !seen[1]) h.fail("a failed completion record was lost");

  // Restart: the jobs not yet started run and their records land
  h.axi.errors.clear();
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
  h.reg_write(kRegCtrl, 3);
  finish_jobs(h, 10'000'000);
  expect_register(h, kRegRingHead, 4, "RING_HEAD after restart");
}

// Reset in mid-traffic, an access in the first cycle after it, then a clean job
void test_reset(Harness& h) {
  start(h);
  submit_shape(h, {2, 128, 64, 512, 512});
  submit_shape(h, {1, 64, 32, 256, 256});
  h.wait_for([&] { return h.axi.outstanding_reads() > 8 && h.axi.outstanding_writes() == 0; }, 2'000'000);
  h.run(3000);
  std::printf("  reset with %u reads and %u writes outstanding\n", h.axi.outstanding_reads(),
              h.axi.outstanding_writes());
  h.assert_reset(5);

  unsigned edges = 0;
  const uint32_t id = h.reg_read_timed(kRegId, &edges);
  if (id != 0x43495430u) h.fail("ID read in the first cycle after reset returned wrong data");
  // Ready rises after the third rising edge, so a waiting request is taken on the fourth
  if (edges != 4) h.fail("first access after reset accepted on rising edge " + std::to_string(edges));
  expect_register(h, kRegRingHead, 0, "RING_HEAD after reset");
  expect_register(h, kRegRingBaseLo, 0, "RING_BASE_LO after reset");
  expect_register(h, kRegStatus, 0, "STATUS after reset");
  expect_register(h, kRegErrStatus, 0, "ERR_STATUS after reset");
  if (h.reg_read64(kRegPerfRdLo) != 0) h.fail("PERF_RD not cleared by reset");

  // A write in the first cycle after a second reset
  h.assert_reset(3);
  h.reg_write(kRegIrqEnable, 0x5);
  expect_register(h, kRegIrqEnable, 0x5, "IRQ_ENABLE written in the first cycle after reset");

  h.monitor_read_bytes = h.monitor_write_bytes = 0;
  start(h);
  submit_shape(h, {1, 128, 32, 200, 300});
  submit_shape(h, {3, 64, 64, 128, 128});
  finish_jobs(h, 10'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Zero-detector threshold values, changed between jobs
void test_threshold(Harness& h) {
  start(h);
  const uint32_t thresholds[] = {0x00000000u, 0x3C800000u, 0x3B000000u, 0x3A000000u};
  for (uint32_t threshold : thresholds) {
    h.reg_write(kRegZeroThreshold, threshold);
    const uint32_t readback = h.reg_read(kRegZeroThreshold);
    const uint32_t expected = CIT_HAS_SKIP ? threshold : 0;
    if (readback != expected) h.fail("ZERO_THRESHOLD reads back a different value");
    h.model_options.zero_threshold = expected;
    // Close scores, so many arguments fall under the threshold
    submit_shape(h, {1, 128, 64, 128, 200}, 0.05);
    submit_shape(h, {2, 64, 32, 64, 100}, 0.05);
    finish_jobs(h, 10'000'000);
  }
  expect_clean_errors(h, 0);
}

// A fenced job reads the output of the job before it as its Q
void test_fence(Harness& h) {
  start(h);
  const Shape shape{2, 128, 64, 256, 256};
  Tensors first = make_tensors(h, shape);
  const TensorLayout& l = first.layout;
  h.fill_gaussian(l.o, 2, 256, 128, l.token_stride, l.q_head_stride, 50.0, 0.0);
  Job& producer = h.submit(descriptor_of(h, first));

  // The model of the consumer sees the producer's output in place of the stale data
  std::vector<std::pair<uint64_t, uint16_t>> stale;
  for (const OutputRow& row : producer.expected.rows) {
    for (size_t column = 0; column < row.values.size(); ++column) {
      stale.push_back({row.address + 2 * column, h.memory.read16(row.address + 2 * column)});
      h.memory.write16(row.address + 2 * column, row.values[column]);
    }
  }
  Tensors second = make_tensors(h, shape);
  second.layout.q = l.o;
  Descriptor consumer = descriptor_of(h, second);
  consumer.word[0] |= 1;  // fence
  h.submit(consumer, false);
  for (auto [address, value] : stale) h.memory.write16(address, value);
  h.doorbell();
  finish_jobs(h, 10'000'000);
  expect_clean_errors(h, 0);
}

// Random shapes, strides, softmax scales, fences and memory behaviour
void test_random_jobs(Harness& h) {
  start(h, 3);
  std::uniform_int_distribution<unsigned> length(64, 400);
  for (int job = 0; job < 10; ++job) {
    auto pick = [&](unsigned count) { return static_cast<unsigned>(h.random() % count); };
    const int head_dim = pick(2) ? 128 : 64;
    const int group = 32 << pick(3);
    const unsigned heads = pick(8) == 0 ? 64 : 1 + pick(3);
    const unsigned query_length = heads == 64 ? 64 + pick(70) : length(h.random);
    const unsigned key_length = heads == 64 ? 64 + pick(70) : length(h.random);
    const Shape shape{heads, head_dim, group, query_length, key_length};
    const Tensors tensors = make_tensors(h, shape, 0.5 + 0.25 * pick(6), pick(2) ? 2 * head_dim : 0);
    Descriptor descriptor = descriptor_of(h, tensors);
    if (pick(3) == 0) {
      const float scale = 0.02f + 0.03f * pick(10);
      std::memcpy(&descriptor.word[15], &scale, sizeof scale);
    }
    descriptor.word[0] |= pick(4) == 0 ? 1u : 0u;  // fence

    h.axi.config.read_latency = 20 + pick(280);
    h.axi.config.write_latency = 20 + pick(280);
    h.axi.config.read_bytes_per_cycle = 8 << pick(3);
    h.axi.config.write_bytes_per_cycle = 8 << pick(3);
    h.axi.config.ready_stall_percent = pick(40);
    h.axi.config.valid_stall_percent = pick(40);
    h.axi.config.interleave = pick(4) != 0;
    std::printf("  submit %s scale 0x%08x fence %u\n", describe(shape).c_str(), descriptor.word[15],
                descriptor.word[0] & 1);
    h.submit(descriptor);
  }
  finish_jobs(h, 60'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Register access rules: reset values, RO fields, strobes, unlisted bits, address bits [1:0],
// the ring registers' reductions and the interrupt level against IRQ_ENABLE
void test_registers(Harness& h) {
  h.strict_initial_reset = true;

  // RESET VALUES
  const std::pair<uint32_t, const char*> zero_registers[] = {
      {kRegCtrl, "CTRL"},
      {kRegStatus, "STATUS"},
      {kRegRingBaseLo, "RING_BASE_LO"},
      {kRegRingBaseHi, "RING_BASE_HI"},
      {kRegRingSize, "RING_SIZE"},
      {kRegRingHead, "RING_HEAD"},
      {kRegRingTail, "RING_TAIL"},
      {kRegCompBaseLo, "COMP_BASE_LO"},
      {kRegCompBaseHi, "COMP_BASE_HI"},
      {kRegIrqStatus, "IRQ_STATUS"},
      {kRegIrqEnable, "IRQ_ENABLE"},
      {kRegErrStatus, "ERR_STATUS"},
      {kRegFailedRecord, "FAILED_RECORD"},
      {kRegFailedJobId, "FAILED_JOB_ID"},
      {kRegAbort, "ABORT"},
      {kRegPerfBusyLo + 4, "PERF_BUSY_HI before any _LO read"},
      {kRegPerfMacLo + 4, "PERF_MAC_HI before any _LO read"},
      {kRegPerfWrLo + 4, "PERF_WR_HI before any _LO read"},
  };
  for (auto [offset, name] : zero_registers) expect_register(h, offset, 0, name);
  for (uint32_t tag = 0; tag < 4; ++tag) {
    expect_register(h, 0x080 + 8 * tag, 0, "FAILED_RECORD of a tag");
    expect_register(h, 0x084 + 8 * tag, 0, "FAILED_JOB_ID of a tag");
  }
  const uint32_t build = (4u << 4) | (CIT_HAS_STA ? 1u : 0u) | (CIT_HAS_SKIP ? 2u : 0u) | (CIT_HAS_INT8OUT ? 4u : 0u);
  const uint32_t threshold_reset = CIT_HAS_SKIP ? kZeroThresholdReset : 0;

  // RO FIELDS IGNORE WRITES
  const uint32_t read_only[] = {kRegId, kRegBuild, kRegStatus, kRegRingHead, kRegFailedJobId,
                                kRegPerfBusyLo, kRegPerfBusyLo + 4, kRegPerfMacLo, kRegPerfMacLo + 4,
                                kRegPerfRdLo, kRegPerfRdLo + 4, kRegPerfWrLo, kRegPerfWrLo + 4,
                                0x084, 0x08C, 0x094, 0x09C};
  for (uint32_t offset : read_only) h.reg_write(offset, 0xFFFFFFFFu);
  h.reg_write(kRegFailedRecord, 0xFFFFFFFFu);
  h.reg_write(0x080, 0xFFFFFFFFu);
  expect_register(h, kRegId, 0x43495430u, "ID after a write");
  expect_register(h, kRegBuild, build, "BUILD after a write");
  expect_register(h, kRegStatus, 0, "STATUS after a write");
  expect_register(h, kRegRingHead, 0, "RING_HEAD after a write");
  expect_register(h, kRegFailedRecord, 0, "FAILED_RECORD after a write");
  expect_register(h, 0x080, 0, "FAILED_RECORD_0 after a write");
  expect_register(h, 0x084, 0, "FAILED_JOB_ID_0 after a write");
  for (uint32_t offset : {kRegPerfBusyLo, kRegPerfMacLo, kRegPerfRdLo, kRegPerfWrLo}) {
    if (h.reg_read64(offset) != 0) h.fail("performance counter at 0x" + std::to_string(offset) + " changed by a write");
  }

  // UNMAPPED OFFSETS AND ADDRESS BITS [1:0]
  for (uint32_t offset : {0x02Cu, 0x04Cu, 0x070u, 0x07Cu, 0x0A0u, 0x400u, 0xFFCu}) {
    h.reg_write(offset, 0xFFFFFFFFu);
    expect_register(h, offset, 0, "unmapped offset after a write");
  }
  for (uint32_t low = 1; low < 4; ++low) expect_register(h, kRegId | low, 0x43495430u, "ID read with address bits [1:0] set");
  expect_register(h, kRegBuild | 2, build, "BUILD read with address bit 1 set");
  h.reg_write(kRegIrqEnable | 3, 0x5);
  expect_register(h, kRegIrqEnable, 0x5, "IRQ_ENABLE written with address bits [1:0] set");

  // RW FIELDS, STROBES AND UNLISTED BITS
  h.reg_write(kRegRingBaseLo, 0xFFFFFFFFu);
  expect_register(h, kRegRingBaseLo, 0xFFFFFFC0u, "RING_BASE_LO bits [5:0]");
  h.reg_write(kRegRingBaseLo, 0x00340000u, 0x4);
  expect_register(h, kRegRingBaseLo, 0xFF34FFC0u, "RING_BASE_LO after a byte 2 write");
  h.reg_write(kRegRingBaseLo, 0x120000FFu, 0x9);
  expect_register(h, kRegRingBaseLo, 0x1234FFC0u, "RING_BASE_LO after a byte 0 and 3 write");
  h.reg_write(kRegRingBaseHi, 0xFFFFFFFFu);
  expect_register(h, kRegRingBaseHi, 0xFFu, "RING_BASE_HI bits [31:8]");
  h.reg_write(kRegRingBaseHi, 0x5A, 0x2);
  expect_register(h, kRegRingBaseHi, 0xFFu, "RING_BASE_HI after a byte 1 write");
  h.reg_write(kRegCompBaseLo, 0xFFFFFFFFu);
  expect_register(h, kRegCompBaseLo, 0xFFFFFFE0u, "COMP_BASE_LO bits [4:0]");
  h.reg_write(kRegCompBaseLo, 0, 0x2);
  expect_register(h, kRegCompBaseLo, 0xFFFF00E0u, "COMP_BASE_LO after a byte 1 write");
  h.reg_write(kRegCompBaseHi, 0xFFFFFFFFu);
  expect_register(h, kRegCompBaseHi, 0xFFu, "COMP_BASE_HI bits [31:8]");
  h.reg_write(kRegIrqEnable, 0xFFFFFFFFu);
  expect_register(h, kRegIrqEnable, 0xFu, "IRQ_ENABLE bits [31:4]");
  h.reg_write(kRegIrqEnable, 0, 0xE);
  expect_register(h, kRegIrqEnable, 0xFu, "IRQ_ENABLE after a write of bytes 1 to 3");
  h.reg_write(kRegZeroThreshold, 0x11223344u, 0x3);
  expect_register(h, kRegZeroThreshold, CIT_HAS_SKIP ? 0x3B003344u : 0, "ZERO_THRESHOLD after a write of bytes 0 and 1");
  h.reg_write(kRegZeroThreshold, kZeroThresholdReset);
  expect_register(h, kRegZeroThreshold, threshold_reset, "ZERO_THRESHOLD restored");

  // CTRL: restart reads 0 and is ignored while not halted
  h.reg_write(kRegCtrl, 0xFFFFFFFEu);
  expect_register(h, kRegCtrl, 0, "CTRL after a restart alone");
  h.reg_write(kRegCtrl, 0xFFFFFFFFu);
  expect_register(h, kRegCtrl, 1, "CTRL after a write of all ones");
  h.reg_write(kRegCtrl, 0, 0x2);
  expect_register(h, kRegCtrl, 1, "CTRL after a byte 1 write");
  h.reg_write(kRegCtrl, 0);

  // RING_SIZE and RING_TAIL: sizes above 12 store 12, the tail is reduced modulo the entries,
  // and the size is taken only while the ring is idle
  h.reg_write(kRegRingSize, 0xFFFFFFFFu);
  expect_register(h, kRegRingSize, 12, "RING_SIZE after a write of 15");
  h.reg_write(kRegRingSize, 13);
  expect_register(h, kRegRingSize, 12, "RING_SIZE after a write of 13");
  h.reg_write(kRegRingSize, 5);
  expect_register(h, kRegRingSize, 5, "RING_SIZE after a write of 5");
  h.reg_write(kRegRingTail, 0xFFFFFFF5u);
  expect_register(h, kRegRingTail, 0x15, "RING_TAIL reduced modulo 32 entries");
  h.reg_write(kRegRingSize, 3);
  expect_register(h, kRegRingSize, 5, "RING_SIZE written while RING_HEAD differs from RING_TAIL");
  expect_register(h, kRegRingTail, 0x15, "RING_TAIL after an ignored RING_SIZE write");
  h.reg_write(kRegRingTail, 0);
  h.reg_write(kRegRingSize, 3);
  expect_register(h, kRegRingSize, 3, "RING_SIZE written while idle");
  h.reg_write(kRegRingTail, 0x0D);
  expect_register(h, kRegRingTail, 0x5, "RING_TAIL reduced modulo 8 entries");
  h.reg_write(kRegRingTail, 0);

  // A ring of size 0 is always empty, so nothing is fetched even when enabled
  h.reg_write(kRegRingSize, 0);
  h.reg_write(kRegRingTail, 7);
  expect_register(h, kRegRingTail, 0, "RING_TAIL with RING_SIZE 0");
  h.reg_write(kRegCtrl, 1);
  h.run(1000);
  if (h.monitor_read_bytes) h.fail("descriptor fetched from a ring of size 0");
  expect_register(h, kRegStatus, 0, "STATUS with RING_SIZE 0");
  expect_register(h, kRegRingHead, 0, "RING_HEAD with RING_SIZE 0");

  // INTERRUPT LEVEL
  // irq must follow IRQ_STATUS & IRQ_ENABLE, so each rise below proves the level fell before it
  start(h, 2);
  h.reg_write(kRegIrqEnable, 0);
  const uint64_t rises = h.irq_rise_count;
  Descriptor invalid = descriptor_of(h, make_tensors(h, {1, 64, 32, 64, 64}));
  invalid.word[0] |= 3u << 3;
  std::printf("  submit invalid descriptor with IRQ_ENABLE 0\n");
  h.submit(invalid);
  finish_jobs(h, 200'000);
  expect_register(h, kRegIrqStatus, 0x5, "IRQ_STATUS after an invalid descriptor's record");
  expect_register(h, kRegErrStatus, 0x4, "ERR_STATUS after an invalid descriptor");
  expect_register(h, kRegRingHead, 1, "RING_HEAD after the invalid descriptor");
  auto expect_rises = [&](uint64_t count, const char* when) {
    h.run(4);
    if (h.irq_rise_count - rises != count) {
      h.fail(std::string("irq rose ") + std::to_string(h.irq_rise_count - rises) + " times " + when + ", expected " +
             std::to_string(count));
    }
  };
  expect_rises(0, "with IRQ_ENABLE 0");
  h.reg_write(kRegIrqEnable, 0x2);
  expect_rises(0, "with only the halt bit enabled");
  h.reg_write(kRegIrqEnable, 0x4);
  expect_rises(1, "after enabling IRQ_STATUS[2]");
  h.reg_write(kRegIrqStatus, 0x4);
  expect_register(h, kRegIrqStatus, 0x1, "IRQ_STATUS after W1C of bit 2");
  h.reg_write(kRegIrqEnable, 0x5);
  expect_rises(2, "after W1C of bit 2 and enabling bit 0");
  h.reg_write(kRegIrqEnable, 0x0, 0x1);
  expect_rises(2, "after disabling every bit");
  h.reg_write(kRegIrqEnable, 0x1);
  expect_rises(3, "after enabling bit 0 again");
  h.reg_write(kRegIrqStatus, 0xAu);
  expect_register(h, kRegIrqStatus, 0x1, "IRQ_STATUS after W1C of clear bits");
  h.reg_write(kRegIrqStatus, 0x1);
  expect_register(h, kRegIrqStatus, 0, "IRQ_STATUS after W1C of bit 0");
  h.reg_write(kRegIrqEnable, 0xF);
  expect_rises(3, "with IRQ_STATUS clear");

  // ERR_STATUS clears only where a one is written
  h.reg_write(kRegErrStatus, 0x1B);
  expect_register(h, kRegErrStatus, 0x4, "ERR_STATUS after W1C of the other bits");
  h.reg_write(kRegErrStatus, 0x4, 0x2);
  expect_register(h, kRegErrStatus, 0x4, "ERR_STATUS after W1C with byte 0 strobe low");
  h.reg_write(kRegErrStatus, 0x4);
  expect_register(h, kRegErrStatus, 0, "ERR_STATUS after W1C of bit 2");
  h.check_counters();
}

// CTRL.enable cleared with descriptors queued, restart and RING_SIZE writes while busy, ring and
// completion bases above 4 GB, then RING_SIZE written while idle sets head and tail to 0
void test_ring_control(Harness& h) {
  const uint64_t ring_base = 0x81'2345'6740ull;
  const uint64_t comp_base = 0x7F'0000'1020ull;
  h.setup_ring(ring_base, 3, comp_base);
  submit_shape(h, {1, 128, 64, 256, 512}, 1.0);
  for (unsigned i = 0; i < 5; ++i) {
    const Tensors tensors = make_tensors(h, {1, 64, 32, 64, 64 + 32 * i});
    h.submit(descriptor_of(h, tensors), false);
  }
  h.doorbell();

  // Clear CTRL.enable once the second descriptor is requested, before its data returns
  Job& second = *h.jobs[1];
  if (!h.wait_for([&] { return second.descriptor_read_cycle != UINT64_MAX; }, 200'000)) {
    h.fail("second descriptor never fetched");
  }
  h.reg_write(kRegCtrl, 0);
  const uint64_t cleared = h.cycle();

  // Writes that must change nothing while the first job runs
  h.reg_write(kRegRingSize, 2);
  expect_register(h, kRegRingSize, 3, "RING_SIZE written while busy");
  h.reg_write(kRegRingTail, 6);
  expect_register(h, kRegRingTail, 6, "RING_TAIL rewritten with its value");
  expect_register(h, kRegStatus, 1, "STATUS while the first job runs");

  // What was fetched still runs, and nothing more is fetched
  h.wait_for(
      [&] {
        for (auto& job : h.jobs) {
          if (job->descriptor_read_cycle != UINT64_MAX && !job->done) return false;
        }
        return true;
      },
      2'000'000);
  h.run(5000);

  // A fetch queued in the block before the write can reach the port later, so only the count is
  // checked: at most two descriptors ahead of the second job, which was still being fetched
  unsigned fetched = 0;
  uint64_t last_fetch = 0;
  for (auto& job : h.jobs) {
    if (job->descriptor_read_cycle == UINT64_MAX) continue;
    ++fetched;
    last_fetch = std::max(last_fetch, job->descriptor_read_cycle);
  }
  std::printf("  %u of 6 descriptors fetched, the last %lld cycles after CTRL.enable was cleared\n", fetched,
              static_cast<long long>(last_fetch) - static_cast<long long>(cleared));
  if (fetched > 4) h.fail(std::to_string(fetched) + " descriptors fetched after CTRL.enable was cleared, at most 4 expected");
  expect_register(h, kRegRingHead, fetched, "RING_HEAD with CTRL.enable clear");
  expect_register(h, kRegStatus, 0, "STATUS with CTRL.enable clear and the fetched jobs done");
  h.reg_write(kRegRingSize, 2);
  expect_register(h, kRegRingSize, 3, "RING_SIZE written while RING_HEAD differs from RING_TAIL");

  // Enable again, then a restart while running, which must be ignored
  h.reg_write(kRegCtrl, 1);
  h.reg_write(kRegCtrl, 3);
  expect_register(h, kRegCtrl, 1, "CTRL after a restart while running");
  if (h.reg_read(kRegStatus) & 6) h.fail("STATUS shows a drain or halt after a restart while running");
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, 6, "RING_HEAD after enabling again");
  expect_register(h, kRegStatus, 0, "STATUS when idle");

  // Idle ring: a RING_SIZE write is taken and sets head and tail to 0
  h.reg_write(kRegRingSize, 3);
  expect_register(h, kRegRingHead, 0, "RING_HEAD after RING_SIZE written while idle");
  expect_register(h, kRegRingTail, 0, "RING_TAIL after RING_SIZE written while idle");

  // New bases while idle, and a ring of four that wraps
  h.setup_ring(ring_base + 0x1'0000'0000ull, 2, comp_base - 0x20'0000'0000ull);
  for (unsigned i = 0; i < 5; ++i) submit_shape(h, {1 + i % 2, 64, 64, 64 + 64 * (i % 3), 64});
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, 1, "RING_HEAD after five jobs in a ring of four");
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Error responses of every kind other than EXOKAY: SLVERR and DECERR on output writes, DECERR on a
// Q read and on one beat of a V burst, DECERR on the second beat of a descriptor fetch with
// CTRL.enable cleared in the drain, and DECERR on the record write of a job with a data error
void test_bus_errors(Harness& h) {
  start(h, 4);

  // JOB DATA ERRORS
  auto error_job = [&](const Shape& shape, int tensor, unsigned head, unsigned token, unsigned byte, bool write,
                       unsigned response, bool per_beat, const char* note) -> Job& {
    const Tensors t = make_tensors(h, shape);
    const uint64_t bases[4] = {t.layout.q, t.layout.k, t.layout.v, t.layout.o};
    const uint64_t head_stride = tensor == 0 || tensor == 3 ? t.layout.q_head_stride : t.layout.kv_head_stride;
    const uint64_t address = bases[tensor] + head * head_stride + token * t.layout.token_stride + byte;
    h.axi.errors.push_back({address, address + 32, !write, write, 1, response, per_beat});
    std::printf("  submit %s with %s\n", describe(shape).c_str(), note);
    Job& job = h.submit(descriptor_of(h, t));
    job.expect_bus_error = true;
    return job;
  };
  error_job({1, 128, 64, 128, 128}, 3, 0, 5, 0, true, 2, false, "SLVERR on an output write");
  submit_shape(h, {1, 64, 64, 64, 64});
  error_job({2, 64, 32, 100, 150}, 0, 1, 70, 0, false, 3, false, "DECERR on a Q read of head 1");
  error_job({1, 128, 128, 128, 200}, 2, 0, 130, 64, false, 3, true, "DECERR on one beat of a V burst");
  error_job({3, 64, 64, 64, 64}, 3, 2, 10, 0, true, 3, false, "DECERR on an output write of head 2");
  submit_shape(h, {1, 128, 32, 64, 100});
  finish_jobs(h, 2'000'000);
  for (const ErrorRange& range : h.axi.errors) {
    if (range.remaining) h.fail("an error response was never given");
  }
  expect_register(h, kRegErrStatus, 0x8, "ERR_STATUS after job data errors");
  expect_register(h, kRegIrqStatus, 0x9, "IRQ_STATUS after job data errors");
  expect_register(h, kRegStatus, 0, "STATUS after job data errors");
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);

  // DESCRIPTOR FETCH ERROR ON THE SECOND BEAT
  // The job ahead runs long, so the drain can be seen and CTRL.enable cleared during it
  Job& ahead = submit_shape(h, {1, 128, 64, 256, 512});
  const unsigned failed_index = ahead.ring_index + 1;
  const uint64_t descriptor = kRingBase + 64ull * failed_index;
  h.axi.errors.push_back({descriptor + 32, descriptor + 64, true, false, 1, 3, true});
  for (unsigned i = 0; i < 2; ++i) {
    const Tensors tensors = make_tensors(h, {1, 64, 32, 64, 128});
    h.submit(descriptor_of(h, tensors), false);
  }
  h.doorbell();
  bool draining_seen = false, halted = false;
  for (unsigned poll = 0; poll < 20000 && !halted; ++poll) {
    const uint32_t status = h.reg_read(kRegStatus);
    if ((status & 4) && !draining_seen) {
      draining_seen = true;
      if (status & 2) h.fail("STATUS.draining and STATUS.halted set together");
      h.reg_write(kRegCtrl, 0);
    }
    halted = status & 2;
  }
  if (!halted) h.fail("ring did not halt after a fetch error on the second beat");
  if (!draining_seen) h.fail("STATUS.draining never seen before the halt");
  h.run(200);
  if (!ahead.done) h.fail("job ahead of the failed fetch has no record at the halt");
  for (unsigned i = failed_index; i < failed_index + 2; ++i) {
    if (h.jobs[i]->record_seen) h.fail("record written for ring index " + std::to_string(i) + " past the failed fetch");
  }
  expect_register(h, kRegStatus, 0x2, "STATUS at the halt");
  expect_register(h, kRegRingHead, failed_index, "RING_HEAD after the fetch error");
  expect_register(h, kRegErrStatus, 0x1, "ERR_STATUS after the fetch error");
  if (!(h.reg_read(kRegIrqStatus) & 2)) h.fail("IRQ_STATUS[1] not set at the halt");
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
  h.reg_write(kRegCtrl, 3);
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, failed_index + 2, "RING_HEAD after the restart");
  expect_register(h, kRegStatus, 0, "STATUS after the restart");

  // RECORD WRITE ERROR ON A JOB WITH A DATA ERROR
  const unsigned record_index = failed_index + 2;
  h.axi.errors.push_back({kCompBase + 32ull * record_index, kCompBase + 32ull * (record_index + 1), false, true, 1, 3});
  Job& failed = error_job({1, 128, 64, 128, 256}, 1, 0, 200, 0, false, 2, false, "SLVERR on a K read and DECERR on its record");
  failed.record_expected = false;
  submit_shape(h, {1, 64, 64, 64, 64});
  if (!h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 2'000'000)) {
    h.fail("ring did not halt after a record write error");
  }
  h.run(2000);
  const uint32_t want = 1u | (uint32_t(kStatusBusError) << 8) | (record_index << 20);
  const uint32_t mask = ~(1u << 16);  // non-finite is not defined after a data error
  const uint32_t record = h.reg_read(kRegFailedRecord);
  if ((record & mask) != want) {
    char text[96];
    std::snprintf(text, sizeof text, "FAILED_RECORD 0x%08x, expected 0x%08x", record, want);
    h.fail(text);
  }
  expect_register(h, kRegFailedJobId, failed.descriptor.job_id(), "FAILED_JOB_ID");
  expect_one_tag_record(h, record, failed.descriptor.job_id(), false);
  expect_register(h, kRegErrStatus, 0xA, "ERR_STATUS after a record write error of a job with a data error");
  if ((h.reg_read(kRegIrqStatus) & 0xA) != 0xA) h.fail("IRQ_STATUS[1] or [3] not set");
  const unsigned head = h.reg_read(kRegRingHead);
  const unsigned next = h.jobs.back()->record_seen ? record_index + 2 : record_index + 1;
  if (head != next) h.fail("RING_HEAD " + std::to_string(head) + " after the record error, expected " + std::to_string(next));
  h.reg_write(kRegFailedRecord, 1);
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
  h.reg_write(kRegCtrl, 3);
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, record_index + 2, "RING_HEAD after the second restart");
  expect_clean_errors(h, 0);
  h.check_counters();
}

// EXOKAY on a Q read, an output write, a descriptor fetch and a record write, each of which
// the block must count as an error
void test_bus_exokay(Harness& h) {
  start(h, 4);
  const Shape shape{1, 128, 64, 128, 128};
  const Tensors read_error = make_tensors(h, shape);
  const uint64_t q = read_error.layout.q + 40 * read_error.layout.token_stride;
  h.axi.errors.push_back({q, q + 32, true, false, 1, 1});
  std::printf("  submit %s with EXOKAY on a Q read\n", describe(shape).c_str());
  h.submit(descriptor_of(h, read_error)).expect_bus_error = true;
  const Tensors write_error = make_tensors(h, shape);
  const uint64_t o = write_error.layout.o + 90 * write_error.layout.token_stride;
  h.axi.errors.push_back({o, o + 32, false, true, 1, 1});
  std::printf("  submit %s with EXOKAY on an output write\n", describe(shape).c_str());
  h.submit(descriptor_of(h, write_error)).expect_bus_error = true;
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegErrStatus, 0x8, "ERR_STATUS after EXOKAY on job data");
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);

  // Descriptor fetch at ring index 2
  h.axi.errors.push_back({kRingBase + 2 * 64, kRingBase + 3 * 64, true, false, 1, 1});
  for (unsigned i = 0; i < 2; ++i) submit_shape(h, {1, 64, 32, 64, 64});
  if (h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 60'000)) {
    expect_register(h, kRegRingHead, 2, "RING_HEAD after EXOKAY on a fetch");
    expect_register(h, kRegErrStatus, 0x1, "ERR_STATUS after EXOKAY on a fetch");
    h.reg_write(kRegErrStatus, 0x1F);
    h.reg_write(kRegIrqStatus, 0xF);
    h.reg_write(kRegCtrl, 3);
  } else {
    h.fail("ring did not halt after EXOKAY on a descriptor fetch");
  }
  finish_jobs(h, 2'000'000);

  // Record write at ring index 4
  h.axi.errors.push_back({kCompBase + 4 * 32, kCompBase + 5 * 32, false, true, 1, 1});
  Job& failed = submit_shape(h, {1, 64, 32, 64, 64});
  failed.record_expected = false;
  if (h.wait_for([&] { return (h.reg_read(kRegStatus) & 2) != 0; }, 60'000)) {
    const uint32_t want = 1u | (uint32_t(failed.expected.status) << 8) | (failed.expected.nonfinite ? 1u << 16 : 0u) |
                          (4u << 20);
    expect_register(h, kRegFailedRecord, want, "FAILED_RECORD after EXOKAY on a record write");
    expect_register(h, kRegErrStatus, 0x2, "ERR_STATUS after EXOKAY on a record write");
    for (uint32_t tag = 0; tag < 4; ++tag) h.reg_write(0x080 + 8 * tag, 1);
    h.reg_write(kRegFailedRecord, 1);
    h.reg_write(kRegErrStatus, 0x1F);
    h.reg_write(kRegIrqStatus, 0xF);
    h.reg_write(kRegCtrl, 3);
  } else {
    h.fail("ring did not halt after EXOKAY on a record write");
  }
  finish_jobs(h, 2'000'000);
  expect_register(h, kRegRingHead, 5, "RING_HEAD at the end");
  h.check_counters();
}

// Invalid values of the descriptor fields the errors test leaves out, valid descriptors with every
// unlisted bit set, dense jobs with window fields set, and large and small softmax scales
void test_descriptor_fields(Harness& h) {
  start(h);
  if (CIT_HAS_STA) use_window_key_sets(h);
  const Shape small{1, 128, 64, 128, 130};
  submit_shape(h, small);

  std::vector<std::pair<const char*, std::function<void(Descriptor&)>>> broken = {
      {"Q base not 256-aligned", [](Descriptor& d) { d.word[4] += 64; }},
      {"V base not 256-aligned", [](Descriptor& d) { d.word[8] += 128; }},
      {"Q and O head stride not 256-aligned", [](Descriptor& d) { d.word[13] += 32; }},
      {"query length 32,769", [](Descriptor& d) { d.word[2] = (d.word[2] & 0xFFFF0000u) | 32768u; }},
      {"key length 32,769", [](Descriptor& d) { d.word[2] = (d.word[2] & 0xFFFFu) | (32768u << 16); }},
      {"query length 65,536", [](Descriptor& d) { d.word[2] |= 0xFFFFu; }},
      {"key length 65,536", [](Descriptor& d) { d.word[2] |= 0xFFFF0000u; }},
      {"127 heads", [](Descriptor& d) { d.word[0] |= 0x7Fu << 8; }},
      {"token stride 0", [](Descriptor& d) { d.word[12] = 0; }},
      {"token stride 2d + 32", [](Descriptor& d) { d.word[12] = 288; }},
      {"d = 64 with token stride 64", [](Descriptor& d) { d.word[0] &= ~4u; d.word[12] = 64; }},
  };
  if (CIT_HAS_STA) {
    // 0x1807'0700 is a 1 x 8 x 8 grid of 1 x 8 x 8 tiles
    broken.push_back({"windowed with the Q base not 256-aligned", [](Descriptor& d) {
                        d.word[0] |= 2u;
                        d.word[3] = 0x1807'0700u;
                        d.word[4] += 32;
                      }});
    broken.push_back({"windowed with a token stride below 2d", [](Descriptor& d) {
                        d.word[0] |= 2u;
                        d.word[3] = 0x1807'0700u;
                        d.word[12] = 128;
                      }});
  }
  for (auto& [name, edit] : broken) {
    Descriptor descriptor = descriptor_of(h, make_tensors(h, small));
    edit(descriptor);
    std::printf("  submit invalid: %s\n", name);
    Job& job = h.submit(descriptor);
    if (job.expected.status != kStatusInvalid) h.fail(std::string("model accepts ") + name);
  }

  // Unlisted bits, and window, group and grid fields that dense mode ignores
  auto set_unlisted = [](Descriptor& d) {
    d.word[0] |= 0xFFFF'80C0u;
    d.word[3] = 0xFFFF'FFFFu;
    for (int word : {5, 7, 9, 11}) d.word[word] |= 0xFFFF'FF00u;
    d.word[12] |= 0xFF00'0000u;
  };
  for (const Shape& shape : {Shape{1, 128, 64, 130, 200}, Shape{3, 64, 32, 100, 70}}) {
    Descriptor descriptor = descriptor_of(h, make_tensors(h, shape));
    set_unlisted(descriptor);
    std::printf("  submit %s with every unlisted bit set\n", describe(shape).c_str());
    Job& job = h.submit(descriptor);
    if (job.expected.status != kStatusOk) h.fail("model rejects a descriptor with unlisted bits: " + job.expected.invalid_reason);
  }

  // Softmax scales: only 0x00000000 selects 1/sqrt(d)
  const std::pair<uint32_t, const char*> scales[] = {{0x41000000u, "8.0"}, {0x3C000000u, "2^-7"}};
  for (auto [scale, name] : scales) {
    for (int head_dim : {128, 64}) {
      const Shape shape{head_dim == 64 ? 2u : 1u, head_dim, 64, 100, 150};
      Descriptor descriptor = descriptor_of(h, make_tensors(h, shape));
      descriptor.word[15] = scale;
      std::printf("  submit %s with softmax scale %s\n", describe(shape).c_str(), name);
      h.submit(descriptor);
    }
  }

  // Windowed mode ignores the length fields
  if (CIT_HAS_STA) {
    WindowShape shape;
    shape.grid = {4, 8, 8};
    shape.tile_log2 = {0, 3, 3};
    shape.window = {2, 1, 1};
    shape.group_log2 = {2, 0, 1};
    TensorLayout layout = h.allocate(1, 128, 256, 256);
    h.fill_gaussian(layout.q, 1, 256, 128, layout.token_stride, layout.q_head_stride, 1.5, 0.2);
    h.fill_gaussian(layout.k, 1, 256, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
    h.fill_gaussian(layout.v, 1, 256, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.1);
    Descriptor descriptor = h.windowed_descriptor(layout, 1, 128, 128, shape);
    descriptor.word[0] |= 0xE000'80C0u;
    descriptor.word[2] = 0xFFFF'FFFFu;
    descriptor.word[3] |= 0xC000'0000u;
    std::printf("  submit windowed 4x8x8 grid with length fields of 65,536 and unlisted bits set\n");
    Job& job = h.submit(descriptor);
    if (job.expected.status == kStatusOk) {
      prepare_window_keys(h, job);
    } else {
      h.fail("model rejects the windowed job: " + job.expected.invalid_reason);
    }
  }
  submit_shape(h, small);
  finish_jobs(h, 5'000'000);
  expect_clean_errors(h, 1u << 2);
  if (!(h.reg_read(kRegErrStatus) & (1u << 2))) h.fail("ERR_STATUS[2] not set by invalid descriptors");
  h.check_counters();
}

// Reset with output writes and records in flight, a write and a read in the first cycle after it,
// then clean jobs
void test_reset_writes(Harness& h) {
  start(h);
  h.axi.config.write_latency = 300;
  submit_shape(h, {2, 128, 64, 256, 128});
  submit_shape(h, {3, 64, 32, 200, 64});
  if (!h.wait_for([&] { return h.axi.outstanding_writes() >= 4; }, 2'000'000)) {
    h.fail("never had four writes outstanding");
  }
  std::printf("  reset with %u reads and %u writes outstanding\n", h.axi.outstanding_reads(),
              h.axi.outstanding_writes());
  h.assert_reset(2);
  h.reg_write(kRegRingBaseLo, 0x40);
  expect_register(h, kRegRingBaseLo, 0x40, "RING_BASE_LO written in the first cycle after reset");
  for (auto [offset, name] : {std::pair<uint32_t, const char*>{kRegRingSize, "RING_SIZE"},
                              {kRegRingTail, "RING_TAIL"}, {kRegRingHead, "RING_HEAD"}, {kRegCtrl, "CTRL"},
                              {kRegStatus, "STATUS"}, {kRegIrqStatus, "IRQ_STATUS"}, {kRegIrqEnable, "IRQ_ENABLE"},
                              {kRegCompBaseLo, "COMP_BASE_LO"}}) {
    expect_register(h, offset, 0, name);
  }
  if (h.reg_read64(kRegPerfWrLo) != 0) h.fail("PERF_WR not cleared by reset");

  // A second reset of one cycle with a read of ID waiting from the first cycle after it
  h.assert_reset(1);
  unsigned edges = 0;
  if (h.reg_read_timed(kRegId, &edges) != 0x43495430u) h.fail("ID read after a one-cycle reset returned wrong data");
  if (edges != 4) h.fail("first access after a one-cycle reset accepted on rising edge " + std::to_string(edges));

  h.monitor_read_bytes = h.monitor_write_bytes = 0;
  h.axi.config.write_latency = 200;
  start(h);
  submit_shape(h, {1, 128, 32, 128, 200});
  submit_shape(h, {2, 64, 64, 100, 100});
  finish_jobs(h, 2'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// Softmax scales that are negative, subnormal or not finite make the descriptor invalid, and the
// smallest normal and a large scale are used as given
void test_scale_corners(Harness& h) {
  start(h);
  struct Corner {
    uint32_t scale;
    const char* name;
    bool valid;
  };
  const Corner corners[] = {
      {0x80000000u, "-0", false},          {0x00000001u, "2^-149", false},
      {0x007FFFFFu, "largest subnormal", false}, {0xBD23D70Au, "-0.04", false},
      {0xC0800000u, "-4.0", false},        {0x7F800000u, "+inf", false},
      {0x7FC00000u, "NaN", false},         {0x00800000u, "2^-126", true},
      {0x40800000u, "4.0", true},
  };
  for (const Corner& corner : corners) {
    for (const Shape& shape : {Shape{1, 128, 64, 100, 150}, Shape{2, 64, 32, 70, 130}}) {
      Descriptor descriptor = descriptor_of(h, make_tensors(h, shape));
      descriptor.word[15] = corner.scale;
      std::printf("  submit %s with softmax scale %s\n", describe(shape).c_str(), corner.name);
      Job& job = h.submit(descriptor);
      if ((job.expected.status == kStatusOk) != corner.valid) {
        h.fail(std::string("model status for softmax scale ") + corner.name);
      }
    }
  }
  finish_jobs(h, 2'000'000);
  expect_clean_errors(h, 1u << 2);
  h.check_counters();
}

// Tensors that end right below the top of the 40-bit address space: Q and O of a second head, then
// K rows within one head
void test_address_wrap(Harness& h) {
  start(h);
  constexpr uint64_t kTop = uint64_t(1) << 40;
  TensorLayout heads{};
  heads.token_stride = 256;
  heads.q_head_stride = 0x10000;
  heads.kv_head_stride = 0x8000;
  heads.q = kTop - 0x18000;  // head 1 ends at 2^40 - 1
  heads.o = kTop - 0x20000;  // head 1 between the two Q heads
  heads.k = h.allocate_bytes(2 * heads.kv_head_stride);
  heads.v = h.allocate_bytes(2 * heads.kv_head_stride);
  h.fill_gaussian(heads.q, 2, 128, 128, heads.token_stride, heads.q_head_stride, 1.0, 0.2);
  h.fill_gaussian(heads.k, 2, 128, 128, heads.token_stride, heads.kv_head_stride, 1.0, 0.0);
  h.fill_gaussian(heads.v, 2, 128, 128, heads.token_stride, heads.kv_head_stride, 1.0, 0.1);
  std::printf("  submit H=2 d=128 g=64 Lq=128 Lk=128, Q and O of head 1 right below the top\n");
  h.submit(h.dense_descriptor(heads, 2, 128, 64, 128, 128));
  finish_jobs(h, 2'000'000);

  // K rows up to 2^40 - 1, over the first job's tensors
  TensorLayout rows{};
  rows.token_stride = 256;
  rows.q_head_stride = 0x8000;
  rows.kv_head_stride = 0x10000;
  rows.k = kTop - 0xC000;
  rows.q = h.allocate_bytes(rows.q_head_stride);
  rows.v = h.allocate_bytes(rows.kv_head_stride);
  rows.o = h.allocate_bytes(rows.q_head_stride);
  h.fill_gaussian(rows.q, 1, 128, 128, rows.token_stride, rows.q_head_stride, 1.0, 0.2);
  h.fill_gaussian(rows.k, 1, 192, 128, rows.token_stride, rows.kv_head_stride, 1.0, 0.0);
  h.fill_gaussian(rows.v, 1, 192, 128, rows.token_stride, rows.kv_head_stride, 1.0, 0.1);
  std::printf("  submit H=1 d=128 g=32 Lq=128 Lk=192, K rows up to the top\n");
  h.submit(h.dense_descriptor(rows, 1, 128, 32, 128, 192));
  finish_jobs(h, 2'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
}

// ADDRESS RANGE
constexpr uint64_t kAddressTop = uint64_t(1) << 40;
constexpr char kTensorNames[] = "QKVO";

// A dense job with one tensor at a given base near the top and the other three allocated below
struct TopJob {
  Shape shape;
  int tensor;  // 0 Q, 1 K, 2 V, 3 O
  uint64_t base;
  uint64_t token_stride;
  uint64_t q_head_stride;
  uint64_t kv_head_stride;
};

uint64_t tensor_last_byte(const TopJob& top) {
  const bool query_side = top.tensor == 0 || top.tensor == 3;
  const uint64_t head_stride = query_side ? top.q_head_stride : top.kv_head_stride;
  const uint64_t length = query_side ? top.shape.query_length : top.shape.key_length;
  return top.base + (top.shape.heads - 1) * head_stride + (length - 1) * top.token_stride +
         2 * top.shape.head_dim - 1;
}

// The model must agree with the rule computed here, and reject for this tensor only
void expect_model_agrees(Harness& h, const Job& job, int tensor, uint64_t last_byte) {
  const bool valid = last_byte < kAddressTop;
  if ((job.expected.status == kStatusOk) != valid) {
    h.fail(std::string("model ") + (valid ? "rejects" : "accepts") + " a " + kTensorNames[tensor] +
           " tensor ending at " + std::to_string(last_byte) + ": " + job.expected.invalid_reason);
  } else if (!valid && job.expected.invalid_reason != std::string(1, kTensorNames[tensor]) + " tensor end") {
    h.fail("model rejects for another rule: " + job.expected.invalid_reason);
  }
}

Job& submit_top(Harness& h, const TopJob& top, const char* note) {
  const Shape& s = top.shape;
  const uint64_t last_byte = tensor_last_byte(top);
  TensorLayout layout{};
  layout.token_stride = top.token_stride;
  layout.q_head_stride = top.q_head_stride;
  layout.kv_head_stride = top.kv_head_stride;
  uint64_t* bases[4] = {&layout.q, &layout.k, &layout.v, &layout.o};
  for (int tensor = 0; tensor < 4; ++tensor) {
    const uint64_t head_stride = tensor == 0 || tensor == 3 ? top.q_head_stride : top.kv_head_stride;
    *bases[tensor] = tensor == top.tensor ? top.base : h.allocate_bytes(s.heads * head_stride);
  }

  // Rows past the top are not written, because the memory image would wrap them to address 0
  const double sigmas[3] = {1.5, 1.0, 1.0};
  const double means[3] = {0.2, 0.0, 0.1};
  for (int tensor = 0; tensor < 3; ++tensor) {
    if (tensor == top.tensor && last_byte >= kAddressTop) continue;
    h.fill_gaussian(*bases[tensor], s.heads, tensor == 0 ? s.query_length : s.key_length, s.head_dim,
                    top.token_stride, tensor == 0 ? top.q_head_stride : top.kv_head_stride, sigmas[tensor],
                    means[tensor]);
  }

  std::printf("  submit %s, %c ends at 0x%010llx, %s\n", describe(s).c_str(), kTensorNames[top.tensor],
              static_cast<unsigned long long>(last_byte), note);
  Job& job = h.submit(h.dense_descriptor(layout, s.heads, s.head_dim, s.group, s.query_length, s.key_length));
  expect_model_agrees(h, job, top.tensor, last_byte);
  return job;
}

// Waits for the records, prints the status of each job from first on and the status registers,
// then checks the registers. The ring must not halt.
void expect_range_status(Harness& h, size_t first, uint32_t err_status, uint32_t irq_status,
                         const std::string& what) {
  finish_jobs(h, 4'000'000);
  for (size_t index = first; index < h.jobs.size(); ++index) {
    const Job& job = *h.jobs[index];
    std::printf("  ring index %u: record status %d, expected %d, %llu output mismatches\n", job.ring_index,
                job.record_status, job.expected.status, static_cast<unsigned long long>(job.mismatches));
  }
  const uint32_t err = h.reg_read(kRegErrStatus);
  const uint32_t irq = h.reg_read(kRegIrqStatus);
  const uint32_t status = h.reg_read(kRegStatus);
  std::printf("  after %s: ERR_STATUS 0x%x (expected 0x%x), IRQ_STATUS 0x%x (expected 0x%x), STATUS 0x%x\n",
              what.c_str(), err, err_status, irq, irq_status, status);
  if (err != err_status) h.fail("ERR_STATUS wrong after " + what);
  if (irq != irq_status) h.fail("IRQ_STATUS wrong after " + what);
  if (status != 0) h.fail("STATUS not 0 after " + what);
  h.reg_write(kRegErrStatus, 0x1F);
  h.reg_write(kRegIrqStatus, 0xF);
}

// The job that ends at 2^40 - 1 runs alone. The descriptors one step past it follow with a valid
// job behind them, so that any read or write the block makes for them lies outside every job in
// flight and fails the scoreboard.
void run_top_cases(Harness& h, const TopJob& edge, const std::vector<std::pair<TopJob, const char*>>& past,
                   const Shape& next) {
  const std::string name = std::string(1, kTensorNames[edge.tensor]) + " at d = " + std::to_string(edge.shape.head_dim);
  size_t first = h.jobs.size();
  submit_top(h, edge, "the last byte below 2^40");
  expect_range_status(h, first, 0, 0x1, name + " ending at 2^40 - 1");
  first = h.jobs.size();
  for (const auto& [top, note] : past) submit_top(h, top, note);
  submit_shape(h, next);
  expect_range_status(h, first, 0x4, 0x5, name + " ending past 2^40");
}

// Head strides from the longest length of the cases, so heads never overlap
uint64_t spaced_head_stride(unsigned length, uint64_t token_stride) {
  return ((length + 1) * token_stride + 255) / 256 * 256 + 256;
}

// Each of Q, K, V and O ends at 2^40 - 1, then one step past it by its base, by its head stride alone
// and by one more token alone, at d = 64 and 128; then a windowed job whose length is T * H * W, and the
// tensors that used to wrap to address 0.
void test_address_range(Harness& h) {
  start(h);
  if (CIT_HAS_STA) use_window_key_sets(h);
  h.axi.config.read_latency = 60;
  h.axi.config.write_latency = 60;

  for (const Shape& shape : {Shape{2, 128, 64, 64, 66}, Shape{3, 64, 32, 64, 66}}) {
    const uint64_t token_stride = 2 * shape.head_dim;
    for (int tensor = 0; tensor < 4; ++tensor) {
      const bool query_side = tensor == 0 || tensor == 3;
      const unsigned length = query_side ? shape.query_length : shape.key_length;
      TopJob edge{shape, tensor, 0, token_stride, spaced_head_stride(shape.query_length, token_stride),
                  spaced_head_stride(shape.key_length, token_stride)};
      const uint64_t head_stride = query_side ? edge.q_head_stride : edge.kv_head_stride;
      edge.base = kAddressTop - (shape.heads - 1) * head_stride - (length - 1) * token_stride - 2 * shape.head_dim;

      TopJob base = edge;
      base.base += 256;
      TopJob head = edge;
      (query_side ? head.q_head_stride : head.kv_head_stride) += 256;
      TopJob token = edge;
      (query_side ? token.shape.query_length : token.shape.key_length) += 1;
      run_top_cases(h, edge,
                    {{base, "base 256 higher"}, {head, "head stride 256 larger"}, {token, "one more token"}},
                    {1, shape.head_dim, 64, 64, 64});
    }
  }

  // Windowed O of T * H * W = 128 tokens. The length fields would give 65,536 tokens for the job
  // that fits and 1 for the one past the top, so only the grid decides.
  if (CIT_HAS_STA) {
    WindowShape window;
    window.grid = {2, 8, 8};
    window.tile_log2 = {0, 3, 3};
    window.window = {2, 1, 1};
    window.group_log2 = {1, 0, 2};
    TensorLayout layout = h.allocate(1, 128, 128, 128);
    h.fill_gaussian(layout.q, 1, 128, 128, layout.token_stride, layout.q_head_stride, 1.5, 0.2);
    h.fill_gaussian(layout.k, 1, 128, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.0);
    h.fill_gaussian(layout.v, 1, 128, 128, layout.token_stride, layout.kv_head_stride, 1.0, 0.1);
    layout.o = kAddressTop - 128 * layout.token_stride;
    Descriptor fits = h.windowed_descriptor(layout, 1, 128, 64, window);
    fits.word[2] = 0xFFFF'FFFFu;
    std::printf("  submit windowed 2x8x8 grid, O ends at 0x%010llx, length fields of 65,536\n",
                static_cast<unsigned long long>(kAddressTop - 1));
    size_t first = h.jobs.size();
    Job& fitting = h.submit(fits);
    expect_model_agrees(h, fitting, 3, kAddressTop - 1);
    if (fitting.expected.status == kStatusOk) prepare_window_keys(h, fitting);
    expect_range_status(h, first, 0, 0x1, "a windowed O ending at 2^40 - 1");

    Descriptor past = fits;
    past.set_address(3, layout.o + 256);
    past.word[2] = 0;
    std::printf("  submit windowed 2x8x8 grid, O ends at 0x%010llx, length fields of 1\n",
                static_cast<unsigned long long>(kAddressTop + 255));
    first = h.jobs.size();
    expect_model_agrees(h, h.submit(past), 3, kAddressTop + 255);
    submit_shape(h, {1, 128, 64, 64, 100});
    expect_range_status(h, first, 0x4, 0x5, "a windowed O ending past 2^40");
  }

  // Head 1 of Q wholly past the top with head 0 below it, and K rows from 64 on past the top of a
  // single head, which wrapped to address 0 before the rule
  TopJob second_head{{2, 128, 64, 128, 128}, 0, kAddressTop - 0x8000, 256, 0x10000, 0x8000};
  TopJob key_rows{{1, 128, 32, 128, 192}, 1, kAddressTop - 0x4000, 256, 0x8000, 0x10000};
  const size_t first = h.jobs.size();
  submit_top(h, second_head, "head 1 past the top");
  submit_top(h, key_rows, "K rows from 64 on past the top");
  submit_shape(h, {2, 64, 64, 100, 64});
  expect_range_status(h, first, 0x4, 0x5, "tensors that used to wrap");
  h.check_counters();
}

// WRITE ORDER
// Prints the write order counts, and fails on W beats left without an AW or held past the bound
const WriteOrderCounts& report_write_order(Harness& h) {
  const WriteOrderCounts& order = h.axi.write_order();
  std::printf("  write order: %llu bursts with the first W beat on the edge of its AW (first at cycle %llu), "
              "%llu bursts and %llu beats with W ahead of AW (first at cycle %llu), at most %u beats held, "
              "AWREADY low in %llu and WREADY low in %llu of %llu cycles\n",
              static_cast<unsigned long long>(order.bursts_with_address),
              static_cast<unsigned long long>(order.first_with_address_cycle),
              static_cast<unsigned long long>(order.bursts_ahead_of_address),
              static_cast<unsigned long long>(order.beats_ahead_of_address),
              static_cast<unsigned long long>(order.first_ahead_cycle), order.peak_held_beats,
              static_cast<unsigned long long>(order.awready_low_cycles),
              static_cast<unsigned long long>(order.wready_low_cycles),
              static_cast<unsigned long long>(order.cycles));
  if (h.axi.held_write_beats()) {
    h.fail(std::to_string(h.axi.held_write_beats()) + " W beats accepted without an AW by the end");
  }
  if (order.peak_held_beats > h.axi.config.write_ahead_beats) {
    h.fail("memory held " + std::to_string(order.peak_held_beats) + " W beats ahead, above its bound of " +
           std::to_string(h.axi.config.write_ahead_beats));
  }
  return order;
}

// AWREADY and WREADY high in every cycle, so an AW and the first W beat of its burst can be taken
// on one edge
void test_write_same_edge(Harness& h) {
  h.axi.config.ready_stall_percent = 0;
  h.axi.config.aw_stall_percent = 0;
  h.axi.clear_write_order();
  start(h);
  submit_shape(h, {1, 64, 32, 64, 64});
  finish_jobs(h, 2'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
  const WriteOrderCounts& order = report_write_order(h);
  if (order.awready_low_cycles || order.wready_low_cycles) h.fail("AWREADY or WREADY was low in some cycle");
  if (!order.bursts_with_address) h.fail("no AW was accepted on the edge of its first W beat");
}

// AWREADY low in most cycles and WREADY high in every cycle, so W beats are taken while their AW
// waits. The DMA was seen to run at most 16 beats ahead, so a buffer of 32 never fills.
void test_write_data_ahead(Harness& h) {
  h.axi.config.ready_stall_percent = 0;
  h.axi.config.aw_stall_percent = 80;
  h.axi.config.write_ahead_beats = 32;
  h.axi.clear_write_order();
  start(h);
  submit_shape(h, {1, 64, 32, 64, 64});
  submit_shape(h, {2, 128, 64, 130, 100});
  submit_shape(h, {3, 64, 128, 200, 70});
  finish_jobs(h, 10'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
  const WriteOrderCounts& order = report_write_order(h);
  if (order.wready_low_cycles) h.fail("WREADY was low in some cycle");
  if (!order.bursts_ahead_of_address) h.fail("no W burst started ahead of its AW");
}

// Random AWREADY and WREADY stalls, W buffers of 1 to 32 beats, latencies and bandwidth caps per job
void test_write_order_random(Harness& h) {
  h.axi.clear_write_order();
  start(h, 3);
  std::uniform_int_distribution<unsigned> length(64, 300);
  for (int job = 0; job < 8; ++job) {
    auto pick = [&](unsigned count) { return static_cast<unsigned>(h.random() % count); };
    const int head_dim = pick(2) ? 128 : 64;
    const Shape shape{1 + pick(3), head_dim, 32 << pick(3), length(h.random), length(h.random)};
    h.axi.config.ready_stall_percent = pick(40);
    h.axi.config.aw_stall_percent = pick(70);
    h.axi.config.write_ahead_beats = 1 + pick(32);
    h.axi.config.write_latency = 20 + pick(280);
    h.axi.config.latency_jitter = pick(100);
    h.axi.config.write_bytes_per_cycle = 8 << pick(3);
    std::printf("  stalls %u%% on AR, AW and W, %u%% more on AW, W buffer of %u beats\n",
                h.axi.config.ready_stall_percent, h.axi.config.aw_stall_percent, h.axi.config.write_ahead_beats);
    submit_shape(h, shape, 1.0, pick(2) ? 2 * head_dim : 0);
  }
  finish_jobs(h, 40'000'000);
  expect_clean_errors(h, 0);
  h.check_counters();
  const WriteOrderCounts& order = report_write_order(h);
  if (!order.beats_ahead_of_address) h.fail("no W beat was accepted ahead of its AW");
}

// Lq = 32,768 against a short key length
void test_long_query(Harness& h) {
  start(h);
  h.axi.config.read_latency = 100;
  submit_shape(h, {1, 128, 64, 32768, 100});
  finish_jobs(h, 60'000'000);
  h.check_counters();
}

// Lk = 32,768 against one query block
void test_long_key(Harness& h) {
  start(h);
  h.axi.config.read_latency = 100;
  submit_shape(h, {1, 128, 128, 128, 32768});
  finish_jobs(h, 60'000'000);
  h.check_counters();
}

// An input file from the error-bound generator, run bit-exact
void test_generator(Harness& h) {
  const char* path = std::getenv("CIT_GENERATOR_CASE");
  if (!path) {
    h.fail("CIT_GENERATOR_CASE is not set");
    return;
  }
  std::ifstream stream(path, std::ios::binary);
  if (!stream) {
    h.fail(std::string("cannot open ") + path);
    return;
  }
  // Header: heads, d, g, Lq, Lk, then Q, K and V as [head][token][d] BF16
  uint32_t header[5];
  stream.read(reinterpret_cast<char*>(header), sizeof header);
  const Shape shape{header[0], static_cast<int>(header[1]), static_cast<int>(header[2]), header[3], header[4]};
  start(h);
  TensorLayout l = h.allocate(shape.heads, shape.head_dim, shape.query_length, shape.key_length);
  const uint64_t bases[3] = {l.q, l.k, l.v};
  const unsigned lengths[3] = {shape.query_length, shape.key_length, shape.key_length};
  const uint64_t head_strides[3] = {l.q_head_stride, l.kv_head_stride, l.kv_head_stride};
  for (int tensor = 0; tensor < 3; ++tensor) {
    std::vector<uint16_t> values(static_cast<size_t>(shape.heads) * lengths[tensor] * shape.head_dim);
    stream.read(reinterpret_cast<char*>(values.data()), static_cast<std::streamsize>(values.size() * 2));
    if (!stream) {
      h.fail("generator case file is short");
      return;
    }
    size_t index = 0;
    h.fill_tensor(bases[tensor], shape.heads, lengths[tensor], shape.head_dim, l.token_stride,
                  head_strides[tensor], [&](unsigned, unsigned, unsigned) { return values[index++]; });
  }
  std::printf("  submit generator case %s\n", describe(shape).c_str());
  h.submit(h.dense_descriptor(l, shape.heads, shape.head_dim, shape.group, shape.query_length,
                              shape.key_length));
  finish_jobs(h, 40'000'000);
  expect_clean_errors(h, 0);
}

// Target 1: dense self-attention, d = 128, 4,096 tokens, 8 heads
void test_perf(Harness& h) {
  h.axi.config.ready_stall_percent = 0;
  h.axi.config.valid_stall_percent = 0;
  h.axi.config.latency_jitter = 0;
  h.axi.config.read_latency = 200;
  h.axi.config.write_latency = 200;
  unsigned heads = 8;
  unsigned tokens = 4096;
  if (const char* value = std::getenv("CIT_PERF_HEADS")) heads = std::atoi(value);
  if (const char* value = std::getenv("CIT_PERF_TOKENS")) tokens = std::atoi(value);
  unsigned queries = tokens;
  if (const char* value = std::getenv("CIT_PERF_QUERIES")) queries = std::atoi(value);
  start(h);
  submit_shape(h, {heads, 128, 64, queries, tokens});
  finish_jobs(h, 400'000'000);
  const uint64_t busy = h.reg_read64(kRegPerfBusyLo);
  const uint64_t mac = h.reg_read64(kRegPerfMacLo);
  const double utilization = busy ? mac / (4.0 * busy) : 0.0;
  std::printf("[perf] heads %u queries %u keys %u: PERF_BUSY %llu PERF_MAC %llu utilization %.2f%% (target 90%%)\n",
              heads, queries, tokens, (unsigned long long)busy, (unsigned long long)mac, 100.0 * utilization);
  if (utilization < 0.90) h.fail("target 1 missed: utilization below 90%");
  h.check_counters();
}

const TestMap kTests = {
    {"smoke", test_smoke},
    {"shapes_d128", test_shapes_d128},
    {"shapes_d64", test_shapes_d64},
    {"lengths", test_lengths},
    {"corners", test_corners},
    {"cross_inf", test_cross_inf},
    {"overflow", test_overflow},
    {"multipass", test_multipass},
    {"reorder_d64", test_reorder_d64},
    {"errors", test_errors},
    {"ring_halt", test_ring_halt},
    {"reset", test_reset},
    {"threshold", test_threshold},
    {"random_jobs", test_random_jobs},
    {"fence", test_fence},
    {"record_errors", test_record_errors},
    {"record_burst", test_record_burst},
    {"registers", test_registers},
    {"ring_control", test_ring_control},
    {"bus_errors", test_bus_errors},
    {"bus_exokay", test_bus_exokay},
    {"descriptor_fields", test_descriptor_fields},
    {"scale_corners", test_scale_corners},
    {"reset_writes", test_reset_writes},
    {"address_wrap", test_address_wrap},
    {"address_range", test_address_range},
    {"write_same_edge", test_write_same_edge},
    {"write_data_ahead", test_write_data_ahead},
    {"write_order_random", test_write_order_random},
    {"long_query", test_long_query},
    {"long_key", test_long_key},
    {"generator", test_generator},
    {"perf", test_perf},
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Verilated::commandArgs(argc, argv);
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  TestMap tests = kTests;
  add_window_tests(tests);
  add_int8_tests(tests);
  add_abort_tests(tests);
  add_rotation_tests(tests);
  auto test = tests.find(name);
  if (test == tests.end()) {
    std::printf("unknown test '%s'; tests:", name.c_str());
    for (auto& [key, value] : tests) std::printf(" %s", key.c_str());
    std::printf("\n");
    return 2;
  }
  std::printf("[%s] seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
  Harness harness(name, seed);
  try {
    test->second(harness);
  } catch (const WatchdogExpired&) {
    harness.fail("test stopped by the watchdog");
  }
  return harness.finish();
}
