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

ShapeTotals shape_totals(const std::vector<ShapeNode>& nodes, uint32_t family, uint32_t vrf) {
  ShapeTotals totals;
  for (const ShapeNode& node : nodes)
    if (node.family == family && node.vrf == vrf) totals.add(node);
  return totals;
}

}  // namespace pys
