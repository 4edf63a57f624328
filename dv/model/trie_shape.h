#pragma once

#include <cstdint>
#include <map>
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

}  // namespace pys
