#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr double kTransitionLoad = 0.6;

// Route of relative length r (0 to 7) inside the node of a level, value taking the r bits after the path
Route node_prefix(uint32_t family, uint32_t vrf, u128 base, uint32_t level, uint32_t r, uint32_t value) {
  u128 prefix = base | (static_cast<u128>(value) << (127 - 8 * level - r));
  return {family, vrf, prefix, 8 * level + 1 + r, 0};
}

// Route of length 8L+16 below child index of a level-L node, so that it is internal to that child
Route child_route(uint32_t family, uint32_t vrf, u128 base, uint32_t level, uint32_t index, uint32_t tail) {
  u128 prefix = base | (static_cast<u128>(index) << (119 - 8 * level)) | (static_cast<u128>(tail) << (112 - 8 * level));
  return {family, vrf, prefix, 8 * level + 16, 0};
}

// Two /8 routes that make a level-0 list above 10.1.0.0/16 or 2001:db8::/32
std::vector<Route> level0_anchors(Harness& harness, uint32_t family, uint32_t vrf) {
  const bool v6 = family == kIpv6;
  return {{family, vrf, v6 ? address(harness, kIpv6, "2000::") : address(harness, kIpv4, "10.0.0.0"), 8, 0},
          {family, vrf, v6 ? address(harness, kIpv6, "2100::") : address(harness, kIpv4, "11.0.0.0"), 8, 0}};
}

std::string table_name(uint32_t family, uint32_t vrf) {
  return std::string(family == kIpv6 ? "ipv6" : "ipv4") + " vrf " + std::to_string(vrf);
}

// TRANSITION BENCH
// Sends one command at a time under lookup traffic and checks the node shape of its table after each
class Transitions {
 public:
  explicit Transitions(Harness& harness) : harness_(harness) {
    track_shape(harness_, tracker_);
    harness_.set_load(kTransitionLoad, LoadShape::kRandom, [this](std::mt19937_64& rng) { return pool_.pick(rng); });
  }

  ~Transitions() {
    harness_.stop_load();
    harness_.on_completion = nullptr;
  }

  void insert(const Route& route, uint32_t next_hop) {
    pool_.add(route.family, route.vrf, route.prefix, route.length);
    harness_.insert(route.family, route.vrf, route.prefix, route.length, next_hop);
    step(route, "after inserting ");
  }

  void remove(const Route& route) {
    harness_.remove(route.family, route.vrf, route.prefix, route.length);
    step(route, "after deleting ");
  }

  // Kind of the node or leaf at a path in the last audit, zero when there is none
  uint32_t kind_at(uint32_t family, uint32_t vrf, u128 path, uint32_t path_length) const {
    for (const ShapeNode& node : harness_.last_audit.shape)
      if (node.family == family && node.vrf == vrf && node.path_length == path_length &&
          node.path == (path & prefix_mask(path_length)))
        return node.kind;
    return 0;
  }

  // A table with no routes left has both root pointers none, and keeps only its /0 route when it has one
  void check_empty_root(uint32_t family, uint32_t vrf, bool default_route) {
    const Backdoor& backdoor = Backdoor::instance();
    const uint32_t index = (family << 12) | vrf;
    const std::string where = table_name(family, vrf) + " with no routes below /0";
    u128 entry = backdoor.root_valid(index) ? backdoor.root_entry(index) : 0;
    if (entry >> 21) harness_.error(where + ": root pointers are not none");
    if ((entry & 1) != (default_route ? 1u : 0u))
      harness_.error(where + ": /0 flag is " + std::to_string(static_cast<uint32_t>(entry & 1)));
    if (!default_route && (entry >> 1) & 0xfffff) harness_.error(where + ": next hop of an absent /0 route is not zero");
    ++empty_roots_[family];
  }

  void probe_all() {
    for (const Route& route : pool_.prefixes) probe(harness_, route.family, route.vrf, route.prefix, route.length);
    flush_lookups(harness_);
  }

  Harness& harness() { return harness_; }
  const ShapeTracker& tracker() const { return tracker_; }
  uint32_t empty_roots(uint32_t family) const { return empty_roots_[family]; }

 private:
  void step(const Route& route, const std::string& what) {
    drain(harness_);
    check_tracked_shape(harness_, tracker_, what + route_string(route.family, route.vrf, route.prefix, route.length),
                        {{route.family, route.vrf}});
  }

  Harness& harness_;
  ShapeTracker tracker_;
  KeyPool pool_;
  uint32_t empty_roots_[2] = {};
};

// PREFIX REGION
// Twenty prefixes of one node grow it from a leaf through a list into a bitmap node and back. The region is a
// level-0 node of /8 routes, or a deeper node below a chain from the root pointer, optionally below a level-0
// list of two /8 anchors.
struct RegionPlan {
  uint32_t family;
  uint32_t vrf;
  bool level0;
  bool anchored;
  bool default_route;
};

void run_region(Transitions& bench, const RegionPlan& plan) {
  Harness& harness = bench.harness();
  const bool v6 = plan.family == kIpv6;
  const std::string table = table_name(plan.family, plan.vrf);
  const uint32_t level = plan.level0 ? 0 : v6 ? 6 : 2;
  const u128 deep_base = v6 ? address(harness, kIpv6, "2001:db8:1::") : address(harness, kIpv4, "10.1.0.0");
  const u128 base = plan.level0 ? 0 : deep_base;
  const uint32_t hop = 5000 + 40 * plan.vrf;

  if (plan.default_route) bench.insert({plan.family, plan.vrf, 0, 0, 0}, hop + 39);
  std::vector<Route> anchors;
  if (plan.anchored) anchors = level0_anchors(harness, plan.family, plan.vrf);
  for (const Route& anchor : anchors) bench.insert(anchor, hop + 38);

  // Odd values keep every prefix of the region in one node
  std::vector<Route> routes;
  for (uint32_t i = 0; i < 20; ++i) routes.push_back(node_prefix(plan.family, plan.vrf, base, level, 7, 2 * i + 1));
  const u128 node_path = routes.front().prefix & prefix_mask(8 * level + 1);
  const uint32_t node_length = 8 * level + 1;
  auto kind = [&] { return bench.kind_at(plan.family, plan.vrf, node_path, node_length); };

  // Leaf, list, bitmap
  for (uint32_t i = 0; i < 17; ++i) bench.insert(routes[i], hop + i);
  cover(harness, kind() == kKindBitmap, table + ": a bitmap node at 17 prefixes");

  // Five deletes from the bitmap node before it becomes a list, an insert at the boundary in between
  bench.remove(routes[16]);
  bench.insert(routes[16], hop + 16);
  for (uint32_t i = 16; i >= 13; --i) bench.remove(routes[i]);
  cover(harness, kind() == kKindBitmap, table + ": the bitmap node kept at 13 prefixes");
  bench.remove(routes[12]);
  cover(harness, kind() == kKindList, table + ": a list again at 12 prefixes");

  // List to leaf, leaf to none, then once more from a leaf
  for (uint32_t i = 11; i >= 1; --i) bench.remove(routes[i]);
  bench.remove(routes[0]);
  bench.insert(routes[3], hop + 3);
  bench.insert(routes[4], hop + 4);
  bench.remove(routes[3]);
  bench.remove(routes[4]);

  for (const Route& anchor : anchors) bench.remove(anchor);
  bench.check_empty_root(plan.family, plan.vrf, plan.default_route);
  if (plan.default_route) {
    bench.remove({plan.family, plan.vrf, 0, 0, 0});
    bench.check_empty_root(plan.family, plan.vrf, false);
  }
}

// MIXED NODE
// A node with prefixes and with leaf, list and bitmap children in every quarter, so that a shrink has to join
// quarter arrays of each child code. Deletes below it and inserts into it must leave its kind alone.
void run_mixed(Transitions& bench, uint32_t family, uint32_t vrf, bool default_route) {
  Harness& harness = bench.harness();
  const bool v6 = family == kIpv6;
  const std::string table = table_name(family, vrf);
  const uint32_t level = v6 ? 4 : 1;
  const u128 base = v6 ? address(harness, kIpv6, "2001:db8::") : address(harness, kIpv4, "10.0.0.0");
  const u128 node_path = base & prefix_mask(8 * level + 1);
  const uint32_t node_length = 8 * level + 1;
  auto kind = [&] { return bench.kind_at(family, vrf, node_path, node_length); };
  auto child_kind = [&](uint32_t index) {
    return bench.kind_at(family, vrf, node_path | (static_cast<u128>(index) << (119 - 8 * level)), node_length + 8);
  };
  uint32_t hop = 9000 + 64 * (vrf & 0xff);
  auto next_hop = [&hop] { return hop++; };

  if (default_route) bench.insert({family, vrf, 0, 0, 0}, next_hop());
  const uint32_t leaf_indices[] = {3, 40, 20, 70, 100, 90, 130, 160, 190, 220, 250, 200};
  for (uint32_t index : leaf_indices) bench.insert(child_route(family, vrf, base, level, index, 1), next_hop());
  const Route prefixes[] = {node_prefix(family, vrf, base, level, 1, 1), node_prefix(family, vrf, base, level, 4, 9),
                            node_prefix(family, vrf, base, level, 7, 77)};
  for (const Route& prefix : prefixes) bench.insert(prefix, next_hop());
  cover(harness, kind() == kKindList, table + ": a list of 15 entries");

  // Two list children, the second of which converts the node, and a bitmap child of 17 prefixes
  for (uint32_t index : {50u, 150u})
    for (uint32_t tail : {1u, 2u}) bench.insert(child_route(family, vrf, base, level, index, tail), next_hop());
  for (uint32_t tail = 1; tail <= 17; ++tail) bench.insert(child_route(family, vrf, base, level, 180, tail), next_hop());
  cover(harness, kind() == kKindBitmap && child_kind(180) == kKindBitmap && child_kind(50) == kKindList,
        table + ": a bitmap node of 18 entries with list and bitmap children");

  // Own deletes into the gap
  bench.remove(child_route(family, vrf, base, level, 3, 1));
  bench.remove(child_route(family, vrf, base, level, 250, 1));
  bench.remove(prefixes[1]);

  // Below the node: a list child collapses and the bitmap child loses a prefix, then an insert into the node
  bench.remove(child_route(family, vrf, base, level, 50, 2));
  bench.remove(child_route(family, vrf, base, level, 180, 17));
  const Route extra = child_route(family, vrf, base, level, 111, 1);
  bench.insert(extra, next_hop());
  bench.remove(extra);
  cover(harness, kind() == kKindBitmap && child_kind(50) == kKindLeaf && child_kind(180) == kKindBitmap,
        table + ": the bitmap node kept at 15 entries over deletes below it");

  // Down to 12 entries, leaving a list with leaf, list and bitmap children
  bench.remove(child_route(family, vrf, base, level, 70, 1));
  bench.remove(child_route(family, vrf, base, level, 130, 1));
  cover(harness, kind() == kKindBitmap, table + ": the bitmap node kept at 13 entries");
  bench.remove(prefixes[0]);
  cover(harness, kind() == kKindList, table + ": a list again at 12 entries");

  // Up once more, then everything goes in a fixed random order
  for (uint32_t index : {3u, 250u, 70u, 130u}) bench.insert(child_route(family, vrf, base, level, index, 1), next_hop());
  bench.insert(prefixes[1], next_hop());
  bench.insert(prefixes[0], next_hop());
  cover(harness, kind() == kKindBitmap, table + ": a bitmap node again at 18 entries");
  std::vector<Route> left;
  for (const Route& route : harness.model.routes())
    if (route.family == family && route.vrf == vrf && route.length > 0) left.push_back(route);
  std::shuffle(left.begin(), left.end(), harness.rng);
  for (const Route& route : left) bench.remove(route);

  bench.check_empty_root(family, vrf, default_route);
  if (default_route) {
    bench.remove({family, vrf, 0, 0, 0});
    bench.check_empty_root(family, vrf, false);
  }
}

// CHAINS
// Two host routes that part only at the last level build a chain of single-entry lists, and a delete of either
// collapses the chain into one leaf, under the root pointer or below a level-0 list of two /8 anchors
void run_chain(Transitions& bench, uint32_t family, uint32_t vrf, bool anchored) {
  Harness& harness = bench.harness();
  const bool v6 = family == kIpv6;
  const uint32_t width = family_width(family);
  const u128 host = v6 ? address(harness, kIpv6, "2001:db8::1") : address(harness, kIpv4, "10.1.2.3");
  const Route first{family, vrf, host, width, 0};
  const Route second{family, vrf, host ^ (static_cast<u128>(6) << (128 - width)), width, 0};
  std::vector<Route> anchors;
  if (anchored) anchors = level0_anchors(harness, family, vrf);
  for (const Route& anchor : anchors) bench.insert(anchor, 700 + vrf);
  bench.insert(first, 600 + vrf);
  bench.insert(second, 601 + vrf);
  bench.remove(second);
  bench.insert(second, 602 + vrf);
  bench.remove(first);
  for (const Route& anchor : anchors) bench.remove(anchor);
  bench.remove(second);
  bench.check_empty_root(family, vrf, false);
}

// IPv6 host routes that share a chain down to level 12, where a third one parts
void run_deep_chain(Transitions& bench, uint32_t vrf) {
  Harness& harness = bench.harness();
  std::vector<Route> hosts;
  for (const char* text : {"::1", "::2", "::1:0:0:2"}) hosts.push_back({kIpv6, vrf, address(harness, kIpv6, text), 128, 0});
  for (const Route& host : hosts) bench.insert(host, 61);
  bench.remove(hosts[0]);
  bench.remove(hosts[1]);
  bench.remove(hosts[2]);
  bench.check_empty_root(kIpv6, vrf, false);
}

// IPv4 host routes in one /25, a last-level node that fills into a bitmap node and empties again
void run_hosts(Transitions& bench, uint32_t vrf) {
  Harness& harness = bench.harness();
  std::vector<Route> hosts;
  for (uint32_t i = 0; i < 24; ++i)
    hosts.push_back({kIpv4, vrf, address(harness, kIpv4, "192.0.2.0") | (static_cast<u128>(i * 5) << 96), 32, 0});
  for (size_t i = 0; i < hosts.size(); ++i) bench.insert(hosts[i], 3000 + static_cast<uint32_t>(i));
  for (const Route& host : hosts) bench.remove(host);
  bench.check_empty_root(kIpv4, vrf, false);
}

// TEST
void test_node_transitions(Harness& harness, TestContext&) {
  start(harness);
  Transitions bench(harness);

  const RegionPlan regions[] = {
      {kIpv4, 50, false, false, true}, {kIpv4, 51, false, true, false}, {kIpv4, 56, true, false, true},
      {kIpv6, 52, false, false, false}, {kIpv6, 53, false, true, true}, {kIpv6, 57, true, false, false},
  };
  for (const RegionPlan& plan : regions) run_region(bench, plan);
  run_mixed(bench, kIpv4, 4095, true);
  run_mixed(bench, kIpv6, 0, false);
  run_chain(bench, kIpv4, 60, false);
  run_chain(bench, kIpv4, 61, true);
  run_chain(bench, kIpv6, 62, false);
  run_chain(bench, kIpv6, 63, true);
  run_deep_chain(bench, 54);
  run_hosts(bench, 55);

  // Every transition in both families, from the shape model's view of the commands
  for (uint32_t family = 0; family < 2; ++family) {
    const std::string name = family ? "ipv6" : "ipv4";
    std::string counts;
    for (uint32_t event = 0; event < kEventCount; ++event) {
      uint64_t seen = bench.tracker().events(family, event);
      counts += std::string(event ? ", " : "") + shape_event_name(event) + " " + std::to_string(seen);
      cover(harness, seen > 0, name + " transition " + shape_event_name(event));
    }
    printf("INFO %s transitions: %s\n", name.c_str(), counts.c_str());
    cover(harness, bench.empty_roots(family) >= 6, name + " tables emptied to their root entry");
  }

  harness.stop_load();
  flush_lookups(harness);
  bench.probe_all();
  cover(harness, harness.stats.newer_version_results > 0, "a lookup that reflects a commit made during its flight");
  cover_results(harness, {kHit, kDefault, kMiss});
  settle(harness, "after node kind transitions");
}

const TestEntry kShrinkTests[] = {
    {"node_transitions", true, test_node_transitions, nullptr},
};

TestRegistration registration(kShrinkTests);

}  // namespace

}  // namespace pys
