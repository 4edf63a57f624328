#include <algorithm>
#include <cstdio>
#include <set>

#include "capacity_report.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr double kBytesPerUnit = 8.0;
constexpr double kBytesPerResult = 2.5;  // one 20-bit next hop
constexpr double kDensityTarget = 16.0;
constexpr uint64_t kCapacityCycles = 400000000;  // full-size runs go past the harness limit for CI tests

void quiet_commands(Harness& harness) {
  harness.audit_each_commit = false;
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
}

// Keeps a few commands in flight, so that a long load runs at the rate of the engine
void send_paced(Harness& harness, const Route& route, uint32_t depth = 6) {
  harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
  harness.run_until([&] { return harness.commands_outstanding() + harness.beats_queued() / 3 < depth; }, 200000,
                    "commands in flight to complete");
}

// Loads every route and keeps the ones the block refused. The model then holds exactly the accepted routes.
struct FillResult {
  size_t sent = 0;
  size_t refused = 0;
  size_t first_refused = 0;  // 1-based command number of the first no-memory, zero when none
};

FillResult fill(Harness& harness, const std::vector<Route>& routes) {
  FillResult result;
  harness.allow_no_memory = true;
  harness.apply_at_completion = true;
  size_t completed = 0;
  harness.on_completion = [&](const Command& command, const Completion& completion) {
    ++completed;
    if (completion.status != kNoMemory) return;
    if (!result.refused) {
      result.first_refused = completed;
      printf("INFO at the first no-memory (%s):%s\n", command.str().c_str(),
             full_bank_summary(Backdoor::instance()).c_str());
    }
    ++result.refused;
  };
  for (const Route& route : routes) {
    send_paced(harness, route);
    if (++result.sent % 8192 == 0)
      printf("INFO cycle %llu: %zu inserts sent, %zu refused\n", static_cast<unsigned long long>(harness.cycle()),
             result.sent, result.refused);
  }
  drain(harness);
  harness.on_completion = nullptr;
  harness.apply_at_completion = false;
  harness.allow_no_memory = false;
  return result;
}

void print_banks(Harness& harness, const std::string& what) {
  std::string usage;
  for (uint32_t stage = 0; stage < kStages; ++stage) usage += " " + std::to_string(harness.last_audit.bank_units[stage]);
  printf("INFO %s, reachable units per bank:%s\n", what.c_str(), usage.c_str());
}

// CASE 1, IPV6 HOST PAIRS BELOW /64S
// Pair i sits in its own /64 and holds ::1/128 and ::2/128, which first differ at bit 126
std::vector<Route> host_pairs(uint32_t vrf, uint32_t pairs) {
  std::vector<Route> routes;
  for (uint32_t i = 0; i < pairs; ++i) {
    u128 region = (static_cast<u128>(0x20010db8u) << 96) | (static_cast<u128>(2 * i) << 64);
    routes.push_back({kIpv6, vrf, region | 1, 128, 2 * i + 1});
    routes.push_back({kIpv6, vrf, region | 2, 128, 2 * i + 2});
  }
  return routes;
}

constexpr uint32_t kFullPairs = 32768;
constexpr uint32_t kDeepLevel = 8;          // levels 8 to 15 lie below the /64
constexpr uint32_t kDeepFirstStage = 8;     // a level-8 node sits in stage 8 or later
constexpr uint32_t kDeepBanks = kStages - kDeepFirstStage;

void test_review_ipv6_pairs(Harness& harness, TestContext&) {
  start(harness);
  quiet_commands(harness);
  const uint32_t vrf = 130;
  const uint32_t pairs = 1024;
  std::vector<Route> routes = host_pairs(vrf, pairs);
  for (const Route& route : routes) send_paced(harness, route);
  drain(harness);
  settle(harness, "after the host pairs");
  harness.check_shape("of the host pairs", false, {{kIpv6, vrf}});

  // Units on the levels below the /64, measured, then taken to 32,768 pairs
  uint64_t deep_units = 0, all_units = 0;
  for (const ShapeNode& node : harness.last_audit.shape) {
    if (node.family != kIpv6 || node.vrf != vrf) continue;
    uint32_t units = node_units(node.kind, node.family);
    all_units += units;
    if (node.level >= kDeepLevel) deep_units += units;
  }
  double deep_per_pair = static_cast<double>(deep_units) / pairs;
  double projected_deep = deep_per_pair * kFullPairs;
  double deep_capacity = static_cast<double>(kDeepBanks) * kBankUnits;
  double projected_pairs = deep_capacity / deep_per_pair;
  printf("MEASURE %u pairs: %llu units on levels 8 to 15 (%.1f per pair, %.0f bytes), %llu units in all\n", pairs,
         static_cast<unsigned long long>(deep_units), deep_per_pair, deep_per_pair * kBytesPerUnit,
         static_cast<unsigned long long>(all_units));
  printf("MEASURE projected for %u pairs: %.1f per pair x %u = %.0f units on levels 8 to 15, against %u banks x %u = "
         "%.0f units in stages 8 to 19, enough for %.0f pairs (%.0f routes)\n",
         kFullPairs, deep_per_pair, kFullPairs, projected_deep, kDeepBanks, kBankUnits, deep_capacity,
         projected_pairs, 2 * projected_pairs);
  if (projected_deep > deep_capacity)
    harness.error("64K IPv6 routes as /128 pairs below /64s do not fit: levels 8 to 15 would need " +
                  std::to_string(static_cast<uint64_t>(projected_deep)) + " units of the " +
                  std::to_string(static_cast<uint64_t>(deep_capacity)) + " in stages 8 to 19");
}

void test_capacity_ipv6_pairs(Harness& harness, TestContext&) {
  harness.cycle_limit = kCapacityCycles;
  start(harness);
  quiet_commands(harness);
  FillResult result = fill(harness, host_pairs(131, kFullPairs));
  settle(harness, "after the full host pair load");
  print_banks(harness, "after the full host pair load");
  printf("MEASURE %zu routes sent, %zu held, %zu refused, first no-memory at command %zu\n", result.sent,
         harness.model.route_count(), result.refused, result.first_refused);
  if (result.refused) harness.error("the block holds only " + std::to_string(harness.model.route_count()) +
                                    " of 65,536 IPv6 routes");
}

// CASE 2, A LARGE IPV4 TABLE AFTER SMALL EARLY TABLES
// Four /24s in each /17 region of the given /9 blocks below 0.0.0.0/1, in random order
std::vector<Route> quad_table(std::mt19937_64& rng, uint32_t vrf, uint32_t blocks) {
  std::vector<Route> routes;
  for (uint32_t block = 0; block < blocks; ++block) {
    for (uint32_t region = 0; region < 256; ++region) {
      uint32_t word = (block << 23) | (region << 15);
      for (uint32_t member = 0; member < 4; ++member) {
        uint32_t third_low = member * 32 + static_cast<uint32_t>(rng() % 32);
        routes.push_back({kIpv4, vrf, static_cast<u128>(word | (third_low << 8)) << 96, 24,
                          static_cast<uint32_t>(1 + rng() % 0xffffe)});
      }
    }
  }
  std::shuffle(routes.begin(), routes.end(), rng);
  return routes;
}

constexpr uint32_t kFullBlocks = 128;  // 32,768 /17 regions, 131,072 routes

void early_tables(Harness& harness) {
  for (uint32_t vrf = 140; vrf < 143; ++vrf) prefill_early_banks(harness, vrf);
  harness.insert(kIpv4, 143, address(harness, kIpv4, "10.0.0.0"), 8, 1);
  harness.insert(kIpv4, 143, address(harness, kIpv4, "10.1.2.0"), 24, 2);
  drain(harness);
}

void test_review_early_bank(Harness& harness, TestContext&) {
  start(harness);
  early_tables(harness);
  settle(harness, "after the small early tables");
  std::vector<uint32_t> before(harness.last_audit.bank_units, harness.last_audit.bank_units + kStages);
  print_banks(harness, "after the small early tables");

  quiet_commands(harness);
  const uint32_t blocks = 8;
  const uint32_t vrf = 144;
  std::vector<Route> routes = quad_table(harness.rng, vrf, blocks);
  for (const Route& route : routes) send_paced(harness, route);
  drain(harness);
  settle(harness, "after the quad table");
  print_banks(harness, "after the quad table");
  uint32_t root = static_cast<uint32_t>(Backdoor::instance().root_entry(vrf) >> 21) & 0x3fffff;
  printf("INFO level-0 node of vrf %u in stage %u\n", vrf, (root >> 15) & 31);

  // Groups may move within their windows, so the table's units are projected per level and held against every
  // run of banks that a set of levels is confined to. The nodes of a level lie in the narrowest window that the
  // internal groups of the level above have in memory (node stage + 1 to the lower of the level limit and the
  // smallest child stage - 1), leaves lie in banks l to 19, and every bank keeps its reserve block.
  const double scale = static_cast<double>(kFullBlocks) / blocks;
  double level_units[2][16] = {};  // nodes, leaves
  for (const ShapeNode& node : harness.last_audit.shape) {
    if (node.family != kIpv4 || node.vrf != vrf || node.level >= 16) continue;
    level_units[node.kind == 1][node.level] += node_units(node.kind, kIpv4) * scale;
  }
  uint32_t window_low[16], window_high[16];
  for (uint32_t level = 0; level < 16; ++level) {
    window_low[level] = level;
    window_high[level] = std::min<uint32_t>(kStages - 1, 16 + level);
  }
  for (const GroupPlace& place : group_places(Backdoor::instance(), kIpv4, vrf, 15)) {
    if (!place.internals) continue;
    uint32_t level = place.level + 1;
    uint32_t low = place.stage + 1;
    uint32_t high = std::min(window_high[level], place.lowest_child_stage - 1);
    if (high - std::min(high, low) < window_high[level] - std::min(window_high[level], window_low[level])) {
      window_low[level] = low;
      window_high[level] = high;
    }
  }
  for (uint32_t level = 1; level < 4; ++level)
    printf("INFO level-%u nodes of vrf %u confined to banks %u to %u\n", level, vrf, window_low[level],
           window_high[level]);
  const double usable = kBankUnits - 1024.0;
  double worst_margin = kBankUnits * static_cast<double>(kStages);
  uint32_t worst_first = 0, worst_last = 0;
  double worst_units = 0;
  for (uint32_t first = 0; first < kStages; ++first) {
    for (uint32_t last = first; last < kStages; ++last) {
      double units = 0;
      for (uint32_t stage = first; stage <= last; ++stage) units += before[stage];
      for (uint32_t level = 0; level < 16; ++level) {
        if (window_low[level] >= first && window_high[level] <= last) units += level_units[0][level];
        if (level >= first && last == kStages - 1) units += level_units[1][level];
      }
      double margin = usable * (last - first + 1) - units;
      if (margin < worst_margin) {
        worst_margin = margin;
        worst_first = first;
        worst_last = last;
        worst_units = units;
      }
    }
  }
  printf("MEASURE projected for %u routes: %.0f node units and %.0f leaf units by level 0 to 3:", kFullBlocks * 1024,
         level_units[0][0] + level_units[0][1] + level_units[0][2] + level_units[0][3],
         level_units[1][0] + level_units[1][1] + level_units[1][2] + level_units[1][3]);
  for (uint32_t level = 0; level < 4; ++level) printf(" %.0f/%.0f", level_units[0][level], level_units[1][level]);
  printf("\nMEASURE tightest run of banks %u to %u: %.0f units confined there against %.0f usable\n", worst_first,
         worst_last, worst_units, usable * (worst_last - worst_first + 1));
  if (worst_margin < 0)
    harness.error("131,072 /24 routes below 0.0.0.0/1 would not fit banks " + std::to_string(worst_first) + " to " +
                  std::to_string(worst_last) + " after the early tables");
}

void test_capacity_early_bank(Harness& harness, TestContext&) {
  harness.cycle_limit = kCapacityCycles;
  start(harness);
  early_tables(harness);
  quiet_commands(harness);
  FillResult result = fill(harness, quad_table(harness.rng, 145, kFullBlocks));
  settle(harness, "after the full quad table");
  print_banks(harness, "after the full quad table");
  printf("MEASURE %zu routes sent, %zu held in all tables, %zu refused, first no-memory at command %zu\n",
         result.sent, harness.model.route_count(), result.refused, result.first_refused);
  if (result.refused) harness.error(std::to_string(result.refused) + " of 131,072 /24 routes refused");
}

// CASE 4, PAIRS OF PREFIXES IN /17 REGIONS
// All 256 regions of each /9 block, half with two /24s and half with a /23 and a /24 inside it. The full case
// is 32 blocks (8,192 regions, 16,384 routes).
constexpr uint32_t kPairBlocks = 32;

std::vector<Route> pair_table(std::mt19937_64& rng, uint32_t vrf, uint32_t blocks) {
  std::vector<Route> routes;
  for (uint32_t region = 0; region < 256 * blocks; ++region) {
    uint32_t word = (1u << 31) | (region << 15);
    uint32_t third = static_cast<uint32_t>(rng() % 32) * 2;
    if (region % 2) {
      routes.push_back({kIpv4, vrf, static_cast<u128>(word | (third << 8)) << 96, 23, region + 1});
      routes.push_back({kIpv4, vrf, static_cast<u128>(word | ((third + 1) << 8)) << 96, 24, region + 2});
    } else {
      routes.push_back({kIpv4, vrf, static_cast<u128>(word | (third << 8)) << 96, 24, region + 1});
      routes.push_back({kIpv4, vrf, static_cast<u128>(word | ((third + 64) << 8)) << 96, 24, region + 2});
    }
  }
  std::shuffle(routes.begin(), routes.end(), rng);
  return routes;
}

void pair_density(Harness& harness, uint32_t blocks) {
  start(harness);
  quiet_commands(harness);
  const uint32_t vrf = 150;
  std::vector<Route> routes = pair_table(harness.rng, vrf, blocks);
  FillResult result = fill(harness, routes);
  settle(harness, "after the region pairs");
  print_banks(harness, "after the region pairs");
  harness.check_shape("of the region pairs", false, {{kIpv4, vrf}});
  if (result.refused)
    harness.error(std::to_string(result.refused) + " of " + std::to_string(routes.size()) +
                  " routes refused, the first at command " + std::to_string(result.first_refused));

  // Bytes of the routes held. Everything but the level-0 node grows with the number of blocks.
  size_t held = harness.model.route_count();
  ShapeTotals found = shape_totals(harness.last_audit.shape, kIpv4, vrf);
  ShapeTotals expected = shape_totals(expected_shape(harness.model.routes()), kIpv4, vrf);
  auto bytes = [](const ShapeTotals& totals) {
    return totals.node_units * kBytesPerUnit + totals.result_entries * kBytesPerResult;
  };
  double top = 0;
  for (const ShapeNode& node : harness.last_audit.shape)
    if (node.family == kIpv4 && node.vrf == vrf && node.level == 0) top = node_units(node.kind, kIpv4) * kBytesPerUnit;
  double full_top = node_units(kPairBlocks > kListEntries ? kKindBitmap : kKindList, kIpv4) * kBytesPerUnit;
  double scale = static_cast<double>(kPairBlocks) / blocks;
  double projected = ((bytes(found) - top) * scale + full_top) / (routes.size() * scale);
  printf("MEASURE %zu of %zu routes held: %s, %.2f bytes per prefix (specification arithmetic %.2f)\n", held,
         routes.size(), found.str().c_str(), bytes(found) / std::max<size_t>(held, 1),
         bytes(expected) / std::max<size_t>(held, 1));
  printf("MEASURE projected for %u routes: ((%.0f - %.0f) x %.0f + %.0f) / %.0f = %.2f bytes per prefix, target %.0f\n",
         512 * kPairBlocks, bytes(found), top, scale, full_top, routes.size() * scale, projected, kDensityTarget);
  if (projected > kDensityTarget)
    harness.error("pairs in /17 regions cost " + std::to_string(projected) + " bytes per prefix");
}

void test_review_pair_density(Harness& harness, TestContext&) { pair_density(harness, 8); }

void test_capacity_pair_density(Harness& harness, TestContext&) {
  harness.cycle_limit = kCapacityCycles;
  pair_density(harness, kPairBlocks);
}

// CASE 3, THE DELETE RESERVE IN A FULL BANK
// The bank that holds the level-3 arrays of one IPv4 table is filled until its only free block of order 9 or
// more is the reserve (one block of order 10). A delete that empties a bitmap child in the middle of an 18-node
// array needs 272 units, which only the reserve holds. A later delete in the same way from a 34-node array
// needs 528 units, a block of the reserve order, so it succeeds only if the first delete gave the reserve back.
constexpr uint32_t kReserveOrder = 10;
constexpr uint32_t kBitmapChildEntries = 17;
constexpr uint32_t kBitmapNodeUnits = 16;
constexpr uint32_t kGrowthSlice = 256;     // routes sent between two looks at the bank
constexpr uint32_t kFullHeadroom = 4096;   // free units above the reserve at which the bank is checked
constexpr double kRestoreLoad = 0.744;

u128 reserve_host(uint32_t region, uint32_t index, uint32_t host) {
  uint32_t word = (30u << 24) | (region << 15) | (index << 7) | host;
  return static_cast<u128>(word) << 96;
}

void add_bitmap_children(Harness& harness, uint32_t vrf, uint32_t region, uint32_t count) {
  for (uint32_t index = 0; index < count; ++index)
    for (uint32_t host = 0; host < kBitmapChildEntries; ++host)
      send_paced(harness, {kIpv4, vrf, reserve_host(region, index, 3 * host), 32, 1 + index * 32 + host});
  drain(harness);
}

// Free blocks of one bank by order, from the free lists
std::vector<uint32_t> free_orders(Harness& harness, uint32_t bank) {
  std::string problem;
  std::vector<uint32_t> count(16, 0);
  for (const Block& block : free_blocks(Backdoor::instance(), problem))
    if (block.memory == bank) ++count[31 - __builtin_clz(block.count)];
  if (!problem.empty()) harness.error("free lists: " + problem);
  return count;
}

std::string orders_text(const std::vector<uint32_t>& count) {
  std::string text;
  for (uint32_t order = 0; order < count.size(); ++order)
    if (count[order]) text += " " + std::to_string(count[order]) + "x" + std::to_string(order);
  return text.empty() ? " none" : text;
}

uint32_t blocks_from(const std::vector<uint32_t>& count, uint32_t order) {
  uint32_t total = 0;
  for (uint32_t k = order; k < count.size(); ++k) total += count[k];
  return total;
}

// True when a request of the given order can be served only by the reserve block
bool reserve_only(const std::vector<uint32_t>& count, uint32_t order) {
  return blocks_from(count, order) == 1 && count[kReserveOrder] == 1 && blocks_from(count, kReserveOrder + 1) == 0;
}

uint32_t removal_order(uint32_t nodes) {
  uint32_t units = (nodes - 1) * kBitmapNodeUnits;
  uint32_t order = 0;
  while ((1u << order) < units) ++order;
  return order;
}

// Grows the list arrays in slices and stops once the removal of the small array can be served only by the
// reserve. Group moves take the growth of a refused group to another bank and free its old arrays, so the
// bank is looked at after each slice instead of waiting for a refusal.
FillResult grow_until_full(Harness& harness, const std::vector<Route>& growth, uint32_t bank, uint32_t order,
                           bool& full) {
  FillResult total;
  full = false;
  for (size_t begin = 0; begin < growth.size() && !full; begin += kGrowthSlice) {
    size_t end = std::min(growth.size(), begin + kGrowthSlice);
    FillResult part = fill(harness, std::vector<Route>(growth.begin() + begin, growth.begin() + end));
    if (part.refused && !total.refused) total.first_refused = total.sent + part.first_refused;
    total.sent += part.sent;
    total.refused += part.refused;
    if (Backdoor::instance().free_units(bank) > (1u << kReserveOrder) + kFullHeadroom) continue;

    harness.wait_allocator_quiet(50000);
    std::vector<uint32_t> count = free_orders(harness, bank);
    full = reserve_only(count, order);
    printf("INFO cycle %llu: %zu growth routes sent, %zu refused, bank %u has %u free units, by order:%s\n",
           static_cast<unsigned long long>(harness.cycle()), total.sent, total.refused, bank,
           Backdoor::instance().free_units(bank), orders_text(count).c_str());
  }
  return total;
}

// Deletes every prefix of one bitmap child. The last delete empties the child and copies the array without it,
// which needs a block that only the reserve holds. Lookups run through that delete and the restore after it.
void delete_bitmap_child(Harness& harness, uint32_t vrf, uint32_t region, uint32_t index, uint32_t nodes,
                         uint32_t bank, const KeyPool& pool, uint32_t& lost) {
  uint32_t order = removal_order(nodes);
  for (uint32_t host = 0; host < kBitmapChildEntries; ++host) {
    u128 prefix = reserve_host(region, index, 3 * host);
    bool emptying = host + 1 == kBitmapChildEntries;
    if (emptying) {
      std::vector<uint32_t> count = free_orders(harness, bank);
      cover(harness, reserve_only(count, order),
            "bank " + std::to_string(bank) + " serves the removal from the " + std::to_string(nodes) +
                "-node array only from the reserve, free blocks by order:" + orders_text(count));
      harness.set_load(kRestoreLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    }

    harness.remove(kIpv4, vrf, prefix, 32);
    drain(harness);
    harness.stop_load();
    flush_lookups(harness);
    probe(harness, kIpv4, vrf, prefix, 32);
    flush_lookups(harness);

    harness.wait_allocator_quiet(50000);
    std::vector<uint32_t> count = free_orders(harness, bank);
    if (blocks_from(count, kReserveOrder) == 0) {
      if (!lost)
        harness.error("bank " + std::to_string(bank) + " has no free block of the reserve order after deleting " +
                      route_string(kIpv4, vrf, prefix, 32) + ", free blocks by order:" + orders_text(count));
      ++lost;
    }
  }
}

void test_review_reserve_restore(Harness& harness, TestContext&) {
  start(harness);
  quiet_commands(harness);
  const uint32_t vrf = 160;
  const uint32_t small = 0, large = 1;
  const uint32_t small_nodes = 18, large_nodes = 34;
  add_bitmap_children(harness, vrf, small, small_nodes);
  add_bitmap_children(harness, vrf, large, large_nodes);
  settle(harness, "after the two bitmap arrays");
  uint32_t bank = 0;
  for (uint32_t stage = 1; stage < kStages; ++stage)
    if (harness.last_audit.bank_units[stage] > harness.last_audit.bank_units[bank]) bank = stage;
  printf("INFO bitmap arrays in bank %u (%u units)\n", bank, harness.last_audit.bank_units[bank]);
  cover(harness, harness.last_audit.bank_units[bank] == (small_nodes + large_nodes) * kBitmapNodeUnits,
        "both bitmap arrays in one bank");

  // Regions whose list arrays share that bank, opened while it still has headroom, then grown in turn
  const uint32_t regions = 40;
  std::vector<Route> opening, growth;
  for (uint32_t region = 2; region < 2 + regions; ++region) {
    for (uint32_t index = 0; index < 256; ++index) {
      std::vector<Route>& into = index == 0 ? opening : growth;
      into.push_back({kIpv4, vrf, reserve_host(region, index, 1), 32, 7});
      into.push_back({kIpv4, vrf, reserve_host(region, index, 2), 32, 8});
    }
  }
  std::stable_sort(growth.begin(), growth.end(), [](const Route& a, const Route& b) {
    return ((a.prefix >> 103) & 255) < ((b.prefix >> 103) & 255);
  });
  FillResult opened = fill(harness, opening);
  bool full = false;
  FillResult grown = grow_until_full(harness, growth, bank, removal_order(small_nodes), full);
  settle(harness, "after filling the bank");
  print_banks(harness, "after filling the bank");
  std::vector<uint32_t> count = free_orders(harness, bank);
  printf("INFO fill: %zu routes sent, %zu refused, bank %u free blocks by order:%s\n", opened.sent + grown.sent,
         opened.refused + grown.refused, bank, orders_text(count).c_str());
  full = full && reserve_only(count, removal_order(small_nodes));
  cover(harness, full,
        "bank " + std::to_string(bank) + " with no free block of order 9 or more besides one of the reserve order");
  if (!full) return;

  // Every commit from here is audited and every lookup checked
  harness.audit_each_commit = true;
  harness.reclaim_check = true;
  KeyPool pool;
  for (uint32_t index = 0; index < small_nodes; ++index)
    for (uint32_t host = 0; host < kBitmapChildEntries; ++host)
      pool.add(kIpv4, vrf, reserve_host(small, index, 3 * host), 32);
  for (uint32_t index = 0; index < large_nodes; ++index)
    for (uint32_t host = 0; host < kBitmapChildEntries; ++host)
      pool.add(kIpv4, vrf, reserve_host(large, index, 3 * host), 32);

  // The first delete must take the reserve, the second needs a block of its order again
  uint32_t lost = 0;
  delete_bitmap_child(harness, vrf, small, 8, small_nodes, bank, pool, lost);
  delete_bitmap_child(harness, vrf, large, 17, large_nodes, bank, pool, lost);
  printf("MEASURE deletes that left bank %u without a block of the reserve order: %u of %u\n", bank, lost,
         2 * kBitmapChildEntries);
  cover_statuses(harness, {kDeleted});
  settle(harness, "after the deletes on a full bank");
}

const TestEntry kReviewTests[] = {
    {"review_ipv6_pairs", true, test_review_ipv6_pairs, nullptr},
    {"capacity_ipv6_pairs", true, test_capacity_ipv6_pairs, nullptr},
    {"review_early_bank", true, test_review_early_bank, nullptr},
    {"capacity_early_bank", true, test_capacity_early_bank, nullptr},
    {"review_pair_density", true, test_review_pair_density, nullptr},
    {"capacity_pair_density", true, test_capacity_pair_density, nullptr},
    {"review_reserve_restore", true, test_review_reserve_restore, nullptr},
};

TestRegistration registration(kReviewTests);

}  // namespace

}  // namespace pys
