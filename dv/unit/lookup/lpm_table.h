#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

typedef unsigned __int128 u128;

// GEOMETRY
constexpr int kNumStages = 20;
constexpr int kBankUnits = 32768;
constexpr int kResultEntries = 393216;
constexpr int kRootEntries = 8192;
constexpr int kListEntries = 16;

enum Code { CODE_NONE = 0, CODE_LEAF = 1, CODE_LIST = 2, CODE_BITMAP = 3 };
enum Status { LKP_MISS = 0, LKP_DEFAULT = 1, LKP_HIT = 2 };

inline int key_bit(u128 key, int i) { return int((key >> (127 - i)) & 1); }

inline u128 prefix_mask(int len) {
  if (len == 0) return 0;
  return ~u128(0) << (128 - len);
}

// Key bits 8L+1 to 8L+8, bit 128 reads as zero
inline int key_byte(u128 key, int level) {
  int value = 0;
  for (int b = 0; b < 8; b++) {
    int i = 8 * level + 1 + b;
    value = (value << 1) | (i < 128 ? key_bit(key, i) : 0);
  }
  return value;
}

struct Route {
  u128 prefix;  // host bits zero, IPv4 in the top 32 bits
  int len;
  uint32_t nh;
};

struct TableId {
  int family;  // 0 IPv4, 1 IPv6
  int vrf;
  int index() const { return (family << 12) | vrf; }
};

struct Outcome {
  int status;
  uint32_t nh;
  int len;
  bool operator==(const Outcome& o) const {
    return status == o.status && nh == o.nh && len == o.len;
  }
};

// REFERENCE LPM
inline Outcome reference_lpm(const std::vector<Route>& routes, u128 key) {
  const Route* best = nullptr;
  for (const Route& r : routes) {
    if (((key ^ r.prefix) & prefix_mask(r.len)) == 0 && (!best || r.len > best->len)) best = &r;
  }
  if (!best) return {LKP_MISS, 0, 0};
  if (best->len == 0) return {LKP_DEFAULT, best->nh, 0};
  return {LKP_HIT, best->nh, best->len};
}

// MEMORY IMAGES
struct Memories {
  uint64_t root_lo[kRootEntries] = {};
  uint8_t root_hi[kRootEntries] = {};  // entry bit 64
  std::vector<uint64_t> bank[kNumStages];
  std::vector<uint32_t> result;
  int bank_next[kNumStages] = {};
  int result_next = 0;

  explicit Memories(std::mt19937_64& rng) : result(kResultEntries) {
    // Space that no node occupies holds noise, so a stray read decodes garbage.
    for (auto& b : bank) {
      b.resize(kBankUnits);
      for (auto& u : b) u = rng();
    }
    for (auto& r : result) r = uint32_t(rng()) & 0xfffff;
  }

  int alloc_units(int stage, int units, int align, std::mt19937_64& rng) {
    int gap = int(rng() % 3) * align;
    int at = (bank_next[stage] + gap + align - 1) / align * align;
    if (at + units > kBankUnits) throw std::runtime_error("bank full in table build");
    bank_next[stage] = at + units;
    return at;
  }

  int alloc_results(int count, std::mt19937_64& rng) {
    int at = result_next + int(rng() % 3);
    if (at + count > kResultEntries) throw std::runtime_error("result memory full in table build");
    result_next = at + count;
    return at;
  }
};

// Field writer over a node of 64-bit units, unit k holding bits [64k+63:64k]
struct NodeBits {
  std::vector<uint64_t> unit;
  explicit NodeBits(int units) : unit(units, 0) {}
  void put(int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      uint64_t m = uint64_t(1) << (bit % 64);
      if ((value >> b) & 1) unit[bit / 64] |= m;
      else unit[bit / 64] &= ~m;
    }
  }
  void put128(int lsb, u128 value) {
    put(lsb, 64, uint64_t(value));
    put(lsb + 64, 64, uint64_t(value >> 64));
  }
};

// TRIE PLAN
struct Plan {
  Code kind = CODE_NONE;
  int level = 0;
  int height = 1;
  Route leaf{};
  std::map<int, uint32_t> prefixes;                 // bitmap position to next hop
  std::map<int, std::unique_ptr<Plan>> children;    // child index to child
  int stage = 0;
  int addr = 0;
  int leaf_stage = 0;
  int int_stage = 0;
  int result_base = 0;
};

struct Builder {
  std::mt19937_64& rng;
  Memories& mem;
  int family = 0;
  double leaf_chance = 0.75;
  double small_bitmap_chance = 0.2;

  Builder(std::mt19937_64& r, Memories& m) : rng(r), mem(m) {}

  double uniform() { return double(rng() % 1000000) / 1000000.0; }
  int pick(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
  int leaf_units() const { return family ? 4 : 1; }
  static int node_units(Code c, int leaf_units) {
    return c == CODE_BITMAP ? 16 : c == CODE_LIST ? 4 : leaf_units;
  }

  // Routes share bits 0 to 8L and have length 8L+1 or more
  std::unique_ptr<Plan> plan(const std::vector<Route>& routes, int level) {
    auto p = std::make_unique<Plan>();
    p->level = level;
    if (routes.size() == 1 && uniform() < leaf_chance) {
      p->kind = CODE_LEAF;
      p->leaf = routes[0];
      return p;
    }
    std::map<int, std::vector<Route>> groups;
    for (const Route& r : routes) {
      int kbyte = key_byte(r.prefix, level);
      int rel = r.len - 8 * level - 1;
      if (rel < 8) {
        p->prefixes[(1 << rel) + (kbyte >> (8 - rel))] = r.nh;
      } else {
        groups[kbyte].push_back(r);
      }
    }
    int child_height = 0;
    for (auto& g : groups) {
      p->children[g.first] = plan(g.second, level + 1);
      child_height = std::max(child_height, p->children[g.first]->height);
    }
    p->height = 1 + child_height;
    size_t entries = p->prefixes.size() + p->children.size();
    p->kind = (entries > kListEntries || uniform() < small_bitmap_chance) ? CODE_BITMAP : CODE_LIST;
    return p;
  }

  // Stages: every child lies in a later stage, with room for the levels below it
  void place(Plan& p) {
    if (p.kind == CODE_LEAF) return;
    int int_height = 0;
    bool has_leaf = false;
    for (auto& c : p.children) {
      if (c.second->kind == CODE_LEAF) has_leaf = true;
      else int_height = std::max(int_height, c.second->height);
    }
    // Often the very next stage, so that early stages see traffic too
    bool next = rng() % 3 == 0;
    p.leaf_stage = !has_leaf ? pick(0, 31) : next ? p.stage + 1 : pick(p.stage + 1, kNumStages - 1);
    p.int_stage = !int_height ? pick(0, 31) : next ? p.stage + 1 : pick(p.stage + 1, kNumStages - int_height);
    for (auto& c : p.children) {
      c.second->stage = c.second->kind == CODE_LEAF ? p.leaf_stage : p.int_stage;
      place(*c.second);
    }
  }

  void write_node(int stage, int addr, const NodeBits& bits) {
    for (size_t k = 0; k < bits.unit.size(); k++) mem.bank[stage][addr + k] = bits.unit[k];
  }

  // Child arrays of one group (a list node, or one quarter of a bitmap node)
  struct Bases {
    int leaf = 0, list = 0, bitmap = 0;
  };

  Bases place_arrays(Plan& p, int lo, int hi) {
    std::vector<Plan*> by_code[4];
    for (auto& c : p.children) {
      if (c.first >= lo && c.first < hi) by_code[c.second->kind].push_back(c.second.get());
    }
    Bases b;
    b.leaf = pick(0, kBankUnits - 1);
    b.list = pick(0, kBankUnits / 4 - 1);
    b.bitmap = pick(0, kBankUnits / 16 - 1);
    if (!by_code[CODE_LEAF].empty()) {
      int n = int(by_code[CODE_LEAF].size());
      b.leaf = mem.alloc_units(p.leaf_stage, n * leaf_units(), leaf_units(), rng);
      for (int k = 0; k < n; k++) by_code[CODE_LEAF][k]->addr = b.leaf + k * leaf_units();
    }
    if (!by_code[CODE_LIST].empty()) {
      int n = int(by_code[CODE_LIST].size());
      b.list = mem.alloc_units(p.int_stage, n * 4, 4, rng) / 4;
      for (int k = 0; k < n; k++) by_code[CODE_LIST][k]->addr = (b.list + k) * 4;
    }
    if (!by_code[CODE_BITMAP].empty()) {
      int n = int(by_code[CODE_BITMAP].size());
      b.bitmap = mem.alloc_units(p.int_stage, n * 16, 16, rng) / 16;
      for (int k = 0; k < n; k++) by_code[CODE_BITMAP][k]->addr = (b.bitmap + k) * 16;
    }
    return b;
  }

  void encode(Plan& p) {
    if (p.kind == CODE_LEAF) {
      if (family == 0) {
        NodeBits n(1);
        n.put(32, 32, uint64_t(p.leaf.prefix >> 96));
        n.put(26, 6, uint64_t(p.leaf.len));
        n.put(0, 20, p.leaf.nh);
        write_node(p.stage, p.addr, n);
      } else {
        NodeBits n(4);
        n.put128(128, p.leaf.prefix);
        n.put(120, 8, uint64_t(p.leaf.len));
        n.put(0, 20, p.leaf.nh);
        write_node(p.stage, p.addr, n);
      }
      return;
    }

    // Next hops in increasing position
    p.result_base = pick(0, kResultEntries - 1);
    if (!p.prefixes.empty()) {
      p.result_base = mem.alloc_results(int(p.prefixes.size()), rng);
      int rank = 0;
      for (auto& e : p.prefixes) mem.result[p.result_base + rank++] = e.second;
    }

    if (p.kind == CODE_LIST) {
      Bases b = place_arrays(p, 0, 256);
      std::vector<uint32_t> entries;
      for (auto& e : p.prefixes) entries.push_back(uint32_t(e.first));
      for (auto& c : p.children) entries.push_back((1u << 10) | (uint32_t(c.second->kind) << 8) | c.first);
      while (entries.size() < kListEntries) entries.push_back(0);
      std::shuffle(entries.begin(), entries.end(), rng);
      NodeBits n(4);
      for (int k = 0; k < kListEntries; k++) n.put(68 + 11 * k, 11, entries[k]);
      n.put(53, 15, uint64_t(b.leaf));
      n.put(40, 13, uint64_t(b.list));
      n.put(29, 11, uint64_t(b.bitmap));
      n.put(24, 5, uint64_t(p.leaf_stage));
      n.put(19, 5, uint64_t(p.int_stage));
      n.put(0, 19, uint64_t(p.result_base));
      write_node(p.stage, p.addr, n);
    } else {
      NodeBits n(16);
      for (auto& e : p.prefixes) n.put(697 + e.first, 1, 1);
      for (auto& c : p.children) n.put(185 + 2 * c.first, 2, uint64_t(c.second->kind));
      for (int q = 0; q < 4; q++) {
        Bases b = place_arrays(p, 64 * q, 64 * q + 64);
        n.put(125 + 15 * q, 15, uint64_t(b.leaf));
        n.put(73 + 13 * q, 13, uint64_t(b.list));
        n.put(29 + 11 * q, 11, uint64_t(b.bitmap));
      }
      n.put(24, 5, uint64_t(p.leaf_stage));
      n.put(19, 5, uint64_t(p.int_stage));
      n.put(0, 19, uint64_t(p.result_base));
      write_node(p.stage, p.addr, n);
    }
    for (auto& c : p.children) encode(*c.second);
  }

  static uint64_t pointer(const Plan* p) {
    if (!p) return 0;
    return (uint64_t(p->kind) << 20) | (uint64_t(p->stage) << 15) | uint64_t(p->addr);
  }
};

// A table in memory, with its plan kept for the expected memory reads
struct Table {
  TableId id{};
  std::vector<Route> routes;
  std::unique_ptr<Plan> root[2];

  void build(std::mt19937_64& rng, Memories& mem, double leaf_chance, double small_bitmap_chance) {
    Builder b(rng, mem);
    b.family = id.family;
    b.leaf_chance = leaf_chance;
    b.small_bitmap_chance = small_bitmap_chance;
    bool def_valid = false;
    uint32_t def_nh = 0;
    std::vector<Route> half[2];
    for (const Route& r : routes) {
      if (r.len == 0) {
        def_valid = true;
        def_nh = r.nh;
      } else {
        half[key_bit(r.prefix, 0)].push_back(r);
      }
    }
    for (int h = 0; h < 2; h++) {
      if (half[h].empty()) continue;
      root[h] = b.plan(half[h], 0);
      int unit_size = Builder::node_units(root[h]->kind, b.leaf_units());
      root[h]->stage = rng() % 3 == 0 ? 0 : b.pick(0, kNumStages - root[h]->height);
      root[h]->addr = mem.alloc_units(root[h]->stage, unit_size, unit_size, rng);
      b.place(*root[h]);
      b.encode(*root[h]);
    }
    // The /0 next hop field holds noise when there is no /0 route.
    if (!def_valid) def_nh = uint32_t(rng()) & 0xfffff;
    u128 entry = (u128(Builder::pointer(root[1].get())) << 43) |
                 (u128(Builder::pointer(root[0].get())) << 21) | (u128(def_nh) << 1) |
                 u128(def_valid ? 1 : 0);
    mem.root_lo[id.index()] = uint64_t(entry);
    mem.root_hi[id.index()] = uint8_t(entry >> 64) & 1;
  }
};

// EXPECTED MEMORY READS
// Follows the plan, not the memory image, so it shares no decode with the design.
struct Step {
  Code kind;
  int level;
  int stage;
  int match_rel;   // -1 when no prefix of the node matches
  Code child;
  int child_rank;  // among children of the same code in the array
};

struct Walk {
  std::vector<Step> steps;
  int bank_row[kNumStages];
  bool result_read = false;
  int result_index = 0;
  Outcome outcome{LKP_MISS, 0, 0};
};

inline Walk plan_walk(const Table& t, u128 key) {
  Walk w;
  for (int s = 0; s < kNumStages; s++) w.bank_row[s] = -1;
  for (const Route& r : t.routes) {
    if (r.len == 0) w.outcome = {LKP_DEFAULT, r.nh, 0};
  }
  const Plan* p = t.root[key_bit(key, 0)].get();
  while (p) {
    w.bank_row[p->stage] = p->addr >> 4;
    Step step{p->kind, p->level, p->stage, -1, CODE_NONE, 0};
    if (p->kind == CODE_LEAF) {
      w.steps.push_back(step);
      if (((key ^ p->leaf.prefix) & prefix_mask(p->leaf.len)) == 0) {
        w.steps.back().match_rel = 0;
        w.outcome = {LKP_HIT, p->leaf.nh, p->leaf.len};
        w.result_read = false;
      }
      break;
    }
    int kbyte = key_byte(key, p->level);
    for (int rel = 7; rel >= 0; rel--) {
      auto it = p->prefixes.find((1 << rel) + (kbyte >> (8 - rel)));
      if (it != p->prefixes.end()) {
        int rank = int(std::distance(p->prefixes.begin(), it));
        w.outcome = {LKP_HIT, it->second, 8 * p->level + 1 + rel};
        w.result_read = true;
        w.result_index = p->result_base + rank;
        step.match_rel = rel;
        break;
      }
    }
    auto c = p->children.find(kbyte);
    if (c != p->children.end()) {
      step.child = c->second->kind;
      int lo = p->kind == CODE_BITMAP ? kbyte & ~63 : 0;
      for (auto& other : p->children) {
        if (other.first >= lo && other.first < kbyte && other.second->kind == step.child) step.child_rank++;
      }
    }
    w.steps.push_back(step);
    p = c == p->children.end() ? nullptr : c->second.get();
  }
  return w;
}
