#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>

#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr double kPortGroupLoad = 0.744;
constexpr uint32_t kOrders = 16;
constexpr uint32_t kListUnits = 4;
constexpr uint32_t kFullRegions = 16;      // list children of a level-1 list node, one short of conversion
constexpr uint32_t kNodesPerTable = 512;   // level-1 nodes below the two root pointers of one table
constexpr uint32_t kFirstVrf = 170;
constexpr uint32_t kHeadroom = 4096;       // PLACE_EARLY passes over a bank with fewer free units
constexpr uint32_t kBankReserveOrder = 10;
constexpr uint32_t kReserveUnits = 1u << kBankReserveOrder;

// ROUTES
// Level-1 node n covers the /9 given by the top nine address bits of n. Its region r is the /17 at child index
// 16r+5, and each region holds up to four /24s. Two /24s make the region a level-2 list, one 4-unit element of
// the node's list array, so a node with r full regions owns an array of 4r units in one bank.
Route region_route(uint32_t node, uint32_t region, uint32_t member) {
  static const uint32_t kThirdOctet[] = {0x11, 0x52, 0x33, 0x6c};
  uint32_t word = ((node % kNodesPerTable) << 23) | ((16 * region + 5) << 15) | (kThirdOctet[member] << 8);
  uint32_t next_hop = 1 + (node * 64 + region * 4 + member) % 0xffffe;
  return {kIpv4, kFirstVrf + node / kNodesPerTable, static_cast<u128>(word) << 96, 24, next_hop};
}

void send(Harness& harness, const Route& route, bool insert, uint32_t depth = 6) {
  if (insert)
    harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
  else
    harness.remove(route.family, route.vrf, route.prefix, route.length);
  harness.run_until([&] { return harness.commands_outstanding() + harness.beats_queued() / 3 < depth; }, 200000,
                    "commands in flight to complete");
}

void quiet(Harness& harness) {
  harness.audit_each_commit = false;
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
}

// FREE BLOCKS BY ORDER
struct FreeShape {
  uint32_t count[kOrders] = {};

  uint32_t units(uint32_t low, uint32_t high) const {
    uint32_t total = 0;
    for (uint32_t order = low; order <= high && order < kOrders; ++order) total += count[order] << order;
    return total;
  }

  std::string str() const {
    std::string text;
    for (uint32_t order = 0; order < kOrders; ++order)
      if (count[order]) text += " " + std::to_string(count[order]) + "x" + std::to_string(order);
    return text.empty() ? " none" : text;
  }
};

// Free blocks of one memory as the lists would hold them once every ready block was given back and merged, which
// is what a drain offers before a refusal. Free space under a buddy allocator that always merges depends only on
// the set of free units, so the blocks are the largest aligned runs of free or ready units. Counted in units for a
// bank and in pairs for the result memory.
FreeShape free_shape(Harness& harness, uint32_t memory) {
  const Backdoor& backdoor = Backdoor::instance();
  const bool result = memory == kResultMemory;
  const uint32_t size = result ? kResultEntries / 2 : kBankUnits;
  std::vector<uint32_t> free_before(size + 1, 0);  // free_before[u]: free units below u
  std::vector<uint8_t> free(size, 0);
  std::string problem;
  for (const Block& block : free_blocks(backdoor, problem)) {
    if (block.memory != memory) continue;
    uint32_t first = result ? block.first / 2 : block.first;
    uint32_t count = result ? block.count / 2 : block.count;
    for (uint32_t unit = first; unit < first + count && unit < size; ++unit) free[unit] = 1;
  }
  if (!problem.empty()) harness.error("free lists: " + problem);
  for (uint32_t slot = 0; slot < 3; ++slot) {
    uint32_t addr = 0, order = 0;
    if (!backdoor.ready_block(memory, slot, addr, order)) continue;
    for (uint32_t unit = addr; unit < addr + (1u << order) && unit < size; ++unit) free[unit] = 1;
  }
  for (uint32_t unit = 0; unit < size; ++unit) free_before[unit + 1] = free_before[unit] + free[unit];

  FreeShape shape;
  std::function<void(uint32_t, uint32_t)> split = [&](uint32_t first, uint32_t order) {
    uint32_t count = free_before[first + (1u << order)] - free_before[first];
    if (count == 0) return;
    if (count == 1u << order) {
      ++shape.count[order];
      return;
    }
    split(first, order - 1);
    split(first + (1u << (order - 1)), order - 1);
  };
  for (uint32_t first = 0; first < size; first += 1u << (kOrders - 1)) split(first, kOrders - 1);
  return shape;
}

uint32_t used_units(uint32_t bank) {
  const Backdoor& backdoor = Backdoor::instance();
  return kBankUnits - backdoor.free_units(bank) - backdoor.held_units(bank);
}

void quiet_settle(Harness& harness) {
  drain(harness);
  harness.run(4 * kLatency);
  harness.wait_allocator_quiet(50000);
}

// BANK FILL
// Level-1 list nodes whose list arrays open in the earliest bank with headroom and then grow there by copies.
// While loading, a refused insert is withdrawn from the model and counted.
struct BankFill {
  explicit BankFill(Harness& harness) : harness(harness) {}

  Harness& harness;
  std::vector<uint32_t> regions;  // full regions of each node
  uint32_t bank = 0;
  size_t refused = 0;

  uint32_t add_node(uint32_t count) {
    regions.push_back(0);
    grow(static_cast<uint32_t>(regions.size() - 1), count);
    return static_cast<uint32_t>(regions.size() - 1);
  }

  void grow(uint32_t node, uint32_t count) {
    while (regions[node] < count) {
      uint32_t region = regions[node]++;
      send(harness, region_route(node, region, 0), true);
      send(harness, region_route(node, region, 1), true);
    }
  }

  void begin() {
    harness.allow_no_memory = true;
    harness.apply_at_completion = true;
    harness.on_completion = [this](const Command& command, const Completion& completion) {
      if (completion.status != kNoMemory) return;
      if (!refused) printf("INFO first refusal in the fill: %s\n", command.str().c_str());
      ++refused;
    };
  }

  void end() {
    drain(harness);
    harness.on_completion = nullptr;
    harness.apply_at_completion = false;
    harness.allow_no_memory = false;
  }

  // The bank that holds the list arrays is the one the first node's array went to
  void find_bank() {
    settle(harness, "after the first node");
    for (uint32_t stage = 1; stage < kStages; ++stage)
      if (harness.last_audit.bank_units[stage] > harness.last_audit.bank_units[bank]) bank = stage;
  }

  // Whole nodes until the bank is close to the headroom of the placement policy
  void fill_to_headroom(uint32_t margin) {
    while (Backdoor::instance().free_units(bank) >= kHeadroom + margin) {
      add_node(kFullRegions);
      if (regions.size() % 64 == 0)
        printf("INFO cycle %llu: %zu nodes, bank %u has %u free units\n",
               static_cast<unsigned long long>(harness.cycle()), regions.size(), bank,
               Backdoor::instance().free_units(bank));
    }
    quiet_settle(harness);
  }

  void report(const std::string& when) {
    harness.audit(false, when);
    printf("INFO %s: %zu nodes, %zu routes held, %zu refused, bank %u holds %u units (%.1f percent), free and ready "
           "space:%s\n",
           when.c_str(), regions.size(), harness.model.route_count(), refused, bank,
           harness.last_audit.bank_units[bank],
           100.0 * harness.last_audit.bank_units[bank] / kBankUnits, free_shape(harness, bank).str().c_str());
  }
};

// Units outside the reserve that an order-6 request can still take
uint32_t spare_units(const FreeShape& shape) {
  uint32_t large = shape.units(kBankReserveOrder, kOrders - 1);
  return shape.units(6, kBankReserveOrder - 1) + (large > kReserveUnits ? large - kReserveUnits : 0);
}

// Sends the delete and the insert of one route back to back. Returns the most units (entries in the result memory)
// that the memory held outside its ready blocks in the first cycles after the delete completed, which is when the
// engine takes the insert.
uint32_t held_after_first(Harness& harness, uint32_t memory, const Route& route) {
  const Backdoor& backdoor = Backdoor::instance();
  uint64_t completed = harness.stats.completions;
  uint64_t deadline = ~0ull;
  uint32_t most = 0;
  harness.remove(route.family, route.vrf, route.prefix, route.length);
  harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
  harness.run_until(
      [&] {
        if (harness.stats.completions > completed && deadline == ~0ull) deadline = harness.cycle() + kLatency / 2;
        if (harness.cycle() <= deadline)
          most = std::max(most, backdoor.held_units(memory) - backdoor.ready_units(memory));
        return harness.commands_outstanding() == 0 && harness.beats_queued() == 0;
      },
      100000, "the delete and the insert to complete");
  return most;
}

// RETURNING BLOCK IN A BANK
// The target node has nine full regions, 36 units in a block of order 6 whose 28-unit tail is free. Deleting a /24
// of its middle region collapses that region into a leaf, so the list array is copied down to 32 units (order 5)
// and the old block goes to the reclamation queue. Putting the /24 back copies the array up to 36 units again. The
// bank is filled until it has no free block of orders 6 to 9 and only the reserve above, so the block the delete
// frees is the only one that the insert can take.
constexpr uint32_t kTargetRegions = 9;
constexpr uint32_t kMiddleRegion = 4;
constexpr uint32_t kFillers = 96;
constexpr uint32_t kEaters = 4;

bool returning_state(Harness& harness, uint32_t bank, const std::string& when) {
  FreeShape shape = free_shape(harness, bank);
  bool reached = shape.units(6, kBankReserveOrder - 1) == 0 &&
                 shape.units(kBankReserveOrder, kOrders - 1) <= kReserveUnits && shape.count[5] > 0;
  printf("INFO bank %u %s, free and ready space by order:%s\n", bank, when.c_str(), shape.str().c_str());
  cover(harness, reached,
        "bank " + std::to_string(bank) + " " + when +
            " with no free block of orders 6 to 9, at most the reserve above and a block of order 5");
  return reached;
}

void test_alloc_returning_tail_bank(Harness& harness, TestContext&) {
  start(harness);
  quiet(harness);
  BankFill fill(harness);
  fill.begin();

  // Target node first, so its array finds the bank empty
  const uint32_t target = fill.add_node(kTargetRegions - 1);
  fill.find_bank();
  const uint32_t bank = fill.bank;
  std::vector<uint32_t> eaters, fillers;
  for (uint32_t i = 0; i < kEaters; ++i) eaters.push_back(fill.add_node(kTargetRegions - 1));
  for (uint32_t i = 0; i < kFillers; ++i) fillers.push_back(fill.add_node(1));
  fill.fill_to_headroom(3 * kFullRegions * kListUnits);
  fill.report("after the whole nodes");

  // Fillers grow in the bank while two order-6 blocks are still spare
  size_t grown = 0;
  for (uint32_t node : fillers) {
    FreeShape shape = free_shape(harness, bank);
    if (spare_units(shape) < 2 * 64) break;
    fill.grow(node, kFullRegions);
    quiet_settle(harness);
    ++grown;
  }
  fill.report("after " + std::to_string(grown) + " fillers");
  FreeShape shape = free_shape(harness, bank);
  cover(harness, shape.units(6, kBankReserveOrder - 1) == 64 && spare_units(shape) == 64,
        "exactly one spare order-6 block in bank " + std::to_string(bank) + " before the target grows");

  // The target takes that block, and eaters take any order-6 block its old array formed
  fill.grow(target, kTargetRegions);
  quiet_settle(harness);
  for (uint32_t node : eaters) {
    if (free_shape(harness, bank).units(6, kBankReserveOrder - 1) == 0) break;
    fill.grow(node, kTargetRegions);
    quiet_settle(harness);
  }
  fill.end();
  settle(harness, "after the fill");
  fill.report("after the fill");
  if (!returning_state(harness, bank, "before the rehearsal")) return;

  const Route middle = region_route(target, kMiddleRegion, 1);

  // Rehearsal, one command at a time: the delete must give back exactly one order-6 block
  harness.remove(middle.family, middle.vrf, middle.prefix, middle.length);
  settle(harness, "after the rehearsal delete");
  FreeShape after_delete = free_shape(harness, bank);
  printf("INFO after the rehearsal delete, free and ready space by order:%s\n", after_delete.str().c_str());
  cover(harness, after_delete.units(6, kBankReserveOrder - 1) == 64 && spare_units(after_delete) == 64,
        "the delete returns the only spare order-6 block of bank " + std::to_string(bank));
  send(harness, middle, true);
  settle(harness, "after the rehearsal insert");
  if (!returning_state(harness, bank, "after the rehearsal")) return;
  const FreeShape start_shape = free_shape(harness, bank);

  // Back to back, first alone and then under lookup load
  KeyPool pool;
  for (uint32_t region = 0; region < kTargetRegions; ++region)
    for (uint32_t member = 0; member < 2; ++member) {
      Route route = region_route(target, region, member);
      pool.add(route.family, route.vrf, route.prefix, route.length);
    }
  uint32_t held_at_completion[2] = {};
  for (uint32_t loaded = 0; loaded < 2; ++loaded) {
    if (loaded)
      harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    uint64_t before = harness.stats.status_count[kNoMemory];
    held_at_completion[loaded] = held_after_first(harness, bank, middle);
    harness.stop_load();
    flush_lookups(harness);
    if (harness.stats.status_count[kNoMemory] != before)
      harness.error(std::string("the insert that needs the returning block completed with no-memory") +
                    (loaded ? " under lookup load" : ""));
    printf("INFO %s: bank %u units held outside ready blocks just after the delete completed, at most %u\n",
           loaded ? "under load" : "alone", bank, held_at_completion[loaded]);
    cover(harness, held_at_completion[loaded] >= kTargetRegions * kListUnits,
          std::string("the freed array still held when the insert was taken") + (loaded ? " under load" : ""));
    // The insert must have taken the returned array, so the free space is as it was
    settle(harness, loaded ? "after the pair under load" : "after the pair");
    FreeShape shape = free_shape(harness, bank);
    printf("INFO bank %u %s, free and ready space by order:%s\n", bank,
           loaded ? "after the pair under load" : "after the pair", shape.str().c_str());
    if (!std::equal(shape.count, shape.count + kOrders, start_shape.count))
      harness.error(std::string("free space of bank ") + std::to_string(bank) + " changed by the pair" +
                    (loaded ? " under load" : "") + ", so the insert did not take the returned array");
  }
  cover_statuses(harness, {kDeleted, kInserted});

  for (uint32_t region = 0; region < kTargetRegions; ++region)
    for (uint32_t member = 0; member < 3; ++member) {
      Route route = region_route(target, region, member);
      probe(harness, route.family, route.vrf, route.prefix, route.length);
    }
  flush_lookups(harness);
  settle(harness, "at the end");
}

// RETURNING BLOCK IN THE RESULT MEMORY
// The same case in pairs of result entries. Node n holds the prefixes at bitmap positions 1 to c of its /9, so its
// result array has c entries. The target holds 33 (17 pairs, order 5). Deleting position 17 copies the array down
// to 16 pairs (order 4) and frees the old block, which merges with its 15-pair tail. Putting the prefix back needs
// order 5 again. Full nodes of 255 prefixes (128 pairs) fill the memory, which takes about 390,000 inserts, so this
// test runs with the capacity loads.
constexpr uint32_t kResultReserveOrder = 7;
constexpr uint32_t kResultReservePairs = 1u << kResultReserveOrder;
constexpr uint32_t kNodePrefixes = 255;
constexpr uint32_t kTargetPrefixes = 33;
constexpr uint32_t kMiddlePosition = 17;
constexpr uint32_t kResultFillers = 128;
constexpr uint32_t kFillerPrefixes = 64;  // 32 pairs, order 5
constexpr uint32_t kWholeNodesUntil = 2560;  // free pairs left for the fillers

Route position_route(uint32_t node, uint32_t position) {
  uint32_t relative = 31 - __builtin_clz(position);
  uint32_t bits = position - (1u << relative);
  uint32_t word = ((node % kNodesPerTable) << 23) | (relative ? bits << (23 - relative) : 0);
  uint32_t next_hop = 1 + (node * 256 + position) % 0xffffe;
  return {kIpv4, kFirstVrf + node / kNodesPerTable, static_cast<u128>(word) << 96, 9 + relative, next_hop};
}

// Pairs outside the reserve that an order-5 request can still take
uint32_t spare_pairs(const FreeShape& shape) {
  uint32_t large = shape.units(kResultReserveOrder, kOrders - 1);
  return shape.units(5, kResultReserveOrder - 1) + (large > kResultReservePairs ? large - kResultReservePairs : 0);
}

struct ResultFill {
  explicit ResultFill(Harness& harness) : harness(harness) {}

  Harness& harness;
  std::vector<uint32_t> prefixes;

  uint32_t add_node(uint32_t count) {
    prefixes.push_back(0);
    grow(static_cast<uint32_t>(prefixes.size() - 1), count);
    return static_cast<uint32_t>(prefixes.size() - 1);
  }

  void grow(uint32_t node, uint32_t count) {
    while (prefixes[node] < count) send(harness, position_route(node, ++prefixes[node]), true);
  }
};

bool result_returning_state(Harness& harness, const std::string& when) {
  FreeShape shape = free_shape(harness, kResultMemory);
  bool reached = shape.units(5, kResultReserveOrder - 1) == 0 &&
                 shape.units(kResultReserveOrder, kOrders - 1) <= kResultReservePairs && shape.count[4] > 0;
  printf("INFO result memory %s, free and ready space by order in pairs:%s\n", when.c_str(), shape.str().c_str());
  cover(harness, reached,
        "result memory " + when + " with no free block of orders 5 and 6, at most the reserve above and a block of " +
            "order 4");
  return reached;
}

void test_alloc_returning_tail_result(Harness& harness, TestContext&) {
  harness.cycle_limit = 400000000;
  start(harness);
  quiet(harness);
  BankFill tolerant(harness);
  tolerant.begin();
  ResultFill fill(harness);
  const uint32_t target = fill.add_node(kTargetPrefixes - 1);
  std::vector<uint32_t> eaters, fillers;
  for (uint32_t i = 0; i < kEaters; ++i) eaters.push_back(fill.add_node(kTargetPrefixes - 1));
  for (uint32_t i = 0; i < kResultFillers; ++i) fillers.push_back(fill.add_node(2));

  const Backdoor& backdoor = Backdoor::instance();
  while (backdoor.free_units(kResultMemory) / 2 >= kWholeNodesUntil) {
    fill.add_node(kNodePrefixes);
    if (fill.prefixes.size() % 128 == 0)
      printf("INFO cycle %llu: %zu nodes, %u result entries free\n", static_cast<unsigned long long>(harness.cycle()),
             fill.prefixes.size(), backdoor.free_units(kResultMemory));
  }
  quiet_settle(harness);
  printf("INFO after the whole nodes: %zu nodes, free pairs by order:%s\n", fill.prefixes.size(),
         free_shape(harness, kResultMemory).str().c_str());

  for (uint32_t node : fillers) {
    if (spare_pairs(free_shape(harness, kResultMemory)) < 2 * 32) break;
    fill.grow(node, kFillerPrefixes);
    quiet_settle(harness);
  }
  FreeShape shape = free_shape(harness, kResultMemory);
  cover(harness, shape.units(5, kResultReserveOrder - 1) == 32 && spare_pairs(shape) == 32,
        "exactly one spare order-5 block of the result memory before the target grows");
  fill.grow(target, kTargetPrefixes);
  quiet_settle(harness);
  for (uint32_t node : eaters) {
    if (free_shape(harness, kResultMemory).units(5, kResultReserveOrder - 1) == 0) break;
    fill.grow(node, kTargetPrefixes);
    quiet_settle(harness);
  }
  tolerant.end();
  settle(harness, "after the fill");
  printf("INFO fill: %zu nodes, %zu routes held, %zu refused\n", fill.prefixes.size(), harness.model.route_count(),
         tolerant.refused);
  if (!result_returning_state(harness, "before the rehearsal")) return;

  const Route middle = position_route(target, kMiddlePosition);
  harness.remove(middle.family, middle.vrf, middle.prefix, middle.length);
  settle(harness, "after the rehearsal delete");
  FreeShape after_delete = free_shape(harness, kResultMemory);
  cover(harness, after_delete.units(5, kResultReserveOrder - 1) == 32 && spare_pairs(after_delete) == 32,
        "the delete returns the only spare order-5 block of the result memory");
  send(harness, middle, true);
  settle(harness, "after the rehearsal insert");
  if (!result_returning_state(harness, "after the rehearsal")) return;
  const FreeShape start_shape = free_shape(harness, kResultMemory);

  KeyPool pool;
  for (uint32_t position = 1; position <= kTargetPrefixes; ++position) {
    Route route = position_route(target, position);
    pool.add(route.family, route.vrf, route.prefix, route.length);
  }
  for (uint32_t loaded = 0; loaded < 2; ++loaded) {
    if (loaded)
      harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    uint64_t before = harness.stats.status_count[kNoMemory];
    uint32_t held = held_after_first(harness, kResultMemory, middle);
    harness.stop_load();
    flush_lookups(harness);
    if (harness.stats.status_count[kNoMemory] != before)
      harness.error(std::string("the insert that needs the returning result block completed with no-memory") +
                    (loaded ? " under lookup load" : ""));
    cover(harness, held >= kTargetPrefixes,
          std::string("the freed result array still held when the insert was taken") + (loaded ? " under load" : ""));
    settle(harness, loaded ? "after the pair under load" : "after the pair");
    FreeShape shape = free_shape(harness, kResultMemory);
    if (!std::equal(shape.count, shape.count + kOrders, start_shape.count))
      harness.error(std::string("free space of the result memory changed by the pair") + (loaded ? " under load" : "") +
                    ", so the insert did not take the returned array");
  }
  for (uint32_t position = 1; position <= kTargetPrefixes; ++position) {
    Route route = position_route(target, position);
    probe(harness, route.family, route.vrf, route.prefix, route.length);
  }
  flush_lookups(harness);
  settle(harness, "at the end");
}

// FREE AND ALLOCATION IN THE SAME CYCLES
// A node with ten full regions in a bank that is nearly empty. The delete of a middle /24 frees the node's array
// and the result array of the region, and the insert that follows takes new blocks in both memories. The insert is
// sent at a sweep of delays after the delete completes, so that its allocations meet the deferred frees at every
// point between the reclamation queue and the merge.
constexpr uint32_t kPairRegions = 10;
constexpr uint32_t kDelays = 24;
constexpr uint32_t kDelayStep = 8;

void test_alloc_free_and_take(Harness& harness, TestContext&) {
  start(harness);
  quiet(harness);
  BankFill fill(harness);
  const uint32_t node = fill.add_node(kPairRegions);
  fill.find_bank();
  const uint32_t bank = fill.bank;
  const Backdoor& backdoor = Backdoor::instance();
  const Route middle = region_route(node, kPairRegions / 2, 1);
  std::vector<uint32_t> free_before;
  for (uint32_t memory = 0; memory <= kResultMemory; ++memory) free_before.push_back(backdoor.free_units(memory));

  KeyPool pool;
  for (uint32_t region = 0; region < kPairRegions; ++region)
    for (uint32_t member = 0; member < 2; ++member) {
      Route route = region_route(node, region, member);
      pool.add(route.family, route.vrf, route.prefix, route.length);
    }

  // Where the array that the delete frees is when the insert commits: still on its way back, on the free lists, or
  // taken again by the insert
  uint32_t in_flight = 0, landed = 0, reused = 0, pairs = 0;
  for (uint32_t loaded = 0; loaded < 2; ++loaded) {
    if (loaded)
      harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    for (uint32_t step = 0; step <= kDelays; ++step) {
      bool back_to_back = step == kDelays;
      Block freed;
      for (const Block& block : reachable_blocks(backdoor))
        if (block.memory == bank && block.count == kPairRegions * kListUnits) freed = block;
      cover(harness, freed.count > 0, "the list array of the node found in bank " + std::to_string(bank));

      uint64_t before = harness.stats.status_count[kNoMemory];
      uint64_t completed = harness.stats.completions;
      harness.remove(middle.family, middle.vrf, middle.prefix, middle.length);
      if (back_to_back) {
        harness.insert(middle.family, middle.vrf, middle.prefix, middle.length, middle.next_hop);
      } else {
        harness.run_until([&] { return harness.stats.completions > completed; }, 100000, "the delete to complete");
        harness.run(step * kDelayStep);
        harness.insert(middle.family, middle.vrf, middle.prefix, middle.length, middle.next_hop);
      }

      uint32_t version = harness.design_version();
      harness.run_until(
          [&] {
            uint32_t now = harness.design_version();
            if (now != version && harness.stats.completions > completed && freed.count) {
              std::string problem;
              uint32_t covered = 0;
              for (const Block& block : free_blocks(backdoor, problem)) {
                int64_t low = std::max(block.first, freed.first);
                int64_t high = std::min(block.first + block.count, freed.first + freed.count);
                if (block.memory == bank && high > low) covered += static_cast<uint32_t>(high - low);
              }
              bool taken = false;
              for (const Block& block : reachable_blocks(backdoor))
                taken |= block.memory == bank && block.first < freed.first + freed.count &&
                         freed.first < block.first + block.count;
              if (taken)
                ++reused;
              else if (covered == freed.count)
                ++landed;
              else
                ++in_flight;
            }
            version = now;
            return harness.commands_outstanding() == 0 && harness.beats_queued() == 0;
          },
          100000, "the pair to complete");
      ++pairs;
      if (harness.stats.status_count[kNoMemory] != before)
        harness.error("the insert after the delete completed with no-memory, delay " +
                      (back_to_back ? std::string("none, back to back") : std::to_string(step * kDelayStep)) +
                      (loaded ? ", under load" : ""));
      harness.wait_allocator_quiet(50000);
    }
    harness.stop_load();
    flush_lookups(harness);
    settle(harness, loaded ? "after the pairs under load" : "after the pairs");
  }
  printf("MEASURE %u pairs in bank %u, freed array at the commit of the insert: %u on its way back, %u on the free "
         "lists, %u taken again\n",
         pairs, bank, in_flight, landed, reused);
  cover(harness, in_flight > 0, "an insert in bank " + std::to_string(bank) + " that took its block while the array " +
                                    "freed by the delete before it was on its way back");
  cover_statuses(harness, {kDeleted, kInserted});

  for (uint32_t memory = 0; memory <= kResultMemory; ++memory)
    if (backdoor.free_units(memory) != free_before[memory])
      harness.error(std::string(memory == kResultMemory ? "result memory" : "bank " + std::to_string(memory)) +
                    " has " + std::to_string(backdoor.free_units(memory)) + " free, " +
                    std::to_string(free_before[memory]) + " before the pairs");
  for (uint32_t region = 0; region < kPairRegions; ++region)
    for (uint32_t member = 0; member < 2; ++member) {
      Route route = region_route(node, region, member);
      probe(harness, route.family, route.vrf, route.prefix, route.length);
    }
  flush_lookups(harness);
}

// CHURN OF A FULL BANK GROUP
// The level-2 list arrays of a table may use every bank from the stage after their level-1 node to the level-2
// limit, and PLACE_EARLY fills the earliest of them first. Whole nodes bring that bank to the headroom, and small
// nodes opened early then grow in it to about 90 percent. The churn deletes and restores starting /24s, which
// collapses regions into leaves and splits them again, adds and removes third /24s and new regions of the small
// nodes, and ends on the starting table.
constexpr double kGroupFill = 90.0;
constexpr uint32_t kChurnFillers = 48;
constexpr uint32_t kFillerRegions = 12;
constexpr uint32_t kChurnLimit = 64;

struct Churn {
  std::vector<Route> start;
  std::vector<bool> kept;  // starting routes that stay, so that no list group empties and opens elsewhere
  std::vector<Route> fresh;

  void run(Harness& harness, uint32_t commands, const std::function<void()>& between) {
    std::mt19937_64& rng = harness.rng;
    std::vector<size_t> out, added;
    std::vector<bool> is_out(start.size(), false), is_added(fresh.size(), false);
    uint32_t sent = 0;
    auto issue = [&](const Route& route, bool insert) {
      send(harness, route, insert, 4);
      ++sent;
      if (between) between();
      if (sent % 4096 == 0)
        printf("INFO cycle %llu: %u churn commands\n", static_cast<unsigned long long>(harness.cycle()), sent);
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
      if (choice == 0 && out.size() < kChurnLimit) {
        size_t index = rng() % start.size();
        if (is_out[index] || kept[index]) continue;
        is_out[index] = true;
        out.push_back(index);
        issue(start[index], false);
      } else if (choice == 1 && !out.empty()) {
        size_t index = take(out);
        is_out[index] = false;
        issue(start[index], true);
      } else if (choice == 2 && added.size() < kChurnLimit) {
        size_t index = rng() % fresh.size();
        if (is_added[index]) continue;
        is_added[index] = true;
        added.push_back(index);
        issue(fresh[index], true);
      } else if (choice == 3 && !added.empty()) {
        size_t index = take(added);
        is_added[index] = false;
        issue(fresh[index], false);
      }
    }
    while (!out.empty()) issue(start[take(out)], true);
    while (!added.empty()) issue(fresh[take(added)], false);
    drain(harness);
  }
};

void churn_group(Harness& harness, uint32_t commands) {
  start(harness);
  quiet(harness);
  BankFill fill(harness);
  fill.begin();
  std::vector<uint32_t> fillers;
  fillers.push_back(fill.add_node(4));
  fill.find_bank();
  const uint32_t bank = fill.bank;
  while (fillers.size() < kChurnFillers) fillers.push_back(fill.add_node(2));
  fill.fill_to_headroom(2 * kFullRegions * kListUnits);
  for (uint32_t node : fillers) {
    if (100.0 * used_units(bank) / kBankUnits >= kGroupFill) break;
    fill.grow(node, kFillerRegions);
  }
  fill.end();
  settle(harness, "after the load");
  fill.report("after the load");
  double filled = 100.0 * harness.last_audit.bank_units[bank] / kBankUnits;
  printf("MEASURE %zu routes, bank %u holds %u units (%.1f percent), %zu inserts refused in the load\n",
         harness.model.route_count(), bank, harness.last_audit.bank_units[bank], filled, fill.refused);
  if (fill.refused) harness.error(std::to_string(fill.refused) + " inserts refused in the load");
  cover(harness, filled >= kGroupFill - 2, "bank " + std::to_string(bank) + " filled to about 90 percent");

  const Backdoor& backdoor = Backdoor::instance();
  std::vector<uint32_t> free_before;
  for (uint32_t memory = 0; memory <= kResultMemory; ++memory) free_before.push_back(backdoor.free_units(memory));

  // Fresh routes never take a node past 16 entries, so no node changes kind for good
  // A group that empties opens again wherever the placement policy then points, so the first region of every node
  // stays in place
  Churn churn;
  churn.start = harness.model.routes();
  std::set<std::pair<u128, uint32_t>> present, kept;
  for (const Route& route : churn.start) present.insert({route.prefix, route.vrf});
  for (uint32_t node = 0; node < fill.regions.size(); ++node)
    for (uint32_t member = 0; member < 2; ++member) {
      Route route = region_route(node, 0, member);
      kept.insert({route.prefix, route.vrf});
    }
  for (const Route& route : churn.start) churn.kept.push_back(kept.count({route.prefix, route.vrf}) > 0);
  for (uint32_t node = 0; node < fill.regions.size(); ++node) {
    for (uint32_t region = 0; region < fill.regions[node]; ++region) {
      Route third = region_route(node, region, 2);
      if (harness.rng() % 8 == 0 && !present.count({third.prefix, third.vrf})) churn.fresh.push_back(third);
    }
  }
  for (uint32_t node : fillers)
    for (uint32_t region = fill.regions[node]; region < kFullRegions; ++region)
      for (uint32_t member = 0; member < 2; ++member) churn.fresh.push_back(region_route(node, region, member));

  KeyPool pool;
  for (const Route& route : churn.start) pool.add(route.family, route.vrf, route.prefix, route.length);
  harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  harness.set_completion_ready(0.9);
  harness.on_completion = [&harness](const Command& command, const Completion& completion) {
    if (completion.status == kNoMemory) harness.fatal("churn command " + command.str() + " completed with no-memory");
  };
  uint64_t begin = harness.cycle();
  churn.run(harness, commands, nullptr);
  harness.on_completion = nullptr;
  uint64_t spent = harness.cycle() - begin;
  harness.stop_load();
  flush_lookups(harness);
  printf("MEASURE %u churn commands in %llu cycles, %.1f cycles each, %llu lookups checked\n", commands,
         static_cast<unsigned long long>(spent), static_cast<double>(spent) / commands,
         static_cast<unsigned long long>(harness.stats.results_checked));

  settle(harness, "after the churn");
  for (uint32_t memory = 0; memory <= kResultMemory; ++memory) {
    uint32_t now = backdoor.free_units(memory);
    if (now != free_before[memory])
      harness.error(std::string(memory == kResultMemory ? "result memory" : "bank " + std::to_string(memory)) +
                    " has " + std::to_string(now) + " free, " + std::to_string(free_before[memory]) +
                    " before the churn");
  }
  if (harness.model.routes() != churn.start) harness.error("the churn did not end on the starting table");
}

void test_alloc_churn_group(Harness& harness, TestContext& context) {
  churn_group(harness, context.commands ? context.commands : 20000);
}

const TestEntry kAllocTests[] = {
    {"alloc_returning_tail_bank", true, test_alloc_returning_tail_bank, nullptr},
    {"alloc_returning_tail_result", true, test_alloc_returning_tail_result, nullptr},
    {"alloc_free_and_take", true, test_alloc_free_and_take, nullptr},
    {"alloc_churn_group", true, test_alloc_churn_group, nullptr},
};

TestRegistration registration(kAllocTests);

}  // namespace

}  // namespace pys
