#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "lpm_model.h"
#include "route_tables.h"

using namespace pys;

namespace {

constexpr int kMaxStages = 21;
int g_stages = 20;  // 21 with --stages-21, which also raises every stage limit by one
constexpr uint32_t kBankUnits = 32768;
constexpr int kTopOrder = 15;
constexpr int kReserveOrder = 10;
constexpr uint32_t kReserveUnits = 1u << kReserveOrder;
constexpr int kUsableOrder = 6;
constexpr int kIpv4Gap = 4;
constexpr int kIpv6LeafGap = 2;
constexpr int kIpv6WideLeafGap = 5;  // node whose parent is a bitmap node
constexpr uint32_t kLevel0Reservation = 16;  // the bitmap node of a level-0 list's conversion

bool g_windows = true;  // the specified rule, else the rule it replaces
bool g_skips = true;    // skip nodes and 2-unit lists, else 4-unit lists and chains of them
bool g_late_targets = false;    // the replaced skip rows, new targets in the last two stages of their level
bool g_wide_leaf_gap = true;    // IPv6 leaf gap of 5 under a bitmap node, else 2 as in the rule it replaces

// BUDDY BANK
// Each free list is kept in the order its head pops it: lowest address first, or with --list-heads the
// allocator's own order, last pushed first, with ranges cut from their high end and ready blocks held.
bool g_list_heads = false;
constexpr int kReadyOrders[3] = {0, 2, 4};

struct Bank {
  std::set<std::pair<uint64_t, uint32_t>> free_list[kTopOrder + 1];
  std::map<uint32_t, uint64_t> key_of[kTopOrder + 1];
  int64_t ready[3] = {-1, -1, -1};
  uint64_t pushes = 0;
  uint64_t free_units = 0, big_units = 0, usable_units = 0;
  int64_t reserved = 0;
  int groups = 0;

  Bank() { push(0, kTopOrder); }

  bool listed(uint32_t addr, int order) const { return key_of[order].count(addr) != 0; }
  bool empty(int order) const { return free_list[order].empty(); }
  uint32_t head(int order) const { return free_list[order].begin()->second; }

  void push(uint32_t addr, int order) {
    uint64_t key = g_list_heads ? ~pushes++ : addr;
    free_list[order].insert({key, addr});
    key_of[order][addr] = key;
    count(order, +1);
  }
  void pop(uint32_t addr, int order) {
    free_list[order].erase({key_of[order][addr], addr});
    key_of[order].erase(addr);
    count(order, -1);
  }
  void count(int order, int sign) {
    int64_t step = sign * (int64_t{1} << order);
    free_units += step;
    if (order >= kReserveOrder) big_units += step;
    if (order >= kUsableOrder) usable_units += step;
  }

  void free_block(uint32_t addr, int order) {
    while (order < kTopOrder) {
      uint32_t buddy = addr ^ (1u << order);
      if (!listed(buddy, order)) break;
      pop(buddy, order);
      addr = std::min(addr, buddy);
      ++order;
    }
    push(addr, order);
  }

  // Blocks are cut from the high end of the range and absorb their buddies inside it
  void free_range(uint32_t addr, uint32_t size) {
    uint32_t end = addr + size;
    while (end > addr) {
      int order = 0;
      while (order < kTopOrder && end % (2u << order) == 0 && (2u << order) <= end - addr) ++order;
      uint32_t start = end - (1u << order);
      free_block(start, order);
      end = start;
    }
  }

  static int order_of(uint32_t size) {
    int order = 0;
    while ((1u << order) < size) ++order;
    return order;
  }

  int ready_slot(int order) const {
    if (!g_list_heads) return -1;
    for (int slot = 0; slot < 3; ++slot)
      if (ready[slot] >= 0 && kReadyOrders[slot] >= order) return slot;
    return -1;
  }

  // Requests never set reserve_ok in a load, so the last block of the reserve order is kept
  bool fits_lists(uint32_t size) const {
    for (int order = order_of(size); order <= kTopOrder; ++order) {
      if (empty(order)) continue;
      if (order < kReserveOrder) return true;
      uint64_t rounded = (size + kReserveUnits - 1) / kReserveUnits * kReserveUnits;
      return big_units >= kReserveUnits + rounded;
    }
    return false;
  }
  bool fits(uint32_t size) const { return ready_slot(order_of(size)) >= 0 || fits_lists(size); }

  int64_t take(uint32_t size) {
    int order = order_of(size);
    int slot = ready_slot(order);
    if (slot >= 0) {
      uint32_t addr = static_cast<uint32_t>(ready[slot]);
      ready[slot] = -1;
      free_range(addr + size, (1u << kReadyOrders[slot]) - size);
      return addr;
    }
    if (!fits_lists(size)) {
      if (!drain()) return -1;
      return take(size);
    }
    while (empty(order)) ++order;
    uint32_t addr = head(order);
    pop(addr, order);
    free_range(addr + size, (1u << order) - size);
    return addr;
  }

  // Ready blocks go back to the lists before a refusal
  bool drain() {
    bool any = false;
    for (int64_t& block : ready)
      if (block >= 0) {
        any = true;
        free_range(static_cast<uint32_t>(block), 1u << kReadyOrders[&block - ready]);
        block = -1;
      }
    return any;
  }

  void refill() {
    if (!g_list_heads) return;
    for (int slot = 0; slot < 3; ++slot) {
      if (ready[slot] >= 0 || free_units < 64) continue;
      int order = kReadyOrders[slot];
      while (order <= kTopOrder && empty(order)) ++order;
      if (order > kTopOrder || (order >= kReserveOrder && big_units < 2 * kReserveUnits)) continue;
      uint32_t addr = head(order);
      pop(addr, order);
      uint32_t size = 1u << kReadyOrders[slot];
      free_range(addr + size, (1u << order) - size);
      ready[slot] = addr;
    }
  }

  std::string blocks_by_order() const {
    std::string text;
    for (int order = 0; order <= kTopOrder; ++order)
      if (!empty(order)) text += " " + std::to_string(free_list[order].size()) + "x" + std::to_string(order);
    return text;
  }

  int64_t usable() const { return std::max<int64_t>(0, static_cast<int64_t>(usable_units) - kReserveUnits); }
  int64_t spare() const { return usable() - reserved; }
};

Bank banks[kMaxStages];

// TRIE
enum Code { kLeafArray = 0, kListArray = 1, kBitmapArray = 2 };

struct Array {
  int64_t addr = -1;
  uint32_t count = 0;
  uint32_t element = 0;  // units per element
  uint32_t units() const { return count * element; }
};

struct Node {
  uint32_t family = kIpv4, vrf = 0;
  int level = 0;
  bool bitmap = false;
  int prefixes = 0;
  Node* parent = nullptr;
  std::map<int, Node*> children;
  std::map<int, Route> leaves;
  int internal_stage = -1, leaf_stage = -1;
  Array arrays[3][4];
  int own_stage = -1;  // level 0 and skip targets only
  int64_t own_addr = -1;
  uint32_t own_units = 4;
  int index = 0;  // in the parent
  int skip = 0;   // count of skipped levels of a skip node
  u128 skip_key = 0;
  Node* target = nullptr;
  int entries() const { return prefixes + static_cast<int>(children.size() + leaves.size()); }
};

struct Root {
  Node* node = nullptr;
  bool has_leaf = false;
  Route leaf;
  int stage = -1;
  int64_t addr = -1;
};

std::map<std::tuple<uint32_t, uint32_t, uint32_t>, Root> roots;

struct Refused {};
struct Result {
  bool refused = false;
  uint64_t first_refusal = 0;  // zero for a route loaded before the profile
  std::string reason;
  std::vector<std::string> window_banks;  // free blocks by order in the refused group's window
  uint64_t internal_moves = 0, leaf_moves = 0, largest_move = 0, restarts = 0;
  uint64_t last_rebuilt = 0, last_rebuilt_moved = 0;  // last-level targets rebuilt, and those that left their bank
} result;
uint64_t route_number = 0;

[[noreturn]] void refuse(const std::string& reason, int low = 0, int high = -1) {
  for (int stage = low; stage <= high; ++stage)
    result.window_banks.push_back("bank " + std::to_string(stage) + ": " + std::to_string(banks[stage].free_units) +
                                  " free, usable " + std::to_string(banks[stage].usable()) + ", spare " +
                                  std::to_string(banks[stage].spare()) + ", blocks" + banks[stage].blocks_by_order());
  result.refused = true;
  result.first_refusal = route_number;
  result.reason = reason;
  throw Refused();
}

uint32_t leaf_units(uint32_t family) { return family == kIpv6 ? 4 : 1; }
uint32_t element_units(int code, uint32_t family) {
  return code == kLeafArray ? leaf_units(family) : code == kListArray ? 4 : 16;
}
int last_level(uint32_t family) { return family == kIpv6 ? 15 : 3; }
// An IPv6 path has g_stages - 16 stages to spare, an IPv4 path twelve more
int limit(uint32_t family, int level) {
  int spare_stages = g_stages - 16 + (family == kIpv6 ? 0 : 12);
  return std::min(g_stages - 1, level + spare_stages);
}
bool standalone(const Node* node) { return !node->parent || node->parent->skip; }
int stage_of(const Node* node) { return standalone(node) ? node->own_stage : node->parent->internal_stage; }

// A skip node with k levels and its target in stage t stands for a child in stage t-k+1
int child_stage(const Node* skip) { return skip->target->own_stage - skip->skip + 1; }

bool small_list(const Node* node) {
  return !node->skip && !node->bitmap && node->entries() <= 4 && node->children.empty();
}

// Element size of a fresh load
uint32_t list_element(const Node* node, int q) {
  if (!g_skips) return 4;
  for (const auto& child : node->children)
    if ((!node->bitmap || child.first / 64 == q) && !child.second->bitmap && !small_list(child.second)) return 4;
  return 2;
}

uint32_t default_element(const Node* node, int code, int q) {
  return code == kListArray ? list_element(node, q) : element_units(code, node->family);
}
int quarter(const Node* node, int index) { return node->bitmap ? index / 64 : 0; }

bool has_group(const Node* node, bool internal) {
  for (int code = internal ? 1 : 0; code < (internal ? 3 : 1); ++code)
    for (int q = 0; q < 4; ++q)
      if (node->arrays[code][q].count) return true;
  return false;
}

int smallest_child_stage(const Node* node) {
  int stage = g_stages;
  for (const auto& child : node->children) {
    // A new skip node's array is placed before its target
    if (child.second->skip) {
      if (child.second->target) stage = std::min(stage, child_stage(child.second));
      continue;
    }
    if (has_group(child.second, true)) stage = std::min(stage, child.second->internal_stage);
    if (has_group(child.second, false)) stage = std::min(stage, child.second->leaf_stage);
  }
  return stage;
}

// RESERVATION
// A bank reserves the units of every IPv6 list or bitmap array above the last level and 16 units for every
// level-0 list. Arrays of last-level nodes reserve nothing, like last-level targets, so a block that changes
// role between the two keeps the figure of its grant.
bool last_level_array(const Node* node) { return node->level + 1 >= last_level(node->family); }
uint32_t reservation_of(const Node* node, int code, uint32_t units) {
  if (!g_windows || code == kLeafArray || node->family != kIpv6) return 0;
  if (!g_late_targets && last_level_array(node)) return 0;
  return units;
}
bool reserving(const Node* node, bool internal) {
  return g_windows && internal && node->family == kIpv6 && (g_late_targets || !last_level_array(node));
}

struct PendingFree {
  int stage;
  int64_t addr;
  uint32_t units, reservation;
};
std::vector<PendingFree> pending;

int64_t allocate(int stage, uint32_t units, uint32_t reservation) {
  int64_t addr = banks[stage].take(units);
  if (addr >= 0) banks[stage].reserved += reservation;
  return addr;
}

void release_now(int stage, int64_t addr, uint32_t units, uint32_t reservation) {
  banks[stage].free_range(addr, units);
  banks[stage].reserved -= reservation;
}

// Frees of published blocks wait for the end of the command
void release(int stage, int64_t addr, uint32_t units, uint32_t reservation) {
  pending.push_back({stage, addr, units, reservation});
}

void flush_frees() {
  for (const PendingFree& entry : pending) release_now(entry.stage, entry.addr, entry.units, entry.reservation);
  pending.clear();
  for (int stage = 0; stage < g_stages; ++stage) banks[stage].refill();
}

bool admits(int stage, int64_t reservation, uint32_t size) {
  return banks[stage].spare() >= reservation + static_cast<int64_t>(size);
}

// BANK CHOICE
// Admitting banks with the most spare first, then any bank that holds the block with the most spare
int place_room(int low, int high, uint32_t size, int64_t reservation) {
  for (bool admitted : {true, false}) {
    int best = -1;
    for (int stage = std::max(low, 0); stage <= high; ++stage)
      if ((!admitted || admits(stage, reservation, size)) && banks[stage].fits(size) &&
          (best < 0 || banks[stage].spare() > banks[best].spare()))
        best = stage;
    if (best >= 0) return best;
  }
  return -1;
}

// Earliest admitting bank from the preferred stage, then from the low stage
int place_early(int preferred, int low, int high, uint32_t size, int64_t reservation) {
  for (int start : {preferred, low})
    for (int stage = std::max(start, 0); stage <= high; ++stage)
      if (admits(stage, reservation, size) && banks[stage].fits(size)) return stage;
  return place_room(low, high, size, reservation);
}

// Emptiest admitting bank from the preferred stage, then from the low stage
int place_empty(int preferred, int low, int high, uint32_t size, int64_t reservation = 0) {
  for (int start : {preferred, low}) {
    int best = -1;
    for (int stage = std::max(start, 0); stage <= high; ++stage)
      if ((!g_windows || admits(stage, reservation, size)) && banks[stage].fits(size) &&
          (best < 0 || banks[stage].free_units > banks[best].free_units))
        best = stage;
    if (best >= 0 || !g_windows) return best;
  }
  return place_room(low, high, size, reservation);
}

// The rule being replaced: earliest bank with 4,096 free units, else the emptiest
int place_today(int low, int high, uint32_t size) {
  for (int stage = std::max(low, 0); stage <= high; ++stage)
    if (banks[stage].free_units >= 4096 && banks[stage].fits(size)) return stage;
  int best = -1;
  for (int stage = std::max(low, 0); stage <= high; ++stage)
    if (banks[stage].fits(size) && (best < 0 || banks[stage].free_units > banks[best].free_units)) best = stage;
  return best;
}

bool wide_leaf_gap(const Node* node) {
  return g_windows && g_wide_leaf_gap && node->family == kIpv6 && node->parent && node->parent->bitmap;
}

// IPv6 spends at most one spare stage here, and more only when neither bank admits the group
int place_first_internal(const Node* node, uint32_t size) {
  int stage = stage_of(node), high = limit(node->family, node->level + 1);
  if (!g_windows) return place_today(stage + 1, high, size);
  if (node->family == kIpv4) return place_early(stage + kIpv4Gap, stage + 1, high, size, 0);
  bool wide = node->parent && node->parent->bitmap;
  if (wide_leaf_gap(node)) high = std::min(high, stage + kIpv6WideLeafGap - 1);
  for (int candidate : {wide ? stage + 2 : stage + 1, wide ? stage + 1 : stage + 2})
    if (candidate <= high && admits(candidate, size, size) && banks[candidate].fits(size)) return candidate;
  return place_room(stage + 1, high, size, size);
}

// Leaf arrays keep off the stages just after their node, because a leaf array there caps the window of the
// group that holds the node and, at level 0, the stages left for the node's conversion. An IPv6 node under a
// bitmap node also keeps them out of every bank its internal window reaches (stage + 1 to + 4), because leaf
// arrays that shrink there cut the banks into blocks smaller than the order-8 quarter arrays of that group.
// The preferred stage is capped at the last bank, because past it PLACE_EMPTY falls back to node stage + 1.
int place_first_leaf(const Node* node, uint32_t size) {
  int stage = stage_of(node);
  int gap = !g_windows ? 1 : node->family == kIpv4 ? kIpv4Gap : kIpv6LeafGap;
  if (wide_leaf_gap(node)) gap = kIpv6WideLeafGap;
  return place_empty(std::min(stage + gap, g_stages - 1), stage + 1, g_stages - 1, size);
}

int place_level0(int high, uint32_t size) {
  return g_windows ? place_early(0, 0, high, size, kLevel0Reservation) : place_today(0, high, size);
}

// GROUP MOVES
struct Sizes {
  uint32_t count[3][4];
  uint32_t element[3][4];
};

Sizes sizes_of(const Node* node) {
  Sizes sizes;
  for (int code = 0; code < 3; ++code)
    for (int q = 0; q < 4; ++q) {
      sizes.count[code][q] = node->arrays[code][q].count;
      sizes.element[code][q] = node->arrays[code][q].element;
    }
  return sizes;
}

struct Move {
  Node* node;
  bool internal;
  int old_stage;
  Array old_arrays[3][4];
  Sizes sizes;
};
std::vector<Move> moves;  // moves of the command so far

// WINDOWS
// Under the gap of 5 the internal window stops at node stage + 4 and the leaf window starts at node stage + 5.
// The leaf window falls back to node stage + 1 only when node stage + 5 is past the last bank.
int window_low(const Node* node, bool internal) {
  int stage = stage_of(node);
  if (!internal && wide_leaf_gap(node) && stage + kIpv6WideLeafGap < g_stages) return stage + kIpv6WideLeafGap;
  return stage + 1;
}

int window_high(const Node* node, bool internal) {
  if (!internal) return g_stages - 1;
  int high = std::min(limit(node->family, node->level + 1), smallest_child_stage(node) - 1);
  if (wide_leaf_gap(node)) high = std::min(high, stage_of(node) + kIpv6WideLeafGap - 1);
  return high;
}

// Every array of the group is placed in one bank of its window other than its own, most spare first. A bank
// that refuses one of them is marked, and the first refusal gives back the earlier moves of the command.
bool place_group(Node* node, bool internal, const Sizes& sizes, std::vector<Move>* given_back);

void free_old_arrays(const Move& move) {
  const Node* node = move.node;
  for (int code = move.internal ? 1 : 0; code < (move.internal ? 3 : 1); ++code)
    for (int q = 0; q < 4; ++q) {
      const Array& array = move.old_arrays[code][q];
      uint32_t units = array.units();
      if (array.count) release(move.old_stage, array.addr, units, reservation_of(node, code, units));
    }
}

// Return the blocks of a move that was never published and put the group back
void undo(const Move& move) {
  Node* node = move.node;
  int stage = move.internal ? node->internal_stage : node->leaf_stage;
  for (int code = move.internal ? 1 : 0; code < (move.internal ? 3 : 1); ++code)
    for (int q = 0; q < 4; ++q) {
      Array& array = node->arrays[code][q];
      uint32_t units = array.units();
      if (array.count) release_now(stage, array.addr, units, reservation_of(node, code, units));
      array = move.old_arrays[code][q];
    }
  if (move.internal) {
    banks[stage].groups--;
    banks[move.old_stage].groups++;
    node->internal_stage = move.old_stage;
  } else {
    node->leaf_stage = move.old_stage;
  }
}

std::vector<Sizes> sizes_given_back;

void give_back(std::vector<Move>* given_back) {
  for (auto move = moves.rbegin(); move != moves.rend(); ++move) {
    bool seen = false;
    for (const Move& other : *given_back) seen = seen || (other.node == move->node && other.internal == move->internal);
    if (!seen) {
      given_back->push_back(*move);
      sizes_given_back.push_back(sizes_of(move->node));
    }
    undo(*move);
    for (int code = 0; code < 3; ++code)
      for (int q = 0; q < 4; ++q)
        for (auto entry = pending.begin(); entry != pending.end();)
          entry = (move->old_arrays[code][q].count && entry->stage == move->old_stage &&
                   entry->addr == move->old_arrays[code][q].addr)
                      ? pending.erase(entry)
                      : entry + 1;
  }
  moves.clear();
  result.restarts++;
}

bool place_group(Node* node, bool internal, const Sizes& sizes, std::vector<Move>* given_back) {
  int old = internal ? node->internal_stage : node->leaf_stage;
  int low = window_low(node, internal), high = window_high(node, internal);
  std::vector<bool> tried(g_stages, false);

  std::vector<std::pair<int, int>> members;
  uint32_t nodes = 0;
  for (int code = internal ? 1 : 0; code < (internal ? 3 : 1); ++code)
    for (int q = 0; q < 4; ++q)
      if (sizes.count[code][q]) {
        members.push_back({code, q});
        if (code) nodes += sizes.count[code][q];
      }

  while (true) {
    int stage = -1;
    for (int candidate = low; candidate <= high; ++candidate) {
      if (candidate == old || tried[candidate]) continue;
      if (stage < 0) {
        stage = candidate;
      } else if (g_windows ? banks[candidate].spare() > banks[stage].spare()
                           : !internal && banks[candidate].free_units > banks[stage].free_units) {
        stage = candidate;
      }
    }
    if (stage < 0) return false;
    tried[stage] = true;

    std::vector<int64_t> taken;
    for (const auto& member : members) {
      uint32_t units = sizes.count[member.first][member.second] * sizes.element[member.first][member.second];
      int64_t addr = allocate(stage, units, reservation_of(node, member.first, units));
      if (addr < 0) break;
      taken.push_back(addr);
    }
    if (taken.size() < members.size()) {
      for (size_t i = 0; i < taken.size(); ++i) {
        uint32_t units = sizes.count[members[i].first][members[i].second] * sizes.element[members[i].first][members[i].second];
        release_now(stage, taken[i], units, reservation_of(node, members[i].first, units));
      }
      // The bank stays open when the moves given back held blocks in it
      if (given_back && g_windows && !moves.empty()) {
        for (const Move& move : moves)
          if ((move.internal ? move.node->internal_stage : move.node->leaf_stage) == stage) tried[stage] = false;
        give_back(given_back);
      }
      continue;
    }

    Move move{node, internal, old, {}, sizes};
    for (int code = 0; code < 3; ++code)
      for (int q = 0; q < 4; ++q) move.old_arrays[code][q] = node->arrays[code][q];
    for (int code = internal ? 1 : 0; code < (internal ? 3 : 1); ++code)
      for (int q = 0; q < 4; ++q) node->arrays[code][q] = Array();
    for (size_t i = 0; i < members.size(); ++i) {
      Array& array = node->arrays[members[i].first][members[i].second];
      array.addr = taken[i];
      array.count = sizes.count[members[i].first][members[i].second];
      array.element = sizes.element[members[i].first][members[i].second];
    }
    if (internal) {
      banks[old].groups--;
      banks[stage].groups++;
      node->internal_stage = stage;
      result.internal_moves++;
      result.largest_move = std::max<uint64_t>(result.largest_move, nodes);
    } else {
      node->leaf_stage = stage;
      result.leaf_moves++;
    }
    moves.push_back(move);
    return true;
  }
}

// The refused group leads, and the moves it gave back are placed again after it
bool move_group(Node* node, bool internal, const Sizes& sizes) {
  std::vector<Move> given_back;
  sizes_given_back.clear();
  if (!place_group(node, internal, sizes, &given_back)) return false;
  free_old_arrays(moves.back());
  std::vector<Sizes> final_sizes = sizes_given_back;
  for (size_t i = given_back.size(); i-- > 0;) {
    if (!place_group(given_back[i].node, given_back[i].internal, final_sizes[i], nullptr)) return false;
    free_old_arrays(moves.back());
  }
  return true;
}

// ARRAY EDITS
// Array (code, q) of node takes delta elements of the given size, the array's own size when zero. A removal at
// the end of the array frees its last element in place, and every other edit is a copy.
void change(Node* node, int code, int q, int delta, bool at_end = true, uint32_t element = 0) {
  Array& array = node->arrays[code][q];
  if (!element) element = array.count ? array.element : default_element(node, code, q);
  bool resize = array.count && element != array.element;
  bool internal = code != kLeafArray;
  int group_stage = internal ? node->internal_stage : node->leaf_stage;
  uint32_t count = array.count + delta;

  if (delta < 0 && !resize && (at_end || count == 0 || !g_windows)) {
    release(group_stage, array.addr + count * element, element, reservation_of(node, code, element));
    array.count = count;
    if (!count) array.addr = -1;
    if (!has_group(node, internal)) {
      if (internal) {
        banks[group_stage].groups--;
        node->internal_stage = -1;
      } else {
        node->leaf_stage = -1;
      }
    }
    return;
  }

  if (group_stage < 0) {
    int stage = internal ? place_first_internal(node, count * element) : place_first_leaf(node, count * element);
    if (stage < 0) refuse(internal ? "first list or bitmap array" : "first leaf array");
    array.addr = allocate(stage, count * element, reservation_of(node, code, count * element));
    array.count = count;
    array.element = element;
    if (internal) {
      node->internal_stage = stage;
      banks[stage].groups++;
    } else {
      node->leaf_stage = stage;
    }
    return;
  }

  // A reserving group grows into its reservation, and any other group copies in place only where it is admitted
  auto copy_in_place = [&]() {
    int64_t addr = allocate(group_stage, count * element, reservation_of(node, code, count * element));
    if (addr < 0) return false;
    if (array.count) release(group_stage, array.addr, array.units(), reservation_of(node, code, array.units()));
    array.addr = addr;
    array.count = count;
    array.element = element;
    return true;
  };
  bool covered = !g_windows || reserving(node, internal);
  if ((covered || admits(group_stage, 0, count * element)) && copy_in_place()) return;

  Sizes sizes = sizes_of(node);
  sizes.count[code][q] = count;
  sizes.element[code][q] = element;
  if (move_group(node, internal, sizes)) return;
  if (!covered && copy_in_place()) return;
  int low = window_low(node, internal);
  int high = window_high(node, internal);
  refuse(std::string(node->family == kIpv6 ? "IPv6 " : "IPv4 ") + (internal ? "internal" : "leaf") +
         " group of a level-" + std::to_string(node->level) + (node->bitmap ? " bitmap" : " list") +
         " node in bank " + std::to_string(group_stage) + ", window " + std::to_string(low) + " to " +
         std::to_string(high) + ", array " + (delta < 0 ? "shrinking" : resize ? "widening" : "growing") + " to " +
         std::to_string(count * element) + " units",
         low, high);
}

// A narrowing is made in the array's own bank or left out, so it never moves a group
void narrow(Node* node, int q) {
  Array& array = node->arrays[kListArray][q];
  if (!g_skips || !array.count || array.element == 2 || list_element(node, q) != 2) return;
  uint32_t units = array.count * 2;
  int64_t addr = allocate(node->internal_stage, units, reservation_of(node, kListArray, units));
  if (addr < 0) return;
  release(node->internal_stage, array.addr, array.units(), reservation_of(node, kListArray, array.units()));
  array.addr = addr;
  array.element = 2;
}

// SKIP TARGETS
int lowest_child_stage(const Node* node) {
  int stage = g_stages;
  if (has_group(node, true)) stage = std::min(stage, node->internal_stage);
  if (has_group(node, false)) stage = std::min(stage, node->leaf_stage);
  return stage;
}

bool at_last_level(const Node* node) { return node->level == last_level(node->family); }

// A last-level target reserves nothing, because nothing is placed below it
uint32_t target_reservation(const Node* target, uint32_t units) {
  if (!g_windows || target->family != kIpv6 || (!g_late_targets && at_last_level(target))) return 0;
  return units;
}

// A rebuilt target tries its own bank first. A target above the last level goes early from s+k, and one at
// the last level to the latest admitting bank. The replaced rows prefer the last two stages of the level.
void place_target(Node* target, uint32_t units, bool rebuilt) {
  const Node* skip = target->parent;
  int low = stage_of(skip) + skip->skip;
  int high = std::min(limit(target->family, target->level), lowest_child_stage(target) - 1);
  uint32_t reservation = target_reservation(target, units);
  int stage = -1;
  if (rebuilt && banks[target->own_stage].fits(units)) stage = target->own_stage;

  // An IPv4 target keeps the gap of its family per skipped level, so the group holding its skip keeps a window
  int preferred_early = low;
  if (target->family == kIpv4 && !g_late_targets) preferred_early = std::min(low - skip->skip + kIpv4Gap * skip->skip, high);

  // An IPv6 target under a bitmap node starts one stage later, as the first array of a node there does, so
  // the node that a split at the first level leaves in place of the skip keeps two banks for its group
  if (target->family == kIpv6 && !g_late_targets && skip->parent && skip->parent->bitmap)
    preferred_early = std::min(low + 1, high);
  if (stage < 0 && !g_late_targets && !at_last_level(target)) stage = place_early(preferred_early, low, high, units, reservation);
  if (stage < 0 && !g_late_targets) {
    for (int candidate = high; candidate >= low && stage < 0; --candidate)
      if (admits(candidate, reservation, units) && banks[candidate].fits(units)) stage = candidate;
    if (stage < 0) stage = place_room(low, high, units, reservation);
  }
  if (stage < 0) {
    int preferred = std::max(low, limit(target->family, target->level) - 1);
    stage = place_empty(preferred, low, high, units, reservation);
  }
  if (stage < 0) refuse(rebuilt ? "rebuilt skip target" : "skip target");

  if (rebuilt && at_last_level(target)) {
    result.last_rebuilt++;
    if (stage != target->own_stage) result.last_rebuilt_moved++;
  }

  int64_t addr = allocate(stage, units, reservation);
  if (rebuilt) release(target->own_stage, target->own_addr, target->own_units, target_reservation(target, target->own_units));
  target->own_stage = stage;
  target->own_addr = addr;
  target->own_units = units;
}

// A list that stops being small widens the array that holds it, or is rebuilt at 4 units as a skip target
void fit(Node* node) {
  if (!g_skips || node->skip || node->bitmap || !node->parent) return;
  if (node->parent->skip) {
    if (!small_list(node) && node->own_units == 2) place_target(node, 4, true);
    return;
  }
  int q = quarter(node->parent, node->index);
  Array& array = node->parent->arrays[kListArray][q];
  if (array.element < list_element(node->parent, q)) change(node->parent, kListArray, q, 0, true, 4);
}

uint32_t key_byte(u128 key, int level) {
  uint32_t value = 0;
  for (int bit = 8 * level + 1; bit <= 8 * level + 8; ++bit) value = (value << 1) | (bit < 128 ? key_bit(key, bit) : 0);
  return value;
}

bool held_inside(const Route& route, int level) {
  return static_cast<int>(route.length) <= 8 * level + 8 || level == last_level(route.family);
}

Node* make_node(uint32_t family, uint32_t vrf, int level, Node* parent) {
  Node* node = new Node();
  node->family = family;
  node->vrf = vrf;
  node->level = level;
  node->parent = parent;
  return node;
}

// CONVERSION
void convert_if_full(Node* node) {
  if (node->bitmap || node->entries() <= 16) return;

  if (!node->parent) {
    int high = limit(node->family, 0);
    if (has_group(node, true)) high = std::min(high, node->internal_stage - 1);
    if (has_group(node, false)) high = std::min(high, node->leaf_stage - 1);
    int stage = -1;
    if (!g_windows)
      stage = place_level0(high, 16);
    else if (node->own_stage <= high && banks[node->own_stage].fits(16))
      stage = node->own_stage;
    else
      stage = place_early(0, 0, high, 16, 0);
    if (stage < 0 || !banks[stage].fits(16)) refuse("level-0 bitmap node of a conversion");
    int64_t addr = allocate(stage, 16, 0);
    release(node->own_stage, node->own_addr, 4, g_windows ? kLevel0Reservation : 0);
    node->own_stage = stage;
    node->own_addr = addr;
    node->own_units = 16;
  } else if (node->parent->skip) {
    place_target(node, 16, true);
  } else {
    Node* parent = node->parent;
    int index = node->index;
    int q = quarter(parent, index);
    bool at_end = true;
    for (const auto& child : parent->children)
      if (child.first > index && quarter(parent, child.first) == q && !child.second->bitmap) at_end = false;
    change(parent, kBitmapArray, q, +1);
    change(parent, kListArray, q, -1, at_end);
    node->bitmap = true;
    narrow(parent, q);
  }

  // The arrays of a list become per-quarter slices of the same blocks
  for (int code = 0; code < 3; ++code) {
    Array whole = node->arrays[code][0];
    uint32_t counts[4] = {0, 0, 0, 0};
    if (code == kLeafArray) {
      for (const auto& leaf : node->leaves) counts[leaf.first / 64]++;
    } else {
      for (const auto& child : node->children)
        if (child.second->bitmap == (code == kBitmapArray)) counts[child.first / 64]++;
    }
    int64_t addr = whole.addr;
    for (int q = 0; q < 4; ++q) {
      node->arrays[code][q].count = counts[q];
      node->arrays[code][q].addr = counts[q] ? addr : -1;
      node->arrays[code][q].element = whole.element;
      addr += counts[q] * whole.element;
    }
  }
  node->bitmap = true;

  // Narrowed quarter slices
  for (int q = 0; q < 4; ++q) narrow(node, q);
}

// INSERT
void split(Node* node, const Route& first, const Route& second) {
  int level = node->level;
  if (!held_inside(first, level) && !held_inside(second, level) &&
      key_byte(first.prefix, level) == key_byte(second.prefix, level)) {
    int index = key_byte(first.prefix, level);
    Node* child = make_node(node->family, node->vrf, level + 1, node);
    child->index = index;
    node->children[index] = child;
    change(node, kListArray, 0, +1);
    split(child, first, second);
    return;
  }
  // The leaf array of the split node is one block of one or two leaves
  int leaves = 0;
  for (const Route* route : {&first, &second}) {
    if (held_inside(*route, level)) {
      node->prefixes++;
    } else {
      node->leaves[key_byte(route->prefix, level)] = *route;
      leaves++;
    }
  }
  if (leaves) change(node, kLeafArray, 0, leaves);
}

// Level at which two routes part
int split_level(const Route& first, const Route& second, int level) {
  while (!held_inside(first, level) && !held_inside(second, level) &&
         key_byte(first.prefix, level) == key_byte(second.prefix, level))
    ++level;
  return level;
}

// A new skip node takes the place of the chain's top, and its target is placed after it
Node* attach_target(Node* skip, int level) {
  Node* bottom = make_node(skip->family, skip->vrf, level, skip);
  skip->target = bottom;
  bottom->index = static_cast<int>(key_byte(skip->skip_key, level - 1));
  place_target(bottom, 2, false);
  return bottom;
}

// Leaf split
void split_leaf(Node* node, int index, Route stored, const Route& route) {
  int level = node->level;
  int bottom_level = g_skips ? split_level(stored, route, level + 1) : level + 1;
  node->leaves.erase(index);
  bool at_end = true;
  for (const auto& other : node->leaves)
    if (other.first > index && quarter(node, other.first) == quarter(node, index)) at_end = false;

  Node* bottom = nullptr;
  if (bottom_level == level + 1) {
    bottom = make_node(node->family, node->vrf, level + 1, node);
    bottom->index = index;
    node->children[index] = bottom;
    change(node, kListArray, quarter(node, index), +1);
  } else {
    Node* skip = make_node(node->family, node->vrf, level + 1, node);
    skip->index = index;
    skip->skip = bottom_level - level - 1;
    skip->skip_key = route.prefix;
    node->children[index] = skip;
    change(node, kListArray, quarter(node, index), +1, true, 4);
    bottom = attach_target(skip, bottom_level);
  }
  split(bottom, stored, route);
  change(node, kLeafArray, quarter(node, index), -1, at_end);
  fit(node);
}

// Divergence inside a skip node
int divergence(const Node* skip, const Route& route) {
  for (int j = 0; j < skip->skip; ++j) {
    int level = skip->level + j;
    if (held_inside(route, level) || key_byte(route.prefix, level) != key_byte(skip->skip_key, level)) return j;
  }
  return -1;
}

void split_skip(Node* skip, int j, const Route& route) {
  int k = skip->skip, level = skip->level + j, s = stage_of(skip);
  Node* target = skip->target;
  int t = target->own_stage;
  uint32_t stored_byte = key_byte(skip->skip_key, level);

  // Upper skip node, or N in place
  Node* node = skip;
  if (j >= 1) {
    node = make_node(skip->family, skip->vrf, level, skip);
    node->index = static_cast<int>(key_byte(skip->skip_key, level - 1));
    node->own_units = 4;
    uint32_t reservation = skip->family == kIpv6 && g_windows ? 4 : 0;
    int stage = place_early(s + j, s + j, t - (k - j), 4, reservation);
    if (stage < 0) refuse("node of a skip split");
    node->own_stage = stage;
    node->own_addr = allocate(stage, 4, reservation);
    skip->skip = j;
    skip->target = node;
  } else {
    skip->skip = 0;
    skip->target = nullptr;
  }

  // Lower skip node, or the old target
  if (j <= k - 2) {
    Node* lower = make_node(node->family, node->vrf, level + 1, node);
    lower->index = static_cast<int>(stored_byte);
    lower->skip = k - j - 1;
    lower->skip_key = skip->skip_key;
    lower->target = target;
    target->parent = lower;
    node->children[stored_byte] = lower;
    uint32_t reservation = reservation_of(node, kListArray, 4);
    int low = stage_of(node) + 1, high = t - (k - j - 1);
    int stage = g_late_targets ? place_early(low, low, high, 4, reservation) : place_room(low, high, 4, reservation);
    if (stage < 0) refuse("lower skip node of a skip split");
    node->arrays[kListArray][0] = {allocate(stage, 4, reservation), 1, 4};
    node->internal_stage = stage;
    banks[stage].groups++;
  } else {
    target->parent = node;
    target->index = static_cast<int>(stored_byte);
    node->children[stored_byte] = target;
    int code = target->bitmap ? kBitmapArray : kListArray;
    node->arrays[code][0] = {target->own_addr, 1, target->own_units};
    banks[t].reserved += reservation_of(node, code, target->own_units) - target_reservation(target, target->own_units);
    node->internal_stage = t;
    banks[t].groups++;
    target->own_stage = -1;
    target->own_addr = -1;
  }

  if (held_inside(route, level)) {
    node->prefixes++;
  } else {
    node->leaves[key_byte(route.prefix, level)] = route;
    change(node, kLeafArray, 0, +1);
  }
}

void insert_route(const Route& route) {
  uint32_t family = route.family;
  Root& root = roots[{family, route.vrf, key_bit(route.prefix, 0)}];
  if (!root.node && !root.has_leaf) {
    int stage = place_empty(0, 0, g_stages - 1, leaf_units(family));
    if (stage < 0) refuse("standalone leaf");
    root.has_leaf = true;
    root.leaf = route;
    root.stage = stage;
    root.addr = allocate(stage, leaf_units(family), 0);
    return;
  }

  // Split of a root leaf
  if (root.has_leaf) {
    Node* node = make_node(family, route.vrf, 0, nullptr);
    int stage = place_level0(limit(family, 0), 4);
    if (stage < 0) refuse("standalone level-0 node");
    node->own_stage = stage;
    node->own_addr = allocate(stage, 4, g_windows ? kLevel0Reservation : 0);
    int bottom_level = g_skips ? split_level(root.leaf, route, 0) : 0;
    if (bottom_level > 0) {
      node->skip = bottom_level;
      node->skip_key = route.prefix;
      split(attach_target(node, bottom_level), root.leaf, route);
    } else {
      split(node, root.leaf, route);
    }
    release(root.stage, root.addr, leaf_units(family), 0);
    root.has_leaf = false;
    root.node = node;
    return;
  }

  Node* node = root.node;
  while (true) {
    if (node->skip) {
      int j = divergence(node, route);
      if (j >= 0) {
        split_skip(node, j, route);
        return;
      }
      node = node->target;
      continue;
    }

    int level = node->level;
    if (held_inside(route, level)) {
      node->prefixes++;
      convert_if_full(node);
      fit(node);
      return;
    }
    int index = key_byte(route.prefix, level);
    auto child = node->children.find(index);
    if (child != node->children.end()) {
      node = child->second;
      continue;
    }
    auto leaf = node->leaves.find(index);
    if (leaf == node->leaves.end()) {
      node->leaves[index] = route;
      if (!node->bitmap && node->entries() > 16) {
        node->leaves.erase(index);
        node->prefixes++;
        convert_if_full(node);
        node->prefixes--;
        node->leaves[index] = route;
      }
      change(node, kLeafArray, quarter(node, index), +1);
      fit(node);
      return;
    }
    split_leaf(node, index, leaf->second, route);
    return;
  }
}

void insert(const Route& route) {
  moves.clear();
  try {
    insert_route(route);
  } catch (Refused&) {
    flush_frees();
    throw;
  }
  flush_frees();
}

// REPORT
void print_row(const char* label, const std::vector<int64_t>& values) {
  printf("  %-14s", label);
  for (int64_t value : values) printf(" %6lld", static_cast<long long>(value));
  printf("\n");
}

uint32_t node_size(const Node* node) {
  if (node->bitmap) return 16;
  if (node->skip) return 4;
  if (standalone(node)) return node->own_units;
  return node->parent->arrays[kListArray][quarter(node->parent, node->index)].element;
}

void report_levels(uint32_t family) {
  std::map<int, std::vector<int64_t>> node_units, skip_units, leaf_units_by_level;
  std::map<int, std::map<int, int>> windows, slack;
  std::vector<Node*> stack;
  for (auto& root : roots)
    if (root.second.node && std::get<0>(root.first) == family) stack.push_back(root.second.node);
  if (stack.empty()) return;
  printf("  %s\n", family == kIpv6 ? "IPv6" : "IPv4");

  while (!stack.empty()) {
    Node* node = stack.back();
    stack.pop_back();
    if (node->skip) {
      auto& units = skip_units[node->level];
      units.resize(g_stages);
      units[stage_of(node)] += 4;
      if (!node->target) continue;  // left by a refused insert
      slack[node->level][node->target->own_stage - stage_of(node) - node->skip]++;
      stack.push_back(node->target);
      continue;
    }
    auto& units = node_units[node->level];
    units.resize(g_stages);
    units[stage_of(node)] += node_size(node);
    if (!node->leaves.empty()) {
      auto& leaves = leaf_units_by_level[node->level + 1];
      leaves.resize(g_stages);
      leaves[node->leaf_stage] += node->leaves.size() * leaf_units(node->family);
    }
    if (has_group(node, true)) {
      int low = window_low(node, true);
      int high = window_high(node, true);
      windows[node->level + 1][high - low + 1]++;
    }
    for (const auto& child : node->children) stack.push_back(child.second);
  }

  for (int level = 0; level <= last_level(family); ++level) {
    if (node_units.count(level)) {
      std::string label = "level " + std::to_string(level) + " nodes";
      print_row(label.c_str(), node_units[level]);
    }
    if (skip_units.count(level)) {
      std::string label = "level " + std::to_string(level) + " skips";
      print_row(label.c_str(), skip_units[level]);
      printf("  %-14s", "  slack");
      for (const auto& width : slack[level]) printf(" %d stages x %d,", width.first, width.second);
      printf("\n");
    }
    if (!windows[level].empty()) {
      printf("  %-14s", "  windows");
      for (const auto& width : windows[level]) printf(" %d banks x %d,", width.first, width.second);
      printf("\n");
    }
  }
  for (auto& level : leaf_units_by_level) {
    std::string label = "level " + std::to_string(level.first) + " leaves";
    print_row(label.c_str(), level.second);
  }
}

void report(const std::string& name, size_t routes) {
  if (result.refused)
    printf("%s: first refusal at route %llu of %zu (%s)\n", name.c_str(),
           static_cast<unsigned long long>(result.first_refusal), routes, result.reason.c_str());
  else
    printf("%s: all %zu routes placed\n", name.c_str(), routes);
  for (const std::string& line : result.window_banks) printf("  %s\n", line.c_str());
  printf("  moves: %llu internal groups, largest %llu nodes, %llu leaf groups, %llu restarts\n",
         static_cast<unsigned long long>(result.internal_moves), static_cast<unsigned long long>(result.largest_move),
         static_cast<unsigned long long>(result.leaf_moves), static_cast<unsigned long long>(result.restarts));
  if (g_skips)
    printf("  last-level skip targets rebuilt: %llu, %llu of them outside their own bank\n",
           static_cast<unsigned long long>(result.last_rebuilt), static_cast<unsigned long long>(result.last_rebuilt_moved));
  std::vector<int64_t> stages, used, usable, reserved;
  int64_t total = 0;
  int fullest = 0;
  for (int stage = 0; stage < g_stages; ++stage) {
    stages.push_back(stage);
    used.push_back(kBankUnits - banks[stage].free_units);
    usable.push_back(banks[stage].usable());
    reserved.push_back(banks[stage].reserved);
    total += used.back();
    if (used.back() > used[fullest]) fullest = stage;
  }
  printf("  node units %lld, fullest bank %d with %lld (%.0f %%)\n", static_cast<long long>(total), fullest,
         static_cast<long long>(used[fullest]), 100.0 * used[fullest] / kBankUnits);
  print_row("bank", stages);
  print_row("units used", used);
  print_row("usable", usable);
  print_row("reserved", reserved);
  report_levels(kIpv4);
  report_levels(kIpv6);
}

int missed_loads = 0;  // required loads that the specified rule does not place

bool specified_rule() { return g_windows && g_stages == 20 && !g_late_targets && g_wide_leaf_gap; }

void load(const std::string& name, const std::vector<Route>& routes, const std::vector<Route>& before = {},
          bool required = false) {
  for (Bank& bank : banks) bank = Bank();
  roots.clear();
  result = Result();
  route_number = 0;
  try {
    for (const Route& route : before) insert(route);
    for (const Route& route : routes) {
      ++route_number;
      insert(route);
    }
  } catch (Refused&) {
    if (required && specified_rule()) missed_loads++;
  }
  report(name, routes.size());
}

// PROFILES
std::vector<Route> quad_table(uint32_t vrf) {
  std::vector<Route> routes;
  std::mt19937_64 rng(table_seed("capacity-early-bank-first"));
  for (uint32_t block = 0; block < 128; ++block)
    for (uint32_t region = 0; region < 256; ++region) {
      uint32_t word = (block << 23) | (region << 15);
      for (uint32_t member = 0; member < 4; ++member) {
        uint32_t third = member * 32 + static_cast<uint32_t>(rng() % 32);
        routes.push_back({kIpv4, vrf, static_cast<u128>(word | (third << 8)) << 96, 24, 1});
      }
    }
  std::shuffle(routes.begin(), routes.end(), rng);
  return routes;
}

std::vector<Route> early_tables() {
  std::vector<Route> routes;
  for (uint32_t vrf = 140; vrf < 143; ++vrf)
    for (uint32_t index = 0; index < 6; ++index) {
      u128 base = static_cast<u128>(index) << 119 | static_cast<u128>(0xabcd) << 64;
      routes.push_back({kIpv6, vrf, base | 1, 128, 1});
      routes.push_back({kIpv6, vrf, base | 2, 128, 2});
    }
  routes.push_back({kIpv4, 143, static_cast<u128>(0x0a000000u) << 96, 8, 1});
  routes.push_back({kIpv4, 143, static_cast<u128>(0x0a010200u) << 96, 24, 2});
  return routes;
}

// 128 BGP-like IPv4 routes and the 32 routes of four customers of the customer profile in each VRF
std::vector<Route> mixed_table(const std::vector<Route>& bgp, bool whole_customers) {
  std::vector<Route> routes;
  for (size_t i = 0; i < 131072; ++i) {
    Route route = bgp[i];
    route.vrf = static_cast<uint32_t>(i / 128);
    routes.push_back(route);
  }
  std::vector<Route> customers = ipv6_customer_table("customers-ipv6", 0);
  if (whole_customers)
    std::sort(customers.begin(), customers.end(), [](const Route& a, const Route& b) { return a.prefix < b.prefix; });
  for (uint32_t vrf = 0; vrf < 1024; ++vrf)
    for (uint32_t i = 0; i < 32; ++i) {
      Route route = customers[(whole_customers ? 64 : 32) * vrf + i];
      route.vrf = vrf;
      routes.push_back(route);
    }
  std::mt19937_64 rng(table_seed("mixed-ipv4-ipv6"));
  std::shuffle(routes.begin(), routes.end(), rng);
  return routes;
}

// The aggregates 2000::/3, 2001::/16, 2001:db8::/32 and 2001:db8::/48 go first, then ::1/128 and ::2/128 of
// 2001:db8:0:2i::/64 for every pair i, as the capacity test sends them
std::vector<Route> aggregates_above_pairs() {
  u128 base = static_cast<u128>(0x20010db8u) << 96;
  return {{kIpv6, 131, static_cast<u128>(0x2000u) << 112, 3, 1},
          {kIpv6, 131, static_cast<u128>(0x2001u) << 112, 16, 1},
          {kIpv6, 131, base, 32, 1},
          {kIpv6, 131, base, 48, 1}};
}

std::vector<Route> host_pairs() {
  std::vector<Route> routes;
  for (uint32_t i = 0; i < 32768; ++i) {
    u128 region = (static_cast<u128>(0x20010db8u) << 96) | (static_cast<u128>(2 * i) << 64);
    routes.push_back({kIpv6, 131, region | 1, 128, 2 * i + 1});
    routes.push_back({kIpv6, 131, region | 2, 128, 2 * i + 2});
  }
  return routes;
}

std::vector<Route> pair_density_table() {
  std::vector<Route> routes;
  for (uint32_t block = 0; block < 32; ++block)
    for (uint32_t region = 0; region < 256; ++region)
      for (uint32_t third : {1u, 65u})
        routes.push_back({kIpv4, 1, static_cast<u128>((block << 23) | (region << 15) | (third << 8)) << 96, 24, 1});
  return routes;
}

// REVIEW CASES
u128 ipv4_key(uint32_t address) { return static_cast<u128>(address) << 96; }
u128 ipv6_key(uint64_t high, uint64_t low = 0) { return (static_cast<u128>(high) << 64) | low; }

// An IPv6 VRF of 18 routes: a level-1 list of two /16s and sixteen /32s in other level-0 slots
std::vector<Route> small_ipv6_vrf(uint32_t vrf, uint64_t last_first_byte) {
  std::vector<Route> routes = {{kIpv6, vrf, ipv6_key(0x2001000000000000ull), 16, 1},
                               {kIpv6, vrf, ipv6_key(0x2002000000000000ull), 16, 1}};
  for (uint64_t byte = 0x22; byte < 0x31; ++byte)
    routes.push_back({kIpv6, vrf, ipv6_key((byte << 56) | 0x0001000000000000ull), 32, 1});
  routes.push_back({kIpv6, vrf, ipv6_key((last_first_byte << 56) | 0x0001000000000000ull), 32, 1});
  return routes;
}

u128 spread_host(uint64_t i, uint64_t j, uint64_t k) { return ipv6_key((i << 55) | (j << 47) | (k << 39), 0x1234); }

bool load_part(const std::string& name, const std::vector<Route>& routes) {
  route_number = 0;
  try {
    for (const Route& route : routes) {
      ++route_number;
      insert(route);
    }
  } catch (Refused&) {
    printf("  %s: refused at route %llu of %zu (%s)\n", name.c_str(), static_cast<unsigned long long>(route_number),
           routes.size(), result.reason.c_str());
    if (specified_rule()) missed_loads++;
    return false;
  }
  printf("  %s: all %zu routes placed\n", name.c_str(), routes.size());
  return true;
}

void review_cases(const std::vector<Route>& bgp) {
  printf("review cases\n");

  // F1
  std::vector<Route> small;
  for (uint32_t vrf = 0; vrf < 64; ++vrf) {
    std::vector<Route> routes = small_ipv6_vrf(vrf, 0x31);
    small.insert(small.end(), routes.begin(), routes.end());
  }
  std::vector<Route> customers = ipv6_customer_table("customers-ipv6", 300);
  customers.resize(64384);
  load("F1, customers-ipv6 after 64 small IPv6 VRFs", customers, small, true);
  load("F1, aggregates-ipv6 after 64 small IPv6 VRFs", ipv6_aggregate_table("aggregates-ipv6", 300), small, true);

  // F2
  std::vector<Route> sequential;
  for (uint32_t vrf = 0; vrf < 3640; ++vrf) {
    std::vector<Route> routes = small_ipv6_vrf(vrf, 0x38);
    sequential.insert(sequential.end(), routes.begin(), routes.end());
  }
  load("F2, 3,640 small IPv6 VRFs one after another", sequential, {}, true);

  // F3
  std::vector<Route> early, rest;
  for (uint32_t vrf = 0; vrf < 128; ++vrf) {
    early.push_back({kIpv4, vrf, ipv4_key(0x0a010000u), 16, 1});
    early.push_back({kIpv4, vrf, ipv4_key(0x0a020000u), 16, 1});
    for (uint32_t byte = 20; byte < 35; ++byte) early.push_back({kIpv4, vrf, ipv4_key((byte << 24) | (1u << 16)), 16, 1});
  }
  for (size_t i = 64 * 128; i < bgp.size(); ++i) {
    Route route = bgp[i];
    route.vrf = static_cast<uint32_t>(i / 64);
    rest.push_back(route);
  }
  load("F3, 128 IPv4 VRFs of 17 /16s, then the 4,096-VRF profile in the rest", rest, early, true);
  int refused = 0;
  for (uint32_t vrf = 0; vrf < 128; ++vrf) {
    try {
      insert({kIpv4, vrf, ipv4_key((40u << 24) | (1u << 16)), 16, 1});
    } catch (Refused&) {
      refused++;
    }
  }
  printf("  late level-0 conversions: 128, refused %d\n", refused);
  if (refused && specified_rule()) missed_loads++;

  // F4
  std::vector<Route> hosts;
  for (uint64_t j = 0; j < 40; ++j)
    for (uint64_t i = 0; i < 256; ++i)
      for (uint64_t k = 0; k < 2; ++k) hosts.push_back({kIpv6, 0, spread_host(i, j, k), 128, 1});
  load("F4, level-1 lists that convert after their groups opened", hosts, {}, true);

  // F5: IPv6 bitmap groups in bank 2, the other banks pre-filled through the backdoor, then IPv4 tables
  for (Bank& bank : banks) bank = Bank();
  roots.clear();
  result = Result();
  std::vector<Route> first_part, second_part, ipv4;
  for (uint64_t j = 0; j < 64; ++j)
    for (uint64_t i = 0; i < 12; ++i)
      for (uint64_t k = 0; k < 2; ++k) (j <= 16 ? first_part : second_part).push_back({kIpv6, 0, spread_host(i, j, k), 128, 1});
  for (uint32_t vrf = 1; vrf <= 7; ++vrf)
    for (uint32_t a = 0; a < 256; ++a)
      for (uint32_t b = 0; b < 17; ++b) ipv4.push_back({kIpv4, vrf, ipv4_key((a << 23) | (b << 16)), 16, 1});
  printf("F5, IPv4 tables growing in a bank of IPv6 bitmap groups\n");
  load_part("IPv6 first part", first_part);
  for (int stage = 1; stage < g_stages; ++stage) {
    if (stage == 2) continue;
    int64_t leave = stage == 1 ? 1024 : 3000;
    while (banks[stage].usable() > leave && banks[stage].take(64) >= 0) {
    }
  }
  load_part("IPv4 tables", ipv4);
  load_part("IPv6 second part", second_part);
}

// Double move whose first group takes the one large block that the second needs
void restart_case() {
  for (Bank& bank : banks) bank = Bank();
  roots.clear();
  result = Result();
  route_number = 0;
  for (int stage = 4; stage <= 6; ++stage) banks[stage].take(16384);

  uint64_t level0 = 0x20ull << 55;
  auto host = [](uint64_t high, uint64_t low) { return (static_cast<u128>(high) << 64) | low; };
  for (uint64_t q = 0; q < 4; ++q)
    for (uint64_t index = 0; index < 63; ++index) insert({kIpv6, 0, host(level0 | ((q * 64 + index) << 47), 1), 128, 1});
  for (uint64_t index : {63ull, 127ull})
    for (uint64_t k = 0; k < 2; ++k) insert({kIpv6, 0, host(level0 | (index << 47) | (k << 39), 2), 128, 1});
  Node* top = roots[{kIpv6, 0u, 0u}].node;
  Node* node = top->skip ? top->target : top->children.begin()->second;

  // Fill every bank but the reserve, leaving tails below 64 units, and banks 2 and 3 to the last unit
  int64_t kept = -1;
  for (int stage = 0; stage < g_stages; ++stage)
    for (uint32_t size = 16384; size >= (stage == 2 || stage == 3 ? 1u : 64u); size /= 2)
      for (int64_t addr; (addr = banks[stage].take(size)) >= 0;)
        if (stage == 5 && size == 1024 && kept < 0) kept = addr;
  banks[5].free_range(kept, 1024);

  printf("double move in one bank: level-1 bitmap node, internal group in bank %d, leaf group in bank %d\n",
         node->internal_stage, node->leaf_stage);
  try {
    insert({kIpv6, 0, host(level0 | (1ull << 39), 3), 128, 1});
    printf("  split placed: internal group in bank %d, leaf group in bank %d, %llu restarts\n", node->internal_stage,
           node->leaf_stage, static_cast<unsigned long long>(result.restarts));
  } catch (Refused&) {
    printf("  split refused (%s)\n", result.reason.c_str());
    if (specified_rule()) missed_loads++;
  }
}

// Every IPv6 pair of the pair profile given a fifth host, which widens its last-level target. A target whose
// range from s+k to limit(L+k) is full is refused, because the move that would open that range is not built.
void pairs_widen_case() {
  load("32,768 IPv6 /128 pairs after their aggregates, then a fifth host in each", host_pairs(), aggregates_above_pairs(), true);
  uint64_t refused = 0, widened = 0;
  for (uint32_t i = 0; i < 32768; ++i) {
    u128 region = (static_cast<u128>(0x20010db8u) << 96) | (static_cast<u128>(2 * i) << 64);
    result = Result();
    try {
      for (uint32_t host_number = 3; host_number <= 5; ++host_number) insert({kIpv6, 131, region | host_number, 128, 1});
      widened++;
    } catch (Refused&) {
      refused++;
    }
  }
  printf("  fifth host per pair: %llu pairs widened, %llu refused (known limit, the move is not built)\n",
         static_cast<unsigned long long>(widened), static_cast<unsigned long long>(refused));
}

// An IPv4 skip target placed right after its skip capped the window of the group holding the skip
void ipv4_early_target_case() {
  for (Bank& bank : banks) bank = Bank();
  roots.clear();
  result = Result();
  route_number = 0;
  auto v4 = [](uint32_t word, uint32_t length) { return Route{kIpv4, 7, static_cast<u128>(word) << 96, length, 1}; };
  for (const Route& route : {v4(0x14000000u, 8), v4(0x15000000u, 8), v4(0x14010200u, 24), v4(0x14010300u, 24)}) insert(route);
  Node* top = roots[{kIpv4, 7u, 0u}].node;
  Node* skip = top->children.begin()->second;
  printf("ipv4 skip target: node in stage %d, list array in stage %d, skip of %d in it, target in stage %d\n",
         top->own_stage, top->internal_stage, skip->skip, skip->target->own_stage);

  // Fill banks 1 to 4, then give the node's list array a new element
  for (int stage = 1; stage <= 4; ++stage)
    for (uint32_t size = 16384; size >= 1; size /= 2)
      while (banks[stage].take(size) >= 0) {
      }
  try {
    insert(v4(0x15020000u, 16));
    insert(v4(0x15020100u, 24));
    printf("  new element placed, internal group in bank %d\n", top->internal_stage);
  } catch (Refused&) {
    printf("  new element refused (%s)\n", result.reason.c_str());
    if (specified_rule()) missed_loads++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    std::string argument = argv[i];
    if (argument == "--today")
      g_windows = false;
    else if (argument == "--stages-21")
      g_stages = 21;
    else if (argument == "--old-formats")
      g_skips = false;
    else if (argument == "--narrow-leaf-gap")
      g_wide_leaf_gap = false;
    else if (argument == "--list-heads")
      g_list_heads = true;
    else if (argument == "--late-targets")
      g_late_targets = true;
    else
      wanted.push_back(argument);
  }
  auto selected = [&wanted](const std::string& name) {
    return wanted.empty() || std::find(wanted.begin(), wanted.end(), name) != wanted.end();
  };
  printf("rule: %s, %d stages, %s%s%s%s\n",
         g_windows ? "group windows and reservations" : "earliest bank with 4,096 free units", g_stages,
         g_skips ? "skip nodes and 2-unit lists" : "4-unit lists without skip nodes",
         g_late_targets ? ", skip targets late in their level" : "", g_wide_leaf_gap ? "" : ", IPv6 leaf gap 2",
         g_list_heads ? ", free lists popped as the allocator pops them" : "");

  std::vector<Route> bgp = BgpTableMaker("bgp-ipv4-256k", 262144).table(1);
  if (selected("ipv4")) load("bgp-ipv4-256k in one VRF", bgp, {}, true);
  if (selected("ipv4_vrfs")) {
    std::vector<Route> routes = bgp;
    for (size_t i = 0; i < routes.size(); ++i) routes[i].vrf = static_cast<uint32_t>(i / 64);
    load("bgp-ipv4-256k as 4,096 VRFs of 64", routes, {}, true);
  }
  if (selected("hosts")) load("hosts-ipv6", ipv6_host_table("hosts-ipv6", 65536, 1), {}, true);
  if (std::find(wanted.begin(), wanted.end(), "hosts_reseeded") != wanted.end())
    for (const char* table : {"hosts-ipv6-2", "hosts-ipv6-3", "hosts-ipv6-4", "hosts-ipv6-5"})
      load(table, ipv6_host_table(table, 65536, 1), {}, true);
  if (std::find(wanted.begin(), wanted.end(), "hosts_sixth") != wanted.end())
    load("hosts-ipv6-15", ipv6_host_table("hosts-ipv6-15", 65536, 1));
  if (selected("customers")) load("customers-ipv6", ipv6_customer_table("customers-ipv6", 1), {}, true);
  if (selected("aggregates")) load("aggregates-ipv6", ipv6_aggregate_table("aggregates-ipv6", 1), {}, true);
  if (selected("early_bank")) load("131,072 /24s after small tables", quad_table(145), early_tables(), true);
  if (selected("mixed")) load("mixed, four customers per VRF", mixed_table(bgp, true), {}, true);
  if (selected("mixed_sparse")) load("mixed, 32 scattered /64s per VRF", mixed_table(bgp, false));
  if (selected("arithmetic")) {
    load("bgp-ipv4-16k", BgpTableMaker("bgp-ipv4-16k", 16384).table(1));
    load("even-ipv4-16k", even_ipv4_table("even-ipv4-16k", 16384, 1));
    load("32 /9 blocks of 256 /17 regions with two /24s", pair_density_table());
  }
  if (g_skips && selected("ipv6_pairs"))
    load("32,768 IPv6 /128 pairs after their aggregates", host_pairs(), aggregates_above_pairs(), true);
  if (g_skips && g_windows && selected("pairs_widen")) pairs_widen_case();
  if (g_skips && g_windows && selected("ipv4_early")) ipv4_early_target_case();
  if (g_windows && selected("restart")) restart_case();
  if (g_windows && selected("review")) review_cases(bgp);

  if (missed_loads) printf("%d required loads not placed in full\n", missed_loads);
  return missed_loads ? 1 : 0;
}
