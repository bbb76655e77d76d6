#ifndef CIT_STREAM_MONITOR_H
#define CIT_STREAM_MONITOR_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace cit {

class Harness;
struct Job;

// Keys one query token received, summed over the KV tiles served to its row
struct KeyTally {
  uint32_t keys = 0;
  uint32_t tiles = 0;
  uint16_t firsts = 0;
  uint16_t lasts = 0;
  uint64_t hash = 0;  // sum of key_hash over the keys
};

uint64_t key_hash(uint32_t token);

// Expected key set of every query token of a job, the same for every head
struct ExpectedKeys {
  std::vector<uint32_t> keys;    // per query token
  std::vector<uint64_t> hash;    // per query token, sum of key_hash
  bool valid = false;
  std::string source;
};

// One work item of the quantizer, from its work stream to its done stream
struct QuantItem {
  int kind = 0;
  unsigned stage_beats = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = UINT64_MAX;  // last beat landed
  uint64_t done_cycle = UINT64_MAX;
  unsigned landed = 0;
  int dest_slot = 0;
  int tag = 0;
  int stage_slot = -1;
  uint64_t job_sequence = UINT64_MAX;  // job bound to the tag, if any
  bool drained = false;                // its tag was drained before its done
};

// A count add on a Q or KV slot, as the slot port took it
struct SlotAdd {
  uint64_t cycle = 0;
  uint64_t job_sequence = UINT64_MAX;
  int slot = 0;
  unsigned count = 0;
  unsigned waited = 0;  // cycles it was offered before it was taken
};

// One drain of a tag, from the rise of its bit to its fall
struct DrainRecord {
  int tag = 0;
  uint64_t job_sequence = UINT64_MAX;  // job bound to the tag at the rise
  uint64_t rise_cycle = 0;
  uint64_t last_add_cycle = UINT64_MAX;  // last count add of the tag taken before the rise
  unsigned rise_events = 0;              // reads, work items, adds and posts of the tag taken at the rise
  unsigned paid_posts = 0;               // posts taken in the drain on counts raised before it
  unsigned committed_adds = 0;           // adds offered before the drain and taken in it
  unsigned late_posts = 0;               // posts pushed in the drain, by those and by an add in the cycle before
  unsigned job_ends = 0;                 // job-end markers taken in the drain
  unsigned job_ends_fresh = 0;           // of those, first offered in the drain
  unsigned job_ends_pushed = 0;          // of those, behind a post paid by an add taken in the drain
  bool ended = false;
};

void set_stream_monitor(class StreamMonitor* monitor);

class StreamMonitor {
 public:
  explicit StreamMonitor(Harness* harness) : harness_(harness) {}

  // DPI entry points
  void on_job(int tag, bool windowed, bool d128, unsigned heads, uint64_t q, uint64_t k, uint64_t v,
              uint64_t o, bool int8_out);
  void on_read(int tag, uint64_t address, unsigned elem_beats, unsigned count0, uint64_t stride0,
               unsigned count1, uint64_t stride1, unsigned count2, uint64_t stride2, int dest_slot,
               unsigned dest_word_offset);
  void on_work(int tag, int kind, bool d128, int stage_slot, unsigned stage_beats, uint64_t row_valid,
               unsigned half_valid, int dest_slot, bool dest_upper);
  void on_done(int kind, int dest_slot, int tag);
  void on_land(unsigned address);
  void on_slot_add(int slot, int gen, unsigned count, unsigned waited);
  void on_slot_release(int slot, int gen);
  void on_slot_dec(int slot, int gen);
  void on_post(int core, int kind, int tag, int slot, int gen, bool d128, unsigned half_valid,
               unsigned qhalf_valid, uint64_t key_valid, unsigned serve, unsigned first, unsigned last,
               bool int8_out);
  void on_drain(unsigned tags, unsigned settled);
  void on_offers(bool read_clean, bool work_clean, unsigned post_clean);

  void reset();
  // Called when a job's record has its response; checks the key sets of a job that ran to its end
  void job_finished(Job& job, bool ran_to_end);

  bool present = false;
  std::function<ExpectedKeys(const Job&)> expected_keys;  // windowed jobs
  std::map<uint64_t, ExpectedKeys> expected_cache;        // by job sequence, computed at submission
  std::vector<QuantItem> quant_items;                     // every item since the last reset
  unsigned drained_tags_seen = 0;  // tags that ever had their drain bit raised
  uint64_t drain_posts = 0;        // posts taken during their tag's drain on counts raised before it
  std::vector<DrainRecord> drains;  // every drain since the last reset
  std::vector<SlotAdd> slot_adds;    // every add on a Q or KV slot since the last reset

  // KV slot use since the last reset
  unsigned kv_slots_held = 0;          // named by a work item and not released
  unsigned kv_slots_held_peak = 0;
  unsigned kv_slots_busy = 0;          // held, or released with posts that no core has read yet
  unsigned kv_slots_busy_peak = 0;
  uint64_t kv_unit_releases = 0;       // released before a later K item of their job and unit
  uint64_t adds_on_unread_slots = 0;   // adds on a KV slot with posts that no core has read yet
  unsigned unread_posts_peak = 0;      // most posts of one KV slot added and not yet read
  uint64_t adds_waited = 0;            // adds on Q or KV slots that the slot port kept waiting
  uint64_t kv_refetches = 0;           // K items of a tile the job fetched before
  uint64_t refetches_while_posted = 0;  // of those, while the earlier copy had posts not taken
  uint64_t checked_jobs = 0;
  uint64_t checked_queries = 0;

 private:
  struct Rows {
    int head = -1;
    std::array<int32_t, 64> token;
    Rows() { token.fill(-1); }
  };
  struct Content {
    uint64_t job_sequence = UINT64_MAX;
    Rows lane[2];  // lanes 0..63 and 64..127; lane 0 holds every lane at d = 128
  };
  struct Bound {
    Job* job = nullptr;
    int tag = 0;
    bool windowed = false;
    bool d128 = true;
    unsigned heads = 0;
    uint64_t base[3] = {0, 0, 0};  // Q, K, V
    uint64_t head_stride[3] = {0, 0, 0};
    uint64_t token_stride = 0;
    unsigned query_tokens = 0;
    unsigned key_tokens = 0;
    std::vector<KeyTally> tally;  // [head * query_tokens + token]
    unsigned errors = 0;
  };
  struct PendingWork {
    int tag, kind;
    unsigned stage_beats, matched = 0;
    uint64_t row_valid;
    unsigned half_valid;
    int dest_slot;
    bool dest_upper;
    std::shared_ptr<Bound> bound;
    Content content;
    bool drained = false;  // its tag was drained before all of its reads arrived
  };
  struct PendingRead {
    int tag;
    uint64_t address;
    unsigned elem_beats, count[3];
    uint64_t stride[3];
    unsigned offset;
  };
  // Posts a slot's adds have paid for and that no core has taken yet
  struct SlotCount {
    int gen = -1;
    unsigned open = 0;
    unsigned late = 0;            // of a drain's open count, posts pushed in the drain
    unsigned unread = 0;          // added and not yet decremented by a core
    uint64_t add_cycle = UINT64_MAX;
    unsigned add_count = 0;
  };
  struct Block {
    bool valid = false;
    std::shared_ptr<Bound> bound;
    Content half[2];
    unsigned qhalf_valid = 0;
    unsigned served[2] = {0, 0};
    bool ended[2] = {false, false};
  };

  void error(Bound* bound, const std::string& text);
  void match(int stage_slot);
  void apply(PendingWork& work, const PendingRead& read);
  void complete(PendingWork& work);
  void check_drain(int tag, const char* what, bool offered_before_drain = false);
  void check_drain_post(int core, int tag, int slot, int gen);
  void note_event(int tag);
  void update_busy(int slot);
  DrainRecord* drain_of(int tag);
  void report_quantizer(const Job& job) const;
  uint64_t cycle() const;

  Harness* harness_;
  std::shared_ptr<Bound> by_tag_[4];
  std::vector<std::shared_ptr<Bound>> bound_;
  std::map<int, std::deque<PendingWork>> works_;  // by staging slot
  std::map<int, std::deque<PendingRead>> reads_;
  std::map<int, std::array<Content, 2>> q_slots_;
  std::map<int, Content> k_slots_, v_slots_;
  Block block_[4];
  uint64_t drain_since_[4] = {UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX};
  std::map<int, SlotCount> slot_counts_;         // by slot
  std::map<int, SlotCount> drain_counts_[4];     // open counts when the tag's drain began
  std::map<int, int> slot_tag_;                  // Q and KV slots, tag of their last work item
  std::map<int, bool> kv_held_;                  // by KV slot
  std::map<int, bool> kv_busy_;                  // by KV slot
  std::map<std::array<uint64_t, 2>, unsigned> unit_releases_;  // job and unit, releases before its next K item
  std::map<std::array<uint64_t, 3>, int> fetched_;  // job, head and first token of a K tile, to its slot
  uint64_t last_add_[4] = {UINT64_MAX, UINT64_MAX, UINT64_MAX, UINT64_MAX};
  size_t drain_index_[4] = {0, 0, 0, 0};         // record of the tag's current drain
  bool tag_free_[4] = {false, false, false, false};  // drain ended, no job of the tag taken since
  unsigned late_behind_[4] = {0, 0, 0, 0};       // by core, tags whose drain post had a late add
  bool read_clean_ = false;   // offer taken this cycle began before its tag's drain
  bool work_clean_ = false;
  unsigned post_clean_ = 0;   // by core
  unsigned settled_ = 0;      // stmu_cmd_drained
  std::map<int, std::deque<size_t>> quant_by_stage_;  // items waiting for beats
  size_t quant_open_ = 0;                             // first item without its done
  std::vector<size_t> drained_items_[4];              // items of the tag's current drain
  unsigned messages_ = 0;
};

}  // namespace cit

#endif
