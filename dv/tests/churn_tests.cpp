#include <algorithm>
#include <cstdio>
#include <set>

#include "route_tables.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

// The allocator section of the specification bounds the time from a commit to the last of its unlinked
// blocks on the free lists, with lookups in 74.4 percent of cycles
constexpr uint64_t kReclaimLagBound = 6500;
constexpr double kPortGroupLoad = 0.744;

// TABLES
// Prefixes clustered in allocated blocks, with a length mix close to a BGP table
std::vector<Route> clustered_table(std::mt19937_64& rng, uint32_t family, uint32_t vrf, size_t count) {
  static const uint32_t v4_lengths[] = {24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 22, 22, 23, 23, 20,
                                        21, 16, 19, 18, 17, 12, 15, 25, 26, 28, 32};
  static const uint32_t v6_lengths[] = {48, 48, 48, 48, 48, 48, 48, 48, 32, 32, 44, 40, 36, 29,
                                        47, 46, 56, 64, 64, 128, 128, 52};
  const bool v6 = family == kIpv6;
  const uint32_t block_length = v6 ? 29 : 12;
  std::vector<u128> blocks;
  for (size_t i = 0; i < count / 24 + 1; ++i) blocks.push_back(random_bits(rng) & prefix_mask(block_length));

  std::set<std::pair<u128, uint32_t>> seen;
  std::vector<Route> routes;
  while (routes.size() < count) {
    // A few blocks carry most of the routes
    size_t pick = rng() % blocks.size();
    if (rng() % 2) pick = pick % (blocks.size() / 8 + 1);
    uint32_t length = v6 ? v6_lengths[rng() % (sizeof v6_lengths / 4)] : v4_lengths[rng() % (sizeof v4_lengths / 4)];
    uint32_t shared = std::min(length, block_length + static_cast<uint32_t>(rng() % 5));
    u128 prefix = (blocks[pick] & prefix_mask(shared)) | (random_bits(rng) & ~prefix_mask(shared));
    prefix &= prefix_mask(length);
    if (!seen.insert({prefix, length}).second) continue;
    routes.push_back({family, vrf, prefix, length, static_cast<uint32_t>(1 + rng() % 0xffffe)});
  }
  return routes;
}

void load(Harness& harness, const std::vector<Route>& routes, uint32_t vrf) {
  for (size_t i = 0; i < routes.size(); ++i) {
    harness.insert(routes[i].family, vrf, routes[i].prefix, routes[i].length, routes[i].next_hop);
    harness.run_until([&harness] { return harness.commands_outstanding() + harness.beats_queued() / 3 < 6; }, 100000,
                      "commands of the load");
    if ((i + 1) % 4096 == 0)
      printf("INFO cycle %llu: %zu routes sent to vrf %u\n", static_cast<unsigned long long>(harness.cycle()), i + 1,
             vrf);
  }
  drain(harness);
}

// The model keeps only the routes the block accepted
size_t load_allowing_refusal(Harness& harness, const std::vector<Route>& routes) {
  size_t refused = 0;
  harness.allow_no_memory = true;
  harness.apply_at_completion = true;
  harness.on_completion = [&refused](const Command& command, const Completion& completion) {
    if (completion.status != kNoMemory) return;
    if (!refused)
      printf("INFO at the first no-memory (%s):%s\n", command.str().c_str(),
             full_bank_summary(Backdoor::instance()).c_str());
    ++refused;
  };
  load(harness, routes, routes.front().vrf);
  harness.on_completion = nullptr;
  harness.apply_at_completion = false;
  harness.allow_no_memory = false;
  return refused;
}

void quiet_load(Harness& harness) {
  harness.audit_each_commit = false;
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
}

// CHURN
// Random inserts and deletes that leave the starting table in place at the end. Starting routes are deleted
// and put back with their own next hop, new routes are added and taken away again.
struct Churn {
  std::vector<Route> start;
  std::vector<Route> fresh;  // candidates for new routes
  std::vector<size_t> out;   // starting routes deleted for now
  std::vector<size_t> added; // fresh routes present for now
  std::vector<bool> is_out;
  std::vector<bool> is_added;
  size_t limit = 64;
  double outward = 0.5;  // share of steps that take a starting route out or add a new one
  bool in_runs = false;   // deletes and new routes mostly follow their neighbour in prefix order
  size_t most_out = 0;
  size_t most_added = 0;

  void run(Harness& harness, uint32_t vrf, uint32_t commands, const std::function<void()>& between) {
    std::mt19937_64& rng = harness.rng;
    is_out.assign(start.size(), false);
    is_added.assign(fresh.size(), false);

    // Runs of neighbours empty and fill whole nodes, which scattered picks in a large table hardly ever do
    auto sorted = [](const std::vector<Route>& routes) {
      std::vector<size_t> order(routes.size());
      for (size_t i = 0; i < order.size(); ++i) order[i] = i;
      std::sort(order.begin(), order.end(), [&routes](size_t a, size_t b) {
        return std::make_pair(routes[a].prefix, routes[a].length) < std::make_pair(routes[b].prefix, routes[b].length);
      });
      return order;
    };
    std::vector<size_t> start_order = in_runs ? sorted(start) : std::vector<size_t>();
    std::vector<size_t> fresh_order = in_runs ? sorted(fresh) : std::vector<size_t>();
    size_t start_at = 0;
    size_t fresh_at = 0;
    auto pick = [&](const std::vector<size_t>& order, size_t& at, size_t size) {
      if (!in_runs) return static_cast<size_t>(rng() % size);
      at = rng() % 16 ? (at + 1) % size : rng() % size;
      return order[at];
    };
    uint32_t sent = 0;
    auto send = [&](const Route& route, bool insert) {
      if (insert)
        harness.insert(route.family, vrf, route.prefix, route.length, route.next_hop);
      else
        harness.remove(route.family, vrf, route.prefix, route.length);
      ++sent;
      most_out = std::max(most_out, out.size());
      most_added = std::max(most_added, added.size());
      harness.run_until([&harness] { return harness.commands_outstanding() + harness.beats_queued() / 3 < 4; },
                        100000, "churn commands");
      if (between) between();
    };
    auto take = [&rng](std::vector<size_t>& from) {
      size_t at = rng() % from.size();
      size_t value = from[at];
      from[at] = from.back();
      from.pop_back();
      return value;
    };

    while (sent + out.size() + added.size() < commands) {
      uint32_t choice = rng() % 4;
      if (outward > 0.5 && (choice & 1) && rng() % 1024 < (2 * outward - 1) * 1024) choice &= 2;
      if (choice == 0 && out.size() < limit) {
        size_t index = pick(start_order, start_at, start.size());
        if (is_out[index]) continue;
        is_out[index] = true;
        out.push_back(index);
        send(start[index], false);
      } else if (choice == 1 && !out.empty()) {
        size_t index = take(out);
        is_out[index] = false;
        send(start[index], true);
      } else if (choice == 2 && added.size() < limit && !fresh.empty()) {
        size_t index = pick(fresh_order, fresh_at, fresh.size());
        if (is_added[index]) continue;
        is_added[index] = true;
        added.push_back(index);
        send(fresh[index], true);
      } else if (choice == 3 && !added.empty()) {
        size_t index = take(added);
        is_added[index] = false;
        send(fresh[index], false);
      }
    }
    while (!out.empty()) {
      size_t index = take(out);
      is_out[index] = false;
      send(start[index], true);
    }
    while (!added.empty()) {
      size_t index = take(added);
      is_added[index] = false;
      send(fresh[index], false);
    }
    drain(harness);
    printf("INFO churn: %u commands on vrf %u, at most %zu starting routes out and %zu new routes in at once\n", sent,
           vrf, most_out, most_added);
  }
};

// Fresh routes of the same family that are not in the table
std::vector<Route> fresh_routes(std::mt19937_64& rng, const std::vector<Route>& table, size_t count) {
  std::set<std::pair<u128, uint32_t>> present;
  for (const Route& route : table) present.insert({route.prefix, route.length});
  std::vector<Route> more = clustered_table(rng, table.front().family, table.front().vrf, count + table.size() / 4);
  std::vector<Route> out;
  for (const Route& route : more)
    if (!present.count({route.prefix, route.length}) && out.size() < count) out.push_back(route);
  return out;
}

// Same table churned in one VRF and loaded fresh in another
void churn_against_fresh(Harness& harness, uint32_t family, size_t table_size, uint32_t commands) {
  start(harness);
  quiet_load(harness);
  const uint32_t churned_vrf = 100;
  const uint32_t fresh_vrf = 101;
  // IPv4 uses the BGP-like table of the density run, IPv6 a clustered table of its own
  std::vector<Route> table;
  Churn churn;
  if (family == kIpv4) {
    BgpTableMaker maker("churn-ipv4-" + std::to_string(table_size), static_cast<uint32_t>(table_size));
    table = maker.table(churned_vrf);
    for (int i = 0; i < 4096; ++i) churn.fresh.push_back(maker.another(churned_vrf));
  } else {
    table = clustered_table(harness.rng, family, churned_vrf, table_size);
    churn.fresh = fresh_routes(harness.rng, table, 4096);
  }

  load(harness, table, churned_vrf);
  churn.start = table;
  churn.run(harness, churned_vrf, commands, nullptr);
  load(harness, table, fresh_vrf);
  settle(harness, "after the churn and the fresh load");

  // Each table against the trie the specification builds, then the two against each other
  harness.check_shape("of the churned table", true, {{family, churned_vrf}});
  harness.check_shape("of the fresh table", false, {{family, fresh_vrf}});
  ShapeTotals churned = shape_totals(harness.last_audit.shape, family, churned_vrf);
  ShapeTotals fresh = shape_totals(harness.last_audit.shape, family, fresh_vrf);
  ShapeTotals expected = shape_totals(expected_shape(harness.model.routes()), family, fresh_vrf);
  printf("MEASURE churned table: %s\n", churned.str().c_str());
  printf("MEASURE fresh table:   %s\n", fresh.str().c_str());
  printf("INFO expected fresh:   %s, %u nodes in the hysteresis gap\n", expected.str().c_str(), expected.gap_nodes);

  // A gap node may stay a bitmap node after deletes, 12 units more than the list it would be when loaded fresh
  uint32_t slack = expected.gap_nodes * (node_units(kKindBitmap, family) - node_units(kKindList, family));
  bool kinds_ok = churned.kinds[kKindLeaf] == fresh.kinds[kKindLeaf] &&
                  churned.kinds[kKindList] + churned.kinds[kKindBitmap] ==
                      fresh.kinds[kKindList] + fresh.kinds[kKindBitmap] &&
                  churned.kinds[kKindBitmap] >= fresh.kinds[kKindBitmap] &&
                  churned.kinds[kKindBitmap] - fresh.kinds[kKindBitmap] <= expected.gap_nodes;
  bool units_ok = churned.node_units >= fresh.node_units && churned.node_units - fresh.node_units <= slack;
  if (!kinds_ok) harness.error("node kinds after churn differ from the fresh load beyond the hysteresis gap");
  if (!units_ok)
    harness.error("node units after churn " + std::to_string(churned.node_units) + ", fresh " +
                  std::to_string(fresh.node_units) + ", allowed difference " + std::to_string(slack));
  if (churned.result_entries != fresh.result_entries)
    harness.error("result entries after churn " + std::to_string(churned.result_entries) + ", fresh " +
                  std::to_string(fresh.result_entries));
}

void test_churn_ipv4(Harness& harness, TestContext&) { churn_against_fresh(harness, kIpv4, 3072, 2500); }
void test_churn_ipv6(Harness& harness, TestContext&) { churn_against_fresh(harness, kIpv6, 2048, 2000); }
// Full-size runs take more cycles than the harness allows a CI test
void test_churn_ipv4_full(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  churn_against_fresh(harness, kIpv4, 16384, 10000);
}

void test_churn_ipv6_full(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  churn_against_fresh(harness, kIpv6, 16384, 10000);
}

// CHURNED AGAINST FRESH
// The specification allows a churned table exactly H more bitmap nodes and H fewer lists than the same routes
// loaded fresh, where H counts the bitmap nodes of 13 to 16 entries in the churned table, and 12 H more node units.
// Leaves and result pairs must be equal.
struct FreshPlan {
  std::string name;
  uint32_t family;
  uint32_t commands;
  double lookup_load;
};

struct TableFigures {
  ShapeTotals shape;
  uint32_t gap_bitmaps = 0;
  uint64_t reachable_units = 0;
  uint64_t reachable_entries = 0;
};

// Figures of the one table in memory, by node kind and by the blocks the audit reached
TableFigures table_figures(const AuditReport& audit, uint32_t family, uint32_t vrf) {
  TableFigures figures;
  figures.shape = shape_totals(audit.shape, family, vrf);
  for (const ShapeNode& node : audit.shape)
    if (node.family == family && node.vrf == vrf && node.kind == kKindBitmap && node.entries() > kShrinkEntries &&
        node.entries() <= kListEntries)
      ++figures.gap_bitmaps;
  for (uint32_t stage = 0; stage < kStages; ++stage) figures.reachable_units += audit.bank_units[stage];
  figures.reachable_entries = audit.result_entries;
  return figures;
}

void churn_fresh(Harness& harness, const FreshPlan& plan, const std::vector<Route>& table, Churn& churn) {
  const uint32_t vrf = table.front().vrf;
  const uint32_t family = plan.family;
  printf("INFO table %s, first %zu routes: %s\n", plan.name.c_str(), table.size(), length_histogram(table).c_str());
  ShapeTracker tracker;
  track_shape(harness, tracker);

  // Load, then churn under lookups until the table is back where it started
  load(harness, table, vrf);
  settle(harness, "after the first load");
  KeyPool pool;
  for (const Route& route : table) pool.add(family, vrf, route.prefix, route.length);
  for (size_t i = 0; i < churn.fresh.size(); i += 4)
    pool.add(family, vrf, churn.fresh[i].prefix, churn.fresh[i].length);
  if (plan.lookup_load > 0)
    harness.set_load(plan.lookup_load, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  churn.start = table;
  uint64_t begin = harness.cycle();
  uint64_t before[kEventCount];
  for (uint32_t event = 0; event < kEventCount; ++event) before[event] = tracker.events(family, event);
  churn.run(harness, vrf, plan.commands, nullptr);
  harness.stop_load();
  flush_lookups(harness);
  printf("INFO churn took %llu cycles, %llu lookups checked\n", static_cast<unsigned long long>(harness.cycle() - begin),
         static_cast<unsigned long long>(harness.stats.results_checked));

  // The churn must reach the gap from both sides, or the comparison below proves little
  std::string counts;
  for (uint32_t event = 0; event < kEventCount; ++event)
    counts += std::string(event ? ", " : "") + shape_event_name(event) + " " +
              std::to_string(tracker.events(family, event) - before[event]);
  printf("INFO node kind changes in the churn: %s\n", counts.c_str());
  for (uint32_t event : {kEventGrow, kEventShrink, kEventGapKept})
    cover(harness, tracker.events(family, event) > before[event], std::string("churn event ") + shape_event_name(event));

  settle(harness, "after the churn");
  check_tracked_shape(harness, tracker, "of the churned table", {{family, vrf}});
  TableFigures churned = table_figures(harness.last_audit, family, vrf);
  uint32_t predicted = 0;
  for (const ShapeNode& node : tracker.shape())
    if (node.kind == kKindBitmap && node.entries() <= kListEntries) ++predicted;

  // The same routes after a reset, so that memory holds the fresh table alone
  start(harness);
  tracker.clear();
  load(harness, table, vrf);
  settle(harness, "after the fresh load");
  check_tracked_shape(harness, tracker, "of the fresh table", {{family, vrf}});
  TableFigures fresh = table_figures(harness.last_audit, family, vrf);

  const uint32_t held = churned.gap_bitmaps;
  const uint32_t extra_units = held * (node_units(kKindBitmap, family) - node_units(kKindList, family));
  printf("MEASURE churned table: %s, %llu units and %llu result entries reachable\n", churned.shape.str().c_str(),
         static_cast<unsigned long long>(churned.reachable_units),
         static_cast<unsigned long long>(churned.reachable_entries));
  printf("MEASURE fresh table:   %s, %llu units and %llu result entries reachable\n", fresh.shape.str().c_str(),
         static_cast<unsigned long long>(fresh.reachable_units), static_cast<unsigned long long>(fresh.reachable_entries));
  printf("MEASURE H = %u bitmap nodes of 13 to 16 entries in the churned table (shape model %u), %u nodes of 13 to 16 "
         "entries in the fresh table, bound %u extra node units\n",
         held, predicted, fresh.shape.gap_nodes, extra_units);

  // The rule, each figure on its own
  auto expect = [&harness](const std::string& what, uint64_t churned_value, uint64_t wanted) {
    if (churned_value != wanted)
      harness.error(what + " of the churned table is " + std::to_string(churned_value) + ", the rule gives " +
                    std::to_string(wanted));
  };
  expect("leaf count", churned.shape.kinds[kKindLeaf], fresh.shape.kinds[kKindLeaf]);
  expect("bitmap node count", churned.shape.kinds[kKindBitmap], fresh.shape.kinds[kKindBitmap] + held);
  expect("list count", churned.shape.kinds[kKindList] + held, fresh.shape.kinds[kKindList]);
  expect("node units by shape", churned.shape.node_units, fresh.shape.node_units + extra_units);
  expect("result entries by shape", churned.shape.result_entries, fresh.shape.result_entries);
  expect("reachable node units", churned.reachable_units, fresh.reachable_units + extra_units);
  expect("reachable result entries", churned.reachable_entries, fresh.reachable_entries);
  expect("H", held, predicted);
  harness.on_completion = nullptr;
}

// IPv4 takes the BGP-like table of the density run, or its first routes in load order
void churn_fresh_ipv4(Harness& harness, uint32_t routes, uint32_t commands) {
  start(harness);
  quiet_load(harness);
  BgpTableMaker maker("bgp-ipv4-16k", 16384);
  std::vector<Route> table = maker.table(130);
  table.resize(std::min<size_t>(routes, table.size()));
  Churn churn;
  for (int i = 0; i < 4096; ++i) churn.fresh.push_back(maker.another(130));
  churn.limit = 2048;
  churn.outward = 0.7;
  churn.in_runs = true;
  churn_fresh(harness, {"bgp-ipv4-16k", kIpv4, commands, 0.25}, table, churn);
}

// IPv6 takes the same table moved below 2001:db8::/32, so that its levels 4 to 7 hold the nodes of IPv4 levels
// 0 to 3 with 4-unit leaves
Route below_documentation_prefix(const Route& route) {
  const u128 base = static_cast<u128>(0x20010db8u) << 96;
  return {kIpv6, route.vrf, base | (route.prefix >> 32), route.length + 32, route.next_hop};
}

void churn_fresh_ipv6(Harness& harness, uint32_t routes, uint32_t commands) {
  start(harness);
  quiet_load(harness);
  BgpTableMaker maker("bgp-ipv4-16k", 16384);
  std::vector<Route> table;
  for (const Route& route : maker.table(130)) table.push_back(below_documentation_prefix(route));
  table.resize(std::min<size_t>(routes, table.size()));
  Churn churn;
  for (int i = 0; i < 4096; ++i) churn.fresh.push_back(below_documentation_prefix(maker.another(130)));
  churn.limit = 2048;
  churn.outward = 0.7;
  churn.in_runs = true;
  churn_fresh(harness, {"bgp-ipv4-16k below 2001:db8::/32", kIpv6, commands, 0.25}, table, churn);
}

// CI runs a quarter of each table and of the churn, the full sizes run under make capacity
void test_churn_fresh_ipv4(Harness& harness, TestContext&) { churn_fresh_ipv4(harness, 4096, 2500); }
void test_churn_fresh_ipv6(Harness& harness, TestContext&) { churn_fresh_ipv6(harness, 4096, 2500); }

void test_churn_fresh_ipv4_full(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  churn_fresh_ipv4(harness, 16384, 10000);
}

void test_churn_fresh_ipv6_full(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  churn_fresh_ipv6(harness, 16384, 10000);
}

// FULL BANK CHURN
// Pairs of /24s in 34 /17 regions of each /9 block with a first octet of 20 to 127. Every /9 is a level-1
// bitmap node with small quarter arrays of lists, and those take the earliest bank with headroom. Loaded one
// region after another, the blocks fill that bank to about 90 percent before the last ones open their arrays
// in the next bank.
constexpr uint32_t kBlockRegions = 34;

std::vector<Route> bank_group_table(std::mt19937_64& rng, uint32_t vrf, uint32_t first_region, uint32_t last_region) {
  std::vector<Route> routes;
  for (uint32_t block = 40; block < 256; ++block) {
    std::mt19937_64 pick(block);
    std::vector<uint32_t> regions(256);
    for (uint32_t i = 0; i < 256; ++i) regions[i] = i;
    std::shuffle(regions.begin(), regions.end(), pick);
    for (uint32_t i = first_region; i < last_region; ++i) {
      // A /17 region is the low seven bits of the second octet and the top bit of the third
      uint32_t second = ((block & 1) << 7) | (regions[i] >> 1);
      uint32_t third_top = (regions[i] & 1) << 7;
      for (uint32_t member = 0; member < 2; ++member) {
        uint32_t third = third_top | (member << 6) | static_cast<uint32_t>(rng() % 64);
        uint32_t word = ((block >> 1) << 24) | (second << 16) | (third << 8);
        routes.push_back({kIpv4, vrf, static_cast<u128>(word) << 96, 24, static_cast<uint32_t>(1 + rng() % 0xffffe)});
      }
    }
  }
  return routes;
}

void churn_bank_full(Harness& harness, uint32_t regions, double fill_wanted, uint32_t commands) {
  start(harness);
  quiet_load(harness);
  const uint32_t vrf = 110;
  std::vector<Route> table = bank_group_table(harness.rng, vrf, 0, regions);
  size_t refused = load_allowing_refusal(harness, table);
  if (refused) harness.error(std::to_string(refused) + " of " + std::to_string(table.size()) + " routes refused in the load");
  table = harness.model.routes();
  settle(harness, "after loading the table");

  // The fullest bank is the one this test is about
  uint32_t bank = 0;
  for (uint32_t stage = 1; stage < kStages; ++stage)
    if (harness.last_audit.bank_units[stage] > harness.last_audit.bank_units[bank]) bank = stage;
  double fill = 100.0 * harness.last_audit.bank_units[bank] / kBankUnits;
  printf("MEASURE %zu routes, bank %u holds %u units (%.1f percent)\n", table.size(), bank,
         harness.last_audit.bank_units[bank], fill);
  cover(harness, fill >= fill_wanted, "a bank filled to " + std::to_string(static_cast<int>(fill_wanted)) + " percent");
  const Backdoor& backdoor = Backdoor::instance();
  std::vector<uint32_t> free_before;
  for (uint32_t memory = 0; memory <= kResultMemory; ++memory) free_before.push_back(backdoor.free_units(memory));

  // Third /24s in the loaded regions, and pairs in the empty blocks
  std::set<std::pair<u128, uint32_t>> present;
  for (const Route& route : table) present.insert({route.prefix, route.length});
  Churn churn;
  churn.start = table;
  for (const Route& route : table) {
    Route third = route;
    third.prefix ^= static_cast<u128>(0x20) << 104;
    if (!present.count({third.prefix, third.length}) && harness.rng() % 4 == 0) churn.fresh.push_back(third);
  }
  for (const Route& route : bank_group_table(harness.rng, vrf, regions, regions + 4))
    churn.fresh.push_back(route);
  std::shuffle(churn.fresh.begin(), churn.fresh.end(), harness.rng);

  KeyPool pool;
  for (const Route& route : table) pool.add(kIpv4, vrf, route.prefix, route.length);
  harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  harness.set_completion_ready(0.9);
  uint64_t polls = 0;
  auto between = [&]() {
    if (++polls % 8) return;
    uint64_t held = 0;
    for (uint32_t stage = 0; stage < kStages; ++stage) held += backdoor.held_units(stage) - backdoor.ready_units(stage);
    harness.stats.max_units_held = std::max(harness.stats.max_units_held, held);
  };
  // The model cannot follow a refused command that later commands were already applied over
  harness.on_completion = [&harness](const Command& command, const Completion& completion) {
    if (completion.status == kNoMemory) harness.fatal("churn command " + command.str() + " completed with no-memory");
  };
  uint64_t refused_before = harness.stats.status_count[kNoMemory];
  uint64_t begin = harness.cycle();
  churn.run(harness, vrf, commands, between);
  harness.on_completion = nullptr;
  uint64_t spent = harness.cycle() - begin;
  harness.stop_load();
  printf("MEASURE %u commands in %llu cycles, %.1f cycles each, bank units held outside ready blocks at most %llu\n",
         commands, static_cast<unsigned long long>(spent), static_cast<double>(spent) / commands,
         static_cast<unsigned long long>(harness.stats.max_units_held));
  if (harness.stats.status_count[kNoMemory] != refused_before)
    harness.error("a churn command completed with no-memory");

  // Groups may move between banks in the churn, so the node banks are compared in total
  settle(harness, "after the churn");
  uint64_t banks_before = 0, banks_now = 0;
  std::string shifts;
  for (uint32_t stage = 0; stage < kStages; ++stage) {
    uint32_t now = backdoor.free_units(stage);
    banks_before += free_before[stage];
    banks_now += now;
    if (now != free_before[stage])
      shifts += " bank " + std::to_string(stage) + " " + std::to_string(free_before[stage]) + " to " + std::to_string(now);
  }
  if (!shifts.empty()) printf("INFO free units moved between banks in the churn:%s\n", shifts.c_str());
  if (banks_now != banks_before)
    harness.error("the node banks have " + std::to_string(banks_now) + " free units, " + std::to_string(banks_before) +
                  " before the churn");
  uint32_t results_now = backdoor.free_units(kResultMemory);
  if (results_now != free_before[kResultMemory])
    harness.error("result memory has " + std::to_string(results_now) + " free, " +
                  std::to_string(free_before[kResultMemory]) + " before the churn");
}

// 34 regions a block fill the bank to about 90 percent. At 22 the bank stays near 60 percent, where the load
// itself is not refused, so that the churn runs even when the fuller bank refuses.
void test_churn_bank_full(Harness& harness, TestContext&) { churn_bank_full(harness, kBlockRegions, 85, 3000); }
void test_churn_bank_busy(Harness& harness, TestContext&) { churn_bank_full(harness, 22, 55, 3000); }

void test_churn_bank_full_long(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  churn_bank_full(harness, kBlockRegions, 85, 20000);
}

// RECLAMATION LAG
void test_reclaim_lag(Harness& harness, TestContext&) {
  start(harness);
  quiet_load(harness);
  std::vector<Route> tables[4];
  KeyPool pool;
  for (uint32_t vrf = 0; vrf < 4; ++vrf) {
    tables[vrf] = clustered_table(harness.rng, vrf % 2 ? kIpv6 : kIpv4, 120 + vrf, 300);
    load(harness, tables[vrf], 120 + vrf);
    for (const Route& route : tables[vrf]) pool.add(route.family, route.vrf, route.prefix, route.length);
  }
  settle(harness, "after loading four tables");

  harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  harness.start_lag_tracking(kReclaimLagBound);
  for (uint32_t vrf = 0; vrf < 4; ++vrf) {
    Churn churn;
    churn.start = tables[vrf];
    churn.fresh = fresh_routes(harness.rng, tables[vrf], 512);
    churn.limit = 24;
    churn.run(harness, 120 + vrf, 500, nullptr);
  }
  harness.run_until([&harness] { return harness.lag_idle(); }, 4 * kReclaimLagBound, "unlinked blocks to be freed");
  harness.stop_lag_tracking();
  harness.stop_load();
  const Stats& stats = harness.stats;
  printf("MEASURE reclamation lag: %llu blocks, at most %llu cycles (bound %llu), %llu taken again before a poll, "
         "bank units unlinked and not free at most %llu, held outside ready blocks at most %llu\n",
         static_cast<unsigned long long>(stats.lag_blocks), static_cast<unsigned long long>(stats.max_lag),
         static_cast<unsigned long long>(kReclaimLagBound), static_cast<unsigned long long>(stats.lag_reused),
         static_cast<unsigned long long>(stats.max_units_pending),
         static_cast<unsigned long long>(stats.max_units_held));
  cover(harness, stats.lag_blocks > 1000, "more than 1,000 unlinked blocks followed to the free lists");
  settle(harness, "after the lag run");
}

const TestEntry kChurnTests[] = {
    {"churn_ipv4", true, test_churn_ipv4, nullptr},
    {"churn_ipv6", true, test_churn_ipv6, nullptr},
    {"churn_ipv4_full", true, test_churn_ipv4_full, nullptr},
    {"churn_ipv6_full", true, test_churn_ipv6_full, nullptr},
    {"churn_fresh_ipv4", true, test_churn_fresh_ipv4, nullptr},
    {"churn_fresh_ipv6", true, test_churn_fresh_ipv6, nullptr},
    {"churn_fresh_ipv4_full", true, test_churn_fresh_ipv4_full, nullptr},
    {"churn_fresh_ipv6_full", true, test_churn_fresh_ipv6_full, nullptr},
    {"churn_bank_full", true, test_churn_bank_full, nullptr},
    {"churn_bank_busy", true, test_churn_bank_busy, nullptr},
    {"churn_bank_full_long", true, test_churn_bank_full_long, nullptr},
    {"reclaim_lag", true, test_reclaim_lag, nullptr},
};

TestRegistration registration(kChurnTests);

}  // namespace

}  // namespace pys
