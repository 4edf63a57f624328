#include "backdoor.h"

#include <algorithm>
#include <cstring>
#include <regex>
#include <set>

#include "Vpys_lpm_top__Dpi.h"
#include "svdpi.h"

extern "C" {
// The scope is looked up by name because svGetScope is only defined inside a context import
void pys_lpm_scope_register(const char* path, const char* kind, unsigned int depth, unsigned int width) {
  svScope scope = path ? svGetScopeFromName(path) : nullptr;
  if (!scope) scope = svGetScope();
  pys::Backdoor::instance().add(path ? path : "", kind ? kind : "", depth, width, scope);
}
}

namespace pys {

// REGISTRATION
Backdoor& Backdoor::instance() {
  static Backdoor backdoor;
  return backdoor;
}

void Backdoor::add(const std::string& raw_path, const std::string& kind, uint32_t depth, uint32_t width,
                   void* scope) {
  std::string path = std::regex_replace(raw_path, std::regex("__BRA__"), "[");
  path = std::regex_replace(path, std::regex("__KET__"), "]");

  static const std::regex bank_re(R"(g_bank\[(\d+)\]\.u_bank\.g_col\[(\d+)\]\.u_ram$)");
  static const std::regex root_re(R"(u_root\.u_ram$)");
  static const std::regex lane_re(R"(u_result\.g_lane\[(\d+)\]\.u_ram$)");
  static const std::regex head_re(R"(g_mem\[(\d+)\]\.u_seq\.u_links\.u_head_bits\.u_ram$)");
  std::smatch match;

  if (!scope) {
    errors_.push_back("no scope for " + path);
  } else if (kind == "root_table") {
    root_valid_ = scope;
  } else if (kind == "alloc") {
    alloc_ = scope;
  } else if (kind != "ram") {
    errors_.push_back("unknown kind " + kind + " for " + path);
  } else if (std::regex_search(path, match, bank_re)) {
    uint32_t stage = std::stoul(match[1]);
    uint32_t column = std::stoul(match[2]);
    if (stage >= kStages || column >= kColumns || depth != 2048 || width != 64)
      errors_.push_back("bad bank memory " + path);
    else
      bank_[stage][column] = scope;
  } else if (std::regex_search(path, match, lane_re)) {
    uint32_t lane = std::stoul(match[1]);
    if (lane >= kResultLanes || depth != kResultEntries / kResultLanes || width != 20)
      errors_.push_back("bad result memory " + path);
    else
      result_[lane] = scope;
  } else if (std::regex_search(path, match, head_re)) {
    uint32_t memory = std::stoul(match[1]);
    uint32_t width_expected = memory < kStages ? 16 : 96;
    if (memory > kStages || depth != 2048 || width != width_expected)
      errors_.push_back("bad head bit memory " + path);
    else
      head_bits_[memory] = scope;
  } else if (std::regex_search(path, match, root_re)) {
    if (depth != kRootEntries || width != 65)
      errors_.push_back("bad root memory " + path);
    else
      root_ram_ = scope;
  }
}

std::string Backdoor::missing(bool need_alloc) const {
  std::string out;
  for (const std::string& error : errors_) out += error + "; ";
  uint32_t banks = 0;
  for (uint32_t stage = 0; stage < kStages; ++stage)
    for (uint32_t column = 0; column < kColumns; ++column) banks += bank_[stage][column] != nullptr;
  if (banks != kStages * kColumns) out += std::to_string(banks) + " of 320 bank memories registered; ";
  uint32_t lanes = 0;
  for (void* lane : result_) lanes += lane != nullptr;
  if (lanes != kResultLanes) out += std::to_string(lanes) + " of 8 result lanes registered; ";
  if (!root_ram_) out += "root memory not registered; ";
  if (!root_valid_) out += "root valid flops not registered; ";
  if (need_alloc) {
    if (!alloc_) out += "allocator not registered; ";
    uint32_t heads = 0;
    for (void* head : head_bits_) heads += head != nullptr;
    if (heads != kStages + 1) out += std::to_string(heads) + " of 21 head bit memories registered; ";
  }
  return out;
}

// PEEKS
static u128 peek(void* scope, uint32_t addr) {
  svBitVecVal data[4] = {0, 0, 0, 0};
  svSetScope(scope);
  pys_lpm_ram_peek(addr, data);
  u128 value = 0;
  for (int word = 3; word >= 0; --word) value = (value << 32) | data[word];
  return value;
}

uint64_t Backdoor::bank_unit(uint32_t stage, uint32_t unit) const {
  return static_cast<uint64_t>(peek(bank_[stage][unit & 15], unit >> 4));
}

uint32_t Backdoor::result_entry(uint32_t index) const {
  return static_cast<uint32_t>(peek(result_[index % kResultLanes], index / kResultLanes)) & 0xfffff;
}

u128 Backdoor::root_entry(uint32_t index) const { return peek(root_ram_, index); }

bool Backdoor::root_valid(uint32_t index) const {
  svBit valid = 0;
  svSetScope(root_valid_);
  pys_lpm_root_valid_peek(index, &valid);
  return valid;
}

uint32_t Backdoor::free_units(uint32_t memory) const {
  unsigned int units = 0;
  svSetScope(alloc_);
  pys_lpm_alloc_free_units(memory, &units);
  return units;
}

uint32_t Backdoor::held_units(uint32_t memory) const {
  unsigned int units = 0;
  svSetScope(alloc_);
  pys_lpm_alloc_held_units(memory, &units);
  return units;
}

bool Backdoor::free_head(uint32_t memory, uint32_t order, uint32_t& addr) const {
  svBit valid = 0;
  unsigned int head = 0;
  svSetScope(alloc_);
  pys_lpm_alloc_head(memory, order, &valid, &head);
  addr = head;
  return valid;
}

uint32_t Backdoor::ready_units(uint32_t memory) const {
  unsigned int units = 0;
  svSetScope(alloc_);
  pys_lpm_alloc_ready_units(memory, &units);
  return units;
}

// A bank keeps the head bit of unit u at row u[14:4], bit u[3:0], and the result memory that of pair p at
// row p[10:0], bit p[17:11]
bool Backdoor::head_bit(uint32_t memory, uint32_t addr) const {
  if (memory > kStages || !head_bits_[memory]) return false;
  uint32_t row = memory < kStages ? (addr >> 4) & 2047 : addr & 2047;
  uint32_t bit = memory < kStages ? addr & 15 : (addr >> 11) & 127;
  return (peek(head_bits_[memory], row) >> bit) & 1;
}

bool Backdoor::ready_block(uint32_t memory, uint32_t slot, uint32_t& addr, uint32_t& order) const {
  svBit valid = 0;
  unsigned int block = 0, block_order = 0;
  svSetScope(alloc_);
  pys_lpm_alloc_ready(memory, slot, &valid, &block, &block_order);
  addr = block;
  order = block_order;
  return valid;
}

// TABLE WALK
namespace {

constexpr uint32_t kCodeNone = 0;
constexpr uint32_t kCodeLeaf = 1;
constexpr uint32_t kCodeList = 2;
constexpr uint32_t kCodeBitmap = 3;
constexpr size_t kMaxErrors = 40;

struct NodeBits {
  uint64_t unit[16] = {};
  uint64_t bits(uint32_t low, uint32_t width) const {
    uint64_t value = 0;
    for (uint32_t i = 0; i < width; ++i) value |= ((unit[(low + i) / 64] >> ((low + i) % 64)) & 1) << i;
    return value;
  }
};

class Walker {
 public:
  Walker(const MemoryView& backdoor, AuditReport& report) : backdoor_(backdoor), report_(report) {
    for (auto& marks : bank_marks_) marks.assign(kBankUnits, 0);
    result_marks_.assign(kResultEntries, 0);
  }

  void walk_root(uint32_t index) {
    uint32_t family = index >> 12;
    uint32_t vrf = index & 0xfff;
    u128 entry = backdoor_.root_entry(index);
    if (entry & 1) report_.routes.push_back({family, vrf, 0, 0, static_cast<uint32_t>(entry >> 1) & 0xfffff});
    for (uint32_t bit = 0; bit < 2; ++bit) {
      uint32_t pointer = static_cast<uint32_t>(entry >> (bit ? 43 : 21)) & 0x3fffff;
      uint32_t code = pointer >> 20;
      if (code == kCodeNone) {
        if (pointer) error(where(family, vrf, 0, 0) + ": root pointer with code none is not zero");
        continue;
      }
      u128 path = static_cast<u128>(bit) << 127;
      walk_node(code, family, vrf, (pointer >> 15) & 31, pointer & 0x7fff, path, 1, 0, -1, true);
    }
  }

  void error(const std::string& text) {
    if (report_.errors.size() < kMaxErrors) report_.errors.push_back(text);
  }

  // Follows one free list, checking each block against the reachable ones and the other free blocks
  uint32_t walk_free_list(uint32_t memory, uint32_t order) {
    uint32_t head = 0;
    if (!backdoor_.free_head(memory, order, head)) return 0;
    bool result = memory == kResultMemory;
    uint32_t block = 1u << order;  // units, or pairs in the result memory
    uint32_t limit = (result ? kResultEntries / 2 : kBankUnits) / block;
    std::string list = std::string(result ? "result memory" : "bank " + std::to_string(memory)) + " free list of order " +
                       std::to_string(order);
    uint32_t total = 0;
    uint32_t previous = 0;
    bool has_previous = false;
    for (uint32_t addr = head, count = 0;; ++count) {
      if (count > limit || addr % block || addr >= limit * block) {
        error(list + ": block " + std::to_string(addr) + " is misaligned, out of range or the list loops");
        return total;
      }
      uint32_t stored_order, prev, next;
      bool prev_valid, next_valid;
      if (result) {
        uint64_t value = backdoor_.result_entry(2 * addr) | (uint64_t(backdoor_.result_entry(2 * addr + 1)) << 20);
        stored_order = static_cast<uint32_t>(value >> 36) & 15;
        prev = static_cast<uint32_t>(value >> 18) & 0x3ffff;
        next = static_cast<uint32_t>(value) & 0x3ffff;
        prev_valid = prev != 0x3ffff;
        next_valid = next != 0x3ffff;
      } else {
        uint64_t value = backdoor_.bank_unit(memory, addr);
        stored_order = static_cast<uint32_t>(value >> 32) & 15;
        prev_valid = (value >> 31) & 1;
        prev = static_cast<uint32_t>(value >> 16) & 0x7fff;
        next_valid = (value >> 15) & 1;
        next = static_cast<uint32_t>(value) & 0x7fff;
      }
      std::string here = list + " block " + std::to_string(addr);
      if (stored_order != order) error(here + ": stored order " + std::to_string(stored_order));
      if (prev_valid != has_previous || (has_previous && prev != previous)) error(here + ": prev link is wrong");
      for (uint32_t i = 0; i < block; ++i) {
        if (result) {
          for (uint32_t entry = 2 * (addr + i); entry < 2 * (addr + i) + 2; ++entry) {
            if (result_marks_[entry] == 1) {
              error(here + ": free block holds result entry " + std::to_string(entry) + " of a live array");
              return total;
            }
            if (result_marks_[entry] == 2) {
              error(here + ": result entry " + std::to_string(entry) + " is in two free blocks");
              return total;
            }
            result_marks_[entry] = 2;
          }
        } else {
          uint8_t& mark = bank_marks_[memory][addr + i];
          if (mark) {
            error(here + (mark == 1 ? ": free block holds unit " + std::to_string(addr + i) + " of a live node"
                                    : ": unit " + std::to_string(addr + i) + " is in two free blocks"));
            return total;
          }
          mark = 2;
        }
      }
      ++report_.free_blocks;
      total += result ? 2 * block : block;
      if (!next_valid) return total;
      previous = addr;
      has_previous = true;
      addr = next;
    }
  }

 private:
  static std::string where(uint32_t family, uint32_t vrf, uint32_t stage, uint32_t addr) {
    return std::string(family ? "ipv6" : "ipv4") + " vrf " + std::to_string(vrf) + " stage " +
           std::to_string(stage) + " unit " + std::to_string(addr);
  }

  static uint32_t element_units(uint32_t code, uint32_t family) {
    if (code == kCodeLeaf) return family == kIpv6 ? 4 : 1;
    return code == kCodeList ? 4 : 16;
  }

  bool mark_units(uint32_t stage, uint32_t addr, uint32_t count, const std::string& what) {
    if (stage >= kStages || addr + count > kBankUnits) {
      error(what + ": block of " + std::to_string(count) + " units lies outside the bank");
      return false;
    }
    for (uint32_t unit = addr; unit < addr + count; ++unit) {
      if (bank_marks_[stage][unit]) {
        error(what + ": unit " + std::to_string(unit) + " of stage " + std::to_string(stage) +
              " is already used by another block");
        return false;
      }
      bank_marks_[stage][unit] = 1;
    }
    report_.bank_units[stage] += count;
    report_.reachable.push_back({stage, addr, count});
    return true;
  }

  void mark_results(uint32_t base, uint32_t count, const std::string& what) {
    if (count == 0) return;
    uint32_t span = (count + 1) & ~1u;
    if (base & 1) error(what + ": result base " + std::to_string(base) + " is not on a pair");
    if (base + span > kResultEntries) {
      error(what + ": result array lies outside the result memory");
      return;
    }
    for (uint32_t entry = base; entry < base + span; ++entry) {
      if (result_marks_[entry]) {
        error(what + ": result entry " + std::to_string(entry) + " is already used by another array");
        return;
      }
      result_marks_[entry] = 1;
    }
    report_.result_entries += span;
    report_.reachable.push_back({kResultMemory, base, span});
  }

  NodeBits read(uint32_t stage, uint32_t addr, uint32_t units) {
    NodeBits node;
    for (uint32_t unit = 0; unit < units; ++unit) node.unit[unit] = backdoor_.bank_unit(stage, addr + unit);
    return node;
  }

  // Internal nodes that can still get list or bitmap children have a latest legal stage
  static int32_t latest_internal_stage(uint32_t family, uint32_t level) {
    if (family == kIpv4) return level < 3 ? 16 + static_cast<int32_t>(level) : 19;
    return level < 15 ? static_cast<int32_t>(level) + 4 : 19;
  }

  void walk_node(uint32_t code, uint32_t family, uint32_t vrf, uint32_t stage, uint32_t addr, u128 path,
                 uint32_t path_len, uint32_t level, int32_t parent_stage, bool own_block) {
    std::string here = where(family, vrf, stage, addr);
    uint32_t units = element_units(code, family);
    if (stage >= kStages || static_cast<int32_t>(stage) <= parent_stage) {
      error(here + ": node stage is not after its parent stage " + std::to_string(parent_stage));
      return;
    }
    if (addr % units) {
      error(here + ": node of " + std::to_string(units) + " units is not aligned");
      return;
    }
    if (own_block && !mark_units(stage, addr, units, here)) return;
    ++report_.nodes;
    ++report_.kinds[code];
    ShapeNode record;
    record.family = family;
    record.vrf = vrf;
    record.level = level;
    record.path = path;
    record.path_length = path_len;
    record.kind = code;
    record.prefixes = code == kCodeLeaf ? 1 : 0;
    shape_index_ = report_.shape.size();
    report_.shape.push_back(record);

    NodeBits node = read(stage, addr, units);
    if (code == kCodeLeaf)
      walk_leaf(node, family, vrf, path, path_len, here);
    else
      walk_branch(node, code, family, vrf, stage, path, path_len, level, here);
  }

  void walk_leaf(const NodeBits& node, uint32_t family, uint32_t vrf, u128 path, uint32_t path_len,
                 const std::string& here) {
    Route route;
    route.family = family;
    route.vrf = vrf;
    if (family == kIpv4) {
      route.prefix = static_cast<u128>(node.bits(32, 32)) << 96;
      route.length = static_cast<uint32_t>(node.bits(26, 6));
    } else {
      route.prefix = (static_cast<u128>(node.unit[3]) << 64) | node.unit[2];
      route.length = static_cast<uint32_t>(node.bits(120, 8));
    }
    route.next_hop = static_cast<uint32_t>(node.bits(0, 20));
    std::string name = here + " leaf " + route_string(family, vrf, route.prefix, route.length);
    if (route.length < path_len || route.length > family_width(family)) {
      error(name + ": length outside " + std::to_string(path_len) + " to " + std::to_string(family_width(family)));
      return;
    }
    if ((route.prefix & prefix_mask(path_len)) != path) error(name + ": prefix is off the path to the leaf");
    if (route.prefix & ~prefix_mask(route.length)) error(name + ": host bits are not zero");
    report_.routes.push_back(route);
  }

  struct Child {
    uint32_t index;
    uint32_t code;
  };

  void walk_branch(const NodeBits& node, uint32_t code, uint32_t family, uint32_t vrf, uint32_t stage, u128 path,
                   uint32_t path_len, uint32_t level, const std::string& here) {
    const uint32_t last_level = family == kIpv4 ? 3 : 15;
    std::string kind = code == kCodeList ? " list" : " bitmap";
    if (level > last_level || path_len != 8 * level + 1) {
      error(here + kind + ": node at level " + std::to_string(level) + " is too deep for its family");
      return;
    }
    if (static_cast<int32_t>(stage) > latest_internal_stage(family, level))
      error(here + kind + ": level " + std::to_string(level) + " node is placed later than stage " +
            std::to_string(latest_internal_stage(family, level)));

    // Prefix positions and children
    std::vector<uint32_t> positions;
    std::vector<Child> children;
    uint32_t leaf_base[4], list_base[4], bitmap_base[4];
    if (code == kCodeList) {
      if (node.bits(244, 12)) error(here + kind + ": spare bits are not zero");
      std::set<uint32_t> seen_positions, seen_indices;
      for (uint32_t slot = 0; slot < 16; ++slot) {
        uint32_t entry = static_cast<uint32_t>(node.bits(68 + 11 * slot, 11));
        uint32_t is_child = entry >> 10;
        uint32_t entry_code = (entry >> 8) & 3;
        uint32_t value = entry & 255;
        if (!is_child) {
          if (entry_code) error(here + kind + ": prefix entry " + std::to_string(slot) + " has a child code");
          if (value == 0) continue;
          if (!seen_positions.insert(value).second)
            error(here + kind + ": position " + std::to_string(value) + " appears twice");
          else
            positions.push_back(value);
        } else {
          if (entry_code == kCodeNone) {
            error(here + kind + ": child entry " + std::to_string(slot) + " has code none");
            continue;
          }
          if (!seen_indices.insert(value).second)
            error(here + kind + ": child index " + std::to_string(value) + " appears twice");
          else
            children.push_back({value, entry_code});
        }
      }
      std::sort(positions.begin(), positions.end());
      std::sort(children.begin(), children.end(), [](const Child& a, const Child& b) { return a.index < b.index; });
      for (uint32_t q = 0; q < 4; ++q) {
        leaf_base[q] = static_cast<uint32_t>(node.bits(53, 15));
        list_base[q] = static_cast<uint32_t>(node.bits(40, 13));
        bitmap_base[q] = static_cast<uint32_t>(node.bits(29, 11));
      }
    } else {
      if (node.bits(953, 64) || node.bits(1017, 7)) error(here + kind + ": spare bits are not zero");
      if (node.bits(697, 1)) error(here + kind + ": internal bitmap bit 0 is set");
      for (uint32_t position = 1; position < 256; ++position)
        if (node.bits(697 + position, 1)) positions.push_back(position);
      for (uint32_t index = 0; index < 256; ++index) {
        uint32_t child_code = static_cast<uint32_t>(node.bits(185 + 2 * index, 2));
        if (child_code) children.push_back({index, child_code});
      }
      for (uint32_t q = 0; q < 4; ++q) {
        leaf_base[q] = static_cast<uint32_t>(node.bits(125 + 15 * q, 15));
        list_base[q] = static_cast<uint32_t>(node.bits(73 + 13 * q, 13));
        bitmap_base[q] = static_cast<uint32_t>(node.bits(29 + 11 * q, 11));
      }
    }
    report_.shape[shape_index_].prefixes = static_cast<uint32_t>(positions.size());
    report_.shape[shape_index_].children = static_cast<uint32_t>(children.size());
    uint32_t leaf_stage = static_cast<uint32_t>(node.bits(24, 5));
    uint32_t int_stage = static_cast<uint32_t>(node.bits(19, 5));
    uint32_t result_base = static_cast<uint32_t>(node.bits(0, 19));

    // Prefixes and their next hops
    mark_results(result_base, static_cast<uint32_t>(positions.size()), here + kind + " results");
    for (size_t rank = 0; rank < positions.size(); ++rank) {
      uint32_t position = positions[rank];
      uint32_t rel = 31 - __builtin_clz(position);
      uint32_t bits = position - (1u << rel);
      Route route;
      route.family = family;
      route.vrf = vrf;
      route.length = path_len + rel;
      route.prefix = path;
      if (rel) route.prefix |= static_cast<u128>(bits) << (127 - (8 * level + rel));
      uint32_t entry = result_base + static_cast<uint32_t>(rank);
      route.next_hop = entry < kResultEntries ? backdoor_.result_entry(entry) : 0;
      if (route.length > family_width(family))
        error(here + kind + ": prefix longer than the family allows");
      else
        report_.routes.push_back(route);
    }

    if (children.empty()) return;
    if (level == last_level) {
      error(here + kind + ": node on the last level has children");
      return;
    }

    // Child arrays, one per code and per quarter of a bitmap node
    std::vector<Child> group;
    for (uint32_t quarter = 0; quarter < (code == kCodeList ? 1u : 4u); ++quarter) {
      for (uint32_t child_code = kCodeLeaf; child_code <= kCodeBitmap; ++child_code) {
        group.clear();
        for (const Child& child : children)
          if (child.code == child_code && (code == kCodeList || child.index / 64 == quarter)) group.push_back(child);
        if (group.empty()) continue;

        uint32_t size = element_units(child_code, family);
        uint32_t base = child_code == kCodeLeaf   ? leaf_base[quarter]
                        : child_code == kCodeList ? list_base[quarter] * 4
                                                  : bitmap_base[quarter] * 16;
        uint32_t child_stage = child_code == kCodeLeaf ? leaf_stage : int_stage;
        std::string array = here + kind + " child array code " + std::to_string(child_code) + " quarter " +
                            std::to_string(quarter);
        if (child_stage <= stage || child_stage >= kStages) {
          error(array + ": stage " + std::to_string(child_stage) + " is not after the node");
          continue;
        }
        if (!mark_units(child_stage, base, size * static_cast<uint32_t>(group.size()), array)) continue;
        for (size_t rank = 0; rank < group.size(); ++rank) {
          u128 child_path = path | (static_cast<u128>(group[rank].index) << (119 - 8 * level));
          walk_node(child_code, family, vrf, child_stage, base + static_cast<uint32_t>(rank) * size, child_path,
                    path_len + 8, level + 1, static_cast<int32_t>(stage), false);
        }
      }
    }
  }

  const MemoryView& backdoor_;
  AuditReport& report_;
  std::vector<uint8_t> bank_marks_[kStages];
  std::vector<uint8_t> result_marks_;
  size_t shape_index_ = 0;
};

void compare_routes(const std::vector<Route>& found, const std::vector<Route>& expected,
                    std::vector<std::string>& errors) {
  size_t i = 0, j = 0, reported = 0;
  while ((i < found.size() || j < expected.size()) && reported < 12) {
    bool same_key = i < found.size() && j < expected.size() && found[i].family == expected[j].family &&
                    found[i].vrf == expected[j].vrf && found[i].length == expected[j].length &&
                    found[i].prefix == expected[j].prefix;
    if (same_key) {
      if (found[i].next_hop != expected[j].next_hop) {
        errors.push_back("memory holds " + found[i].str() + ", model has next_hop " +
                         std::to_string(expected[j].next_hop));
        ++reported;
      }
      ++i;
      ++j;
    } else if (j >= expected.size() || (i < found.size() && found[i] < expected[j])) {
      errors.push_back("memory holds " + found[i].str() + " which the model does not have");
      ++reported;
      ++i;
    } else {
      errors.push_back("memory lacks " + expected[j].str());
      ++reported;
      ++j;
    }
  }
}

}  // namespace

std::vector<Block> reachable_blocks(const MemoryView& memory) {
  AuditReport report;
  Walker walker(memory, report);
  for (uint32_t index = 0; index < kRootEntries; ++index)
    if (memory.root_valid(index)) walker.walk_root(index);
  return report.reachable;
}

std::vector<Block> reachable_blocks_of_table(const MemoryView& memory, uint32_t root_index) {
  AuditReport report;
  Walker walker(memory, report);
  if (memory.root_valid(root_index)) walker.walk_root(root_index);
  return report.reachable;
}

std::vector<Block> free_blocks(const MemoryView& memory, std::string& problem) {
  std::vector<Block> blocks;
  for (uint32_t target = 0; target <= kResultMemory; ++target) {
    bool result = target == kResultMemory;
    for (uint32_t order = 0; order <= 15; ++order) {
      uint32_t addr = 0;
      if (!memory.free_head(target, order, addr)) continue;
      uint32_t block = 1u << order;
      uint32_t limit = (result ? kResultEntries / 2 : kBankUnits) / block;
      for (uint32_t count = 0;; ++count) {
        if (count > limit || addr % block || addr >= limit * block) {
          problem = std::string(result ? "result memory" : "bank " + std::to_string(target)) + " free list of order " +
                    std::to_string(order) + " has a bad link to " + std::to_string(addr);
          break;
        }
        bool next_valid;
        uint32_t next;
        if (result) {
          blocks.push_back({target, 2 * addr, 2 * block});
          uint64_t value = memory.result_entry(2 * addr) | (uint64_t(memory.result_entry(2 * addr + 1)) << 20);
          next = static_cast<uint32_t>(value) & 0x3ffff;
          next_valid = next != 0x3ffff;
        } else {
          blocks.push_back({target, addr, block});
          uint64_t value = memory.bank_unit(target, addr);
          next_valid = (value >> 15) & 1;
          next = static_cast<uint32_t>(value) & 0x7fff;
        }
        if (!next_valid) break;
        addr = next;
      }
    }
  }
  return blocks;
}

std::string full_bank_summary(const MemoryView& memory) {
  std::string problem;
  uint32_t by_order[kStages][16] = {};
  for (const Block& block : free_blocks(memory, problem))
    if (block.memory < kStages) ++by_order[block.memory][31 - __builtin_clz(block.count)];
  std::string text;
  for (uint32_t stage = 0; stage < kStages; ++stage) {
    uint32_t free = memory.free_units(stage);
    if (free >= kBankUnits / 2) continue;
    text += " bank " + std::to_string(stage) + " " + std::to_string(free) + " free in blocks of order";
    for (uint32_t order = 0; order < 16; ++order)
      if (by_order[stage][order]) text += " " + std::to_string(order) + " (" + std::to_string(by_order[stage][order]) + ")";
    text += ";";
  }
  if (!problem.empty()) text += " " + problem;
  return text.empty() ? " no bank more than half full" : text;
}

bool reclaim_conflict(const std::vector<Block>& free, const std::vector<const std::vector<Block>*>& live,
                      std::string& text) {
  for (const Block& block : free) {
    for (const std::vector<Block>* reachable : live) {
      for (const Block& used : *reachable) {
        if (used.memory != block.memory || used.first >= block.first + block.count ||
            block.first >= used.first + used.count)
          continue;
        std::string memory = block.memory == kResultMemory ? "result memory" : "bank " + std::to_string(block.memory);
        text = memory + " free block " + std::to_string(block.first) + " of " + std::to_string(block.count) +
               " overlaps live block " + std::to_string(used.first) + " of " + std::to_string(used.count);
        return true;
      }
    }
  }
  return false;
}

AuditReport audit_tables(const RouteModel& model, uint32_t design_version, bool check_accounting) {
  const Backdoor& backdoor = Backdoor::instance();
  std::string missing = backdoor.missing(check_accounting);
  if (!missing.empty()) {
    AuditReport report;
    report.errors.push_back("backdoor incomplete: " + missing);
    return report;
  }
  return audit_memory(backdoor, model, design_version, check_accounting);
}

AuditReport audit_memory(const MemoryView& backdoor, const RouteModel& model, uint32_t design_version,
                         bool check_accounting) {
  AuditReport report;
  Walker walker(backdoor, report);
  for (uint32_t index = 0; index < kRootEntries; ++index)
    if (backdoor.root_valid(index)) walker.walk_root(index);
  std::sort(report.routes.begin(), report.routes.end());

  // The commit write lands one cycle before table_version_o moves
  std::vector<std::string> differences;
  if (design_version > model.version()) {
    differences.push_back("table_version_o " + std::to_string(design_version) + " is ahead of the model version " +
                          std::to_string(model.version()));
  } else {
    compare_routes(report.routes, model.routes(design_version), differences);
    if (!differences.empty() && design_version < model.version()) {
      std::vector<std::string> next;
      compare_routes(report.routes, model.routes(design_version + 1), next);
      if (next.empty()) differences.clear();
    }
  }
  for (const std::string& difference : differences) walker.error("table at version " +
                                                                  std::to_string(design_version) + ": " + difference);

  if (check_accounting) {
    for (uint32_t stage = 0; stage < kStages; ++stage) {
      uint32_t free_units = backdoor.free_units(stage);
      uint32_t held_units = backdoor.held_units(stage);
      if (report.bank_units[stage] + free_units + held_units != kBankUnits)
        walker.error("bank " + std::to_string(stage) + ": reachable " + std::to_string(report.bank_units[stage]) +
                     " + free " + std::to_string(free_units) + " + held " + std::to_string(held_units) +
                     " units is not " + std::to_string(kBankUnits));
    }
    if (backdoor.has_free_lists()) {
      for (uint32_t memory = 0; memory <= kResultMemory; ++memory) {
        uint32_t listed = 0;
        for (uint32_t order = 0; order <= 15; ++order) listed += walker.walk_free_list(memory, order);
        uint32_t free_count = backdoor.free_units(memory);
        if (listed != free_count)
          walker.error(std::string(memory == kResultMemory ? "result memory" : "bank " + std::to_string(memory)) +
                       ": free lists hold " + std::to_string(listed) + " but the free count is " +
                       std::to_string(free_count));
      }
    }
    uint32_t free_entries = backdoor.free_units(kResultMemory);
    uint32_t held_entries = backdoor.held_units(kResultMemory);
    if (report.result_entries + free_entries + held_entries != kResultEntries)
      walker.error("result memory: reachable " + std::to_string(report.result_entries) + " + free " +
                   std::to_string(free_entries) + " + held " + std::to_string(held_entries) +
                   " entries is not " + std::to_string(kResultEntries));
  }
  return report;
}

}  // namespace pys
