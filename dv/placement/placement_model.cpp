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
constexpr int64_t kListReservation = 64;
constexpr int64_t kBitmapReservation = 2048;

bool g_windows = true;  // the specified rule, else the rule it replaces

// BUDDY BANK
struct Bank {
  std::set<uint32_t> free_list[kTopOrder + 1];
  uint64_t free_units = 0, big_units = 0, usable_units = 0;
  int64_t reserved = 0;
  int groups = 0;

  Bank() { push(0, kTopOrder); }

  void push(uint32_t addr, int order) {
    free_list[order].insert(addr);
    count(order, +1);
  }
  void pop(uint32_t addr, int order) {
    free_list[order].erase(addr);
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
      if (!free_list[order].count(buddy)) break;
      pop(buddy, order);
      addr = std::min(addr, buddy);
      ++order;
    }
    push(addr, order);
  }

  void free_range(uint32_t addr, uint32_t size) {
    uint32_t end = addr + size;
    while (addr < end) {
      int order = 0;
      while (order < kTopOrder && addr % (2u << order) == 0 && addr + (2u << order) <= end) ++order;
      free_block(addr, order);
      addr += 1u << order;
    }
  }

  static int order_of(uint32_t size) {
    int order = 0;
    while ((1u << order) < size) ++order;
    return order;
  }

  // Requests never set reserve_ok in a load, so the last block of the reserve order is kept
  bool fits(uint32_t size) const {
    for (int order = order_of(size); order <= kTopOrder; ++order) {
      if (free_list[order].empty()) continue;
      if (order < kReserveOrder) return true;
      uint64_t rounded = (size + kReserveUnits - 1) / kReserveUnits * kReserveUnits;
      return big_units >= kReserveUnits + rounded;
    }
    return false;
  }

  int64_t take(uint32_t size) {
    if (!fits(size)) return -1;
    int order = order_of(size);
    while (free_list[order].empty()) ++order;
    uint32_t addr = *free_list[order].begin();
    pop(addr, order);
    free_range(addr + size, (1u << order) - size);
    return addr;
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
  int own_stage = -1;  // level 0 only
  int64_t own_addr = -1;
  int64_t reservation = 0;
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
std::vector<Node*> touched;

struct Refused {};
struct Result {
  uint64_t first_refusal = 0;
  std::string reason;
  uint64_t internal_moves = 0, leaf_moves = 0, largest_move = 0;
} result;
uint64_t route_number = 0;

[[noreturn]] void refuse(const std::string& reason) {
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
int stage_of(const Node* node) { return node->level == 0 ? node->own_stage : node->parent->internal_stage; }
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
    if (has_group(child.second, true)) stage = std::min(stage, child.second->internal_stage);
    if (has_group(child.second, false)) stage = std::min(stage, child.second->leaf_stage);
  }
  return stage;
}

// RESERVATION
int64_t reservation_of(const Node* node) {
  if (!g_windows || node->family != kIpv6) return 0;
  if (node->bitmap) return kBitmapReservation;
  return node->entries() >= 2 ? kListReservation : 0;
}

void charge(Node* node) {
  if (node->internal_stage < 0) return;
  int64_t wanted = reservation_of(node);
  banks[node->internal_stage].reserved += wanted - node->reservation;
  node->reservation = wanted;
}

bool admits(int stage, int64_t reservation, uint32_t size) {
  return banks[stage].spare() >= reservation + static_cast<int64_t>(size);
}

// BANK CHOICE
int place_room(int low, int high, uint32_t size) {
  int best = -1;
  for (int stage = std::max(low, 0); stage <= high; ++stage)
    if (banks[stage].fits(size) && (best < 0 || banks[stage].spare() > banks[best].spare())) best = stage;
  return best;
}

// Earliest admitting bank from the preferred stage, then from the low stage, then the most spare
int place_early(int preferred, int low, int high, uint32_t size, int64_t reservation) {
  for (int start : {preferred, low})
    for (int stage = std::max(start, 0); stage <= high; ++stage)
      if (admits(stage, reservation, size) && banks[stage].fits(size)) return stage;
  return place_room(low, high, size);
}

// Emptiest admitting bank from the preferred stage, then from the low stage, then the most spare
int place_empty(int preferred, int low, int high, uint32_t size) {
  for (int start : {preferred, low}) {
    int best = -1;
    for (int stage = std::max(start, 0); stage <= high; ++stage)
      if ((!g_windows || admits(stage, 0, size)) && banks[stage].fits(size) &&
          (best < 0 || banks[stage].free_units > banks[best].free_units))
        best = stage;
    if (best >= 0 || !g_windows) return best;
  }
  return place_room(low, high, size);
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

int place_first_internal(const Node* node, uint32_t size) {
  int stage = stage_of(node), high = limit(node->family, node->level + 1);
  if (!g_windows) return place_today(stage + 1, high, size);
  int gap = node->family == kIpv4 ? kIpv4Gap : 1;
  return place_early(stage + gap, stage + 1, high, size, reservation_of(node));
}

// IPv4 leaf arrays keep the gap too, because a leaf array right after its node caps the window of the
// group that holds the node and, at level 0, the stages left for the node's conversion
int place_first_leaf(const Node* node, uint32_t size) {
  int stage = stage_of(node);
  int gap = (g_windows && node->family == kIpv4) ? kIpv4Gap : 1;
  return place_empty(stage + gap, stage + 1, g_stages - 1, size);
}

int place_level0(int high, uint32_t size) {
  return g_windows ? place_early(0, 0, high, size, 0) : place_today(0, high, size);
}

// GROUP MOVES
// The group of node takes new_count elements in array (code, q) and every other array as it is
bool move_group(Node* node, bool internal, int code, int q, uint32_t new_count) {
  int old = internal ? node->internal_stage : node->leaf_stage;
  int low = stage_of(node) + 1;
  int high = internal ? std::min(limit(node->family, node->level + 1), smallest_child_stage(node) - 1) : g_stages - 1;
  auto size_of = [&](int c, int quarter_index) {
    return (c == code && quarter_index == q) ? new_count : node->arrays[c][quarter_index].count;
  };

  uint32_t total = 0, nodes = 0;
  std::vector<std::pair<int, int>> members;
  for (int c = internal ? 1 : 0; c < (internal ? 3 : 1); ++c)
    for (int quarter_index = 0; quarter_index < 4; ++quarter_index)
      if (size_of(c, quarter_index)) {
        members.push_back({c, quarter_index});
        total += size_of(c, quarter_index) * element_units(c, node->family);
        if (c) nodes += node->arrays[c][quarter_index].count;
      }

  std::vector<int> order;
  for (int stage = low; stage <= high; ++stage)
    if (stage != old) order.push_back(stage);
  if (g_windows) {
    std::stable_sort(order.begin(), order.end(), [](int a, int b) { return banks[a].spare() > banks[b].spare(); });
  } else if (!internal) {
    std::stable_sort(order.begin(), order.end(),
                     [](int a, int b) { return banks[a].free_units > banks[b].free_units; });
  }

  for (int stage : order) {
    std::vector<int64_t> taken;
    for (const auto& member : members) {
      uint32_t units = size_of(member.first, member.second) * element_units(member.first, node->family);
      int64_t addr = banks[stage].take(units);
      if (addr < 0) break;
      taken.push_back(addr);
    }
    if (taken.size() < members.size()) {
      for (size_t i = 0; i < taken.size(); ++i)
        banks[stage].free_range(taken[i], size_of(members[i].first, members[i].second) *
                                              element_units(members[i].first, node->family));
      continue;
    }
    for (size_t i = 0; i < members.size(); ++i) {
      Array& array = node->arrays[members[i].first][members[i].second];
      if (array.count) banks[old].free_range(array.addr, array.count * element_units(members[i].first, node->family));
      array.addr = taken[i];
      array.count = size_of(members[i].first, members[i].second);
    }
    if (internal) {
      banks[old].reserved -= node->reservation;
      banks[old].groups--;
      banks[stage].reserved += node->reservation;
      banks[stage].groups++;
      node->internal_stage = stage;
      result.internal_moves++;
      result.largest_move = std::max<uint64_t>(result.largest_move, nodes);
    } else {
      node->leaf_stage = stage;
      result.leaf_moves++;
    }
    return true;
  }
  return false;
}

// ARRAY EDITS
void change(Node* node, int code, int q, int delta) {
  Array& array = node->arrays[code][q];
  uint32_t element = element_units(code, node->family);
  bool internal = code != kLeafArray;

  // Removals in a load only take an end slice, so no block is needed
  if (delta < 0) {
    int stage = internal ? node->internal_stage : node->leaf_stage;
    banks[stage].free_range(array.addr + (array.count - 1) * element, element);
    array.count--;
    if (!has_group(node, internal)) {
      if (internal) {
        banks[stage].reserved -= node->reservation;
        banks[stage].groups--;
        node->reservation = 0;
        node->internal_stage = -1;
      } else {
        node->leaf_stage = -1;
      }
    }
    return;
  }

  uint32_t count = array.count + 1;
  int group_stage = internal ? node->internal_stage : node->leaf_stage;
  if (group_stage < 0) {
    int stage = internal ? place_first_internal(node, count * element) : place_first_leaf(node, count * element);
    if (stage < 0) refuse(internal ? "first list or bitmap array" : "first leaf array");
    array.addr = banks[stage].take(count * element);
    array.count = count;
    if (internal) {
      node->internal_stage = stage;
      node->reservation = reservation_of(node);
      banks[stage].reserved += node->reservation;
      banks[stage].groups++;
    } else {
      node->leaf_stage = stage;
    }
    return;
  }

  int64_t addr = banks[group_stage].take(count * element);
  if (addr >= 0) {
    if (array.count) banks[group_stage].free_range(array.addr, array.count * element);
    array.addr = addr;
    array.count = count;
    return;
  }
  if (move_group(node, internal, code, q, count)) return;
  int low = stage_of(node) + 1;
  int high = internal ? std::min(limit(node->family, node->level + 1), smallest_child_stage(node) - 1) : g_stages - 1;
  refuse(std::string(node->family == kIpv6 ? "IPv6 " : "IPv4 ") + (internal ? "internal" : "leaf") +
         " group of a level-" + std::to_string(node->level) + (node->bitmap ? " bitmap" : " list") +
         " node in bank " + std::to_string(group_stage) + ", window " + std::to_string(low) + " to " +
         std::to_string(high) + ", array growing to " + std::to_string(count * element) + " units");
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

  if (node->level == 0) {
    int high = limit(node->family, 0);
    if (has_group(node, true)) high = std::min(high, node->internal_stage - 1);
    if (has_group(node, false)) high = std::min(high, node->leaf_stage - 1);
    int stage = place_level0(high, 16);
    if (stage < 0) refuse("level-0 bitmap node of a conversion");
    int64_t addr = banks[stage].take(16);
    banks[node->own_stage].free_range(node->own_addr, 4);
    node->own_stage = stage;
    node->own_addr = addr;
  } else {
    int q = quarter(node->parent, 0);
    for (const auto& child : node->parent->children)
      if (child.second == node) q = quarter(node->parent, child.first);
    change(node->parent, kBitmapArray, q, +1);
    change(node->parent, kListArray, q, -1);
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
      addr += counts[q] * element_units(code, node->family);
    }
  }
  node->bitmap = true;
}

// INSERT
void split(Node* node, const Route& first, const Route& second) {
  touched.push_back(node);
  int level = node->level;
  if (!held_inside(first, level) && !held_inside(second, level) &&
      key_byte(first.prefix, level) == key_byte(second.prefix, level)) {
    int index = key_byte(first.prefix, level);
    Node* child = make_node(node->family, node->vrf, level + 1, node);
    node->children[index] = child;
    change(node, kListArray, 0, +1);
    split(child, first, second);
    return;
  }
  for (const Route* route : {&first, &second}) {
    if (held_inside(*route, level)) {
      node->prefixes++;
    } else {
      node->leaves[key_byte(route->prefix, level)] = *route;
      change(node, kLeafArray, 0, +1);
    }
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
    root.addr = banks[stage].take(leaf_units(family));
    return;
  }

  if (root.has_leaf) {
    Node* node = make_node(family, route.vrf, 0, nullptr);
    int stage = place_level0(limit(family, 0), 4);
    if (stage < 0) refuse("standalone level-0 node");
    node->own_stage = stage;
    node->own_addr = banks[stage].take(4);
    split(node, root.leaf, route);
    banks[root.stage].free_range(root.addr, leaf_units(family));
    root.has_leaf = false;
    root.node = node;
    return;
  }

  Node* node = root.node;
  while (true) {
    touched.push_back(node);
    int level = node->level;
    if (held_inside(route, level)) {
      node->prefixes++;
      convert_if_full(node);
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
      return;
    }
    Route stored = leaf->second;
    Node* top = make_node(family, route.vrf, level + 1, node);
    node->leaves.erase(leaf);
    node->children[index] = top;
    change(node, kListArray, quarter(node, index), +1);
    split(top, stored, route);
    change(node, kLeafArray, quarter(node, index), -1);
    return;
  }
}

void insert(const Route& route) {
  touched.clear();
  insert_route(route);
  for (Node* node : touched) charge(node);
}

// REPORT
void print_row(const char* label, const std::vector<int64_t>& values) {
  printf("  %-14s", label);
  for (int64_t value : values) printf(" %6lld", static_cast<long long>(value));
  printf("\n");
}

void report_levels(uint32_t family) {
  std::map<int, std::vector<int64_t>> node_units, leaf_units_by_level;
  std::map<int, std::map<int, int>> windows;
  std::vector<Node*> stack;
  for (auto& root : roots)
    if (root.second.node && std::get<0>(root.first) == family) stack.push_back(root.second.node);
  if (stack.empty()) return;
  printf("  %s\n", family == kIpv6 ? "IPv6" : "IPv4");

  while (!stack.empty()) {
    Node* node = stack.back();
    stack.pop_back();
    auto& units = node_units[node->level];
    units.resize(g_stages);
    units[stage_of(node)] += node->bitmap ? 16 : 4;
    if (!node->leaves.empty()) {
      auto& leaves = leaf_units_by_level[node->level + 1];
      leaves.resize(g_stages);
      leaves[node->leaf_stage] += node->leaves.size() * leaf_units(node->family);
    }
    if (has_group(node, true)) {
      int low = stage_of(node) + 1;
      int high = std::min(limit(node->family, node->level + 1), smallest_child_stage(node) - 1);
      windows[node->level + 1][high - low + 1]++;
    }
    for (const auto& child : node->children) stack.push_back(child.second);
  }

  for (auto& level : node_units) {
    std::string label = "level " + std::to_string(level.first) + " nodes";
    print_row(label.c_str(), level.second);
    if (!windows[level.first].empty()) {
      printf("  %-14s", "  windows");
      for (const auto& width : windows[level.first]) printf(" %d banks x %d,", width.first, width.second);
      printf("\n");
    }
  }
  for (auto& level : leaf_units_by_level) {
    std::string label = "level " + std::to_string(level.first) + " leaves";
    print_row(label.c_str(), level.second);
  }
}

void report(const std::string& name, size_t routes) {
  if (result.first_refusal)
    printf("%s: first refusal at route %llu of %zu (%s)\n", name.c_str(),
           static_cast<unsigned long long>(result.first_refusal), routes, result.reason.c_str());
  else
    printf("%s: all %zu routes placed\n", name.c_str(), routes);
  printf("  moves: %llu internal groups, largest %llu nodes, %llu leaf groups\n",
         static_cast<unsigned long long>(result.internal_moves), static_cast<unsigned long long>(result.largest_move),
         static_cast<unsigned long long>(result.leaf_moves));
  std::vector<int64_t> stages, used, usable, reserved;
  for (int stage = 0; stage < g_stages; ++stage) {
    stages.push_back(stage);
    used.push_back(kBankUnits - banks[stage].free_units);
    usable.push_back(banks[stage].usable());
    reserved.push_back(banks[stage].reserved);
  }
  print_row("bank", stages);
  print_row("units used", used);
  print_row("usable", usable);
  print_row("reserved", reserved);
  report_levels(kIpv4);
  report_levels(kIpv6);
}

void load(const std::string& name, const std::vector<Route>& routes, const std::vector<Route>& before = {}) {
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

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    std::string argument = argv[i];
    if (argument == "--today")
      g_windows = false;
    else if (argument == "--stages-21")
      g_stages = 21;
    else
      wanted.push_back(argument);
  }
  auto selected = [&wanted](const std::string& name) {
    return wanted.empty() || std::find(wanted.begin(), wanted.end(), name) != wanted.end();
  };
  printf("rule: %s, %d stages\n", g_windows ? "group windows and reservations" : "earliest bank with 4,096 free units",
         g_stages);

  std::vector<Route> bgp = BgpTableMaker("bgp-ipv4-256k", 262144).table(1);
  if (selected("ipv4")) load("bgp-ipv4-256k in one VRF", bgp);
  if (selected("ipv4_vrfs")) {
    std::vector<Route> routes = bgp;
    for (size_t i = 0; i < routes.size(); ++i) routes[i].vrf = static_cast<uint32_t>(i / 64);
    load("bgp-ipv4-256k as 4,096 VRFs of 64", routes);
  }
  if (selected("hosts")) load("hosts-ipv6", ipv6_host_table("hosts-ipv6", 65536, 1));
  if (selected("customers")) load("customers-ipv6", ipv6_customer_table("customers-ipv6", 1));
  if (selected("aggregates")) load("aggregates-ipv6", ipv6_aggregate_table("aggregates-ipv6", 1));
  if (selected("early_bank")) load("131,072 /24s after small tables", quad_table(145), early_tables());
  if (selected("mixed")) load("mixed, four customers per VRF", mixed_table(bgp, true));
  if (selected("mixed_sparse")) load("mixed, 32 scattered /64s per VRF", mixed_table(bgp, false));
  return 0;
}
