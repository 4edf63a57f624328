#include "trie_shape.h"

#include <algorithm>
#include <tuple>

namespace pys {

namespace {

uint32_t key_byte(u128 key, uint32_t level) {
  uint32_t value = 0;
  for (uint32_t bit = 8 * level + 1; bit <= 8 * level + 8; ++bit) value = (value << 1) | (bit < 128 ? key_bit(key, bit) : 0);
  return value;
}

uint32_t last_level(uint32_t family) { return family == kIpv6 ? 15 : 3; }

void build(const std::vector<const Route*>& routes, uint32_t level, u128 path, uint32_t path_length,
           std::vector<ShapeNode>& out) {
  const Route& first = *routes.front();
  ShapeNode node;
  node.family = first.family;
  node.vrf = first.vrf;
  node.level = level;
  node.path = path & prefix_mask(path_length);
  node.path_length = path_length;
  if (routes.size() == 1) {
    node.kind = kKindLeaf;
    node.prefixes = 1;
    out.push_back(node);
    return;
  }

  // Internal prefixes, then one group per child index
  std::map<uint32_t, std::vector<const Route*>> groups;
  for (const Route* route : routes) {
    if (route->length <= 8 * level + 8 || level == last_level(route->family))
      ++node.prefixes;
    else
      groups[key_byte(route->prefix, level)].push_back(route);
  }
  node.children = static_cast<uint32_t>(groups.size());
  node.kind = node.entries() <= kListEntries ? kKindList : kKindBitmap;
  out.push_back(node);

  for (const auto& group : groups) {
    u128 child_path = node.path | (static_cast<u128>(group.first) << (119 - 8 * level));
    build(group.second, level + 1, child_path, path_length + 8, out);
  }
}

// Nodes on the path of one prefix, from level 0 down to the deepest node that holds it or its leaf slot
struct PathNode {
  uint32_t path_length;
  u128 path;
  uint32_t entries;
};

struct PathWalk {
  std::vector<PathNode> nodes;
  bool leaf = false;  // the prefix sits alone in a leaf
};

PathWalk walk_path(const std::set<std::pair<u128, uint32_t>>& table, uint32_t family, u128 prefix, uint32_t length) {
  PathWalk walk;
  std::vector<std::pair<u128, uint32_t>> group;
  for (const auto& entry : table)
    if (key_bit(entry.first, 0) == key_bit(prefix, 0)) group.push_back(entry);

  u128 path = static_cast<u128>(key_bit(prefix, 0)) << 127;
  uint32_t path_length = 1;
  for (uint32_t level = 0; group.size() >= 2; ++level) {
    const bool last = level == last_level(family);
    const uint32_t byte = key_byte(prefix, level);
    std::set<uint32_t> children;
    uint32_t prefixes = 0;
    std::vector<std::pair<u128, uint32_t>> below;
    for (const auto& entry : group) {
      if (entry.second <= 8 * level + 8 || last) {
        ++prefixes;
        continue;
      }
      uint32_t index = key_byte(entry.first, level);
      children.insert(index);
      if (index == byte) below.push_back(entry);
    }
    walk.nodes.push_back({path_length, path, prefixes + static_cast<uint32_t>(children.size())});
    if (length <= 8 * level + 8 || last) return walk;
    path |= static_cast<u128>(byte) << (119 - 8 * level);
    path_length += 8;
    group.swap(below);
  }
  walk.leaf = group.size() == 1 && group.front() == std::make_pair(prefix, length);
  return walk;
}

auto node_key(const ShapeNode& node) {
  return std::make_tuple(node.family, node.vrf, node.path_length, node.path);
}

const char* kind_name(uint32_t kind) {
  static const char* names[] = {"none", "leaf", "list", "bitmap"};
  return names[kind & 3];
}

}  // namespace

std::string ShapeNode::str() const {
  return std::string(kind_name(kind)) + " at level " + std::to_string(level) + " below " +
         route_string(family, vrf, path, path_length) + " (" + std::to_string(prefixes) + " prefixes, " +
         std::to_string(children) + " children)";
}

void ShapeTotals::add(const ShapeNode& node) {
  ++kinds[node.kind & 3];
  node_units += pys::node_units(node.kind, node.family);
  if (node.kind != kKindLeaf) result_entries += (node.prefixes + 1) & ~1u;
  if (node.kind != kKindLeaf && node.entries() > kShrinkEntries && node.entries() <= kListEntries) ++gap_nodes;
}

std::string ShapeTotals::str() const {
  return std::to_string(kinds[kKindLeaf]) + " leaves, " + std::to_string(kinds[kKindList]) + " lists, " +
         std::to_string(kinds[kKindBitmap]) + " bitmaps, " + std::to_string(node_units) + " node units, " +
         std::to_string(result_entries) + " result entries";
}

std::vector<ShapeNode> expected_shape(const std::vector<Route>& routes) {
  std::map<std::tuple<uint32_t, uint32_t, uint32_t>, std::vector<const Route*>> halves;
  for (const Route& route : routes)
    if (route.length > 0) halves[std::make_tuple(route.family, route.vrf, key_bit(route.prefix, 0))].push_back(&route);

  std::vector<ShapeNode> out;
  for (const auto& half : halves) {
    u128 path = static_cast<u128>(std::get<2>(half.first)) << 127;
    build(half.second, 0, path, 1, out);
  }
  return out;
}

std::vector<std::string> compare_shape(const std::vector<ShapeNode>& found, const std::vector<ShapeNode>& expected,
                                       bool churned, size_t max_errors) {
  std::vector<std::string> errors;
  std::map<decltype(node_key(ShapeNode())), const ShapeNode*> wanted;
  for (const ShapeNode& node : expected) wanted[node_key(node)] = &node;

  auto report = [&](const std::string& text) {
    if (errors.size() < max_errors) errors.push_back(text);
  };
  for (const ShapeNode& node : found) {
    auto match = wanted.find(node_key(node));
    if (match == wanted.end()) {
      report("memory holds " + node.str() + " which the route set does not need");
      continue;
    }
    const ShapeNode& want = *match->second;
    wanted.erase(match);
    bool open = churned && want.kind != kKindLeaf && want.entries() > kShrinkEntries && want.entries() <= kListEntries;
    bool kind_ok = node.kind == want.kind || (open && node.kind == kKindBitmap);
    if (!kind_ok || node.prefixes != want.prefixes || node.children != want.children)
      report("memory holds " + node.str() + ", expected " + want.str());
  }
  for (const auto& missing : wanted) report("memory lacks " + missing.second->str());
  return errors;
}

const char* shape_event_name(uint32_t event) {
  static const char* names[] = {"none to leaf",  "leaf to list", "list to bitmap",
                                "bitmap to list", "list to leaf", "chain to leaf",
                                "leaf to none",   "bitmap kept in the gap", "bitmap kept over a delete below"};
  return event < kEventCount ? names[event] : "unknown";
}

void ShapeTracker::commit(const Command& command) {
  if (command.malformed || command.length == 0) return;
  const uint32_t width = family_width(command.family);
  const uint32_t length = std::min(command.length, width);
  const u128 prefix = command.prefix & prefix_mask(length) & prefix_mask(width);
  const bool insert = command.opcode == kOpInsert;
  Table& table = tables_[{command.family, command.vrf}];
  const Prefix route{prefix, length};
  if (insert == (table.prefixes.count(route) > 0)) return;

  PathWalk before = walk_path(table.prefixes, command.family, prefix, length);
  if (insert)
    table.prefixes.insert(route);
  else
    table.prefixes.erase(route);
  PathWalk after = walk_path(table.prefixes, command.family, prefix, length);

  uint64_t* count = events_[command.family & 1];
  std::map<NodeId, uint32_t> old_entries;
  for (const PathNode& node : before.nodes) old_entries[{node.path_length, node.path}] = node.entries;
  for (const PathNode& node : after.nodes) old_entries.erase({node.path_length, node.path});
  for (const auto& gone : old_entries) table.bitmaps.erase(gone.first);

  // Kinds on the path after the command
  bool below_changed = before.nodes.size() != after.nodes.size() || before.leaf != after.leaf;
  for (size_t depth = after.nodes.size(); depth-- > 0;) {
    const PathNode& node = after.nodes[depth];
    const NodeId id{node.path_length, node.path};
    const PathNode* old = depth < before.nodes.size() && before.nodes[depth].path_length == node.path_length
                              ? &before.nodes[depth]
                              : nullptr;
    const bool was_bitmap = old && table.bitmaps.count(id);
    bool bitmap = node.entries > kListEntries;
    if (was_bitmap && !bitmap) {
      const bool lost_own = !insert && node.entries < old->entries;
      bitmap = !(lost_own && node.entries <= kShrinkEntries);
      if (bitmap && lost_own) ++count[kEventGapKept];
      if (bitmap && !lost_own && !insert && below_changed) ++count[kEventKeptBelow];
    }
    if (old && !was_bitmap && bitmap) ++count[kEventGrow];
    if (was_bitmap && !bitmap) ++count[kEventShrink];
    if (bitmap)
      table.bitmaps.insert(id);
    else
      table.bitmaps.erase(id);
    if (old && old->entries != node.entries) below_changed = true;
  }

  // Leaves and chains
  const size_t grown = after.nodes.size() - std::min(after.nodes.size(), before.nodes.size());
  const size_t lost = before.nodes.size() - std::min(after.nodes.size(), before.nodes.size());
  if (insert)
    ++count[grown ? kEventSplit : after.leaf ? kEventLeafAdded : kEventCount];
  else
    ++count[lost >= 2 ? kEventChainCollapse : lost ? kEventCollapse : before.leaf ? kEventLeafRemoved : kEventCount];
}

std::vector<Route> ShapeTracker::routes() const {
  std::vector<Route> out;
  for (const auto& table : tables_)
    for (const Prefix& prefix : table.second.prefixes)
      out.push_back({table.first.first, table.first.second, prefix.first, prefix.second, 0});
  return out;
}

std::vector<ShapeNode> ShapeTracker::shape() const {
  std::vector<ShapeNode> nodes = expected_shape(routes());
  for (ShapeNode& node : nodes) {
    if (node.kind == kKindLeaf) continue;
    auto table = tables_.find({node.family, node.vrf});
    if (table != tables_.end() && table->second.bitmaps.count({node.path_length, node.path})) node.kind = kKindBitmap;
  }
  return nodes;
}

ShapeTotals shape_totals(const std::vector<ShapeNode>& nodes, uint32_t family, uint32_t vrf) {
  ShapeTotals totals;
  for (const ShapeNode& node : nodes)
    if (node.family == family && node.vrf == vrf) totals.add(node);
  return totals;
}

}  // namespace pys
