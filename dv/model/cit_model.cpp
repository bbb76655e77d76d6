#include "cit_model.h"

#include <algorithm>
#include <iterator>
#include <set>

#include "cit_numerics.h"

namespace cit {

// DESCRIPTOR HELPERS
WindowShape Descriptor::window_shape() const {
  WindowShape shape;
  shape.grid = {grid_t(), grid_h(), grid_w()};
  shape.tile_log2 = {tile_log2_t(), tile_log2_h(), static_cast<unsigned>(std::max(tile_log2_w(), 0))};
  shape.window = {window_t(), window_h(), window_w()};
  shape.group_log2 = {group_log2_t(), group_log2_h(),
                      static_cast<unsigned>(std::max(group_log2_w(), 0))};
  return shape;
}

static uint32_t head_fields(unsigned heads, int head_dim, int group) {
  const unsigned group_field = group == 32 ? 0 : group == 64 ? 1 : 2;
  return (head_dim == 128 ? 1u << 2 : 0u) | (group_field << 3) | ((heads & 0x7Fu) << 8);
}

void Descriptor::set_dense(unsigned heads, int head_dim, int group, unsigned query_length,
                           unsigned key_length) {
  word[0] = head_fields(heads, head_dim, group);
  word[2] = ((query_length - 1) & 0xFFFFu) | (((key_length - 1) & 0xFFFFu) << 16);
  word[3] = 0;
}

void Descriptor::set_windowed(unsigned heads, int head_dim, int group, const WindowShape& shape) {
  word[0] = head_fields(heads, head_dim, group) | (1u << 1) |
            (((shape.window[0] - 1) & 7u) << 16) | (((shape.window[1] - 1) & 7u) << 19) |
            (((shape.window[2] - 1) & 7u) << 22) | ((shape.group_log2[0] & 3u) << 25) |
            ((shape.group_log2[1] & 3u) << 27);
  word[2] = 0;
  word[3] = ((shape.grid[0] - 1) & 0xFFu) | (((shape.grid[1] - 1) & 0xFFu) << 8) |
            (((shape.grid[2] - 1) & 0xFFu) << 16) | ((shape.tile_log2[0] & 7u) << 24) |
            ((shape.tile_log2[1] & 7u) << 27);
}

void Descriptor::set_int8_output(bool enable) {
  word[0] = (word[0] & ~(1u << 5)) | (enable ? 1u << 5 : 0u);
}

void Descriptor::set_address(int index, uint64_t address) {
  word[4 + 2 * index] = static_cast<uint32_t>(address);
  word[5 + 2 * index] = static_cast<uint32_t>(address >> 32) & 0xFFu;
}

std::string descriptor_check(const Descriptor& descriptor) {
  return descriptor_check(descriptor, ModelOptions{});
}

std::string descriptor_check(const Descriptor& descriptor, const ModelOptions& options) {
  constexpr unsigned kMinLength = 64;
  constexpr unsigned kMaxLength = 32768;
  const uint64_t row_bytes = 2 * static_cast<uint64_t>(descriptor.head_dim());
  if (descriptor.heads() == 0 || descriptor.heads() > 64) return "head count";
  if (descriptor.group_code() == 3) return "group field";
  if (descriptor.windowed()) {
    if (!options.windowing_built) return "windowed mode";
    if (descriptor.tile_log2_w() < 0) return "tile shape";
    if (descriptor.group_log2_w() < 0) return "group shape";
    if (descriptor.grid_tokens() < kMinLength || descriptor.grid_tokens() > kMaxLength) {
      return "grid size";
    }
  } else {
    if (descriptor.query_length() < kMinLength || descriptor.query_length() > kMaxLength) {
      return "query length";
    }
    if (descriptor.key_length() < kMinLength || descriptor.key_length() > kMaxLength) {
      return "key length";
    }
  }
  for (int index = 0; index < 4; ++index) {
    if (descriptor.address(index) % 256) return "base alignment";
  }
  if (descriptor.q_head_stride() % 256 || descriptor.kv_head_stride() % 256) {
    return "head stride alignment";
  }
  if (descriptor.token_stride() % row_bytes || descriptor.token_stride() < row_bytes) {
    return "token stride";
  }
  const uint32_t scale = descriptor.scale();
  const uint32_t scale_exponent = (scale >> 23) & 0xFFu;
  if (scale != 0 && ((scale >> 31) != 0 || scale_exponent == 0 || scale_exponent == 0xFFu)) {
    return "softmax scale";
  }
  if (descriptor.windowed() &&
      uint64_t(descriptor.grid_h()) * descriptor.grid_w() * descriptor.token_stride() >=
          (uint64_t(1) << 32)) {
    return "plane stride";
  }

  // Last byte of each tensor, computed without wrap
  constexpr uint64_t kAddressTop = uint64_t(1) << 40;
  for (int index = 0; index < 4; ++index) {
    const bool query_side = index == 0 || index == 3;
    const uint64_t head_stride = query_side ? descriptor.q_head_stride() : descriptor.kv_head_stride();
    const uint64_t length = query_side ? descriptor.query_tokens() : descriptor.key_tokens();
    const uint64_t last_byte = descriptor.address(index) + (descriptor.heads() - 1) * head_stride +
                               (length - 1) * descriptor.token_stride() + row_bytes - 1;
    if (last_byte >= kAddressTop) return std::string(1, "QKVO"[index]) + " tensor end";
  }
  if (descriptor.int8_output() && !options.int8_output_built) return "INT8 output";
  return "";
}

std::array<uint32_t, 8> completion_record(uint32_t job_id, int status, bool nonfinite,
                                          unsigned ring_index) {
  std::array<uint32_t, 8> record{};
  record[0] = job_id;
  record[1] = (static_cast<uint32_t>(status) & 0xFFu) | (nonfinite ? 1u << 8 : 0u) | (1u << 31);
  record[2] = ring_index & 0xFFFu;
  return record;
}

// WINDOW GEOMETRY
WindowGeometry window_geometry(const Descriptor& descriptor) {
  return window_geometry(descriptor, {descriptor.group_log2_t(), descriptor.group_log2_h(),
                                      static_cast<unsigned>(std::max(descriptor.group_log2_w(), 0))});
}

WindowGeometry window_geometry(const Descriptor& descriptor,
                               const std::array<unsigned, 3>& group_log2) {
  const WindowShape shape = descriptor.window_shape();
  WindowGeometry geometry;
  for (int dim = 0; dim < 3; ++dim) {
    geometry.grid[dim] = shape.grid[dim];
    geometry.tile[dim] = 1u << shape.tile_log2[dim];
    geometry.tiles[dim] = (shape.grid[dim] + geometry.tile[dim] - 1) / geometry.tile[dim];
    geometry.window[dim] = shape.window[dim];
    geometry.group[dim] = 1u << group_log2[dim];
  }
  return geometry;
}

std::array<unsigned, 3> WindowGeometry::tile_coord(unsigned index) const {
  return {index / (tiles[1] * tiles[2]), (index / tiles[2]) % tiles[1], index % tiles[2]};
}

unsigned WindowGeometry::window_width(int dim) const { return std::min(window[dim], tiles[dim]); }

unsigned WindowGeometry::window_start(int dim, unsigned index) const {
  const int count = static_cast<int>(tiles[dim]);
  const int width = static_cast<int>(window[dim]);
  if (count < width) return 0;
  const int start = static_cast<int>(index) - (width - 1) / 2;
  return static_cast<unsigned>(std::clamp(start, 0, count - width));
}

bool WindowGeometry::edge(unsigned tile) const {
  const auto coord = tile_coord(tile);
  for (int dim = 0; dim < 3; ++dim) {
    const int centered = static_cast<int>(coord[dim]) - (static_cast<int>(window[dim]) - 1) / 2;
    if (static_cast<int>(window_start(dim, coord[dim])) != centered) return true;
  }
  return false;
}

unsigned WindowGeometry::tile_of_token(unsigned token) const {
  const unsigned t = token / (grid[1] * grid[2]);
  const unsigned h = (token / grid[2]) % grid[1];
  const unsigned w = token % grid[2];
  return tile_index({t / tile[0], h / tile[1], w / tile[2]});
}

std::vector<unsigned> WindowGeometry::tile_tokens(unsigned index) const {
  const auto coord = tile_coord(index);
  unsigned start[3], valid[3];
  for (int dim = 0; dim < 3; ++dim) {
    start[dim] = coord[dim] * tile[dim];
    valid[dim] = std::min(tile[dim], grid[dim] - start[dim]);
  }
  std::vector<unsigned> tokens;
  tokens.reserve(valid[0] * valid[1] * valid[2]);
  for (unsigned n = 0; n < valid[0] * valid[1] * valid[2]; ++n) {
    const unsigned t = start[0] + n / (valid[1] * valid[2]);
    const unsigned h = start[1] + (n / valid[2]) % valid[1];
    const unsigned w = start[2] + n % valid[2];
    tokens.push_back((t * grid[1] + h) * grid[2] + w);
  }
  return tokens;
}

std::vector<unsigned> window_kv_tiles(const WindowGeometry& geometry, unsigned query_tile) {
  const auto coord = geometry.tile_coord(query_tile);
  unsigned start[3], width[3];
  for (int dim = 0; dim < 3; ++dim) {
    start[dim] = geometry.window_start(dim, coord[dim]);
    width[dim] = geometry.window_width(dim);
  }
  std::vector<unsigned> tiles;
  for (unsigned i = start[0]; i < start[0] + width[0]; ++i) {
    for (unsigned j = start[1]; j < start[1] + width[1]; ++j) {
      for (unsigned k = start[2]; k < start[2] + width[2]; ++k) {
        tiles.push_back(geometry.tile_index({i, j, k}));
      }
    }
  }
  return tiles;
}

std::vector<std::vector<unsigned>> kv_tile_order(const WindowGeometry& geometry) {
  std::vector<std::vector<unsigned>> order(geometry.tile_count());
  for (unsigned tile = 0; tile < geometry.tile_count(); ++tile) {
    order[tile] = window_kv_tiles(geometry, tile);
  }
  return order;
}

std::vector<unsigned> window_keys(const WindowGeometry& geometry, unsigned query_token) {
  std::vector<unsigned> keys;
  for (unsigned tile : window_kv_tiles(geometry, geometry.tile_of_token(query_token))) {
    const auto tokens = geometry.tile_tokens(tile);
    keys.insert(keys.end(), tokens.begin(), tokens.end());
  }
  return keys;
}

std::vector<std::vector<unsigned>> window_key_sets(const WindowGeometry& geometry) {
  std::vector<std::vector<unsigned>> per_tile(geometry.tile_count());
  for (unsigned tile = 0; tile < geometry.tile_count(); ++tile) {
    for (unsigned kv : window_kv_tiles(geometry, tile)) {
      const auto tokens = geometry.tile_tokens(kv);
      per_tile[tile].insert(per_tile[tile].end(), tokens.begin(), tokens.end());
    }
    std::sort(per_tile[tile].begin(), per_tile[tile].end());
  }
  std::vector<std::vector<unsigned>> sets(geometry.token_count());
  for (unsigned token = 0; token < geometry.token_count(); ++token) {
    sets[token] = per_tile[geometry.tile_of_token(token)];
  }
  return sets;
}

// GROUP SCHEDULE
namespace {

struct Box {
  unsigned begin[3];
  unsigned end[3];  // exclusive
};

Box window_box(const WindowGeometry& geometry, unsigned tile) {
  const auto coord = geometry.tile_coord(tile);
  Box box;
  for (int dim = 0; dim < 3; ++dim) {
    box.begin[dim] = geometry.window_start(dim, coord[dim]);
    box.end[dim] = box.begin[dim] + geometry.window_width(dim);
  }
  return box;
}

bool same_box(const Box& a, const Box& b) {
  for (int dim = 0; dim < 3; ++dim) {
    if (a.begin[dim] != b.begin[dim] || a.end[dim] != b.end[dim]) return false;
  }
  return true;
}

bool box_holds(const Box& box, const std::array<unsigned, 3>& coord) {
  for (int dim = 0; dim < 3; ++dim) {
    if (coord[dim] < box.begin[dim] || coord[dim] >= box.end[dim]) return false;
  }
  return true;
}

// Query tiles of every group in order, and the KV box of each group
template <typename Visit>
void for_each_group(const WindowGeometry& geometry, Visit visit) {
  unsigned groups[3];
  for (int dim = 0; dim < 3; ++dim) {
    groups[dim] = (geometry.tiles[dim] + geometry.group[dim] - 1) / geometry.group[dim];
  }
  for (unsigned a = 0; a < groups[0]; ++a) {
    for (unsigned b = 0; b < groups[1]; ++b) {
      for (unsigned c = 0; c < groups[2]; ++c) {
        const unsigned group[3] = {a, b, c};
        unsigned begin[3], end[3];
        for (int dim = 0; dim < 3; ++dim) {
          begin[dim] = group[dim] * geometry.group[dim];
          end[dim] = std::min(begin[dim] + geometry.group[dim], geometry.tiles[dim]);
        }
        std::vector<unsigned> query_tiles;
        Box box{};
        for (int dim = 0; dim < 3; ++dim) {
          box.begin[dim] = ~0u;
          box.end[dim] = 0;
        }
        for (unsigned i = begin[0]; i < end[0]; ++i) {
          for (unsigned j = begin[1]; j < end[1]; ++j) {
            for (unsigned k = begin[2]; k < end[2]; ++k) {
              const unsigned tile = geometry.tile_index({i, j, k});
              query_tiles.push_back(tile);
              const Box window = window_box(geometry, tile);
              for (int dim = 0; dim < 3; ++dim) {
                box.begin[dim] = std::min(box.begin[dim], window.begin[dim]);
                box.end[dim] = std::max(box.end[dim], window.end[dim]);
              }
            }
          }
        }
        std::vector<unsigned> kv_tiles;
        for (unsigned i = box.begin[0]; i < box.end[0]; ++i) {
          for (unsigned j = box.begin[1]; j < box.end[1]; ++j) {
            for (unsigned k = box.begin[2]; k < box.end[2]; ++k) {
              kv_tiles.push_back(geometry.tile_index({i, j, k}));
            }
          }
        }
        visit(std::array<unsigned, 3>{a, b, c}, query_tiles, kv_tiles);
      }
    }
  }
}

}  // namespace

std::vector<GroupVisit> window_schedule(const WindowGeometry& geometry) {
  std::vector<GroupVisit> schedule;
  for_each_group(geometry, [&](const std::array<unsigned, 3>& group,
                               const std::vector<unsigned>& query_tiles,
                               const std::vector<unsigned>& kv_tiles) {
    GroupVisit visit;
    visit.group = group;

    // Pair tiles of identical windows first, then the rest in list order
    std::vector<Box> windows;
    for (unsigned tile : query_tiles) windows.push_back(window_box(geometry, tile));
    std::vector<bool> paired(query_tiles.size(), false);
    for (size_t first = 0; first < query_tiles.size(); ++first) {
      if (paired[first]) continue;
      for (size_t second = first + 1; second < query_tiles.size(); ++second) {
        if (paired[second] || !same_box(windows[first], windows[second])) continue;
        paired[first] = paired[second] = true;
        visit.pairs.push_back({static_cast<int>(query_tiles[first]), static_cast<int>(query_tiles[second])});
        break;
      }
    }
    std::vector<int> rest;
    for (size_t index = 0; index < query_tiles.size(); ++index) {
      if (!paired[index]) rest.push_back(static_cast<int>(query_tiles[index]));
    }
    for (size_t index = 0; index < rest.size(); index += 2) {
      visit.pairs.push_back({rest[index], index + 1 < rest.size() ? rest[index + 1] : -1});
    }

    for (unsigned tile : kv_tiles) {
      KvVisit kv;
      kv.tile = tile;
      const auto coord = geometry.tile_coord(tile);
      for (unsigned core = 0; core < visit.pairs.size(); ++core) {
        CorePost post{core, 0, 0, 0};
        for (int half = 0; half < 2; ++half) {
          const int query = visit.pairs[core][half];
          if (query < 0) continue;
          const Box window = window_box(geometry, static_cast<unsigned>(query));
          if (!box_holds(window, coord)) continue;
          post.serve |= 1u << half;
          bool first = true, last = true;
          for (int dim = 0; dim < 3; ++dim) {
            first = first && coord[dim] == window.begin[dim];
            last = last && coord[dim] + 1 == window.end[dim];
          }
          if (first) post.first |= 1u << half;
          if (last) post.last |= 1u << half;
        }
        if (post.serve) kv.posts.push_back(post);
      }
      visit.kv.push_back(std::move(kv));
    }
    schedule.push_back(std::move(visit));
  });
  return schedule;
}

// MINIMUM DRAM BYTES
MemberBytes member_bytes(const Descriptor& descriptor, const std::array<unsigned, 3>& group_log2,
                         unsigned cache_tiles) {
  const WindowGeometry geometry = window_geometry(descriptor, group_log2);
  std::vector<unsigned> visits;
  for_each_group(geometry, [&](const std::array<unsigned, 3>&, const std::vector<unsigned>&,
                               const std::vector<unsigned>& kv_tiles) {
    visits.insert(visits.end(), kv_tiles.begin(), kv_tiles.end());
  });

  // Next visit of the same tile after each position
  constexpr size_t kNever = ~size_t(0);
  std::vector<size_t> next(visits.size(), kNever);
  std::vector<size_t> later(geometry.tile_count(), kNever);
  for (size_t index = visits.size(); index-- > 0;) {
    next[index] = later[visits[index]];
    later[visits[index]] = index;
  }

  // Optimal replacement: evict the resident tile visited latest
  std::vector<size_t> resident_next(geometry.tile_count(), 0);
  std::vector<bool> resident(geometry.tile_count(), false);
  std::set<std::pair<size_t, unsigned>> by_next;
  uint64_t misses = 0;
  uint64_t kv_tokens = 0;
  for (size_t index = 0; index < visits.size(); ++index) {
    const unsigned tile = visits[index];
    if (resident[tile]) {
      by_next.erase({resident_next[tile], tile});
    } else {
      ++misses;
      kv_tokens += geometry.tile_tokens(tile).size();
      if (!by_next.empty() && by_next.size() >= cache_tiles) {
        const auto victim = std::prev(by_next.end());
        resident[victim->second] = false;
        by_next.erase(victim);
      }
      resident[tile] = true;
    }
    resident_next[tile] = next[index];
    by_next.insert({next[index], tile});
  }

  const uint64_t token_bytes = 2 * static_cast<uint64_t>(descriptor.head_dim());
  MemberBytes member;
  member.group_log2 = group_log2;
  member.kv_misses = misses;
  member.bytes = (2 * kv_tokens + geometry.token_count()) * token_bytes * descriptor.heads();
  return member;
}

MinimumBytes minimum_bytes(const Descriptor& descriptor, unsigned cache_tiles) {
  MinimumBytes result;
  for (unsigned t = 0; t <= 3; ++t) {
    for (unsigned h = 0; t + h <= 3; ++h) {
      result.members.push_back(member_bytes(descriptor, {t, h, 3 - t - h}, cache_tiles));
    }
  }
  result.best = 0;
  for (unsigned index = 1; index < result.members.size(); ++index) {
    if (result.members[index].bytes < result.members[result.best].bytes) result.best = index;
  }
  result.minimum = result.members[result.best].bytes;
  result.compulsory = compulsory_bytes(descriptor);
  return result;
}

uint64_t compulsory_bytes(const Descriptor& descriptor) {
  const uint64_t token_bytes = 2 * static_cast<uint64_t>(descriptor.head_dim());
  return (descriptor.query_tokens() + 2 * descriptor.key_tokens()) * token_bytes * descriptor.heads();
}

// TENSOR GEOMETRY
namespace {

constexpr int kLanes = 128;
constexpr int kTileKeys = 64;

struct Unit {
  unsigned head[2];
  bool active[2];
};

Unit unit_heads(const Descriptor& descriptor, unsigned unit) {
  Unit result{};
  if (descriptor.head_dim() == 128) {
    result.head[0] = result.head[1] = unit;
    result.active[0] = result.active[1] = true;
  } else {
    result.head[0] = 2 * unit;
    result.head[1] = 2 * unit + 1;
    result.active[0] = true;
    result.active[1] = 2 * unit + 1 < descriptor.heads();
  }
  return result;
}

unsigned unit_count(const Descriptor& descriptor) {
  return descriptor.head_dim() == 128 ? descriptor.heads() : (descriptor.heads() + 1) / 2;
}

// One 128-lane BF16 row of a tensor with its lane mask; masked lanes read 0.
void load_row(const SparseMemory& memory, const Descriptor& descriptor, int tensor,
              const Unit& unit, unsigned token, bool row_valid, uint16_t* values,
              uint8_t* valid) {
  const int d = descriptor.head_dim();
  const uint64_t head_stride =
      tensor == 0 || tensor == 3 ? descriptor.q_head_stride() : descriptor.kv_head_stride();
  for (int lane = 0; lane < kLanes; ++lane) {
    const int half = d == 128 ? 0 : lane / 64;
    const int column = d == 128 ? lane : lane % 64;
    const bool lane_valid = row_valid && unit.active[half];
    valid[lane] = lane_valid;
    values[lane] = 0;
    if (lane_valid) {
      const uint64_t address = descriptor.address(tensor) + unit.head[half] * head_stride +
                               token * descriptor.token_stride() + 2 * column;
      values[lane] = memory.read16(address);
    }
  }
}

// Rotates each head of a Q or K row in place. At d = 64 the two heads of a pair are rotated
// on their own lanes.
void rotate_row(QuantFormat format, int d, uint16_t* values, const uint8_t* valid,
                bool* nonfinite) {
  const int shift = rotation_shift(format, d);
  uint16_t rotated[kLanes];
  for (int first = 0; first < kLanes; first += d) {
    rotate_head(values + first, valid + first, d, shift, rotated + first, nonfinite);
  }
  std::copy(rotated, rotated + kLanes, values);
}

}  // namespace

// JOB MODEL
namespace {

// Key token of every row of every KV tile, -1 for a masked row
using TileKeys = std::array<int64_t, kTileKeys>;

struct JobPlan {
  std::vector<TileKeys> tiles;
  unsigned query_tokens = 0;
  WindowGeometry geometry;
  std::vector<unsigned> dense_order;  // every tile, in dense mode
};

JobPlan plan_job(const Descriptor& descriptor) {
  JobPlan plan;
  if (!descriptor.windowed()) {
    const unsigned key_length = descriptor.key_length();
    const unsigned tiles = (key_length + kTileKeys - 1) / kTileKeys;
    plan.query_tokens = descriptor.query_length();
    plan.tiles.resize(tiles);
    for (unsigned tile = 0; tile < tiles; ++tile) {
      for (unsigned row = 0; row < kTileKeys; ++row) {
        const unsigned token = tile * kTileKeys + row;
        plan.tiles[tile][row] = token < key_length ? static_cast<int64_t>(token) : -1;
      }
      plan.dense_order.push_back(tile);
    }
    return plan;
  }
  plan.geometry = window_geometry(descriptor);
  plan.query_tokens = plan.geometry.token_count();
  plan.tiles.resize(plan.geometry.tile_count());
  for (unsigned tile = 0; tile < plan.geometry.tile_count(); ++tile) {
    const auto tokens = plan.geometry.tile_tokens(tile);
    for (unsigned row = 0; row < kTileKeys; ++row) {
      plan.tiles[tile][row] = row < tokens.size() ? static_cast<int64_t>(tokens[row]) : -1;
    }
  }
  return plan;
}

void put_bf16_row(const uint16_t* values, int count, OutputRow* out) {
  out->values.assign(values, values + count);
  out->bytes.resize(2 * count);
  for (int column = 0; column < count; ++column) {
    out->bytes[2 * column] = static_cast<uint8_t>(values[column]);
    out->bytes[2 * column + 1] = static_cast<uint8_t>(values[column] >> 8);
  }
}

}  // namespace

JobResult run_job(const SparseMemory& memory, const Descriptor& descriptor,
                  const ModelOptions& options) {
  JobResult result;
  result.invalid_reason = descriptor_check(descriptor, options);
  if (!result.invalid_reason.empty()) {
    result.status = kStatusInvalid;
    return result;
  }

  const int d = descriptor.head_dim();
  const int g = descriptor.group();
  const int lane_group = std::min(g, d);
  const int lane_groups = kLanes / lane_group;
  const int key_group = std::min(g, kTileKeys);
  const int key_groups = kTileKeys / key_group;
  const JobPlan plan = plan_job(descriptor);
  const unsigned tiles = static_cast<unsigned>(plan.tiles.size());
  const unsigned key_tokens = static_cast<unsigned>(descriptor.key_tokens());
  const int halves = d == 64 ? 2 : 1;
  const uint32_t alpha = exp_alpha(softmax_scale(descriptor.scale(), d));
  const uint64_t out_head_stride = descriptor.q_head_stride();
  const bool int8_output = descriptor.int8_output();

  std::vector<int8_t> key_codes(static_cast<size_t>(key_tokens) * kLanes);
  std::vector<uint16_t> key_scales(static_cast<size_t>(key_tokens) * 4);
  std::vector<int8_t> value_codes(static_cast<size_t>(tiles) * kLanes * kTileKeys);
  std::vector<uint16_t> value_scales(static_cast<size_t>(tiles) * kLanes * 2);
  std::vector<uint16_t> value_mids(static_cast<size_t>(tiles) * kLanes * 2, 0);

  // Window of every query tile, computed once
  std::vector<std::vector<unsigned>> window_order;
  if (descriptor.windowed()) window_order = kv_tile_order(plan.geometry);

  uint16_t row[kLanes];
  uint8_t valid[kLanes];
  int32_t codes[kLanes];

  for (unsigned u = 0; u < unit_count(descriptor); ++u) {
    const Unit unit = unit_heads(descriptor, u);

    // K rows, grouped along lanes
    for (unsigned key = 0; key < key_tokens; ++key) {
      load_row(memory, descriptor, 1, unit, key, true, row, valid);
      if (options.rotate_qk) rotate_row(kQuantK, d, row, valid, &result.nonfinite);
      for (int group = 0; group < lane_groups; ++group) {
        const int first = group * lane_group;
        key_scales[key * 4 + group] = quantize_group_bf16(
            kQuantK, row + first, valid + first, lane_group, codes + first, &result.nonfinite);
      }
      for (int lane = 0; lane < kLanes; ++lane) {
        key_codes[static_cast<size_t>(key) * kLanes + lane] = static_cast<int8_t>(codes[lane]);
      }
    }

    // V tiles, grouped along keys per lane
    for (unsigned tile = 0; tile < tiles; ++tile) {
      std::vector<uint16_t> tile_values(kTileKeys * kLanes);
      std::vector<uint8_t> tile_valid(kTileKeys * kLanes);
      for (int key = 0; key < kTileKeys; ++key) {
        const int64_t token = plan.tiles[tile][key];
        load_row(memory, descriptor, 2, unit, token < 0 ? 0 : static_cast<unsigned>(token),
                 token >= 0, row, valid);
        for (int lane = 0; lane < kLanes; ++lane) {
          tile_values[lane * kTileKeys + key] = row[lane];
          tile_valid[lane * kTileKeys + key] = valid[lane];
        }
      }
      for (int lane = 0; lane < kLanes; ++lane) {
        for (int group = 0; group < key_groups; ++group) {
          const int first = lane * kTileKeys + group * key_group;
          const size_t entry = (static_cast<size_t>(tile) * kLanes + lane) * 2 + group;
          if (options.v_middles) {
            value_scales[entry] = quantize_v_group_mid(&tile_values[first], &tile_valid[first],
                                                       key_group, &value_mids[entry],
                                                       codes + group * key_group, &result.nonfinite);
          } else {
            value_scales[entry] = quantize_group_bf16(kQuantV, &tile_values[first], &tile_valid[first],
                                                      key_group, codes + group * key_group,
                                                      &result.nonfinite);
          }
        }
        for (int key = 0; key < kTileKeys; ++key) {
          value_codes[(static_cast<size_t>(tile) * kLanes + lane) * kTileKeys + key] =
              static_cast<int8_t>(codes[key]);
        }
      }
    }

    // Query rows, each over the KV tiles of its window in order
    for (unsigned token = 0; token < plan.query_tokens; ++token) {
      const std::vector<unsigned>& order =
          descriptor.windowed() ? window_order[plan.geometry.tile_of_token(token)] : plan.dense_order;

      load_row(memory, descriptor, 0, unit, token, true, row, valid);
      if (options.rotate_qk) rotate_row(kQuantQ, d, row, valid, &result.nonfinite);
      int16_t query_codes[kLanes];
      uint16_t query_scales[4];
      for (int group = 0; group < lane_groups; ++group) {
        const int first = group * lane_group;
        query_scales[group] = quantize_group_bf16(kQuantQ, row + first, valid + first,
                                                  lane_group, codes + first, &result.nonfinite);
      }
      for (int lane = 0; lane < kLanes; ++lane) query_codes[lane] = static_cast<int16_t>(codes[lane]);

      RowState state[2]{};
      uint32_t accumulator[kLanes];
      for (size_t step = 0; step < order.size(); ++step) {
        const unsigned tile = order[step];
        const bool first_tile = step == 0;
        uint8_t key_valid[kTileKeys];
        uint32_t scores[2][kTileKeys];
        for (int key = 0; key < kTileKeys; ++key) {
          const int64_t token_key = plan.tiles[tile][key];
          key_valid[key] = token_key >= 0;
          scores[0][key] = scores[1][key] = 0;
          if (!key_valid[key]) continue;
          const int8_t* key_row = &key_codes[static_cast<size_t>(token_key) * kLanes];
          uint32_t terms[4];
          for (int group = 0; group < lane_groups; ++group) {
            int32_t sum = 0;
            for (int lane = group * lane_group; lane < (group + 1) * lane_group; ++lane) {
              sum += query_codes[lane] * key_row[lane];
            }
            terms[group] = group_term(sum, query_scales[group], key_scales[token_key * 4 + group]);
          }
          if (d == 128) {
            scores[0][key] = combine_terms(terms, lane_groups);
          } else {
            scores[0][key] = combine_terms(terms, lane_groups / 2);
            scores[1][key] = combine_terms(terms + lane_groups / 2, lane_groups / 2);
          }
        }

        uint32_t rescale[2] = {kFp32One, kFp32One};
        int16_t p_codes[2][kTileKeys];
        uint16_t p_scales[2][2];
        for (int half = 0; half < halves; ++half) {
          if (!unit.active[half]) continue;
          uint32_t p[kTileKeys];
          softmax_tile(&state[half], first_tile, scores[half], key_valid, alpha,
                       options.skip_built, options.zero_threshold, p, &rescale[half]);
          for (int group = 0; group < key_groups; ++group) {
            p_scales[half][group] = quantize_group(kQuantP, p + group * key_group, nullptr,
                                                   key_group, codes + group * key_group);
          }
          for (int key = 0; key < kTileKeys; ++key) p_codes[half][key] = static_cast<int16_t>(codes[key]);
        }

        for (int lane = 0; lane < kLanes; ++lane) {
          const int half = d == 64 ? lane / 64 : 0;
          if (!unit.active[half]) continue;
          const int8_t* value_lane =
              &value_codes[(static_cast<size_t>(tile) * kLanes + lane) * kTileKeys];
          const uint16_t* value_scale = &value_scales[(static_cast<size_t>(tile) * kLanes + lane) * 2];
          const uint16_t* value_mid = &value_mids[(static_cast<size_t>(tile) * kLanes + lane) * 2];
          uint32_t terms[2];
          for (int group = 0; group < key_groups; ++group) {
            int32_t sum = 0;
            uint32_t code_sum = 0;
            for (int key = group * key_group; key < (group + 1) * key_group; ++key) {
              sum += p_codes[half][key] * value_lane[key];
              code_sum += static_cast<uint32_t>(p_codes[half][key]);
            }
            terms[group] = options.v_middles
                               ? group_term_mid(sum, code_sum, p_scales[half][group],
                                                value_scale[group], value_mid[group])
                               : group_term(sum, p_scales[half][group], value_scale[group]);
          }
          const uint32_t pv = key_groups == 1 ? terms[0] : fp_add(terms[0], terms[1]);
          accumulator[lane] = output_update(accumulator[lane], rescale[half], pv, first_tile);
        }
      }

      // Normalize and emit one row per active head
      for (int half = 0; half < halves; ++half) {
        if (!unit.active[half]) continue;
        OutputRow out;
        out.token = token;
        out.head = unit.head[half];
        out.address = descriptor.address(3) + unit.head[half] * out_head_stride +
                      token * descriptor.token_stride();
        if (int8_output) {
          const uint32_t inverse = fp_recip(state[half].l);
          uint32_t x[128];
          for (int column = 0; column < d; ++column) {
            x[column] = fp_mul(accumulator[half * 64 + column], inverse);
          }
          out.bytes = int8_output_row(x, d, g);
        } else {
          uint16_t values[128];
          for (int column = 0; column < d; ++column) {
            values[column] = output_normalize(accumulator[half * 64 + column], state[half].l);
          }
          put_bf16_row(values, d, &out);
        }
        result.rows.push_back(std::move(out));
      }
    }
  }
  return result;
}

// INT8 OUTPUT
std::vector<uint8_t> int8_output_row(const uint32_t* x, int head_dim, int group) {
  constexpr int kBeatBytes = 32;
  const int lane_group = std::min(group, head_dim);
  std::vector<uint8_t> bytes(head_dim + kBeatBytes, 0);
  int32_t codes[kLanes];
  for (int index = 0; index < head_dim / lane_group; ++index) {
    const int first = index * lane_group;
    const uint16_t scale = quantize_group(kQuantK, x + first, nullptr, lane_group, codes + first);
    bytes[head_dim + 2 * index] = static_cast<uint8_t>(scale);
    bytes[head_dim + 2 * index + 1] = static_cast<uint8_t>(scale >> 8);
  }
  for (int column = 0; column < head_dim; ++column) {
    bytes[column] = static_cast<uint8_t>(static_cast<int8_t>(codes[column]));
  }
  return bytes;
}

// ADDRESS FOOTPRINTS
static std::vector<AddressRange> tensor_ranges(const Descriptor& descriptor, int tensor,
                                               uint64_t length, uint64_t row_bytes) {
  std::vector<AddressRange> ranges;
  ModelOptions every_option;
  every_option.windowing_built = true;
  every_option.int8_output_built = true;
  if (!descriptor_check(descriptor, every_option).empty()) return ranges;
  const uint64_t head_stride =
      tensor == 0 || tensor == 3 ? descriptor.q_head_stride() : descriptor.kv_head_stride();
  for (unsigned head = 0; head < descriptor.heads(); ++head) {
    for (uint64_t token = 0; token < length; ++token) {
      const uint64_t begin =
          descriptor.address(tensor) + head * head_stride + token * descriptor.token_stride();
      if (!ranges.empty() && ranges.back().end == begin) {
        ranges.back().end += row_bytes;
      } else {
        ranges.push_back({begin, begin + row_bytes});
      }
    }
  }
  return ranges;
}

std::vector<AddressRange> job_read_ranges(const Descriptor& descriptor) {
  const uint64_t row_bytes = 2 * static_cast<uint64_t>(descriptor.head_dim());
  std::vector<AddressRange> ranges =
      tensor_ranges(descriptor, 0, descriptor.query_tokens(), row_bytes);
  for (int tensor = 1; tensor <= 2; ++tensor) {
    auto more = tensor_ranges(descriptor, tensor, descriptor.key_tokens(), row_bytes);
    ranges.insert(ranges.end(), more.begin(), more.end());
  }
  return ranges;
}

std::vector<AddressRange> job_write_ranges(const Descriptor& descriptor) {
  const uint64_t d = static_cast<uint64_t>(descriptor.head_dim());
  return tensor_ranges(descriptor, 3, descriptor.query_tokens(),
                       descriptor.int8_output() ? d + 32 : 2 * d);
}

}  // namespace cit
