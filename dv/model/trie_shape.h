#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "lpm_model.h"

namespace pys {

// NODE KINDS
enum NodeKind : uint32_t { kKindLeaf = 1, kKindList = 2, kKindBitmap = 3 };

constexpr uint32_t kListEntries = 16;  // a list converts to a bitmap node on its 17th entry
// A bitmap node is rebuilt as a list once a delete leaves it with this many entries or fewer. The gap up to
// kListEntries keeps one route inserted and deleted at the boundary from rebuilding the node every time.
constexpr uint32_t kShrinkEntries = 12;

inline uint32_t node_units(uint32_t kind, uint32_t family) {
  if (kind == kKindLeaf) return family == kIpv6 ? 4 : 1;
  return kind == kKindList ? 4 : 16;
}

// One node of a table, named by the path bits that lead to it. A leaf carries the level of the slot it sits in.
struct ShapeNode {
  uint32_t family = kIpv4;
  uint32_t vrf = 0;
  uint32_t level = 0;
  uint32_t path_length = 0;
  u128 path = 0;
  uint32_t kind = 0;
  uint32_t prefixes = 0;
  uint32_t children = 0;
  uint32_t entries() const { return prefixes + children; }
  std::string str() const;
};

// Totals of one table, or of several
struct ShapeTotals {
  uint32_t kinds[4] = {};
  uint32_t node_units = 0;
  uint32_t result_entries = 0;  // in whole pairs, as arrays are allocated
  uint32_t gap_nodes = 0;       // nodes whose kind the hysteresis leaves open
  void add(const ShapeNode& node);
  std::string str() const;
};

using ShapeKey = std::pair<uint32_t, uint32_t>;  // {family, vrf}

// The trie that the specification builds for a route set. A subtree with one route is a leaf and a subtree with
// two or more is a node of its level. Node kinds follow a fresh load, a list up to kListEntries entries.
std::vector<ShapeNode> expected_shape(const std::vector<Route>& routes);

// Compares the nodes found in memory with the expected ones. After deletes (churned set) a node with more than
// kShrinkEntries and at most kListEntries entries may be either a list or a bitmap node.
std::vector<std::string> compare_shape(const std::vector<ShapeNode>& found, const std::vector<ShapeNode>& expected,
                                       bool churned, size_t max_errors = 12);

ShapeTotals shape_totals(const std::vector<ShapeNode>& nodes, uint32_t family, uint32_t vrf);

// NODE KIND HISTORY
// Kind changes that one committed command makes on its route's path
enum ShapeEvent : uint32_t {
  kEventLeafAdded,     // a route fills an empty slot or root pointer
  kEventSplit,         // a leaf turns into a chain of lists
  kEventGrow,          // a list turns into a bitmap node
  kEventShrink,        // a bitmap node is rebuilt as a list
  kEventCollapse,      // one list collapses into a leaf
  kEventChainCollapse, // two or more nodes collapse into one leaf
  kEventLeafRemoved,   // a leaf leaves its slot or root pointer
  kEventGapKept,       // a bitmap node keeps its kind with 13 to 16 entries after losing one of its own
  kEventKeptBelow,     // a bitmap node in the gap keeps its kind while a delete changes a node below it
  kEventCount
};

const char* shape_event_name(uint32_t event);

// The trie that the update engine leaves after a sequence of committed commands. It differs from a fresh load
// only in bitmap nodes kept in the hysteresis gap: a node keeps its kind until a delete removes one of its own
// entries, and only then are the thresholds applied again.
class ShapeTracker {
 public:
  // Takes a command that completed as inserted, replaced or deleted
  void commit(const Command& command);
  void clear() { tables_.clear(); }

  std::vector<Route> routes() const;
  std::vector<ShapeNode> shape() const;
  uint64_t events(uint32_t family, uint32_t event) const { return events_[family & 1][event]; }

 private:
  using Prefix = std::pair<u128, uint32_t>;
  using NodeId = std::pair<uint32_t, u128>;  // {path length, path}
  struct Table {
    std::set<Prefix> prefixes;
    std::set<NodeId> bitmaps;
  };

  std::map<ShapeKey, Table> tables_;
  uint64_t events_[2][kEventCount + 1] = {};  // the last counts changes of no kind
};

}  // namespace pys
