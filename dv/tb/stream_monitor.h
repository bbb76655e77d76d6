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
  void on_done(int kind, int dest_slot);
  void on_land(unsigned address);
  void on_slot_add(int slot, int gen, unsigned count);
  void on_post(int core, int kind, int tag, int slot, int gen, bool d128, unsigned half_valid,
               unsigned qhalf_valid, uint64_t key_valid, unsigned serve, unsigned first, unsigned last,
               bool int8_out);
  void on_drain(unsigned tags);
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
  uint64_t drain_posts_of_tag_[4] = {0, 0, 0, 0};
  bool read_clean_ = false;   // offer taken this cycle began before its tag's drain
  bool work_clean_ = false;
  unsigned post_clean_ = 0;   // by core
  std::map<int, std::deque<size_t>> quant_by_stage_;  // items waiting for beats
  size_t quant_open_ = 0;                             // first item without its done
  unsigned messages_ = 0;
};

}  // namespace cit

#endif
