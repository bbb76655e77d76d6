#ifndef CIT_MODEL_H
#define CIT_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "cit_memory.h"

namespace cit {

// COMPLETION STATUS
enum JobStatus { kStatusOk = 0, kStatusInvalid = 1, kStatusBusError = 2, kStatusAborted = 3 };

constexpr unsigned kNumKvSlots = 30;  // KV slots of the global buffer

// WINDOWED JOB SHAPE
// Every array is in T, H, W order. The W entries of tile_log2 and group_log2
// are implied by the other two and ignored by set_windowed.
struct WindowShape {
  std::array<unsigned, 3> grid{1, 1, 1};        // tokens
  std::array<unsigned, 3> tile_log2{0, 0, 6};   // tile extents in tokens, log2
  std::array<unsigned, 3> window{1, 1, 1};      // window in tiles, 1..8
  std::array<unsigned, 3> group_log2{0, 0, 3};  // query tile group extents, log2
};

// DESCRIPTOR
struct Descriptor {
  std::array<uint32_t, 16> word{};

  bool fence() const { return word[0] & 1u; }
  bool windowed() const { return (word[0] >> 1) & 1u; }
  int head_dim() const { return ((word[0] >> 2) & 1u) ? 128 : 64; }
  unsigned group_code() const { return (word[0] >> 3) & 3u; }
  int group() const { return 32 << group_code(); }
  bool int8_output() const { return (word[0] >> 5) & 1u; }
  unsigned heads() const { return (word[0] >> 8) & 0x7Fu; }
  uint32_t job_id() const { return word[1]; }
  unsigned query_length() const { return (word[2] & 0xFFFFu) + 1; }
  unsigned key_length() const { return (word[2] >> 16) + 1; }
  uint64_t address(int index) const {  // 0 Q, 1 K, 2 V, 3 O
    return (static_cast<uint64_t>(word[5 + 2 * index] & 0xFFu) << 32) | word[4 + 2 * index];
  }
  uint64_t token_stride() const { return word[12] & 0xFFFFFFu; }
  uint64_t q_head_stride() const { return word[13]; }
  uint64_t kv_head_stride() const { return word[14]; }
  uint32_t scale() const { return word[15]; }

  // windowed fields
  unsigned grid_t() const { return (word[3] & 0xFFu) + 1; }
  unsigned grid_h() const { return ((word[3] >> 8) & 0xFFu) + 1; }
  unsigned grid_w() const { return ((word[3] >> 16) & 0xFFu) + 1; }
  unsigned tile_log2_t() const { return (word[3] >> 24) & 7u; }
  unsigned tile_log2_h() const { return (word[3] >> 27) & 7u; }
  int tile_log2_w() const { return 6 - static_cast<int>(tile_log2_t() + tile_log2_h()); }  // below 0 when invalid
  unsigned window_t() const { return ((word[0] >> 16) & 7u) + 1; }
  unsigned window_h() const { return ((word[0] >> 19) & 7u) + 1; }
  unsigned window_w() const { return ((word[0] >> 22) & 7u) + 1; }
  unsigned group_log2_t() const { return (word[0] >> 25) & 3u; }
  unsigned group_log2_h() const { return (word[0] >> 27) & 3u; }
  int group_log2_w() const { return 3 - static_cast<int>(group_log2_t() + group_log2_h()); }  // below 0 when invalid
  uint64_t grid_tokens() const { return uint64_t(grid_t()) * grid_h() * grid_w(); }
  // Number of query and key tokens of the job in its mode
  uint64_t query_tokens() const { return windowed() ? grid_tokens() : query_length(); }
  uint64_t key_tokens() const { return windowed() ? grid_tokens() : key_length(); }
  WindowShape window_shape() const;

  // Both rewrite words 0, 2 and 3, so fence and INT8 output are cleared.
  // set_windowed clears the length fields, which windowed mode ignores.
  void set_dense(unsigned heads, int head_dim, int group, unsigned query_length,
                 unsigned key_length);
  void set_windowed(unsigned heads, int head_dim, int group, const WindowShape& shape);
  void set_int8_output(bool enable);
  void set_address(int index, uint64_t address);
};

// Build options of the block the model stands for. Windowing and INT8 output
// default to not built, so a harness sets them from the build parameters.
struct ModelOptions {
  bool skip_built = true;
  bool windowing_built = false;
  bool int8_output_built = false;
  uint32_t zero_threshold = 0x3B000000u;
  bool rotate_qk = true;  // off only to measure the plain scheme beside the built one
  bool v_middles = true;  // the same
};

// One output row of one query token and head. bytes is what the block writes
// at address: 2d bytes of BF16, or with INT8 output d codes and one 32-byte
// beat of scales (d + 32 bytes). values holds the d BF16 values of a BF16
// row and is empty for an INT8 row.
struct OutputRow {
  uint64_t address;
  std::vector<uint16_t> values;
  std::vector<uint8_t> bytes;
  unsigned token = 0;
  unsigned head = 0;
};

struct AddressRange {
  uint64_t begin;
  uint64_t end;  // exclusive
};

struct JobResult {
  int status = kStatusOk;
  bool nonfinite = false;
  std::string invalid_reason;
  std::vector<OutputRow> rows;
};

// Empty string when valid, else the first rule broken. The one-argument form
// stands for a build without windowing and INT8 output.
std::string descriptor_check(const Descriptor& descriptor);
std::string descriptor_check(const Descriptor& descriptor, const ModelOptions& options);

JobResult run_job(const SparseMemory& memory, const Descriptor& descriptor,
                  const ModelOptions& options);

// Byte ranges the job may read (Q, K, V rows of active heads) and write (O),
// empty for a descriptor that is invalid in every build.
std::vector<AddressRange> job_read_ranges(const Descriptor& descriptor);
std::vector<AddressRange> job_write_ranges(const Descriptor& descriptor);

// INT8 output row of one head from its d FP32 values x: d codes, then the
// 32-byte beat of BF16 scales
std::vector<uint8_t> int8_output_row(const uint32_t* x, int head_dim, int group);

std::array<uint32_t, 8> completion_record(uint32_t job_id, int status, bool nonfinite,
                                          unsigned ring_index);

// WINDOW GEOMETRY
// Tiles are numbered T-major: index = (i * NH + j) * NW + k.
struct WindowGeometry {
  std::array<unsigned, 3> grid{};     // tokens
  std::array<unsigned, 3> tile{};     // tile extents in tokens
  std::array<unsigned, 3> tiles{};    // tiles per dimension (NT, NH, NW)
  std::array<unsigned, 3> window{};   // window in tiles as given
  std::array<unsigned, 3> group{};    // group extents in tiles

  unsigned tile_count() const { return tiles[0] * tiles[1] * tiles[2]; }
  unsigned token_count() const { return grid[0] * grid[1] * grid[2]; }
  unsigned tile_index(const std::array<unsigned, 3>& coord) const {
    return (coord[0] * tiles[1] + coord[1]) * tiles[2] + coord[2];
  }
  std::array<unsigned, 3> tile_coord(unsigned index) const;
  // Window of a tile in one dimension: first tile and width (clamped)
  unsigned window_start(int dim, unsigned index) const;
  unsigned window_width(int dim) const;
  bool edge(unsigned tile) const;  // Edge rather than Sliding
  unsigned tile_of_token(unsigned token) const;
  // Token of every packed row of a tile, row order; its size is the valid count
  std::vector<unsigned> tile_tokens(unsigned tile) const;
};

// Shape of a windowed descriptor, whatever its mode bit. group_log2 overrides
// the descriptor's group fields when given.
WindowGeometry window_geometry(const Descriptor& descriptor);
WindowGeometry window_geometry(const Descriptor& descriptor,
                               const std::array<unsigned, 3>& group_log2);

// KV tiles of a query tile's window in processing (T-major) order. The first
// and last entries are the first and last tiles of every row of the tile.
std::vector<unsigned> window_kv_tiles(const WindowGeometry& geometry, unsigned query_tile);
// The same for every query tile, indexed by query tile
std::vector<std::vector<unsigned>> kv_tile_order(const WindowGeometry& geometry);
// Key tokens a query token attends to, in processing order (KV tiles in
// T-major order, rows in packed order)
std::vector<unsigned> window_keys(const WindowGeometry& geometry, unsigned query_token);
// Key set of every query token, indexed by query token, each sorted ascending
std::vector<std::vector<unsigned>> window_key_sets(const WindowGeometry& geometry);

// GROUP SCHEDULE
// One KV tile of a group and the cores it is posted to. serve, first and
// last hold one bit per query half (bit 0 rows 0..63, bit 1 rows 64..127).
struct CorePost {
  unsigned core;
  unsigned serve;
  unsigned first;
  unsigned last;
};

struct KvVisit {
  unsigned tile;
  std::vector<CorePost> posts;
};

struct GroupVisit {
  std::array<unsigned, 3> group;             // group coordinates (a, b, c)
  std::vector<std::array<int, 2>> pairs;     // query tile per half of core p, -1 empty
  std::vector<KvVisit> kv;                   // the group's KV box in T-major order
};

// Groups of one unit in order
std::vector<GroupVisit> window_schedule(const WindowGeometry& geometry);

// MINIMUM DRAM BYTES
struct MemberBytes {
  std::array<unsigned, 3> group_log2;  // (Gt, Gh, Gw) as log2
  uint64_t kv_misses;                  // KV tile misses of one unit
  uint64_t bytes;                      // whole job, every head
};

struct MinimumBytes {
  std::vector<MemberBytes> members;  // ten members, ascending (Gt, Gh, Gw)
  unsigned best;                     // index into members, first of the smallest
  uint64_t minimum;
  uint64_t compulsory;
};

// Bytes of one family member of a windowed descriptor's shape
MemberBytes member_bytes(const Descriptor& descriptor, const std::array<unsigned, 3>& group_log2,
                         unsigned cache_tiles = kNumKvSlots);
MinimumBytes minimum_bytes(const Descriptor& descriptor, unsigned cache_tiles = kNumKvSlots);
// Every valid K, V and Q byte read once
uint64_t compulsory_bytes(const Descriptor& descriptor);

}  // namespace cit

#endif
