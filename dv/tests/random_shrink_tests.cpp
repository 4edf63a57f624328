#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr uint32_t kCommands = 1600;
constexpr uint32_t kShapeCheckEvery = 100;  // commands between node kind checks, which need a drained port
constexpr uint32_t kCandidates = 14;        // internal prefixes and child slots offered to each region
constexpr uint64_t kMinShrinks = 20;        // bitmap-to-list changes each family must see

// REGIONS
// One node of a table that the test grows past the list size and deletes back below the shrink threshold.
// A nested region sits below one child slot of its parent region, which leaves that slot out of the parent's
// own candidates.
struct RegionPlan {
  uint32_t family;
  uint32_t vrf;
  uint32_t level;
  const char* base;  // any address inside the node's path
  int parent;        // index of the enclosing region, or -1
  uint32_t slot;     // child index in the parent region
};

struct Region {
  uint32_t family = kIpv4;
  uint32_t vrf = 0;
  uint32_t level = 0;
  u128 path = 0;
  std::vector<Route> prefixes;  // internal to the node
  std::vector<Route> children;  // two routes per slot, so that a slot can hold a leaf or a list
  bool growing = true;
  uint32_t target = 0;
  uint32_t path_length() const { return 8 * level + 1; }
};

uint32_t last_level(uint32_t family) { return family == kIpv6 ? 15 : 3; }

// Routes the test has sent, by table, so that the next command is chosen from the state after every queued one
class SentRoutes {
 public:
  bool has(const Route& route) const { return tables_.count(key(route)) && tables_.at(key(route)).count(id(route)); }
  void add(const Route& route) { tables_[key(route)].insert(id(route)); }
  void remove(const Route& route) {
    auto table = tables_.find(key(route));
    if (table != tables_.end()) table->second.erase(id(route));
  }

  // Prefixes and distinct child indices below a node's path, as the specification counts entries
  uint32_t entries(const Region& region) const {
    auto table = tables_.find({region.family, region.vrf});
    if (table == tables_.end()) return 0;
    const u128 mask = prefix_mask(region.path_length());
    uint32_t prefixes = 0;
    std::set<uint32_t> indices;
    for (const auto& route : table->second) {
      if (route.second < region.path_length() || (route.first & mask) != region.path) continue;
      if (route.second <= 8 * region.level + 8 || region.level == last_level(region.family))
        ++prefixes;
      else
        indices.insert(static_cast<uint32_t>(route.first >> (119 - 8 * region.level)) & 0xff);
    }
    return prefixes + static_cast<uint32_t>(indices.size());
  }

 private:
  static std::pair<uint32_t, uint32_t> key(const Route& route) { return {route.family, route.vrf}; }
  static std::pair<u128, uint32_t> id(const Route& route) { return {route.prefix, route.length}; }
  std::map<std::pair<uint32_t, uint32_t>, std::set<std::pair<u128, uint32_t>>> tables_;
};

Region make_region(Harness& harness, const RegionPlan& plan, const std::vector<Region>& regions,
                   const std::set<uint32_t>& nested_slots) {
  std::mt19937_64& rng = harness.rng;
  Region region;
  region.family = plan.family;
  region.vrf = plan.vrf;
  region.level = plan.level;
  const uint32_t width = family_width(plan.family);
  const uint32_t depth = 8 * plan.level;
  if (plan.parent >= 0) {
    const Region& parent = regions[plan.parent];
    region.path = parent.path | (static_cast<u128>(plan.slot) << (119 - 8 * parent.level));
  } else {
    region.path = address(harness, plan.family, plan.base) & prefix_mask(region.path_length());
  }

  // Internal prefixes at distinct positions, twice as many where the node can hold no children
  const bool last = plan.level == last_level(plan.family);
  const uint32_t prefix_count = last ? 2 * kCandidates : kCandidates;
  std::set<std::pair<uint32_t, uint32_t>> positions;
  while (positions.size() < prefix_count) {
    uint32_t relative = static_cast<uint32_t>(rng() % 8);
    positions.insert({relative, static_cast<uint32_t>(rng() % (1u << relative))});
  }
  for (const auto& position : positions) {
    u128 prefix = region.path | (static_cast<u128>(position.second) << (127 - depth - position.first));
    region.prefixes.push_back({plan.family, plan.vrf, prefix, region.path_length() + position.first, 0});
  }
  if (last) return region;

  // Child slots, each with a route internal to the child and a second one that turns the child into a list
  std::set<uint32_t> slots;
  while (slots.size() < kCandidates) {
    uint32_t slot = static_cast<uint32_t>(rng() & 0xff);
    if (!nested_slots.count(slot)) slots.insert(slot);
  }
  for (uint32_t slot : slots) {
    u128 child = region.path | (static_cast<u128>(slot) << (119 - depth));
    Route inner{plan.family, plan.vrf, (child | (random_bits(rng) & ~prefix_mask(depth + 9))) & prefix_mask(depth + 16),
                depth + 16, 0};
    uint32_t deep = std::min(width, depth + 17 + static_cast<uint32_t>(rng() % 16));
    Route second{plan.family, plan.vrf, (child | (random_bits(rng) & ~prefix_mask(depth + 9))) & prefix_mask(deep),
                 deep, 0};
    if (second.prefix == inner.prefix && second.length == inner.length) second.prefix ^= static_cast<u128>(1) << (128 - deep);
    region.children.push_back(inner);
    region.children.push_back(second);
  }
  return region;
}

// SHRINK BENCH
class ShrinkBench {
 public:
  ShrinkBench(Harness& harness, std::vector<Region>& regions) : harness_(harness), regions_(regions) {
    track_shape(harness_, tracker_);
    for (const Region& region : regions_) {
      for (const Route& route : region.prefixes) pool_.add(route.family, route.vrf, route.prefix, route.length);
      for (const Route& route : region.children) pool_.add(route.family, route.vrf, route.prefix, route.length);
    }
  }

  ~ShrinkBench() {
    harness_.stop_load();
    harness_.on_completion = nullptr;
  }

  void load(double rate, LoadShape shape) {
    harness_.set_load(rate, shape, [this](std::mt19937_64& rng) { return pool_.pick(rng); });
  }

  void insert(const Route& route) {
    harness_.insert(route.family, route.vrf, route.prefix, route.length, harness_.rng() & 0xfffff);
    sent_.add(route);
  }

  void remove(const Route& route) {
    harness_.remove(route.family, route.vrf, route.prefix, route.length);
    sent_.remove(route);
  }

  // One command for a region, chosen from the state after every command already queued
  void step(Region& region) {
    std::mt19937_64& rng = harness_.rng;
    std::vector<const Route*> present, absent;
    for (const Route& route : region.prefixes) (sent_.has(route) ? present : absent).push_back(&route);
    for (size_t i = 0; i < region.children.size(); i += 2) {
      const Route& inner = region.children[i];
      const Route& second = region.children[i + 1];
      (sent_.has(inner) ? present : absent).push_back(&inner);
      if (sent_.has(second))
        present.push_back(&second);
      else if (sent_.has(inner) && rng() % 4 == 0)
        absent.push_back(&second);
    }

    // A nested region keeps one slot of its parent, so the parent may not reach zero entries by itself
    const uint32_t entries = sent_.entries(region);
    if (region.growing && entries >= region.target) {
      region.growing = false;
      uint32_t pick = static_cast<uint32_t>(rng() % 20);
      region.target = pick < 16 ? 10 + static_cast<uint32_t>(rng() % 3) : pick < 19 ? 2 + static_cast<uint32_t>(rng() % 8) : 0;
    } else if (!region.growing && (entries <= region.target || present.empty())) {
      region.growing = true;
      region.target = kListEntries + 1 + static_cast<uint32_t>(rng() % 3);
      ++cycles_;
    }

    uint32_t choice = static_cast<uint32_t>(rng() % 100);
    bool add = region.growing ? choice < 80 : choice >= 80 && choice < 88;
    if (choice >= 88 && choice < 96 && !present.empty()) {
      insert(*present[rng() % present.size()]);
    } else if (choice >= 96 && !absent.empty()) {
      const Route& route = *absent[rng() % absent.size()];
      harness_.remove(route.family, route.vrf, route.prefix, route.length);
    } else if ((add || present.empty()) && !absent.empty()) {
      insert(*absent[rng() % absent.size()]);
    } else if (!present.empty()) {
      remove(*present[rng() % present.size()]);
    }
  }

  Harness& harness() { return harness_; }
  const ShapeTracker& tracker() const { return tracker_; }
  const KeyPool& pool() const { return pool_; }
  uint32_t cycles() const { return cycles_; }

 private:
  Harness& harness_;
  std::vector<Region>& regions_;
  ShapeTracker tracker_;
  KeyPool pool_;
  SentRoutes sent_;
  uint32_t cycles_ = 0;  // regions taken below their shrink target and grown again
};

// TEST
void test_random_shrink(Harness& harness, TestContext&) {
  start(harness);
  harness.audit_each_commit = true;
  harness.reclaim_check = true;
  std::mt19937_64& rng = harness.rng;
  const uint32_t spare_vrfs[] = {1 + static_cast<uint32_t>(rng() % 4000), 1 + static_cast<uint32_t>(rng() % 4000)};

  // Level 0 under the root entry, deeper under a chain or under a parent region, and the last level of each
  // family, where a node holds prefixes only
  const RegionPlan plans[] = {
      {kIpv4, 0, 0, "0.0.0.0", -1, 0},
      {kIpv4, 0, 1, "200.0.0.0", -1, 0},
      {kIpv4, 0, 2, "", 1, 77},
      {kIpv4, 4095, 2, "10.1.0.0", -1, 0},
      {kIpv4, spare_vrfs[0], 3, "192.0.2.0", -1, 0},
      {kIpv6, 0, 0, "::", -1, 0},
      {kIpv6, 4095, 4, "2001:db8::", -1, 0},
      {kIpv6, 4095, 5, "", 6, 9},
      {kIpv6, spare_vrfs[1], 14, "2001:db8:1:2:3:4:5:600", -1, 0},
      {kIpv6, spare_vrfs[1], 15, "2001:db8:9:8:7:6:5:400", -1, 0},
  };
  std::vector<Region> regions;
  for (int index = 0; index < static_cast<int>(sizeof plans / sizeof plans[0]); ++index) {
    std::set<uint32_t> nested_slots;
    for (const RegionPlan& plan : plans)
      if (plan.parent == index) nested_slots.insert(plan.slot);
    regions.push_back(make_region(harness, plans[index], regions, nested_slots));
  }
  for (Region& region : regions) region.target = kListEntries + 1 + static_cast<uint32_t>(rng() % 3);

  ShrinkBench bench(harness, regions);

  // Neighbours above some regions, so that a shrink anchors at a parent with other entries, and /0 routes
  bench.insert({kIpv4, 0, address(harness, kIpv4, "201.0.0.0"), 8, 0});
  bench.insert({kIpv4, 4095, 0, 0, 0});
  bench.insert({kIpv4, 4095, address(harness, kIpv4, "10.2.0.0"), 16, 0});
  bench.insert({kIpv6, 4095, address(harness, kIpv6, "2001:db9::"), 32, 0});
  bench.insert({kIpv6, spare_vrfs[1], 0, 0, 0});

  static const double rates[] = {0.744, 0.9, 1.0, 0.744};
  static const LoadShape shapes[] = {LoadShape::kEven, LoadShape::kRandom, LoadShape::kEven, LoadShape::kBursts};
  bench.load(rates[0], shapes[0]);
  uint32_t phase = 0;
  uint64_t phase_end = harness.cycle() + 3000;
  uint32_t sent = 0;
  uint32_t shape_checks = 0;
  while (sent < kCommands) {
    if (harness.cycle() >= phase_end) {
      phase = (phase + 1) % 4;
      bench.load(rates[phase], shapes[phase]);
      harness.set_completion_ready(phase == 1 ? 0.3 : 0.9);
      phase_end = harness.cycle() + 3000;
    }
    if (harness.commands_outstanding() + harness.beats_queued() / 2 < 6) {
      bench.step(regions[rng() % regions.size()]);
      ++sent;
      if (sent % kShapeCheckEvery == 0) {
        drain(harness);
        check_tracked_shape(harness, bench.tracker(), "after " + std::to_string(sent) + " commands", {});
        ++shape_checks;
      }
    }
    harness.tick();
  }
  bench.load(0.744, LoadShape::kEven);
  harness.set_completion_ready(0.9);
  drain(harness);
  check_tracked_shape(harness, bench.tracker(), "at the end of the commands", {});
  ++shape_checks;

  // Every candidate probed with the load off
  harness.stop_load();
  flush_lookups(harness);
  for (const Route& route : bench.pool().prefixes) probe(harness, route.family, route.vrf, route.prefix, route.length);
  flush_lookups(harness);

  const Stats& stats = harness.stats;
  uint64_t commits = stats.status_count[kInserted] + stats.status_count[kReplaced] + stats.status_count[kDeleted];
  uint64_t audits = stats.audits - shape_checks;
  settle(harness, "at the end of shrink traffic");
  if (audits < commits)
    harness.error(std::to_string(audits) + " audits for " + std::to_string(commits) + " commits");

  for (uint32_t family = 0; family < 2; ++family) {
    const std::string name = family ? "ipv6" : "ipv4";
    std::string counts;
    for (uint32_t event = 0; event < kEventCount; ++event)
      counts += std::string(event ? ", " : "") + shape_event_name(event) + " " +
                std::to_string(bench.tracker().events(family, event));
    printf("INFO %s node kind changes by the shape model: %s\n", name.c_str(), counts.c_str());
    uint64_t shrinks = bench.tracker().events(family, kEventShrink);
    cover(harness, shrinks >= kMinShrinks,
          name + " bitmap-to-list changes: " + std::to_string(shrinks) + " of at least " + std::to_string(kMinShrinks));
    cover(harness, bench.tracker().events(family, kEventGapKept) > 0, name + " a bitmap node kept in the gap");
    cover(harness, bench.tracker().events(family, kEventCollapse) > 0, name + " a list collapsed into a leaf");
  }
  printf("INFO %u commands, %llu commits, %llu audits, %u region cycles, %llu lookups saw a commit landing in flight\n",
         sent, static_cast<unsigned long long>(commits), static_cast<unsigned long long>(audits), bench.cycles(),
         static_cast<unsigned long long>(stats.newer_version_results));
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound});
  cover_results(harness, {kHit, kDefault, kMiss});
  cover(harness, stats.newer_version_results > 0, "a lookup that reflects a commit made during its flight");
}

const TestEntry kRandomShrinkTests[] = {
    {"random_shrink", true, test_random_shrink, nullptr},
};

TestRegistration registration(kRandomShrinkTests);

}  // namespace

}  // namespace pys
