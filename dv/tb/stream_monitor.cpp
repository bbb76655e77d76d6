#include "stream_monitor.h"

#include <algorithm>
#include <cstdio>

#include "harness.h"

#if __has_include("Vcit_top__Dpi.h")
#include "Vcit_top__Dpi.h"
#endif

namespace cit {

namespace {

constexpr int kKindQ = 0;
constexpr int kKindK = 1;
constexpr int kKindV = 2;
constexpr int kPostQBlock = 0;
constexpr int kPostKvTile = 1;
constexpr unsigned kStageSlotWords = 512;
constexpr unsigned kStageSlots = 4;
constexpr unsigned kFirstKvSlot = 8;  // four staging and four Q slots ahead of the KV slots
constexpr unsigned kMaxMessages = 30;

StreamMonitor* g_monitor = nullptr;

}  // namespace

uint64_t key_hash(uint32_t token) {
  uint64_t z = token + 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void set_stream_monitor(StreamMonitor* monitor) { g_monitor = monitor; }

uint64_t StreamMonitor::cycle() const { return harness_->cycle(); }

void StreamMonitor::error(Bound* bound, const std::string& text) {
  if (bound) ++bound->errors;
  if (++messages_ <= kMaxMessages) {
    harness_->fail("stream monitor: " + text);
  } else {
    harness_->count_failure();
  }
}

void StreamMonitor::reset() {
  for (auto& tag : by_tag_) tag.reset();
  bound_.clear();
  works_.clear();
  reads_.clear();
  q_slots_.clear();
  k_slots_.clear();
  v_slots_.clear();
  for (auto& block : block_) block = Block{};
  for (auto& since : drain_since_) since = UINT64_MAX;
  slot_counts_.clear();
  for (auto& counts : drain_counts_) counts.clear();
  slot_tag_.clear();
  drains.clear();
  slot_adds.clear();
  kv_held_.clear();
  kv_busy_.clear();
  unit_releases_.clear();
  fetched_.clear();
  kv_slots_held = kv_slots_held_peak = kv_slots_busy = kv_slots_busy_peak = unread_posts_peak = 0;
  adds_on_unread_slots = adds_waited = kv_refetches = refetches_while_posted = kv_unit_releases = 0;
  for (unsigned tag = 0; tag < 4; ++tag) {
    last_add_[tag] = UINT64_MAX;
    tag_free_[tag] = false;
    late_behind_[tag] = 0;
  }
  settled_ = 0;
  quant_by_stage_.clear();
  quant_items.clear();
  quant_open_ = 0;
  for (auto& items : drained_items_) items.clear();
}

// JOBS
void StreamMonitor::on_job(int tag, bool windowed, bool d128, unsigned heads, uint64_t q, uint64_t k,
                           uint64_t v, uint64_t o, bool int8_out) {
  (void)int8_out;
  check_drain(tag, "job");
  tag_free_[tag & 3] = false;
  last_add_[tag & 3] = UINT64_MAX;
  auto bound = std::make_shared<Bound>();
  bound->tag = tag;
  bound->windowed = windowed;
  bound->d128 = d128;
  bound->heads = heads;
  for (auto& job : harness_->jobs) {
    const Descriptor& d = job->descriptor;
    if (job->done || job->monitor_bound || job->expected.status == kStatusInvalid) continue;
    if (d.address(0) == q && d.address(1) == k && d.address(2) == v && d.address(3) == o) {
      bound->job = job.get();
      job->monitor_bound = true;
      break;
    }
  }
  if (!bound->job) {
    char text[160];
    std::snprintf(text, sizeof text, "job of tag %d with Q at 0x%010llx matches no submitted job", tag,
                  static_cast<unsigned long long>(q));
    error(nullptr, text);
    by_tag_[tag & 3] = bound;
    return;
  }
  const Descriptor& d = bound->job->descriptor;
  if (windowed != d.windowed() || d128 != (d.head_dim() == 128) || heads != d.heads()) {
    error(bound.get(), "decoded job fields differ from the descriptor");
  }
  bound->base[0] = q;
  bound->base[1] = k;
  bound->base[2] = v;
  bound->head_stride[0] = d.q_head_stride();
  bound->head_stride[1] = bound->head_stride[2] = d.kv_head_stride();
  bound->token_stride = d.token_stride();
  if (d.windowed()) {
    const uint32_t grid = d.word[3];
    const unsigned tokens = ((grid & 0xFFu) + 1) * (((grid >> 8) & 0xFFu) + 1) * (((grid >> 16) & 0xFFu) + 1);
    bound->query_tokens = bound->key_tokens = tokens;
  } else {
    bound->query_tokens = d.query_length();
    bound->key_tokens = d.key_length();
  }
  bound->tally.assign(static_cast<size_t>(heads) * bound->query_tokens, KeyTally{});
  by_tag_[tag & 3] = bound;
  bound_.push_back(bound);
}

// FETCHES
void StreamMonitor::on_work(int tag, int kind, bool d128, int stage_slot, unsigned stage_beats,
                            uint64_t row_valid, unsigned half_valid, int dest_slot, bool dest_upper) {
  (void)d128;
  check_drain(tag, "quantizer work", work_clean_);
  note_event(tag);
  if (dest_slot >= static_cast<int>(kStageSlots)) slot_tag_[dest_slot] = tag & 3;
  if (kind != kKindQ && dest_slot >= static_cast<int>(kFirstKvSlot) && !kv_held_[dest_slot]) {
    kv_held_[dest_slot] = true;
    kv_slots_held_peak = std::max(kv_slots_held_peak, ++kv_slots_held);
    update_busy(dest_slot);
  }

  // A drain can drop a work item before its read is issued or before all of its beats land. The
  // staging slot is granted again only after that drain has settled, so such an item is retired here.
  auto& waiting = works_[stage_slot];
  while (!waiting.empty() && waiting.front().drained && waiting.front().matched < waiting.front().stage_beats) {
    waiting.pop_front();
  }
  auto& landing = quant_by_stage_[stage_slot];
  while (!landing.empty() && quant_items[landing.front()].drained) landing.pop_front();

  PendingWork work{};
  work.tag = tag;
  work.kind = kind;
  work.stage_beats = stage_beats;
  work.row_valid = row_valid;
  work.half_valid = half_valid;
  work.dest_slot = dest_slot;
  work.dest_upper = dest_upper;
  work.bound = by_tag_[tag & 3];
  if (work.bound && work.bound->job) work.content.job_sequence = work.bound->job->sequence;

  // An item offered before its tag's drain and taken in it is dropped like the items queued then
  const bool draining = drain_of(tag) != nullptr;
  work.drained = draining;
  works_[stage_slot].push_back(std::move(work));
  match(stage_slot);

  QuantItem item{};
  item.kind = kind;
  item.stage_beats = stage_beats;
  item.accept_cycle = cycle();
  item.dest_slot = dest_slot;
  item.tag = tag;
  item.stage_slot = stage_slot;
  if (by_tag_[tag & 3] && by_tag_[tag & 3]->job) item.job_sequence = by_tag_[tag & 3]->job->sequence;
  if (stage_beats == 0) item.ready_cycle = cycle();
  item.drained = draining;
  quant_items.push_back(item);
  if (draining) drained_items_[tag & 3].push_back(quant_items.size() - 1);
  if (stage_beats) quant_by_stage_[stage_slot].push_back(quant_items.size() - 1);
}

void StreamMonitor::on_read(int tag, uint64_t address, unsigned elem_beats, unsigned count0,
                            uint64_t stride0, unsigned count1, uint64_t stride1, unsigned count2,
                            uint64_t stride2, int dest_slot, unsigned dest_word_offset) {
  check_drain(tag, "read", read_clean_);
  note_event(tag);
  PendingRead read{tag, address, elem_beats, {count0, count1, count2}, {stride0, stride1, stride2},
                   dest_word_offset};
  reads_[dest_slot].push_back(read);
  match(dest_slot);
}

// Reads land in order in the staging slot of the oldest work item that still misses beats
void StreamMonitor::match(int stage_slot) {
  auto& works = works_[stage_slot];
  auto& reads = reads_[stage_slot];
  while (!works.empty()) {
    PendingWork& work = works.front();
    if (work.matched >= work.stage_beats) {
      if (work.matched > work.stage_beats) {
        error(work.bound.get(), "reads into staging slot " + std::to_string(stage_slot) +
                                    " carry more beats than its work item");
      }
      complete(work);
      works.pop_front();
      continue;
    }
    if (reads.empty()) break;
    apply(work, reads.front());
    reads.pop_front();
  }
}

void StreamMonitor::apply(PendingWork& work, const PendingRead& read) {
  Bound* bound = work.bound.get();
  const unsigned elements = read.count[0] * read.count[1] * read.count[2];
  work.matched += elements * read.elem_beats;
  if (read.tag != work.tag) error(bound, "read and work item of one staging slot have different tags");
  if (!bound || !bound->job) return;
  if (elements == 0 || elements > 64) {
    error(bound, "read of " + std::to_string(elements) + " rows");
    return;
  }
  const int tensor = work.kind;
  const unsigned lane = read.elem_beats == 8 ? 0 : read.offset / 4;
  if (read.elem_beats != 8 && read.elem_beats != 4) error(bound, "read element of " + std::to_string(read.elem_beats) + " beats");
  if ((read.elem_beats == 8) != bound->d128) error(bound, "read element length does not match d");
  Rows& rows = work.content.lane[lane & 1];
  unsigned n = 0;
  for (unsigned i2 = 0; i2 < read.count[2]; ++i2) {
    for (unsigned i1 = 0; i1 < read.count[1]; ++i1) {
      for (unsigned i0 = 0; i0 < read.count[0]; ++i0, ++n) {
        // Addresses wrap at 2^40, so a row below the base can belong to the tensor
        const uint64_t address =
            (read.address + i0 * read.stride[0] + i1 * read.stride[1] + i2 * read.stride[2]) & SparseMemory::kAddressMask;
        const uint64_t relative = (address - bound->base[tensor]) & SparseMemory::kAddressMask;
        const uint64_t head = relative / bound->head_stride[tensor];
        const uint64_t within = relative % bound->head_stride[tensor];
        const uint64_t token = within / bound->token_stride;
        const unsigned limit = tensor == 0 ? bound->query_tokens : bound->key_tokens;
        if (head >= bound->heads || within % bound->token_stride ||
            token >= limit) {
          char text[200];
          std::snprintf(text, sizeof text, "%c row %u read at 0x%010llx is no token row of its tensor",
                        "QKV"[tensor], n, static_cast<unsigned long long>(address));
          error(bound, text);
          continue;
        }
        if (rows.head >= 0 && rows.head != static_cast<int>(head)) error(bound, "one slot holds rows of two heads");
        rows.head = static_cast<int>(head);
        rows.token[n] = static_cast<int32_t>(token);
      }
    }
  }
}

void StreamMonitor::complete(PendingWork& work) {
  // The rows fetched must be exactly the rows the work item marks valid
  const bool d128 = work.bound ? work.bound->d128 : true;
  for (unsigned lane = 0; lane < (d128 ? 1u : 2u); ++lane) {
    if (!d128 && !((work.half_valid >> lane) & 1)) continue;
    const Rows& rows = work.content.lane[lane];
    for (unsigned row = 0; row < 64; ++row) {
      const bool valid = (work.row_valid >> row) & 1;
      if (valid != (rows.token[row] >= 0) && work.stage_beats) {
        error(work.bound.get(), std::string("work item of kind ") + "QKV"[work.kind & 3] + " row " +
                                    std::to_string(row) + (valid ? " valid but not fetched" : " fetched but not valid"));
        break;
      }
    }
  }
  if (work.kind == kKindQ) {
    q_slots_[work.dest_slot][work.dest_upper ? 1 : 0] = work.content;
  } else if (work.kind == kKindK) {
    // A tile fetched again, and whether its earlier copy still had posts queued
    const Rows& rows = work.content.lane[0];
    int first = -1;
    for (int32_t token : rows.token) {
      if (token >= 0) {
        first = token;
        break;
      }
    }
    // Releases of the unit's slots ahead of this fetch came before the end of the unit
    if (work.content.job_sequence != UINT64_MAX && rows.head >= 0) {
      auto released = unit_releases_.find({work.content.job_sequence, static_cast<uint64_t>(rows.head)});
      if (released != unit_releases_.end()) {
        kv_unit_releases += released->second;
        unit_releases_.erase(released);
      }
    }
    if (first >= 0 && work.content.job_sequence != UINT64_MAX) {
      const std::array<uint64_t, 3> tile{work.content.job_sequence, static_cast<uint64_t>(rows.head),
                                         static_cast<uint64_t>(first)};
      auto earlier = fetched_.find(tile);
      if (earlier != fetched_.end()) {
        ++kv_refetches;
        auto copy = k_slots_.find(earlier->second);
        auto count = slot_counts_.find(earlier->second);
        const bool same = copy != k_slots_.end() && copy->second.job_sequence == work.content.job_sequence &&
                          copy->second.lane[0].head == rows.head && copy->second.lane[0].token == rows.token;
        refetches_while_posted += same && count != slot_counts_.end() && count->second.open;
      }
      fetched_[tile] = work.dest_slot;
    }
    k_slots_[work.dest_slot] = work.content;
  } else if (work.kind == kKindV) {
    v_slots_[work.dest_slot] = work.content;
  }
}

// QUANTIZER THROUGHPUT
void StreamMonitor::on_land(unsigned address) {
  if (address >= kStageSlots * kStageSlotWords) return;
  auto& queue = quant_by_stage_[address / kStageSlotWords];
  if (queue.empty()) return;
  QuantItem& item = quant_items[queue.front()];
  if (++item.landed >= item.stage_beats) {
    item.ready_cycle = cycle();
    queue.pop_front();
  }
}

// Done messages leave in work order, so each goes to the oldest item without one. An item of a
// draining tag is passed over, because the quantizer sends it a done only if the done raced the
// rise. Once that drain has ended the item can have no done, and it is no longer matched, so a
// later job on the same tag, kind and slot never takes its place.
void StreamMonitor::on_done(int kind, int dest_slot, int tag) {
  auto open = [](const QuantItem& item) { return item.done_cycle == UINT64_MAX && !item.drained; };
  auto same = [&](const QuantItem& item) { return item.kind == kind && item.dest_slot == dest_slot && item.tag == tag; };
  while (quant_open_ < quant_items.size() && !open(quant_items[quant_open_])) ++quant_open_;
  if (quant_open_ < quant_items.size() && same(quant_items[quant_open_])) {
    quant_items[quant_open_].done_cycle = cycle();
    return;
  }
  for (size_t index : drained_items_[tag & 3]) {
    QuantItem& item = quant_items[index];
    if (item.done_cycle == UINT64_MAX && same(item)) {
      item.done_cycle = cycle();
      return;
    }
  }

  char text[200];
  for (size_t index = quant_open_ + 1; index < quant_items.size(); ++index) {
    QuantItem& item = quant_items[index];
    if (!open(item) || !same(item)) continue;
    item.done_cycle = cycle();
    const QuantItem& oldest = quant_items[quant_open_];
    std::snprintf(text, sizeof text,
                  "quantizer done of tag %d, %c to slot %d, out of work order: the item of tag %d, %c to slot %d "
                  "taken at cycle %llu has no done",
                  tag, "QKV"[kind & 3], dest_slot, oldest.tag, "QKV"[oldest.kind & 3], oldest.dest_slot,
                  static_cast<unsigned long long>(oldest.accept_cycle));
    error(nullptr, text);
    return;
  }
  std::snprintf(text, sizeof text, "quantizer done of tag %d, %c to slot %d, without a matching work item", tag,
                "QKV"[kind & 3], dest_slot);
  error(nullptr, text);
}

// POSTS
void StreamMonitor::on_post(int core, int kind, int tag, int slot, int gen, bool d128, unsigned half_valid,
                            unsigned qhalf_valid, uint64_t key_valid, unsigned serve, unsigned first,
                            unsigned last, bool int8_out) {
  (void)int8_out;
  note_event(tag);
  const char* post_name = kind == kPostQBlock ? "query block post" : kind == kPostKvTile ? "KV tile post" : "job end";
  if (tag_free_[tag & 3]) {
    error(by_tag_[tag & 3].get(), std::string(post_name) + " of tag " + std::to_string(tag) + " taken by core " +
                                      std::to_string(core) + " after the tag's drain ended and before a new job took it");
  }
  if (((settled_ >> (tag & 3)) & 1) && drain_since_[tag & 3] != UINT64_MAX) {
    error(by_tag_[tag & 3].get(), std::string(post_name) + " of tag " + std::to_string(tag) + " taken by core " +
                                      std::to_string(core) + " while the tile manager reports the tag drained");
  }
  if (kind == kPostQBlock || kind == kPostKvTile) {
    check_drain_post(core, tag, slot, gen);
  } else if (DrainRecord* drain = drain_of(tag)) {
    // A job-end marker carries no count. The cores drop it in a drain, so it may be taken at any time
    // before the tag settles. One behind a post whose add was taken at or after the rise was pushed
    // in the drain, because a core queue is in order and a hand-over pushes after its add.
    ++drain->job_ends;
    drain->job_ends_fresh += !((post_clean_ >> (core & 3)) & 1);
    drain->job_ends_pushed += (late_behind_[tag & 3] >> (core & 3)) & 1;
  }
  Block& block = block_[core & 3];
  if (kind == kPostQBlock) {
    block = Block{};
    block.valid = true;
    block.bound = by_tag_[tag & 3];
    block.qhalf_valid = qhalf_valid;
    auto found = q_slots_.find(slot);
    if (found == q_slots_.end()) {
      error(block.bound.get(), "query block posted from a Q slot that was never filled");
      block.valid = false;
      return;
    }
    block.half[0] = found->second[0];
    block.half[1] = found->second[1];

    // A Q slot keeps the rows of its last item, so a half posted without one of this job is stale
    const Bound* owner = block.bound.get();
    for (unsigned half = 0; half < 2 && owner && owner->job; ++half) {
      if (((qhalf_valid >> half) & 1) && block.half[half].job_sequence != owner->job->sequence) {
        error(block.bound.get(), "query half " + std::to_string(half) + " of tag " + std::to_string(tag) +
                                     " posted from Q slot " + std::to_string(slot) + " holds the rows of another job");
      }
    }
    return;
  }
  if (kind != kPostKvTile) return;
  Bound* bound = block.bound.get();
  if (!block.valid || !bound || !bound->job) {
    error(bound, "KV tile posted to core " + std::to_string(core) + " without a query block");
    return;
  }
  if (bound->tag != tag) error(bound, "KV tile and query block of a core have different tags");
  auto k_found = k_slots_.find(slot);
  auto v_found = v_slots_.find(slot);
  if (k_found == k_slots_.end() || v_found == v_slots_.end()) {
    error(bound, "KV tile posted from a slot without K or V");
    return;
  }
  const Content& k = k_found->second;
  const Content& v = v_found->second;
  if (k.job_sequence != bound->job->sequence || v.job_sequence != bound->job->sequence) {
    error(bound, "KV tile of another job posted with a query block");
    return;
  }

  if (bound->windowed && (serve & 3u) == 0) error(bound, "KV tile posted to a core with no query half served");

  const unsigned lanes = d128 ? 1u : 2u;
  for (unsigned lane = 0; lane < lanes; ++lane) {
    if (!d128 && !((half_valid >> lane) & 1)) continue;
    const Rows& keys = k.lane[lane];
    uint32_t count = 0;
    uint64_t hash = 0;
    for (unsigned row = 0; row < 64; ++row) {
      if (!((key_valid >> row) & 1)) continue;
      if (keys.token[row] < 0) {
        error(bound, "key row " + std::to_string(row) + " marked valid but not fetched");
        continue;
      }
      if (v.lane[lane].token[row] != keys.token[row] || v.lane[lane].head != keys.head) {
        error(bound, "V row " + std::to_string(row) + " holds another token than K row");
      }
      ++count;
      hash += key_hash(static_cast<uint32_t>(keys.token[row]));
    }
    for (unsigned half = 0; half < 2; ++half) {
      if (!((serve >> half) & 1)) continue;
      if (!((block.qhalf_valid >> half) & 1)) {
        error(bound, "empty query half served");
        continue;
      }
      const bool is_first = (first >> half) & 1;
      const bool is_last = (last >> half) & 1;
      if (lane == 0) {
        if (block.ended[half]) error(bound, "query half served after its last tile");
        if (is_first != (block.served[half] == 0)) {
          error(bound, "first flag of query half " + std::to_string(half) + " on served tile " +
                           std::to_string(block.served[half]));
        }
      }
      const Rows& queries = block.half[half].lane[lane];
      if (queries.head >= 0 && queries.head != keys.head) error(bound, "query and key rows of different heads");
      for (unsigned row = 0; row < 64; ++row) {
        const int32_t token = queries.token[row];
        if (token < 0 || queries.head < 0) continue;
        KeyTally& tally = bound->tally[static_cast<size_t>(queries.head) * bound->query_tokens + token];
        tally.keys += count;
        tally.hash += hash;
        ++tally.tiles;
        tally.firsts += is_first;
        tally.lasts += is_last;
      }
    }
  }
  for (unsigned half = 0; half < 2; ++half) {
    if (!((serve >> half) & 1)) continue;
    ++block.served[half];
    if ((last >> half) & 1) {
      block.ended[half] = true;
      ++bound->job->last_tile_posts;
    }
  }
}

// ABORT DRAIN
void StreamMonitor::on_drain(unsigned tags, unsigned settled) {
  settled_ = settled;
  for (unsigned tag = 0; tag < 4; ++tag) {
    if ((tags >> tag) & 1) {
      if (drain_since_[tag] == UINT64_MAX) {
        drain_since_[tag] = cycle();
        // A hand-over pushes from the cycle after its add, so an add in the cycle before the rise
        // pushes in the drain
        drain_counts_[tag].clear();
        for (const auto& [slot, count] : slot_counts_) {
          if (!count.open) continue;
          SlotCount& copy = drain_counts_[tag][slot];
          copy = SlotCount{count.gen, count.open};
          if (count.add_cycle + 1 == cycle()) copy.late = std::min(count.add_count, count.open);
        }
        late_behind_[tag] = 0;
        DrainRecord record;
        record.tag = static_cast<int>(tag);
        if (by_tag_[tag] && by_tag_[tag]->job) record.job_sequence = by_tag_[tag]->job->sequence;
        record.rise_cycle = cycle();
        record.last_add_cycle = last_add_[tag];
        drain_index_[tag] = drains.size();
        drains.push_back(record);
        for (auto& [slot, works] : works_) {
          for (PendingWork& work : works) work.drained |= work.tag == static_cast<int>(tag);
        }
        drained_items_[tag].clear();
        for (size_t index = quant_open_; index < quant_items.size(); ++index) {
          QuantItem& item = quant_items[index];
          if (item.drained || item.tag != static_cast<int>(tag) || item.done_cycle != UINT64_MAX) continue;
          item.drained = true;
          drained_items_[tag].push_back(index);
        }
      }
      drained_tags_seen |= 1u << tag;
    } else {
      if (DrainRecord* drain = drain_of(static_cast<int>(tag))) {
        drain->ended = true;
        char last_add[48] = "no add before it";
        if (drain->last_add_cycle != UINT64_MAX) {
          std::snprintf(last_add, sizeof last_add, "%llu cycles after the tag's last add",
                        static_cast<unsigned long long>(drain->rise_cycle - drain->last_add_cycle));
        }
        std::printf("stream monitor: tag %u drain at cycle %llu, %s: %u posts on counts raised before it, "
                    "%u adds offered before it and taken in it, %u posts pushed in it, "
                    "%u job ends (%u first offered in it, %u pushed in it), %u events in its rise cycle\n",
                    tag, static_cast<unsigned long long>(drain->rise_cycle), last_add, drain->paid_posts,
                    drain->committed_adds, drain->late_posts, drain->job_ends, drain->job_ends_fresh,
                    drain->job_ends_pushed, drain->rise_events);
        tag_free_[tag] = true;
      }
      drain_since_[tag] = UINT64_MAX;
      drain_counts_[tag].clear();
      drained_items_[tag].clear();
    }
  }
}

DrainRecord* StreamMonitor::drain_of(int tag) {
  if (drain_since_[tag & 3] == UINT64_MAX || cycle() < drain_since_[tag & 3]) return nullptr;
  return &drains[drain_index_[tag & 3]];
}

void StreamMonitor::note_event(int tag) {
  if (drain_since_[tag & 3] == cycle()) ++drains[drain_index_[tag & 3]].rise_events;
}

// SLOT COUNTS
void StreamMonitor::on_slot_add(int slot, int gen, unsigned count, unsigned waited) {
  SlotCount& entry = slot_counts_[slot];
  if (entry.gen != gen) entry = SlotCount{gen};
  if (slot >= static_cast<int>(kFirstKvSlot) && entry.unread) ++adds_on_unread_slots;
  entry.open += count;
  entry.unread += count;
  entry.add_cycle = cycle();
  entry.add_count = count;
  if (slot >= static_cast<int>(kFirstKvSlot)) unread_posts_peak = std::max(unread_posts_peak, entry.unread);

  // Staging adds go with their work item, which is checked on its own stream
  auto owner = slot_tag_.find(slot);
  if (slot < static_cast<int>(kStageSlots) || owner == slot_tag_.end()) return;
  const int tag = owner->second;
  note_event(tag);
  last_add_[tag] = cycle();
  SlotAdd add;
  add.cycle = cycle();
  if (by_tag_[tag] && by_tag_[tag]->job) add.job_sequence = by_tag_[tag]->job->sequence;
  add.slot = slot;
  add.count = count;
  add.waited = waited;
  slot_adds.push_back(add);
  adds_waited += waited > 0;
  DrainRecord* drain = drain_of(tag);
  if (!drain) return;

  // A hand-over that offered its add before the drain is committed and pushes its posts after the add
  const uint64_t since = drain_since_[tag];
  const uint64_t offered = cycle() - waited;
  if (offered >= since) {
    error(by_tag_[tag].get(), "count add of " + std::to_string(count) + " on slot " + std::to_string(slot) +
                                  " of tag " + std::to_string(tag) + " first offered " +
                                  std::to_string(offered - since) + " cycles after the tag's drain bit rose");
    return;
  }
  SlotCount& paid = drain_counts_[tag][slot];
  if (paid.gen != gen) paid = SlotCount{gen};
  paid.open += count;
  paid.late += count;
  ++drain->committed_adds;
}

void StreamMonitor::on_slot_dec(int slot, int gen) {
  auto entry = slot_counts_.find(slot);
  if (entry != slot_counts_.end() && entry->second.gen == gen && entry->second.unread) --entry->second.unread;
  update_busy(slot);
}

void StreamMonitor::on_slot_release(int slot, int gen) {
  (void)gen;
  auto held = kv_held_.find(slot);
  if (held != kv_held_.end() && held->second) {
    held->second = false;
    --kv_slots_held;
    auto tile = k_slots_.find(slot);
    if (tile != k_slots_.end() && tile->second.job_sequence != UINT64_MAX && tile->second.lane[0].head >= 0) {
      ++unit_releases_[{tile->second.job_sequence, static_cast<uint64_t>(tile->second.lane[0].head)}];
    }
  }
  update_busy(slot);
}

// A KV slot is busy from its first work item until it is released and its count is back to zero
void StreamMonitor::update_busy(int slot) {
  if (slot < static_cast<int>(kFirstKvSlot)) return;
  auto count = slot_counts_.find(slot);
  const bool unread = count != slot_counts_.end() && count->second.unread;
  const bool busy = kv_held_[slot] || unread;
  bool& was = kv_busy_[slot];
  if (busy == was) return;
  was = busy;
  if (busy) {
    kv_slots_busy_peak = std::max(kv_slots_busy_peak, ++kv_slots_busy);
  } else {
    --kv_slots_busy;
  }
}

void StreamMonitor::on_offers(bool read_clean, bool work_clean, unsigned post_clean) {
  read_clean_ = read_clean;
  work_clean_ = work_clean;
  post_clean_ = post_clean;
}

void StreamMonitor::check_drain(int tag, const char* what, bool offered_before_drain) {
  const uint64_t since = drain_since_[tag & 3];
  if (since != UINT64_MAX && cycle() >= since && !offered_before_drain) {
    error(by_tag_[tag & 3].get(), std::string(what) + " of tag " + std::to_string(tag) + " first offered at most " +
                                      std::to_string(cycle() - since) + " cycles after the tag's drain bit rose");
  }
}

// A hand-over whose count was raised before the drain finishes its pushes, and the cores take those
// posts and the ones already queued. The monitor cannot see the pushes, so it allows a tag exactly the
// posts that the open counts of its slots paid for when the drain began.
void StreamMonitor::check_drain_post(int core, int tag, int slot, int gen) {
  auto entry = slot_counts_.find(slot);
  if (entry != slot_counts_.end() && entry->second.gen == gen && entry->second.open) --entry->second.open;

  const uint64_t since = drain_since_[tag & 3];
  if (since == UINT64_MAX || cycle() < since) return;
  auto paid = drain_counts_[tag & 3].find(slot);
  if (paid != drain_counts_[tag & 3].end() && paid->second.gen == gen && paid->second.open) {
    // The posts of earlier adds leave a slot's queue entries first
    DrainRecord& drain = drains[drain_index_[tag & 3]];
    if (paid->second.open <= paid->second.late) {
      --paid->second.late;
      ++drain.late_posts;
      late_behind_[tag & 3] |= 1u << (core & 3);
    }
    --paid->second.open;
    ++drain.paid_posts;
    ++drain_posts;
    return;
  }
  error(by_tag_[tag & 3].get(), "post of tag " + std::to_string(tag) + " from slot " + std::to_string(slot) +
                                    " generation " + std::to_string(gen) + " taken by core " +
                                    std::to_string(core) + " " + std::to_string(cycle() - since) +
                                    " cycles into the tag's drain, beyond the counts raised before it");
}

// Items run in order, and the next item takes over the reads at the last read of the one before,
// so while every item's beats have landed well before the done of the item ahead of it the
// quantizer reads without a gap. A V done trails its reads by the corner turn and a K done by less,
// so a busy run is timed from the done of one item to the done of a later item of the same kind.
void StreamMonitor::report_quantizer(const Job& job) const {
  constexpr uint64_t kQueuedMargin = 64;
  uint64_t cycles = 0;
  uint64_t words = 0;
  unsigned timed = 0;
  unsigned items = 0;
  auto close_run = [&](const std::vector<size_t>& run) {
    for (size_t last = run.size(); last-- > 1;) {
      if (quant_items[run[last]].kind != quant_items[run[0]].kind) continue;
      cycles += quant_items[run[last]].done_cycle - quant_items[run[0]].done_cycle;
      for (size_t k = 1; k <= last; ++k) words += quant_items[run[k]].stage_beats;
      timed += static_cast<unsigned>(last);
      return;
    }
  };
  std::vector<size_t> run;
  for (size_t index = 0; index < quant_items.size(); ++index) {
    const QuantItem& item = quant_items[index];
    if (item.job_sequence != job.sequence) continue;
    ++items;
    const bool timed_item = (item.kind == kKindK || item.kind == kKindV) && item.done_cycle != UINT64_MAX &&
                            item.ready_cycle != UINT64_MAX;
    const bool queued = timed_item && !run.empty() && run.back() + 1 == index &&
                        item.ready_cycle + kQueuedMargin <= quant_items[run.back()].done_cycle;
    if (queued) {
      run.push_back(index);
      continue;
    }
    close_run(run);
    run.clear();
    if (timed_item) run.push_back(index);
  }
  close_run(run);
  if (!timed) return;
  std::printf("stream monitor: job 0x%x quantizer %.1f cycles per K or V item, %.3f staging words per cycle, "
              "over %u queued items (%u items)\n",
              job.descriptor.job_id(), static_cast<double>(cycles) / timed,
              static_cast<double>(words) / static_cast<double>(cycles), timed, items);
}

// KEY SETS
void StreamMonitor::job_finished(Job& job, bool ran_to_end) {
  std::shared_ptr<Bound> bound;
  for (auto it = bound_.begin(); it != bound_.end(); ++it) {
    if ((*it)->job == &job) {
      bound = *it;
      bound_.erase(it);
      break;
    }
  }
  if (present && job.descriptor.windowed()) report_quantizer(job);
  if (!present || !ran_to_end) return;
  if (!bound) {
    error(nullptr, "job 0x" + std::to_string(job.descriptor.job_id()) + " finished but its start was never seen");
    return;
  }
  if (bound->errors) return;

  ExpectedKeys expected;
  if (job.descriptor.windowed()) {
    auto cached = expected_cache.find(job.sequence);
    if (cached != expected_cache.end()) {
      expected = std::move(cached->second);
      expected_cache.erase(cached);
    } else if (expected_keys) {
      expected = expected_keys(job);
    } else {
      error(bound.get(), "no expected key sets for a windowed job");
      return;
    }
    if (!expected.valid || expected.keys.size() != bound->query_tokens) {
      error(bound.get(), "expected key sets unavailable or of the wrong size (" + expected.source + ")");
      return;
    }
  } else {
    uint64_t hash = 0;
    for (uint32_t key = 0; key < bound->key_tokens; ++key) hash += key_hash(key);
    expected.keys.assign(bound->query_tokens, bound->key_tokens);
    expected.hash.assign(bound->query_tokens, hash);
    expected.source = "dense";
  }

  unsigned wrong = 0;
  for (unsigned head = 0; head < bound->heads; ++head) {
    for (unsigned token = 0; token < bound->query_tokens; ++token) {
      const KeyTally& tally = bound->tally[static_cast<size_t>(head) * bound->query_tokens + token];
      const bool good = tally.keys == expected.keys[token] && tally.hash == expected.hash[token] &&
                        tally.firsts == 1 && tally.lasts == 1;
      if (good) continue;
      if (++wrong <= 6) {
        char text[260];
        std::snprintf(text, sizeof text,
                      "job 0x%x head %u query token %u: %u keys in %u tiles (first %u, last %u), expected %u "
                      "keys (%s)%s",
                      job.descriptor.job_id(), head, token, tally.keys, tally.tiles, tally.firsts, tally.lasts,
                      expected.keys[token], expected.source.c_str(),
                      tally.keys == expected.keys[token] ? ", same count but other keys" : "");
        error(bound.get(), text);
      }
    }
  }
  if (wrong > 6) error(bound.get(), std::to_string(wrong) + " query tokens with a wrong key set in all");
  ++checked_jobs;
  checked_queries += static_cast<uint64_t>(bound->heads) * bound->query_tokens;
}

}  // namespace cit

// DPI
extern "C" {

void cit_monitor_present() {
  if (cit::g_monitor) cit::g_monitor->present = true;
}

void cit_monitor_job(int tag, int windowed, int head_dim_128, int heads, long long q_base, long long k_base,
                     long long v_base, long long o_base, int int8_out) {
  if (cit::g_monitor) {
    cit::g_monitor->on_job(tag, windowed, head_dim_128, heads, q_base, k_base, v_base, o_base, int8_out);
  }
}

void cit_monitor_read(int tag, long long addr, int elem_beats, int count0, long long stride0, int count1,
                      long long stride1, int count2, long long stride2, int dest_slot, int dest_word_offset) {
  if (cit::g_monitor) {
    cit::g_monitor->on_read(tag, addr, elem_beats, count0, stride0, count1, stride1, count2, stride2, dest_slot,
                            dest_word_offset);
  }
}

void cit_monitor_work(int tag, int kind, int head_dim_128, int stage_slot, int stage_beats, long long row_valid,
                      int half_valid, int dest_slot, int dest_upper) {
  if (cit::g_monitor) {
    cit::g_monitor->on_work(tag, kind, head_dim_128, stage_slot, stage_beats, row_valid, half_valid, dest_slot,
                            dest_upper);
  }
}

void cit_monitor_done(int kind, int dest_slot, int tag) {
  if (cit::g_monitor) cit::g_monitor->on_done(kind, dest_slot, tag);
}

void cit_monitor_land(int addr) {
  if (cit::g_monitor) cit::g_monitor->on_land(addr);
}

void cit_monitor_slot_add(int slot, int gen, int count, int waited) {
  if (cit::g_monitor) cit::g_monitor->on_slot_add(slot, gen, static_cast<unsigned>(count), static_cast<unsigned>(waited));
}

void cit_monitor_post(int core, int kind, int tag, int slot, int gen, int head_dim_128, int half_valid,
                      int qhalf_valid, long long key_valid, int serve, int first, int last, int int8_out) {
  if (cit::g_monitor) {
    cit::g_monitor->on_post(core, kind, tag, slot, gen, head_dim_128, half_valid, qhalf_valid, key_valid, serve,
                            first, last, int8_out);
  }
}

void cit_monitor_slot_dec(int slot, int gen) {
  if (cit::g_monitor) cit::g_monitor->on_slot_dec(slot, gen);
}

void cit_monitor_slot_release(int slot, int gen) {
  if (cit::g_monitor) cit::g_monitor->on_slot_release(slot, gen);
}

void cit_monitor_drain(int tags, int settled) {
  if (cit::g_monitor) cit::g_monitor->on_drain(tags, settled);
}

void cit_monitor_offers(int read_clean, int work_clean, int post_clean) {
  if (cit::g_monitor) cit::g_monitor->on_offers(read_clean, work_clean, post_clean);
}

}  // extern "C"
