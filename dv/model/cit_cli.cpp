#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include <fstream>
#include <vector>

#include "cit_model.h"
#include "cit_numerics.h"

using namespace cit;

// Reads "op a b" lines of hex operands and prints one hex result per line.
static int run_fp() {
  char op[32];
  unsigned a = 0, b = 0;
  char line[256];
  while (std::fgets(line, sizeof line, stdin)) {
    if (std::sscanf(line, "%31s %x %x", op, &a, &b) < 2) continue;
    const std::string name(op);
    if (name == "mul") {
      std::printf("%08x\n", fp_mul(a, b));
    } else if (name == "add") {
      std::printf("%08x\n", fp_add(a, b));
    } else if (name == "sub") {
      std::printf("%08x\n", fp_sub(a, b));
    } else if (name == "bf16") {
      std::printf("%04x\n", fp_bf16(a));
    } else if (name == "rint") {
      std::printf("%lld\n", static_cast<long long>(fp_rint(a)));
    } else if (name == "recip") {
      std::printf("%08x\n", fp_recip(a));
    } else if (name == "exp") {
      std::printf("%08x\n", fp_exp(a, exp_alpha(b), true, kZeroThresholdReset));
    } else {
      std::fprintf(stderr, "unknown op %s\n", op);
      return 2;
    }
  }
  return 0;
}

// Runs one dense job on raw little-endian BF16 tensors laid out [head][token][d]
// and writes the output in the same layout. An optional last argument picks the
// scheme: built (the default), plain, rot-qk or v-group.
static bool read_file(const char* path, std::vector<uint8_t>* data) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) return false;
  data->assign(std::istreambuf_iterator<char>(stream), std::istreambuf_iterator<char>());
  return true;
}

static int run_job_file(int argc, char** argv) {
  ModelOptions options;
  if (argc == 11) {
    const std::string scheme(argv[10]);
    options.rotate_qk = scheme == "built" || scheme == "rot-qk";
    options.v_middles = scheme == "built" || scheme == "v-group";
    if (scheme != "built" && scheme != "plain" && scheme != "rot-qk" && scheme != "v-group") argc = 0;
  }
  if (argc != 10 && argc != 11) {
    std::fprintf(stderr,
                 "usage: cit_cli job heads d g lq lk scale_hex q.bin k.bin v.bin out.bin"
                 " [built|plain|rot-qk|v-group]\n");
    return 2;
  }
  const unsigned heads = std::strtoul(argv[0], nullptr, 0);
  const int d = std::atoi(argv[1]);
  const int g = std::atoi(argv[2]);
  const unsigned lq = std::strtoul(argv[3], nullptr, 0);
  const unsigned lk = std::strtoul(argv[4], nullptr, 0);
  const uint32_t scale = std::strtoul(argv[5], nullptr, 16);

  Descriptor descriptor;
  descriptor.set_dense(heads, d, g, lq, lk);
  const uint64_t row_bytes = 2 * static_cast<uint64_t>(d);
  const uint64_t q_head = (lq * row_bytes + 255) / 256 * 256;
  const uint64_t kv_head = (lk * row_bytes + 255) / 256 * 256;
  const uint64_t q_base = 0x100000000ull;
  const uint64_t k_base = 0x200000000ull;
  const uint64_t v_base = 0x300000000ull;
  const uint64_t o_base = 0x400000000ull;
  descriptor.set_address(0, q_base);
  descriptor.set_address(1, k_base);
  descriptor.set_address(2, v_base);
  descriptor.set_address(3, o_base);
  descriptor.word[12] = static_cast<uint32_t>(row_bytes);
  descriptor.word[13] = static_cast<uint32_t>(q_head);
  descriptor.word[14] = static_cast<uint32_t>(kv_head);
  descriptor.word[15] = scale;

  SparseMemory memory;
  const uint64_t bases[3] = {q_base, k_base, v_base};
  const unsigned lengths[3] = {lq, lk, lk};
  for (int tensor = 0; tensor < 3; ++tensor) {
    std::vector<uint8_t> data;
    if (!read_file(argv[6 + tensor], &data)) {
      std::fprintf(stderr, "cannot read %s\n", argv[6 + tensor]);
      return 2;
    }
    const uint64_t head_bytes = lengths[tensor] * row_bytes;
    if (data.size() != heads * head_bytes) {
      std::fprintf(stderr, "%s: %zu bytes, expected %llu\n", argv[6 + tensor], data.size(),
                   static_cast<unsigned long long>(heads * head_bytes));
      return 2;
    }
    const uint64_t stride = tensor == 0 ? q_head : kv_head;
    for (unsigned head = 0; head < heads; ++head) {
      memory.write_block(bases[tensor] + head * stride, &data[head * head_bytes], head_bytes);
    }
  }

  const JobResult result = run_job(memory, descriptor, options);
  if (result.status != kStatusOk) {
    std::fprintf(stderr, "job status %d (%s)\n", result.status, result.invalid_reason.c_str());
    return 1;
  }
  std::vector<uint8_t> out(heads * lq * row_bytes);
  for (const OutputRow& row : result.rows) {
    const uint64_t offset = row.address - o_base;
    const uint64_t head = offset / q_head;
    const uint64_t token = (offset % q_head) / row_bytes;
    uint8_t* target = &out[(head * lq + token) * row_bytes];
    for (int column = 0; column < d; ++column) {
      target[2 * column] = static_cast<uint8_t>(row.values[column]);
      target[2 * column + 1] = static_cast<uint8_t>(row.values[column] >> 8);
    }
  }
  std::ofstream stream(argv[9], std::ios::binary);
  stream.write(reinterpret_cast<const char*>(out.data()), static_cast<std::streamsize>(out.size()));
  std::printf("nonfinite %d\n", result.nonfinite ? 1 : 0);
  return stream ? 0 : 2;
}

// Windowed shape from "T H W St Sh Sw wt wh ww" (tile extents in tokens)
static bool parse_window_shape(char** argv, Descriptor* descriptor, unsigned heads, int d) {
  unsigned value[9];
  for (int index = 0; index < 9; ++index) value[index] = std::strtoul(argv[index], nullptr, 0);
  WindowShape shape;
  unsigned tile_product = 1;
  for (int dim = 0; dim < 3; ++dim) {
    shape.grid[dim] = value[dim];
    shape.window[dim] = value[6 + dim];
    const unsigned extent = value[3 + dim];
    if (extent == 0 || (extent & (extent - 1))) return false;
    unsigned log2 = 0;
    while ((1u << log2) < extent) ++log2;
    shape.tile_log2[dim] = log2;
    tile_product *= extent;
    if (shape.grid[dim] < 1 || shape.grid[dim] > 256 || shape.window[dim] < 1 || shape.window[dim] > 8) {
      return false;
    }
  }
  if (tile_product != 64) return false;
  descriptor->set_windowed(heads, d, 128, shape);
  return true;
}

// Prints the minimum DRAM bytes of every traversal family member
static int run_window_bytes(int argc, char** argv) {
  Descriptor descriptor;
  if (argc != 11 || !parse_window_shape(argv, &descriptor, std::strtoul(argv[9], nullptr, 0),
                                        std::atoi(argv[10]))) {
    std::fprintf(stderr, "usage: cit_cli window-bytes T H W St Sh Sw wt wh ww heads d\n");
    return 2;
  }
  const MinimumBytes result = minimum_bytes(descriptor);
  std::printf("%-10s %12s %14s\n", "group", "KV misses", "bytes");
  for (const MemberBytes& member : result.members) {
    std::printf("%2u x %u x %u %12llu %14llu\n", 1u << member.group_log2[0], 1u << member.group_log2[1],
                1u << member.group_log2[2], static_cast<unsigned long long>(member.kv_misses),
                static_cast<unsigned long long>(member.bytes));
  }
  const MemberBytes& best = result.members[result.best];
  std::printf("best %u x %u x %u minimum %llu\n", 1u << best.group_log2[0], 1u << best.group_log2[1],
              1u << best.group_log2[2], static_cast<unsigned long long>(result.minimum));
  std::printf("compulsory %llu\n", static_cast<unsigned long long>(result.compulsory));
  std::printf("ratio %.4f\n", static_cast<double>(result.minimum) / result.compulsory);
  return 0;
}

// Compares the key sets of a bitmap file written by window_keysets.py with
// the model's windows, and checks the group schedule of every family member.
static int run_keysets_check(int argc, char** argv) {
  Descriptor descriptor;
  if (argc != 10 || !parse_window_shape(argv, &descriptor, 1, 128)) {
    std::fprintf(stderr, "usage: cit_cli keysets-check T H W St Sh Sw wt wh ww keysets.bin\n");
    return 2;
  }
  std::vector<uint8_t> data;
  if (!read_file(argv[9], &data) || data.size() < 12 || std::memcmp(data.data(), "CITKEYS1", 8) != 0) {
    std::fprintf(stderr, "%s: not a key set file\n", argv[9]);
    return 2;
  }
  const WindowGeometry geometry = window_geometry(descriptor);
  const unsigned tokens = geometry.token_count();
  const uint32_t file_tokens = data[8] | (data[9] << 8) | (data[10] << 16) | (uint32_t(data[11]) << 24);
  const size_t row_bytes = (tokens + 7) / 8;
  if (file_tokens != tokens || data.size() != 12 + row_bytes * tokens) {
    std::fprintf(stderr, "%s: %u tokens, %zu bytes, expected %u tokens\n", argv[9], file_tokens,
                 data.size(), tokens);
    return 1;
  }

  unsigned errors = 0;
  auto report = [&](const char* text, unsigned token, unsigned key) {
    if (++errors <= 10) std::printf("  query %u key %u: %s\n", token, key, text);
  };
  std::vector<uint8_t> seen(tokens);
  const bool small = tokens <= 2048;
  std::vector<std::vector<unsigned>> sets;
  if (small) sets = window_key_sets(geometry);
  for (unsigned token = 0; token < tokens; ++token) {
    std::fill(seen.begin(), seen.end(), 0);
    const std::vector<unsigned> keys = window_keys(geometry, token);
    for (unsigned key : keys) {
      if (key >= tokens) {
        report("key outside the grid", token, key);
      } else if (seen[key]++) {
        report("key visited twice", token, key);
      }
    }
    const uint8_t* row = &data[12 + row_bytes * token];
    for (unsigned key = 0; key < tokens; ++key) {
      const bool expected = (row[key / 8] >> (key % 8)) & 1;
      if (expected && !seen[key]) report("missing from the model", token, key);
      if (!expected && seen[key]) report("not in the NumPy set", token, key);
    }
    if (small) {
      std::vector<unsigned> sorted = keys;
      std::sort(sorted.begin(), sorted.end());
      if (sorted != sets[token]) report("window_key_sets differs from window_keys", token, 0);
    }
  }

  // Every member's schedule serves each query tile its window once, in order
  for (unsigned t = 0; t <= 3; ++t) {
    for (unsigned h = 0; t + h <= 3; ++h) {
      const WindowGeometry member = window_geometry(descriptor, {t, h, 3 - t - h});
      const auto order = kv_tile_order(member);
      std::vector<std::vector<unsigned>> served(member.tile_count());
      std::vector<unsigned> placed(member.tile_count(), 0);
      for (const GroupVisit& group : window_schedule(member)) {
        if (group.pairs.size() > 4) report("more than four pairs in a group", 0, 0);
        for (const auto& pair : group.pairs) {
          for (int query : pair) {
            if (query >= 0) ++placed[query];
          }
        }
        for (const KvVisit& visit : group.kv) {
          bool used = false;
          for (const CorePost& post : visit.posts) {
            for (int half = 0; half < 2; ++half) {
              if (!((post.serve >> half) & 1)) continue;
              used = true;
              const unsigned query = static_cast<unsigned>(group.pairs[post.core][half]);
              const bool first = served[query].empty();
              served[query].push_back(visit.tile);
              const bool last = served[query].size() == order[query].size();
              if (first != bool((post.first >> half) & 1)) report("first flag", query, visit.tile);
              if (last != bool((post.last >> half) & 1)) report("last flag", query, visit.tile);
            }
          }
          if (!used) report("KV tile of a group box used by no window", 0, visit.tile);
        }
      }
      for (unsigned tile = 0; tile < member.tile_count(); ++tile) {
        if (placed[tile] != 1) report("query tile not placed exactly once", tile, 0);
        if (served[tile] != order[tile]) report("served tiles differ from the window order", tile, 0);
      }
    }
  }

  if (errors) {
    std::printf("keysets %s: %u mismatches\n", argv[9], errors);
    return 1;
  }
  std::printf("keysets %u tokens, %u tiles: match\n", tokens, geometry.tile_count());
  return 0;
}

int main(int argc, char** argv) {
  if (argc >= 2 && std::strcmp(argv[1], "fp") == 0) return run_fp();
  if (argc >= 2 && std::strcmp(argv[1], "job") == 0) return run_job_file(argc - 2, argv + 2);
  if (argc >= 2 && std::strcmp(argv[1], "window-bytes") == 0) return run_window_bytes(argc - 2, argv + 2);
  if (argc >= 2 && std::strcmp(argv[1], "keysets-check") == 0) return run_keysets_check(argc - 2, argv + 2);
  std::fprintf(stderr,
               "usage: cit_cli fp < ops | cit_cli job <args> | cit_cli window-bytes <shape> heads d |"
               " cit_cli keysets-check <shape> keysets.bin\n"
               "  shape: T H W St Sh Sw wt wh ww (grid tokens, tile tokens, window tiles)\n");
  return 2;
}
