#pragma once

#include "engine_env.h"

// REFERENCE TABLES
using RouteKey = std::pair<int, u128>;  // length, prefix
using RouteSet = std::map<RouteKey, uint32_t>;

struct LookupResult {
  int status = 0;  // 0 miss, 1 default, 2 hit
  int length = 0;
  uint32_t next_hop = 0;
  bool operator==(const LookupResult& other) const {
    return status == other.status && length == other.length && next_hop == other.next_hop;
  }
};

static inline LookupResult brute_force_lookup(const RouteSet& routes, u128 key) {
  LookupResult best;
  int best_length = -1;
  for (const auto& route : routes) {
    int length = route.first.first;
    if (length > best_length && ((key ^ route.first.second) & prefix_mask(length)) == 0) {
      best_length = length;
      best.next_hop = route.second;
      best.length = length;
      best.status = length ? 2 : 1;
    }
  }
  return best;
}

// Reachable block, for the overlap and ownership audit
struct Block {
  int memory;  // 0 to 19 a bank, 20 the result memory
  uint32_t addr;
  uint32_t size;
  std::string what;
};

static inline int internal_limit(int family, int level) {
  int limit = family ? level + 4 : 16 + level;
  return std::min(limit, kStages - 1);
}

static inline uint8_t key_byte(u128 key, int level) {
  int shift = 119 - 8 * level;
  if (shift >= 0) return uint8_t(key >> shift);
  return uint8_t(uint8_t(key) << 1);
}

static inline int bitmap_position(uint8_t kbyte, int relative) {
  return (1 << relative) + (kbyte >> (8 - relative));
}

// DECODER
// Reads a table out of the memory model using only the node formats of the specification.
class TrieDecoder {
 public:
  explicit TrieDecoder(const MemoryModel& memory) : memory_(memory) {}

  std::vector<std::string> errors;
  std::vector<Block> blocks;
  int kinds[4] = {};  // reachable nodes by child code
  int deepest = 0;    // deepest level reached by a node or leaf
  int small_bitmaps = 0;  // bitmap nodes of 12 entries or fewer, which a delete should have shrunk
  int gap_bitmaps = 0;    // bitmap nodes of 13 to 16 entries, which the shrink threshold allows

  RouteSet decode(int family, int vrf) {
    family_ = family;
    table_ = family * 4096 + vrf;
    RouteSet routes;
    u128 entry = memory_.root_read(table_);
    if (entry & 1) routes[RouteKey(0, 0)] = uint32_t(entry >> 1) & 0xfffff;
    for (int bit = 0; bit < 2; bit++) {
      uint32_t pointer = uint32_t(entry >> (bit ? 43 : 21)) & 0x3fffff;
      int code = pointer >> 20;
      int stage = (pointer >> 15) & 31;
      uint32_t addr = pointer & 0x7fff;
      if (code == kCodeNone) continue;
      u128 path = u128(bit) << 127;
      if (!check_place(stage, addr, node_units(code), "root pointer")) continue;
      blocks.push_back({stage, addr, uint32_t(node_units(code)), where("standalone node")});
      if (code == kCodeLeaf) {
        leaf(stage, addr, 0, path, routes);
      } else {
        if (stage > internal_limit(family_, 0)) {
          error("level-0 node in stage %d beyond the limit %d", stage, internal_limit(family_, 0));
        }
        node(code, stage, addr, 0, path, routes);
      }
    }
    return routes;
  }

  LookupResult lookup(int family, int vrf, u128 key) {
    family_ = family;
    table_ = family * 4096 + vrf;
    LookupResult best;
    u128 entry = memory_.root_read(table_);
    if (entry & 1) {
      best.status = 1;
      best.next_hop = uint32_t(entry >> 1) & 0xfffff;
    }
    int bit = int(key >> 127) & 1;
    uint32_t pointer = uint32_t(entry >> (bit ? 43 : 21)) & 0x3fffff;
    int code = pointer >> 20;
    int stage = (pointer >> 15) & 31;
    uint32_t addr = pointer & 0x7fff;
    for (int level = 0; code != kCodeNone && level < 16; level++) {
      if (stage >= kStages) return best;
      if (code == kCodeLeaf) {
        int length;
        uint32_t next_hop;
        u128 prefix = read_leaf(stage, addr, length, next_hop);
        if (length > 0 && ((key ^ prefix) & prefix_mask(length)) == 0) {
          best.status = 2;
          best.length = length;
          best.next_hop = next_hop;
        }
        return best;
      }
      NodeView view = read_node(code, stage, addr);
      uint8_t kbyte = key_byte(key, level);
      for (int relative = 7; relative >= 0; relative--) {
        int pos = bitmap_position(kbyte, relative);
        if (view.present[pos]) {
          best.status = 2;
          best.length = 8 * level + 1 + relative;
          best.next_hop = memory_.result[(view.result_base + view.result_rank(pos)) % kResultEntries];
          break;
        }
      }
      int child = view.child_code[kbyte];
      if (child == kCodeNone) return best;
      uint32_t child_addr = view.child_addr(kbyte, family_);
      stage = child == kCodeLeaf ? view.leaf_stage : view.int_stage;
      addr = child_addr % kBankUnits;
      code = child;
    }
    return best;
  }

 private:
  struct NodeView {
    bool bitmap = false;
    bool present[256] = {};
    int child_code[256] = {};
    uint32_t leaf_base[4] = {}, list_base[4] = {}, bitmap_base[4] = {};  // in units
    int leaf_stage = 0, int_stage = 0;
    uint32_t result_base = 0;

    uint32_t result_rank(int pos) const {
      uint32_t rank = 0;
      for (int below = 1; below < pos; below++) rank += present[below];
      return rank;
    }

    uint32_t child_addr(int index, int family) const {
      int code = child_code[index];
      int quarter = bitmap ? index / 64 : 0;
      int first = bitmap ? 64 * quarter : 0;
      uint32_t rank = 0;
      for (int other = first; other < index; other++) rank += child_code[other] == code;
      uint32_t size = code == kCodeLeaf ? (family ? 4 : 1) : (code == kCodeList ? 4 : 16);
      uint32_t base = code == kCodeLeaf ? leaf_base[quarter] : (code == kCodeList ? list_base[quarter] : bitmap_base[quarter]);
      return base + rank * size;
    }
  };

  const MemoryModel& memory_;
  int family_ = 0;
  int table_ = 0;
  std::string context_;

  template <typename... Args>
  void error(const char* format, Args... args) {
    char text[512];
    std::snprintf(text, sizeof text, format, args...);
    errors.push_back(std::string(family_ ? "ipv6" : "ipv4") + " vrf " + std::to_string(table_ % 4096) + ": " + text);
  }

  std::string where(const char* what) const {
    return std::string(what) + " of " + (family_ ? "ipv6" : "ipv4") + " vrf " + std::to_string(table_ % 4096);
  }

  int node_units(int code) const {
    if (code == kCodeLeaf) return family_ ? 4 : 1;
    return code == kCodeList ? 4 : 16;
  }

  bool check_place(int stage, uint32_t addr, int units, const char* what) {
    if (stage >= kStages) {
      error("%s in stage %d", what, stage);
      return false;
    }
    if (addr % units) {
      error("%s at unit %u is not aligned to %d units", what, addr, units);
      return false;
    }
    return true;
  }

  u128 read_leaf(int stage, uint32_t addr, int& length, uint32_t& next_hop) const {
    std::vector<uint32_t> words;
    if (family_ == 0) {
      memory_.bank_read_units(stage, addr, 1, words);
      length = int(get_bits(words.data(), 26, 6));
      next_hop = uint32_t(get_bits(words.data(), 0, 20));
      return u128(get_bits(words.data(), 32, 32)) << 96;
    }
    memory_.bank_read_units(stage, addr, 4, words);
    length = int(get_bits(words.data(), 120, 8));
    next_hop = uint32_t(get_bits(words.data(), 0, 20));
    return get_wide(words.data(), 128, 128);
  }

  NodeView read_node(int code, int stage, uint32_t addr) {
    NodeView view;
    std::vector<uint32_t> words;
    if (code == kCodeList) {
      memory_.bank_read_units(stage, addr, 4, words);
      if (get_bits(words.data(), 244, 12)) error("list at stage %d unit %u has spare bits set", stage, addr);
      for (int slot = 0; slot < 16; slot++) {
        uint32_t entry = uint32_t(get_bits(words.data(), 68 + 11 * slot, 11));
        bool is_child = entry >> 10;
        int child = (entry >> 8) & 3;
        int value = entry & 255;
        if (!is_child) {
          if (child) error("list at stage %d unit %u slot %d: prefix entry with code %d", stage, addr, slot, child);
          if (value == 0) continue;
          if (view.present[value]) error("list at stage %d unit %u: position %d twice", stage, addr, value);
          view.present[value] = true;
        } else {
          if (child == kCodeNone) error("list at stage %d unit %u slot %d: child entry with code none", stage, addr, slot);
          if (view.child_code[value]) error("list at stage %d unit %u: index %d twice", stage, addr, value);
          view.child_code[value] = child;
        }
      }
      uint32_t leaf_base = uint32_t(get_bits(words.data(), 53, 15));
      uint32_t list_base = uint32_t(get_bits(words.data(), 40, 13)) * 4;
      uint32_t bitmap_base = uint32_t(get_bits(words.data(), 29, 11)) * 16;
      for (int quarter = 0; quarter < 4; quarter++) {
        view.leaf_base[quarter] = leaf_base;
        view.list_base[quarter] = list_base;
        view.bitmap_base[quarter] = bitmap_base;
      }
    } else {
      view.bitmap = true;
      memory_.bank_read_units(stage, addr, 16, words);
      if (get_bits(words.data(), 953, 64) || get_bits(words.data(), 1017, 7)) {
        error("bitmap at stage %d unit %u has spare bits set", stage, addr);
      }
      if (get_bits(words.data(), 697, 1)) error("bitmap at stage %d unit %u has position 0 set", stage, addr);
      for (int pos = 1; pos < 256; pos++) view.present[pos] = get_bits(words.data(), 697 + pos, 1);
      for (int index = 0; index < 256; index++) view.child_code[index] = int(get_bits(words.data(), 185 + 2 * index, 2));
      for (int quarter = 0; quarter < 4; quarter++) {
        view.leaf_base[quarter] = uint32_t(get_bits(words.data(), 125 + 15 * quarter, 15));
        view.list_base[quarter] = uint32_t(get_bits(words.data(), 73 + 13 * quarter, 13)) * 4;
        view.bitmap_base[quarter] = uint32_t(get_bits(words.data(), 29 + 11 * quarter, 11)) * 16;
      }
    }
    view.leaf_stage = int(get_bits(words.data(), 24, 5));
    view.int_stage = int(get_bits(words.data(), 19, 5));
    view.result_base = uint32_t(get_bits(words.data(), 0, 19));
    return view;
  }

  void leaf(int stage, uint32_t addr, int level, u128 path, RouteSet& routes) {
    kinds[kCodeLeaf]++;
    deepest = std::max(deepest, level);
    int length;
    uint32_t next_hop;
    u128 prefix = read_leaf(stage, addr, length, next_hop);
    int width = family_ ? 128 : 32;
    int consumed = 8 * level + 1;
    if (length < consumed || length > width) {
      error("leaf at stage %d unit %u of level %d has length %d", stage, addr, level, length);
      return;
    }
    if (prefix & ~prefix_mask(length)) error("leaf at stage %d unit %u has host bits set", stage, addr);
    if ((prefix ^ path) & prefix_mask(consumed)) {
      error("leaf %s at stage %d unit %u does not lie on its path", route_text(prefix, length, family_).c_str(), stage, addr);
      return;
    }
    RouteKey key(length, prefix & prefix_mask(length));
    if (routes.count(key)) error("route %s stored twice", route_text(key.second, length, family_).c_str());
    routes[key] = next_hop;
  }

  void node(int code, int stage, uint32_t addr, int level, u128 path, RouteSet& routes) {
    int last_level = family_ ? 15 : 3;
    if (level > last_level) {
      error("node at stage %d unit %u below the last level", stage, addr);
      return;
    }
    kinds[code]++;
    deepest = std::max(deepest, level);
    NodeView view = read_node(code, stage, addr);
    int entries = 0;
    uint32_t prefixes = 0;
    for (int pos = 1; pos < 256; pos++) {
      if (!view.present[pos]) continue;
      int relative = 31 - __builtin_clz(pos);
      u128 bits = u128(pos - (1 << relative));
      int length = 8 * level + 1 + relative;
      u128 prefix = relative ? (path | (bits << (127 - 8 * level - relative))) : path;
      if (length > (family_ ? 128 : 32)) {
        error("node at stage %d unit %u holds a prefix of length %d", stage, addr, length);
        continue;
      }
      routes[RouteKey(length, prefix)] = memory_.result[(view.result_base + prefixes) % kResultEntries];
      prefixes++;
      entries++;
    }
    if (prefixes) {
      if (view.result_base + prefixes > uint32_t(kResultEntries)) error("result array past the end at %u", view.result_base);
      blocks.push_back({kMemResultIndex, view.result_base, prefixes, where("result array")});
    }

    // CHILD ARRAYS
    uint32_t counts[4][4] = {};
    for (int index = 0; index < 256; index++) {
      int child = view.child_code[index];
      if (child == kCodeNone) continue;
      entries++;
      counts[view.bitmap ? index / 64 : 0][child]++;
    }
    if (entries && level == last_level) {
      bool has_child = false;
      for (int index = 0; index < 256; index++) has_child |= view.child_code[index] != kCodeNone;
      if (has_child) error("node at stage %d unit %u on the last level has children", stage, addr);
    }
    if (!view.bitmap && entries > 16) error("list at stage %d unit %u holds %d entries", stage, addr, entries);
    if (entries == 0) error("empty node at stage %d unit %u level %d is reachable", stage, addr, level);
    if (view.bitmap && entries <= 12) small_bitmaps++;
    if (view.bitmap && entries > 12 && entries <= 16) gap_bitmaps++;
    int groups = view.bitmap ? 4 : 1;
    for (int group = 0; group < groups; group++) {
      for (int child = 1; child < 4; child++) {
        if (!counts[group][child]) continue;
        int array_stage = child == kCodeLeaf ? view.leaf_stage : view.int_stage;
        uint32_t size = uint32_t(node_units(child));
        uint32_t base = child == kCodeLeaf ? view.leaf_base[group] : (child == kCodeList ? view.list_base[group] : view.bitmap_base[group]);
        if (array_stage <= stage || array_stage >= kStages) {
          error("node at stage %d unit %u level %d has a child array in stage %d", stage, addr, level, array_stage);
          continue;
        }
        if (child != kCodeLeaf && array_stage > internal_limit(family_, level + 1)) {
          error("level-%d nodes in stage %d beyond the limit %d", level + 1, array_stage, internal_limit(family_, level + 1));
        }
        if (base % size || base + counts[group][child] * size > uint32_t(kBankUnits)) {
          error("child array at stage %d unit %u of %u elements is misplaced", array_stage, base, counts[group][child]);
          continue;
        }
        blocks.push_back({array_stage, base, counts[group][child] * size, where(child == kCodeLeaf ? "leaf array" : "node array")});
      }
    }
    for (int index = 0; index < 256; index++) {
      int child = view.child_code[index];
      if (child == kCodeNone) continue;
      if (level == last_level) continue;
      uint32_t child_addr = view.child_addr(index, family_);
      int child_stage = child == kCodeLeaf ? view.leaf_stage : view.int_stage;
      if (child_stage <= stage || child_stage >= kStages || child_addr >= uint32_t(kBankUnits)) continue;
      u128 child_path = path;
      int shift = 119 - 8 * level;
      child_path |= shift >= 0 ? (u128(index) << shift) : u128(index >> 1);
      if (child == kCodeLeaf) {
        leaf(child_stage, child_addr, level + 1, child_path, routes);
      } else {
        node(child, child_stage, child_addr, level + 1, child_path, routes);
      }
    }
  }
};
