#include "capacity_report.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

namespace pys {

namespace {

constexpr uint32_t kCodeNone = 0;
constexpr uint32_t kCodeLeaf = 1;
constexpr uint32_t kCodeList = 2;
constexpr uint32_t kCodeBitmap = 3;
constexpr uint32_t kOrders = 16;
constexpr uint32_t kBankReserveOrder = 10;   // a quarter array of 63 bitmap nodes
constexpr uint32_t kResultReserveOrder = 7;  // 127 pairs
constexpr uint32_t kReadySlots = 3;
constexpr uint32_t kListSlots = 16;

// FREE SPACE
struct MemoryFree {
  uint32_t free = 0;
  uint32_t held = 0;
  uint32_t blocks[kOrders] = {};
  uint32_t reserve_units = 0;  // units or pairs in blocks of the reserve order or more
  int ready_order = -1;        // largest ready block
};

uint32_t order_of(uint32_t size) {
  uint32_t order = 0;
  while ((1u << order) < size) ++order;
  return order;
}

uint32_t reserve_order(uint32_t memory) { return memory == kResultMemory ? kResultReserveOrder : kBankReserveOrder; }

std::vector<MemoryFree> free_space(const Backdoor& memory, std::string& problem) {
  std::vector<MemoryFree> space(kResultMemory + 1);
  for (const Block& block : free_blocks(memory, problem)) {
    uint32_t size = block.memory == kResultMemory ? block.count / 2 : block.count;
    uint32_t order = order_of(size);
    MemoryFree& target = space[block.memory];
    ++target.blocks[order];
    if (order >= reserve_order(block.memory)) target.reserve_units += size;
  }
  for (uint32_t target = 0; target <= kResultMemory; ++target) {
    space[target].free = memory.free_units(target);
    space[target].held = memory.held_units(target);
    for (uint32_t slot = 0; slot < kReadySlots; ++slot) {
      uint32_t addr = 0, order = 0;
      if (memory.ready_block(target, slot, addr, order))
        space[target].ready_order = std::max(space[target].ready_order, static_cast<int>(order));
    }
  }
  return space;
}

// The reserve rule for a request with reserve_ok clear, size in units or pairs
bool servable(const MemoryFree& space, uint32_t memory, uint32_t size) {
  uint32_t order = order_of(size);
  uint32_t reserve = reserve_order(memory);
  if (space.ready_order >= static_cast<int>(order)) return true;
  for (uint32_t k = order; k < reserve && k < kOrders; ++k)
    if (space.blocks[k]) return true;
  bool large = false;
  for (uint32_t k = std::max(order, reserve); k < kOrders; ++k) large |= space.blocks[k] != 0;
  if (!large) return false;
  uint32_t rounded = (size + (1u << reserve) - 1) >> reserve << reserve;
  return space.reserve_units >= (1u << reserve) + rounded;
}

std::string memory_name(uint32_t memory) {
  return memory == kResultMemory ? "result memory" : "bank " + std::to_string(memory);
}

std::string blocks_text(const MemoryFree& space) {
  std::string text;
  for (uint32_t order = 0; order < kOrders; ++order)
    if (space.blocks[order]) text += " " + std::to_string(space.blocks[order]) + "x" + std::to_string(order);
  return text.empty() ? " none" : text;
}

int largest_order(const MemoryFree& space) {
  int largest = -1;
  for (uint32_t order = 0; order < kOrders; ++order)
    if (space.blocks[order]) largest = static_cast<int>(order);
  return largest;
}

// NODES
struct Bits {
  uint64_t unit[16] = {};
  uint64_t field(uint32_t low, uint32_t width) const {
    uint64_t value = 0;
    for (uint32_t i = 0; i < width; ++i) value |= ((unit[(low + i) / 64] >> ((low + i) % 64)) & 1) << i;
    return value;
  }
};

struct Child {
  uint32_t index;
  uint32_t code;
};

struct NodeView {
  uint32_t code = kCodeNone;
  uint32_t stage = 0;
  uint32_t addr = 0;
  uint32_t level = 0;
  std::vector<uint32_t> positions;
  std::vector<Child> children;  // in index order
  uint32_t leaf_base[4] = {};
  uint32_t list_base[4] = {};
  uint32_t bitmap_base[4] = {};
  uint32_t leaf_stage = 0;
  uint32_t internal_stage = 0;
};

uint32_t element_units(uint32_t code, uint32_t family) {
  if (code == kCodeLeaf) return family == kIpv6 ? 4 : 1;
  return code == kCodeList ? 4 : 16;
}

uint32_t level_limit(uint32_t family, uint32_t level) {
  return std::min<uint32_t>(kStages - 1, family == kIpv4 ? 16 + level : level + 4);
}

Bits read_units(const Backdoor& memory, uint32_t stage, uint32_t addr, uint32_t units) {
  Bits bits;
  for (uint32_t unit = 0; unit < units && addr + unit < kBankUnits; ++unit)
    bits.unit[unit] = memory.bank_unit(stage, addr + unit);
  return bits;
}

NodeView decode_node(const Backdoor& memory, uint32_t code, uint32_t stage, uint32_t addr, uint32_t level) {
  NodeView node;
  node.code = code;
  node.stage = stage;
  node.addr = addr;
  node.level = level;
  Bits bits = read_units(memory, stage, addr, code == kCodeList ? 4 : 16);
  if (code == kCodeList) {
    for (uint32_t slot = 0; slot < kListSlots; ++slot) {
      uint32_t entry = static_cast<uint32_t>(bits.field(68 + 11 * slot, 11));
      uint32_t value = entry & 255;
      if (entry >> 10)
        node.children.push_back({value, (entry >> 8) & 3});
      else if (value)
        node.positions.push_back(value);
    }
    for (uint32_t quarter = 0; quarter < 4; ++quarter) {
      node.leaf_base[quarter] = static_cast<uint32_t>(bits.field(53, 15));
      node.list_base[quarter] = static_cast<uint32_t>(bits.field(40, 13));
      node.bitmap_base[quarter] = static_cast<uint32_t>(bits.field(29, 11));
    }
  } else {
    for (uint32_t position = 1; position < 256; ++position)
      if (bits.field(697 + position, 1)) node.positions.push_back(position);
    for (uint32_t index = 0; index < 256; ++index) {
      uint32_t child_code = static_cast<uint32_t>(bits.field(185 + 2 * index, 2));
      if (child_code) node.children.push_back({index, child_code});
    }
    for (uint32_t quarter = 0; quarter < 4; ++quarter) {
      node.leaf_base[quarter] = static_cast<uint32_t>(bits.field(125 + 15 * quarter, 15));
      node.list_base[quarter] = static_cast<uint32_t>(bits.field(73 + 13 * quarter, 13));
      node.bitmap_base[quarter] = static_cast<uint32_t>(bits.field(29 + 11 * quarter, 11));
    }
  }
  std::sort(node.positions.begin(), node.positions.end());
  std::sort(node.children.begin(), node.children.end(),
            [](const Child& a, const Child& b) { return a.index < b.index; });
  node.leaf_stage = static_cast<uint32_t>(bits.field(24, 5));
  node.internal_stage = static_cast<uint32_t>(bits.field(19, 5));
  return node;
}

// Children of one code in the array that holds index, and the rank of index among them
uint32_t array_count(const NodeView& node, uint32_t index, uint32_t code, uint32_t* rank = nullptr) {
  uint32_t count = 0;
  for (const Child& child : node.children) {
    if (child.code != code) continue;
    if (node.code == kCodeBitmap && child.index / 64 != index / 64) continue;
    if (rank && child.index < index) ++*rank;
    ++count;
  }
  return count;
}

uint32_t group_count(const NodeView& node, bool internal) {
  uint32_t count = 0;
  for (const Child& child : node.children) count += internal ? child.code != kCodeLeaf : child.code == kCodeLeaf;
  return count;
}

uint32_t child_addr(const NodeView& node, uint32_t index, uint32_t code, uint32_t family) {
  uint32_t rank = 0;
  array_count(node, index, code, &rank);
  uint32_t quarter = node.code == kCodeBitmap ? index / 64 : 0;
  uint32_t base = code == kCodeLeaf   ? node.leaf_base[quarter]
                  : code == kCodeList ? node.list_base[quarter] * 4
                                      : node.bitmap_base[quarter] * 16;
  return base + rank * element_units(code, family);
}

void decode_leaf(const Backdoor& memory, uint32_t family, uint32_t stage, uint32_t addr, u128& prefix,
                 uint32_t& length) {
  Bits bits = read_units(memory, stage, addr, element_units(kCodeLeaf, family));
  if (family == kIpv4) {
    prefix = static_cast<u128>(bits.field(32, 32)) << 96;
    length = static_cast<uint32_t>(bits.field(26, 6));
  } else {
    prefix = (static_cast<u128>(bits.unit[3]) << 64) | bits.unit[2];
    length = static_cast<uint32_t>(bits.field(120, 8));
  }
}

// Lowest child stage among the list and bitmap nodes of a node's internal group, kStages when none has children
uint32_t lowest_child_stage(const Backdoor& memory, const NodeView& node, uint32_t family) {
  uint32_t lowest = kStages;
  for (const Child& child : node.children) {
    if (child.code == kCodeLeaf) continue;
    uint32_t addr = child_addr(node, child.index, child.code, family);
    NodeView below = decode_node(memory, child.code, node.internal_stage, addr, node.level + 1);
    if (group_count(below, false)) lowest = std::min(lowest, below.leaf_stage);
    if (group_count(below, true)) lowest = std::min(lowest, below.internal_stage);
  }
  return lowest;
}

// REQUESTS
struct Request {
  std::string what;
  uint32_t size = 0;  // units, or result entries
  bool result = false;
  int exact = -1;     // the group's stage, when the array has one
  uint32_t lo = 0;    // range of a new group, or of a move
  uint32_t hi = 0;
  bool moves = false;
};

class Reporter {
 public:
  Reporter(const Backdoor& memory, const Command& command, const std::string& name)
      : memory_(memory), command_(command), name_(name) {}

  void run() {
    std::string problem;
    space_ = free_space(memory_, problem);
    printf("INFO %s refused: %s\n", name_.c_str(), command_.str().c_str());
    for (uint32_t target = 0; target <= kResultMemory; ++target) {
      const MemoryFree& space = space_[target];
      printf("INFO %s %s: %u free, %u held, %u %s in blocks of order %u or more, largest order %d, ready order %d, "
             "free blocks by order:%s\n",
             name_.c_str(), memory_name(target).c_str(), space.free, space.held, space.reserve_units,
             target == kResultMemory ? "pairs" : "units", reserve_order(target), largest_order(space),
             space.ready_order, blocks_text(space).c_str());
    }
    if (!problem.empty()) printf("INFO %s free lists: %s\n", name_.c_str(), problem.c_str());
    walk();
    for (const Request& request : requests_) print(request);
  }

 private:
  uint32_t family() const { return command_.family; }
  uint32_t leaf_units() const { return element_units(kCodeLeaf, family()); }
  // Bit 128 of the key reads as zero on level 15
  uint32_t key_byte(uint32_t level) const {
    if (level == 15) return static_cast<uint32_t>(command_.prefix << 1) & 255;
    return static_cast<uint32_t>(command_.prefix >> (119 - 8 * level)) & 255;
  }

  void add(const std::string& what, uint32_t size, int exact, uint32_t lo, uint32_t hi, bool moves) {
    Request request;
    request.what = what;
    request.size = size;
    request.exact = exact;
    request.lo = lo;
    request.hi = hi;
    request.moves = moves;
    requests_.push_back(request);
  }

  void add_result(const std::string& what, uint32_t entries) {
    Request request;
    request.what = what;
    request.size = entries;
    request.result = true;
    requests_.push_back(request);
  }

  void print(const Request& request) {
    if (request.result) {
      uint32_t pairs = (request.size + 1) / 2;
      printf("INFO %s request: %s, %u entries (order %u in pairs), result memory %s\n", name_.c_str(),
             request.what.c_str(), request.size, order_of(pairs),
             servable(space_[kResultMemory], kResultMemory, pairs) ? "can serve it" : "cannot serve it");
      return;
    }
    std::string where;
    if (request.exact >= 0) {
      uint32_t stage = static_cast<uint32_t>(request.exact);
      bool fits = servable(space_[stage], stage, request.size);
      where = "in bank " + std::to_string(stage) + (fits ? " (fits)" : " (refused)");
      if (request.moves)
        where += ", group may move to banks " + std::to_string(request.lo) + " to " + std::to_string(request.hi);
      else
        where += ", no move for this request";
    } else {
      where = "new in banks " + std::to_string(request.lo) + " to " + std::to_string(request.hi);
    }
    std::string fitting;
    if (request.exact < 0 || request.moves) {
      for (uint32_t stage = request.lo; stage <= request.hi && stage < kStages; ++stage)
        if (servable(space_[stage], stage, request.size))
          fitting += " " + std::to_string(stage) + " (" + std::to_string(space_[stage].free) + " free)";
      fitting = ", banks of the range that fit:" + (fitting.empty() ? std::string(" none") : fitting);
    }
    printf("INFO %s request: %s, %u units (order %u) %s%s\n", name_.c_str(), request.what.c_str(), request.size,
           order_of(request.size), where.c_str(), fitting.c_str());
  }

  void describe(const NodeView& node) {
    uint32_t index = key_byte(node.level);
    std::string arrays;
    for (uint32_t code = kCodeLeaf; code <= kCodeBitmap; ++code) {
      uint32_t count = array_count(node, index, code);
      arrays += std::string(code == kCodeLeaf ? "" : ", ") + std::to_string(count) +
                (code == kCodeLeaf ? " leaves" : code == kCodeList ? " lists" : " bitmaps");
    }
    printf("INFO %s path level %u: %s in bank %u unit %u, %zu prefixes, %zu children, leaf stage %u, internal stage "
           "%u, key byte %u, its array holds %s\n",
           name_.c_str(), node.level, node.code == kCodeList ? "list" : "bitmap", node.stage, node.addr,
           node.positions.size(), node.children.size(), node.leaf_stage, node.internal_stage, index, arrays.c_str());
  }

  // A full list turns into a bitmap node in the parent's bitmap array, or standalone at level 0
  void conversion(const NodeView& node, const NodeView* parent) {
    if (!parent) {
      add("conversion, standalone level-0 bitmap node", 16, -1, 0, level_limit(family(), 0), false);
      return;
    }
    uint32_t index = key_byte(parent->level);
    uint32_t bitmaps = array_count(*parent, index, kCodeBitmap);
    uint32_t rank = 0;
    uint32_t lists = array_count(*parent, index, kCodeList, &rank);
    bool has_group = group_count(*parent, true) > 0;
    add("conversion, parent's bitmap array grows to " + std::to_string(bitmaps + 1) + " nodes",
        16 * (bitmaps + 1), bitmaps || has_group ? static_cast<int>(parent->internal_stage) : -1, parent->stage + 1,
        level_limit(family(), node.level), false);
    if (lists > 1 && rank != 0 && rank != lists - 1)
      add("conversion, parent's list array shrinks to " + std::to_string(lists - 1) + " lists", 4 * (lists - 1),
          static_cast<int>(parent->internal_stage), 0, 0, false);
  }

  void split(const NodeView* node, u128 stored, uint32_t stored_length) {
    uint32_t start = node ? node->level + 1 : 0;
    uint32_t shortest = std::min(stored_length, command_.length);
    uint32_t differ = 0;
    while (differ < shortest && key_bit(stored, differ) == key_bit(command_.prefix, differ)) ++differ;
    uint32_t split_level = std::max(start, differ ? (differ - 1) >> 3 : 0);
    printf("INFO %s split of stored leaf %s, prefixes part at bit %u, chain of %u list nodes from level %u to %u\n",
           name_.c_str(), route_string(family(), command_.vrf, stored, stored_length).c_str(), differ,
           split_level - start + 1, start, split_level);
    uint32_t above = node ? node->stage : 0;
    if (!node) {
      add("split, standalone level-0 chain node", 4, -1, 0, level_limit(family(), 0), false);
    } else {
      uint32_t index = key_byte(node->level);
      uint32_t lists = array_count(*node, index, kCodeList);
      bool has_group = group_count(*node, true) > 0;
      uint32_t lowest = lowest_child_stage(memory_, *node, family());
      uint32_t hi = std::min(level_limit(family(), start), lowest - 1);
      printf("INFO %s internal group: %u nodes in bank %u, lowest child stage of its nodes %u\n", name_.c_str(),
             group_count(*node, true), node->internal_stage, lowest);
      add("split, list array grows to " + std::to_string(lists + 1) + " lists", 4 * (lists + 1),
          has_group ? static_cast<int>(node->internal_stage) : -1, node->stage + 1, hi, has_group);
      uint32_t rank = 0;
      uint32_t leaves = array_count(*node, index, kCodeLeaf, &rank);
      if (leaves > 1 && rank != 0 && rank != leaves - 1)
        add("split, leaf array shrinks to " + std::to_string(leaves - 1) + " leaves", leaf_units() * (leaves - 1),
            static_cast<int>(node->leaf_stage), 0, 0, false);
      above = node->internal_stage;
    }
    for (uint32_t level = start + 1; level <= split_level; ++level)
      add("split, chain node at level " + std::to_string(level), 4, -1, above + 1, level_limit(family(), level), false);
    uint32_t prefixes = 0, leaves = 0;
    for (uint32_t length : {stored_length, command_.length}) ++(length <= 8 * split_level + 8 ? prefixes : leaves);
    if (leaves) add("split, leaf array after the split node", leaves * leaf_units(), -1, above + 1, kStages - 1, false);
    if (prefixes) add_result("split, result array of the split node", prefixes);
  }

  void walk() {
    uint32_t root_index = (family() << 12) | command_.vrf;
    if (command_.length == 0) {
      printf("INFO %s the /0 route needs no block\n", name_.c_str());
      return;
    }
    u128 entry = memory_.root_valid(root_index) ? memory_.root_entry(root_index) : 0;
    uint32_t pointer = static_cast<uint32_t>(entry >> (key_bit(command_.prefix, 0) ? 43 : 21)) & 0x3fffff;
    uint32_t code = pointer >> 20;
    uint32_t stage = (pointer >> 15) & 31;
    uint32_t addr = pointer & 0x7fff;
    NodeView parent;
    bool has_parent = false;
    NodeView node;
    bool has_node = false;
    for (uint32_t level = 0;; ++level) {
      if (code == kCodeNone) {
        add("standalone leaf under the root pointer", leaf_units(), -1, 0, kStages - 1, false);
        return;
      }
      if (code == kCodeLeaf) {
        u128 stored = 0;
        uint32_t stored_length = 0;
        decode_leaf(memory_, family(), stage, addr, stored, stored_length);
        if (stored == command_.prefix && stored_length == command_.length) {
          printf("INFO %s leaf already holds the prefix, a next-hop change\n", name_.c_str());
          return;
        }
        split(has_node ? &node : nullptr, stored, stored_length);
        return;
      }
      if (has_node) {
        parent = node;
        has_parent = true;
      }
      node = decode_node(memory_, code, stage, addr, level);
      has_node = true;
      describe(node);
      bool full = node.code == kCodeList && node.positions.size() + node.children.size() >= kListSlots;
      if (command_.length <= 8 * level + 8) {
        uint32_t relative = command_.length - 8 * level - 1;
        uint32_t position = (1u << relative) + (relative ? key_byte(level) >> (8 - relative) : 0);
        if (std::find(node.positions.begin(), node.positions.end(), position) != node.positions.end()) {
          printf("INFO %s prefix already present, a next-hop change\n", name_.c_str());
        } else if (full) {
          conversion(node, has_parent ? &parent : nullptr);
          add_result("conversion, result array", static_cast<uint32_t>(node.positions.size()) + 1);
        } else {
          add_result("result array grows", static_cast<uint32_t>(node.positions.size()) + 1);
        }
        return;
      }
      uint32_t index = key_byte(level);
      uint32_t child_code = kCodeNone;
      for (const Child& child : node.children)
        if (child.index == index) child_code = child.code;
      if (child_code == kCodeNone) {
        if (full) {
          conversion(node, has_parent ? &parent : nullptr);
          add("conversion, leaf slice of the quarter", leaf_units(), -1, node.stage + 1, kStages - 1, false);
          return;
        }
        uint32_t leaves = array_count(node, index, kCodeLeaf);
        bool has_group = group_count(node, false) > 0;
        add("new leaf, leaf array grows to " + std::to_string(leaves + 1) + " leaves", leaf_units() * (leaves + 1),
            has_group ? static_cast<int>(node.leaf_stage) : -1, node.stage + 1, kStages - 1, has_group);
        return;
      }
      addr = child_addr(node, index, child_code, family());
      stage = child_code == kCodeLeaf ? node.leaf_stage : node.internal_stage;
      code = child_code;
    }
  }

  const Backdoor& memory_;
  const Command& command_;
  std::string name_;
  std::vector<MemoryFree> space_;
  std::vector<Request> requests_;
};

}  // namespace

void report_refusal(const Backdoor& memory, const Command& command, const std::string& name) {
  Reporter(memory, command, name).run();
}

std::vector<GroupPlace> group_places(const Backdoor& memory, uint32_t family, uint32_t vrf, uint32_t levels) {
  std::vector<GroupPlace> places;
  uint32_t root_index = (family << 12) | vrf;
  if (!memory.root_valid(root_index)) return places;
  u128 entry = memory.root_entry(root_index);

  std::function<void(uint32_t, uint32_t, uint32_t, uint32_t, u128)> visit = [&](uint32_t code, uint32_t stage,
                                                                               uint32_t addr, uint32_t level,
                                                                               u128 path) {
    if ((code != kCodeList && code != kCodeBitmap) || level >= levels || stage >= kStages) return;
    NodeView node = decode_node(memory, code, stage, addr, level);
    GroupPlace place;
    place.level = level;
    place.path = path;
    place.stage = stage;
    place.leaves = group_count(node, false);
    place.internals = group_count(node, true);
    place.leaf_stage = node.leaf_stage;
    place.internal_stage = node.internal_stage;
    if (place.internals) place.lowest_child_stage = lowest_child_stage(memory, node, family);
    places.push_back(place);
    for (const Child& child : node.children)
      if (child.code != kCodeLeaf && level < 15)
        visit(child.code, node.internal_stage, child_addr(node, child.index, child.code, family), level + 1,
              path | static_cast<u128>(child.index) << (119 - 8 * level));
  };

  for (uint32_t bit = 0; bit < 2; ++bit) {
    uint32_t pointer = static_cast<uint32_t>(entry >> (bit ? 43 : 21)) & 0x3fffff;
    visit(pointer >> 20, (pointer >> 15) & 31, pointer & 0x7fff, 0, static_cast<u128>(bit) << 127);
  }
  return places;
}

std::string memory_blocks(const Backdoor& memory, uint32_t target) {
  std::string problem;
  std::vector<MemoryFree> space = free_space(memory, problem);
  const MemoryFree& one = space[target];
  return memory_name(target) + ": " + std::to_string(one.free) + " free, " + std::to_string(one.held) +
         " held, free blocks by order:" + blocks_text(one) + (problem.empty() ? "" : ", " + problem);
}

}  // namespace pys
