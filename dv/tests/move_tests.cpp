#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <tuple>
#include <vector>

#include "capacity_report.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr double kLookupLoad = 0.744;
constexpr double kFillLookupLoad = 0.25;  // lighter while the fillers open and grow, to keep CI runs short
constexpr uint32_t kFirstVrf = 180;
constexpr uint32_t kNodesPerTable = 512;  // level-1 nodes below the two root pointers of one table
constexpr uint32_t kRegionBase = 128;     // child index of list region 0
constexpr uint32_t kFirstOctet = 0x11;
constexpr uint32_t kSecondOctet = 0x52;
constexpr uint32_t kFillers = 512;        // 512 x 64 units at nine regions overflow one bank and its reserve
constexpr uint32_t kFillRegions = 9;      // 36 units, a block of 64
constexpr uint32_t kEaters = 16;
constexpr uint32_t kEaterRegions = 8;     // 32 units, then 36 in a block of 64
constexpr uint32_t kEatOrder = 6;
constexpr uint32_t kEatPasses = 8;
constexpr uint32_t kReserveOrder = 10;
constexpr uint32_t kReserveUnits = 1u << kReserveOrder;
constexpr uint32_t kDepth = 4;            // commands outstanding
constexpr uint32_t kProbeEvery = 8;
constexpr uint32_t kProgress = 2048;

// ROUTES
// Node n is a level-1 node, the /9 of the top nine bits of n in table kFirstVrf + n / 512. Its child index i is
// a /17, and octet t (below 128) is the /24 of that third octet inside it. A region of two /24s is a level-2
// list node in the node's list array, and a lone /24 is a leaf in its leaf array.
Route slash24(uint32_t family, uint32_t node, uint32_t index, uint32_t octet) {
  uint32_t word = ((node % kNodesPerTable) << 23) | (index << 15) | (octet << 8);
  uint32_t next_hop = 1 + (node * 4099 + index * 131 + octet) % 0xffffe;
  return {family, kFirstVrf + node / kNodesPerTable, static_cast<u128>(word) << 96, 24, next_hop};
}

// Two /32s below the first /24 of a region make a level-3 list node below the region's level-2 node
Route host(uint32_t family, uint32_t node, uint32_t index, uint32_t low) {
  Route route = slash24(family, node, index, kFirstOctet);
  route.prefix |= static_cast<u128>(low) << 96;
  route.length = 32;
  route.next_hop = 1 + (route.next_hop + low) % 0xffffe;
  return route;
}

uint32_t level_limit(uint32_t family, uint32_t level) {
  return std::min<uint32_t>(kStages - 1, family == kIpv4 ? 16 + level : level + 4);
}

std::string family_name(uint32_t family) { return family == kIpv4 ? "IPv4" : "IPv6"; }

// Units of one bank that a request of the given order can take without the reserve
uint32_t spare_units(uint32_t bank, uint32_t order) {
  std::string problem;
  uint32_t below = 0, large = 0;
  for (const Block& block : free_blocks(Backdoor::instance(), problem)) {
    if (block.memory != bank) continue;
    uint32_t block_order = 31 - __builtin_clz(block.count);
    if (block_order >= kReserveOrder)
      large += block.count;
    else if (block_order >= order)
      below += block.count;
  }
  return below + (large > kReserveUnits ? large - kReserveUnits : 0);
}

// GROUP WATCH
// Follows the leaf and internal stage of every level-0 and level-1 node between samples. A group that changed
// stage while it kept its children has moved.
class GroupWatch {
 public:
  explicit GroupWatch(uint32_t family) : family_(family) {}

  void sample(const std::string& when) {
    std::map<Key, GroupPlace> now;
    uint32_t leaf_moves = 0, internal_moves = 0, one_bank = 0, internal_groups = 0;
    std::map<uint32_t, uint32_t> internal_banks, leaf_banks;
    for (uint32_t vrf = kFirstVrf; vrf < kFirstVrf + 2; ++vrf) {
      for (const GroupPlace& place : group_places(Backdoor::instance(), family_, vrf, 2)) {
        Key key{vrf, place.level, place.path};
        now[key] = place;
        auto last = places_.find(key);
        if (last != places_.end()) {
          const GroupPlace& before = last->second;
          if (before.leaves && place.leaves && before.leaf_stage != place.leaf_stage) ++leaf_moves;
          if (before.internals && place.internals && before.internal_stage != place.internal_stage) ++internal_moves;
        }
        if (place.level != 1) continue;
        if (place.leaves) ++leaf_banks[place.leaf_stage];
        if (!place.internals) continue;
        ++internal_groups;
        ++internal_banks[place.internal_stage];
        uint32_t high = std::min(level_limit(family_, 2), place.lowest_child_stage - 1);
        if (high <= place.stage + 1) ++one_bank;
      }
    }
    places_ = now;
    leaf_moves_ += leaf_moves;
    internal_moves_ += internal_moves;
    printf("INFO %s %s: %u level-1 internal groups, %u of them with a window of one bank, %u leaf and %u internal "
           "group moves since the last sample\n",
           family_name(family_).c_str(), when.c_str(), internal_groups, one_bank, leaf_moves, internal_moves);
    printf("INFO %s %s: level-1 internal groups by bank:%s, leaf groups by bank:%s\n", family_name(family_).c_str(),
           when.c_str(), histogram(internal_banks).c_str(), histogram(leaf_banks).c_str());
  }

  // The groups of one level-1 node, empty when it has none
  bool find(uint32_t node, GroupPlace& place) const {
    Route route = slash24(family_, node, 0, 0);
    auto found = places_.find(Key{route.vrf, 1, route.prefix & prefix_mask(9)});
    if (found == places_.end()) return false;
    place = found->second;
    return true;
  }

  // Most common bank of the level-1 internal groups
  uint32_t internal_bank() const {
    std::map<uint32_t, uint32_t> banks;
    for (const auto& [key, place] : places_)
      if (place.level == 1 && place.internals) ++banks[place.internal_stage];
    uint32_t best = 0;
    for (const auto& [bank, count] : banks)
      if (count > banks[best]) best = bank;
    return best;
  }

  uint32_t leaf_moves() const { return leaf_moves_; }
  uint32_t internal_moves() const { return internal_moves_; }

 private:
  using Key = std::tuple<uint32_t, uint32_t, u128>;

  static std::string histogram(const std::map<uint32_t, uint32_t>& counts) {
    std::string text;
    for (const auto& [bank, count] : counts) text += " " + std::to_string(bank) + " (" + std::to_string(count) + ")";
    return text.empty() ? " none" : text;
  }

  uint32_t family_;
  std::map<Key, GroupPlace> places_;
  uint32_t leaf_moves_ = 0;
  uint32_t internal_moves_ = 0;
};

// LOAD
// The model cannot withdraw a refused insert once later ones are applied over it, so the first no-memory ends the
// test after its report.
class MoveLoad {
 public:
  MoveLoad(Harness& harness, uint32_t family, const std::string& name)
      : harness_(harness), family_(family), name_(name), watch_(family) {}

  void begin() {
    start(harness_);
    std::string missing = Backdoor::instance().missing(true);
    if (!missing.empty()) harness_.fatal("backdoor incomplete: " + missing);
    harness_.audit_each_commit = false;
    harness_.set_command_gaps(0, 0);
    harness_.set_completion_ready(1.0);
    harness_.on_completion = [this](const Command& command, const Completion& completion) {
      ++completed_;
      if (completion.status != kNoMemory) return;
      report_refusal(Backdoor::instance(), command, name_);
      printf("MEASURE %s: first no-memory at insert %zu of those sent, %s\n", name_.c_str(), completed_,
             phase_.c_str());
      harness_.fatal("insert " + command.str() + " completed with no-memory " + phase_);
    };
    lookup_load(kFillLookupLoad);
    begin_cycle_ = harness_.cycle();
  }

  void lookup_load(double rate) {
    harness_.set_load(rate, LoadShape::kEven, [this](std::mt19937_64& rng) { return pool_.pick(rng); });
  }

  void send(const Route& route) {
    harness_.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
    pool_.add(route.family, route.vrf, route.prefix, route.length);
    sent_.push_back(route);
    harness_.run_until([this] { return harness_.commands_outstanding() + harness_.beats_queued() / 3 < kDepth; },
                       200000, "commands in flight to complete");
    if (sent_.size() % kProgress == 0)
      printf("INFO cycle %llu: %zu inserts\n", static_cast<unsigned long long>(harness_.cycle()), sent_.size());
  }

  // Sends one insert alone and prints its time from the last beat taken to its completion
  void timed_send(const Route& route) {
    drain(harness_);
    harness_.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
    pool_.add(route.family, route.vrf, route.prefix, route.length);
    sent_.push_back(route);
    harness_.run_until([this] { return harness_.beats_queued() == 0; }, 100000, "the timed insert to be taken");
    const uint64_t accepted = harness_.cycle();
    const uint64_t lookups_before = harness_.stats.lookups_sent;
    harness_.run_until([this] { return harness_.commands_outstanding() == 0; }, 5000000,
                       "the timed insert to complete");
    const uint64_t cycles = harness_.cycle() - accepted;
    const double share = static_cast<double>(harness_.stats.lookups_sent - lookups_before) /
                         static_cast<double>(std::max<uint64_t>(cycles, 1));
    printf("MEASURE %s: move command %llu cycles from accept to completion, lookups in %.1f percent of cycles\n",
           name_.c_str(), static_cast<unsigned long long>(cycles), 100.0 * share);
    if (share < kLookupLoad - 0.01)
      harness_.error("lookup load fell below 74.4 percent of cycles during the timed insert");
  }

  void region(uint32_t node, uint32_t index) {
    send(slash24(family_, node, index, kFirstOctet));
    send(slash24(family_, node, index, kSecondOctet));
  }

  void leaves(uint32_t node, uint32_t first, uint32_t count) {
    for (uint32_t index = first; index < first + count; ++index) send(slash24(family_, node, index, kFirstOctet));
  }

  // Settles, audits and samples the groups
  void checkpoint(const std::string& when) {
    settle(harness_, when);
    phase_ = "in the load after the checkpoint " + when;
    watch_.sample(when);
    std::string usage;
    for (uint32_t stage = 0; stage < kStages; ++stage)
      usage += " " + std::to_string(harness_.last_audit.bank_units[stage]);
    printf("INFO %s, reachable units per bank:%s\n", when.c_str(), usage.c_str());
  }

  void print_bank(uint32_t bank, const std::string& when) {
    printf("INFO %s, %s, %u units spare for order %u and more\n", when.c_str(),
           memory_blocks(Backdoor::instance(), bank).c_str(), spare_units(bank, kEatOrder), kEatOrder);
  }

  void print_node(uint32_t node, const std::string& what) {
    GroupPlace place;
    if (!watch_.find(node, place)) {
      printf("INFO %s: node %u not found\n", what.c_str(), node);
      return;
    }
    uint32_t high = std::min(level_limit(family_, 2), place.lowest_child_stage - 1);
    printf("INFO %s: node %u in bank %u, %u leaves in bank %u, %u list or bitmap children in bank %u, internal "
           "window banks %u to %u\n",
           what.c_str(), node, place.stage, place.leaves, place.leaf_stage, place.internals, place.internal_stage,
           place.stage + 1, high);
  }

  // Grows eaters by one region until the bank has no block of kEatOrder or more outside its reserve. An eater frees
  // a block of 32 units as it grows, so a pass can leave a new block of 64 behind.
  void eat(uint32_t bank, uint32_t first_eater) {
    for (uint32_t pass = 0; pass < kEatPasses && next_eater_ < kEaters; ++pass) {
      uint32_t spare = spare_units(bank, kEatOrder);
      if (spare == 0) break;
      for (uint32_t count = (spare >> kEatOrder) + 1; count && next_eater_ < kEaters; --count)
        region(first_eater + next_eater_++, kRegionBase + kEaterRegions);
      drain(harness_);
      harness_.run(4 * kLatency);
      harness_.wait_allocator_quiet(50000);
    }
    print_bank(bank, "after " + std::to_string(next_eater_) + " eaters grew");
  }

  void end() {
    phase_ = "at the end";
    harness_.stop_load();
    flush_lookups(harness_);
    for (size_t i = 0; i < sent_.size(); i += kProbeEvery)
      probe(harness_, sent_[i].family, sent_[i].vrf, sent_[i].prefix, sent_[i].length);
    flush_lookups(harness_);
    checkpoint("at the end");
    harness_.on_completion = nullptr;
    printf("MEASURE %s: %zu inserts, none refused, %llu cycles, %llu lookups checked, %u leaf and %u internal group "
           "moves seen\n",
           name_.c_str(), sent_.size(), static_cast<unsigned long long>(harness_.cycle() - begin_cycle_),
           static_cast<unsigned long long>(harness_.stats.results_checked), watch_.leaf_moves(),
           watch_.internal_moves());
    if (harness_.model.route_count() != sent_.size())
      harness_.error("the model holds " + std::to_string(harness_.model.route_count()) + " routes after " +
                     std::to_string(sent_.size()) + " distinct inserts");
  }

  GroupWatch& watch() { return watch_; }

 private:
  Harness& harness_;
  uint32_t family_;
  std::string name_;
  GroupWatch watch_;
  KeyPool pool_;
  std::vector<Route> sent_;
  size_t completed_ = 0;
  uint32_t next_eater_ = 0;
  uint64_t begin_cycle_ = 0;
  std::string phase_ = "in the set-up";
};

// Fillers grow one region a round up to nine, 36 units each in blocks of 64, which is more than one bank holds
void fill_rounds(MoveLoad& load, uint32_t first_filler, uint32_t bank) {
  for (uint32_t round = 1; round < kFillRegions; ++round) {
    if (round == kFillRegions - 1) load.lookup_load(kLookupLoad);
    for (uint32_t filler = 0; filler < kFillers; ++filler) load.region(first_filler + filler, kRegionBase + round);
    if (round < kFillRegions - 2) continue;
    std::string when = "after " + std::to_string(round + 1) + " regions a filler";
    load.checkpoint(when);
    load.print_bank(bank, when);
  }
}

// WINDOW OF ONE BANK
// Every filler has a level-3 list below its first region. Under a rule that puts that list in the bank after the
// filler's list array, the list array can move nowhere once its own bank holds only split tails.
void test_window_full(Harness& harness, uint32_t family, const std::string& name) {
  MoveLoad load(harness, family, name);
  load.begin();
  for (uint32_t filler = 0; filler < kFillers; ++filler) {
    load.region(filler, kRegionBase);
    load.send(host(family, filler, kRegionBase, 1));
    load.send(host(family, filler, kRegionBase, 2));
  }
  load.checkpoint("after the first region of every filler");
  load.print_node(0, "first filler");
  uint32_t bank = load.watch().internal_bank();
  load.print_bank(bank, "after the first region of every filler");
  fill_rounds(load, 0, bank);
  load.end();
}

void test_window_full_ipv4(Harness& harness, TestContext&) { test_window_full(harness, kIpv4, "window_full_ipv4"); }
void test_window_full_ipv6(Harness& harness, TestContext&) { test_window_full(harness, kIpv6, "window_full_ipv6"); }

// MOVES
// The node under test comes first, so that its leaf array takes the lowest empty bank and its list array the
// bank that the eaters and fillers then fill. The fillers grow past one bank, the eaters take every block of 64
// units or more that is left outside the reserve, and the last insert needs a block of that size for each group
// of the node under test.
enum class Scenario { kGroups, kConversion, kRemoval, kDouble };

constexpr uint32_t kLeafNodes = 19;      // leaf groups spread over banks 2 to 19, one bank taking two
constexpr uint32_t kSplitIndex = 2;      // a middle leaf of the node under test
constexpr uint32_t kBitmapIndex = 200;   // two regions of 17 /24s, two level-2 bitmap nodes
constexpr uint32_t kFullListIndex = 202; // region of 16 /24s, a full level-2 list
constexpr uint32_t kFullList = 16;
constexpr uint32_t kNodeLists = 8;       // 32 units, 36 after a split
constexpr uint32_t kNodeListIndex = 40;  // same quarter as the leaves

// Leaves that fill a block of 32 units, and the leaves of a split node, which fill one of 64 and shrink to more
// than 32
uint32_t leaf_count(uint32_t family) { return family == kIpv4 ? 32 : 8; }
uint32_t split_leaves(uint32_t family) { return family == kIpv4 ? 34 : 10; }

// Scenarios that share one fill take consecutive nodes, each set up before the eaters and fillers, and each last
// insert follows its own round of eaters. The removal node must come first, so that its leaf array takes the
// emptiest bank before the others place anything.
void test_moves(Harness& harness, uint32_t family, const std::vector<Scenario>& scenarios, const std::string& name) {
  MoveLoad load(harness, family, name);
  load.begin();
  std::vector<uint32_t> nodes;
  uint32_t first_eater = 0;
  for (Scenario scenario : scenarios) {
    nodes.push_back(first_eater);
    first_eater += scenario == Scenario::kGroups ? kLeafNodes : 1;
  }
  const uint32_t first_filler = first_eater + kEaters;

  // Nodes under test
  for (size_t i = 0; i < scenarios.size(); ++i) {
    const uint32_t node = nodes[i];
    if (scenarios[i] == Scenario::kGroups) {
      for (uint32_t leaf_node = node; leaf_node < node + kLeafNodes; ++leaf_node)
        load.leaves(leaf_node, 0, leaf_count(family));
    } else if (scenarios[i] == Scenario::kConversion) {
      for (uint32_t index = kBitmapIndex; index < kBitmapIndex + 2; ++index)
        for (uint32_t octet = 0; octet <= kFullList; ++octet) load.send(slash24(family, node, index, octet));
      for (uint32_t octet = 0; octet < kFullList; ++octet) load.send(slash24(family, node, kFullListIndex, octet));
      load.region(node, kRegionBase);
    } else {
      load.leaves(node, 0, split_leaves(family));
      if (scenarios[i] == Scenario::kDouble)
        for (uint32_t region = 0; region < kNodeLists; ++region) load.region(node, kNodeListIndex + region);
    }
  }

  // Eaters and fillers
  for (uint32_t eater = 0; eater < kEaters; ++eater)
    for (uint32_t region = 0; region < kEaterRegions; ++region) load.region(first_eater + eater, kRegionBase + region);
  for (uint32_t filler = 0; filler < kFillers; ++filler) load.region(first_filler + filler, kRegionBase);
  load.checkpoint("after the first region of every filler");
  std::vector<uint32_t> banks;
  for (size_t i = 0; i < scenarios.size(); ++i) {
    load.print_node(nodes[i], "node under test");
    GroupPlace place;
    bool found = load.watch().find(nodes[i], place);
    uint32_t bank = load.watch().internal_bank();
    if (found && place.internals) bank = place.internal_stage;
    if (found && scenarios[i] == Scenario::kRemoval) bank = place.leaf_stage;
    banks.push_back(bank);
  }
  for (uint32_t bank : banks)
    if (bank != banks.front())
      harness.error("the groups under test sit in banks " + std::to_string(banks.front()) + " and " +
                    std::to_string(bank) + ", one fill cannot fill both");
  fill_rounds(load, first_filler, banks.front());

  // Last inserts
  for (size_t i = 0; i < scenarios.size(); ++i) {
    const uint32_t node = nodes[i];
    load.eat(banks.front(), first_eater);
    load.print_node(node, "node under test before the last insert");
    GroupPlace before;
    bool found = load.watch().find(node, before);
    if (scenarios[i] == Scenario::kGroups) {
      for (uint32_t leaf_node = node; leaf_node < node + kLeafNodes; ++leaf_node)
        load.send(slash24(family, leaf_node, leaf_count(family), kFirstOctet));
    } else if (scenarios[i] == Scenario::kConversion) {
      load.send(slash24(family, node, kFullListIndex, kFullList));
    } else {
      load.send(slash24(family, node, kSplitIndex, kSecondOctet));
    }
    load.checkpoint("after the last insert");
    load.print_node(node, "node under test after the last insert");

    // A shared fill must still force the move of its scenario
    if (scenarios.size() < 2) continue;
    GroupPlace after;
    if (!found || !load.watch().find(node, after)) {
      harness.error("node " + std::to_string(node) + " not found around its last insert");
    } else if (scenarios[i] == Scenario::kRemoval && after.leaf_stage == before.leaf_stage) {
      harness.error("the leaf group of the removal node stayed in bank " + std::to_string(before.leaf_stage));
    } else if (scenarios[i] == Scenario::kConversion && after.internal_stage == before.internal_stage) {
      harness.error("the internal group of the conversion node stayed in bank " +
                    std::to_string(before.internal_stage));
    }
  }
  load.end();
}

void test_moves(Harness& harness, uint32_t family, Scenario scenario, const std::string& name) {
  test_moves(harness, family, std::vector<Scenario>{scenario}, name);
}

void test_move_groups_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, Scenario::kGroups, "move_groups_ipv4");
}
void test_move_groups_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, Scenario::kGroups, "move_groups_ipv6");
}
void test_move_conversion_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, Scenario::kConversion, "move_conversion_ipv4");
}
void test_move_conversion_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, Scenario::kConversion, "move_conversion_ipv6");
}
void test_move_removal_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, Scenario::kRemoval, "move_removal_ipv4");
}
void test_move_removal_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, Scenario::kRemoval, "move_removal_ipv6");
}
void test_move_double_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, Scenario::kDouble, "move_double_ipv4");
}
void test_move_double_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, Scenario::kDouble, "move_double_ipv6");
}

// One leaf below the level-0 node for each eater turns that node into a bitmap node with the next level-1 node.
// IPv6 level-1 groups opened after that start two stages on, in the bank that the fillers fill, and the ones
// opened before it one stage on.
void open_level0_bitmap(MoveLoad& load, uint32_t family, uint32_t first_eater) {
  for (uint32_t eater = first_eater; eater < first_eater + kEaters; ++eater)
    load.send(slash24(family, eater, 0, kFirstOctet));
}

// SHARED FILL
// The removal node opens its leaf array first, in the lowest bank of its range, while every bank is still empty.
// The leaves of the openers then make the level-0 node a bitmap node, so that the conversion node, the eaters and
// the fillers open their internal groups in that same bank in both families. Each last insert gets eaters of its
// own, because the move before it frees a block of order 6 in the bank.
constexpr uint32_t kSharedEaters = 32;

void eat_bank(Harness& harness, MoveLoad& load, uint32_t bank, uint32_t& next_eater, uint32_t end_eater) {
  for (uint32_t pass = 0; pass < kEatPasses && next_eater < end_eater; ++pass) {
    uint32_t spare = spare_units(bank, kEatOrder);
    if (spare == 0) break;
    for (uint32_t count = (spare >> kEatOrder) + 1; count && next_eater < end_eater; --count)
      load.region(next_eater++, kRegionBase + kEaterRegions);
    drain(harness);
    harness.run(4 * kLatency);
    harness.wait_allocator_quiet(50000);
  }
  load.print_bank(bank, "after " + std::to_string(next_eater) + " nodes grew");
  if (spare_units(bank, kEatOrder) != 0)
    harness.error("set-up: bank " + std::to_string(bank) + " keeps a block of order " + std::to_string(kEatOrder) +
                  " or more outside its reserve");
}

void test_removal_conversion(Harness& harness, uint32_t family, const std::string& name) {
  MoveLoad load(harness, family, name);
  load.begin();
  const uint32_t removal = 0;
  const uint32_t conversion = 1;
  const uint32_t first_eater = 2;
  const uint32_t first_filler = first_eater + kSharedEaters;

  // Nodes under test
  load.leaves(removal, 0, split_leaves(family));
  open_level0_bitmap(load, family, first_eater);
  for (uint32_t index = kBitmapIndex; index < kBitmapIndex + 2; ++index)
    for (uint32_t octet = 0; octet <= kFullList; ++octet) load.send(slash24(family, conversion, index, octet));
  for (uint32_t octet = 0; octet < kFullList; ++octet) load.send(slash24(family, conversion, kFullListIndex, octet));
  load.region(conversion, kRegionBase);

  // Eaters and fillers
  for (uint32_t eater = first_eater; eater < first_filler; ++eater)
    for (uint32_t region = 0; region < kEaterRegions; ++region) load.region(eater, kRegionBase + region);
  for (uint32_t filler = first_filler; filler < first_filler + kFillers; ++filler) load.region(filler, kRegionBase);
  load.checkpoint("after the first region of every filler");
  load.print_node(removal, "removal node");
  load.print_node(conversion, "conversion node");
  GroupPlace removal_place, conversion_place;
  if (!load.watch().find(removal, removal_place) || !load.watch().find(conversion, conversion_place))
    harness.fatal("a node under test is missing after its set-up");
  const uint32_t bank = removal_place.leaf_stage;
  if (conversion_place.internal_stage != bank)
    harness.fatal("set-up: the removal node's leaves sit in bank " + std::to_string(bank) +
                  " and the conversion node's lists in bank " + std::to_string(conversion_place.internal_stage));
  fill_rounds(load, first_filler, bank);

  // Last inserts
  uint32_t next_eater = first_eater;
  const uint32_t removal_eaters = first_eater + kSharedEaters / 2;
  eat_bank(harness, load, bank, next_eater, removal_eaters);
  load.print_node(removal, "removal node before its last insert");
  load.send(slash24(family, removal, kSplitIndex, kSecondOctet));
  load.checkpoint("after the removal insert");
  load.print_node(removal, "removal node after its last insert");
  GroupPlace after;
  if (!load.watch().find(removal, after) || after.leaf_stage == bank)
    harness.error("the leaf group of the removal node did not leave bank " + std::to_string(bank));

  next_eater = std::max(next_eater, removal_eaters);
  eat_bank(harness, load, bank, next_eater, first_filler);
  if (!load.watch().find(conversion, conversion_place) || conversion_place.internal_stage != bank)
    harness.error("the conversion node's lists left bank " + std::to_string(bank) + " before its last insert");
  load.print_node(conversion, "conversion node before its last insert");
  load.send(slash24(family, conversion, kFullListIndex, kFullList));
  load.checkpoint("after the conversion insert");
  load.print_node(conversion, "conversion node after its last insert");
  if (!load.watch().find(conversion, after) || after.internal_stage == bank)
    harness.error("the internal group of the conversion node did not leave bank " + std::to_string(bank));
  load.end();
}

void test_move_removal_conversion_ipv4(Harness& harness, TestContext&) {
  test_removal_conversion(harness, kIpv4, "move_removal_conversion_ipv4");
}
void test_move_removal_conversion_ipv6(Harness& harness, TestContext&) {
  test_removal_conversion(harness, kIpv6, "move_removal_conversion_ipv6");
}

// REFUSALS AFTER A GRANT
// The node under test is built before the eaters and fillers, so that the group under test opens in the bank they
// fill. Its last insert is refused there after an earlier request of the same command was granted.
constexpr uint32_t kParentRegions = 11;
constexpr uint32_t kParentFullRegion = 5;  // middle of the list array, so its removal is a copy and not a slice
constexpr uint32_t kGrantOrderLow = 4;     // the new 16-unit bitmap array needs a free block of 16 or 32
constexpr uint32_t kGrantOrderHigh = 5;
constexpr uint32_t kGroupChildren = 256;
constexpr uint32_t kGroupChildrenLeast = 17;  // fewer children leave the node a list

struct MoveCase {
  std::string name;
  uint32_t family = kIpv4;
  bool leaf_group = false;  // the group under test is the node's leaf group
  bool needs_grant = false; // a block of order 4 or 5 must be left for the grant that comes before the refusal
  bool timed = false;
  std::function<void(MoveLoad&)> build;
  Route last;
};

uint32_t largest_small_block(uint32_t bank) {
  std::string problem;
  uint32_t largest = 0;
  for (const Block& block : free_blocks(Backdoor::instance(), problem)) {
    uint32_t order = 31 - __builtin_clz(block.count);
    if (block.memory == bank && order >= kGrantOrderLow && order <= kGrantOrderHigh)
      largest = std::max(largest, block.count);
  }
  return largest;
}

void run_move_case(Harness& harness, const MoveCase& test) {
  MoveLoad load(harness, test.family, test.name);
  load.begin();
  const uint32_t node = 0;
  const uint32_t first_eater = 1;
  const uint32_t first_filler = first_eater + kSharedEaters;
  open_level0_bitmap(load, test.family, first_eater);
  test.build(load);

  // Eaters and fillers
  for (uint32_t eater = first_eater; eater < first_filler; ++eater)
    for (uint32_t region = 0; region < kEaterRegions; ++region) load.region(eater, kRegionBase + region);
  for (uint32_t filler = first_filler; filler < first_filler + kFillers; ++filler) load.region(filler, kRegionBase);
  load.checkpoint("after the first region of every filler");
  load.print_node(node, "node under test");
  GroupPlace before;
  if (!load.watch().find(node, before)) harness.fatal("node under test not found after its set-up");
  const uint32_t bank = test.leaf_group ? before.leaf_stage : before.internal_stage;
  fill_rounds(load, first_filler, bank);
  uint32_t next_eater = first_eater;
  eat_bank(harness, load, bank, next_eater, first_filler);

  // The refusal must come from this bank, after the grant
  if (test.needs_grant && largest_small_block(bank) == 0)
    harness.error("set-up: bank " + std::to_string(bank) + " has no free block of 16 or 32 units for the grant");
  if (!load.watch().find(node, before)) harness.fatal("node under test not found before its last insert");
  const uint32_t stage_before = test.leaf_group ? before.leaf_stage : before.internal_stage;
  if (stage_before != bank)
    harness.error("set-up: the group under test left bank " + std::to_string(bank) + " for bank " +
                  std::to_string(stage_before) + " during the fill");
  load.print_node(node, "node under test before the last insert");

  // Last insert
  if (test.timed) {
    load.timed_send(test.last);
  } else {
    load.send(test.last);
  }
  load.checkpoint("after the last insert");
  load.print_node(node, "node under test after the last insert");
  GroupPlace after;
  if (!load.watch().find(node, after)) {
    harness.error("node under test not found after its last insert");
  } else {
    const uint32_t stage_after = test.leaf_group ? after.leaf_stage : after.internal_stage;
    printf("INFO %s group of the node under test: bank %u before the last insert, bank %u after\n",
           test.leaf_group ? "leaf" : "internal", stage_before, stage_after);
    if (stage_after == stage_before)
      harness.error(std::string("the ") + (test.leaf_group ? "leaf" : "internal") + " group stayed in bank " +
                    std::to_string(stage_before));
  }
  load.end();
}

// A level-1 list of ten regions and one full list in the middle. The conversion takes a new 16-unit bitmap array
// from a tail of the filled bank, then finds no block for the 40-unit copy of the list array. IPv6 copies are
// covered, so only the missing block refuses them.
void test_move_conversion_parent_list(Harness& harness, TestContext&) {
  MoveCase test;
  test.name = "move_conversion_parent_list";
  test.family = kIpv6;
  test.needs_grant = true;
  const uint32_t full = kRegionBase + kParentFullRegion;
  test.build = [full](MoveLoad& load) {
    for (uint32_t index = kRegionBase; index < kRegionBase + kParentRegions; ++index) {
      if (index != full) {
        load.region(0, index);
        continue;
      }
      for (uint32_t octet = 0; octet < kFullList; ++octet) load.send(slash24(kIpv6, 0, index, octet));
    }
  };
  test.last = slash24(kIpv6, 0, full, kFullList);
  run_move_case(harness, test);
}

// A level-1 list of 16 leaves converts on a 17th, and its leaf array of quarter 0 must be copied with the new leaf
// in the filled bank. IPv6 leaves make that copy 68 units, so the bank refuses it and does not only fail to admit it.
void test_move_conversion_leaf(Harness& harness, TestContext&) {
  MoveCase test;
  test.name = "move_conversion_leaf";
  test.family = kIpv6;
  test.leaf_group = true;
  test.build = [](MoveLoad& load) { load.leaves(0, 0, kFullList); };
  test.last = slash24(kIpv6, 0, kFullList, kFirstOctet);
  run_move_case(harness, test);
}

// A level-1 bitmap node whose children are level-2 bitmap nodes, the last of them converted by the timed insert
void test_move_bitmap_group(Harness& harness, TestContext& context) {
  const uint32_t children = context.routes ? context.routes : kGroupChildren;
  if (children < kGroupChildrenLeast || children > kGroupChildren)
    harness.fatal("+routes= must give 17 to 256 children, not " + std::to_string(children));
  MoveCase test;
  test.name = "move_bitmap_group";
  test.family = kIpv4;
  test.timed = true;
  test.build = [children](MoveLoad& load) {
    for (uint32_t index = 0; index < children; ++index) {
      uint32_t octets = index + 1 < children ? kFullList + 1 : kFullList;
      for (uint32_t octet = 0; octet < octets; ++octet) load.send(slash24(kIpv4, 0, index, octet));
    }
  };
  test.last = slash24(kIpv4, 0, children - 1, kFullList);
  printf("INFO move_bitmap_group: %u level-2 bitmap nodes in the group after the last insert\n", children);
  run_move_case(harness, test);
}

const TestEntry kMoveTests[] = {
    {"window_full_ipv4", true, test_window_full_ipv4, nullptr},
    {"window_full_ipv6", true, test_window_full_ipv6, nullptr},
    {"move_groups_ipv4", true, test_move_groups_ipv4, nullptr},
    {"move_groups_ipv6", true, test_move_groups_ipv6, nullptr},
    {"move_conversion_ipv4", true, test_move_conversion_ipv4, nullptr},
    {"move_conversion_ipv6", true, test_move_conversion_ipv6, nullptr},
    {"move_removal_ipv4", true, test_move_removal_ipv4, nullptr},
    {"move_removal_ipv6", true, test_move_removal_ipv6, nullptr},
    {"move_removal_conversion_ipv4", true, test_move_removal_conversion_ipv4, nullptr},
    {"move_removal_conversion_ipv6", true, test_move_removal_conversion_ipv6, nullptr},
    {"move_double_ipv4", true, test_move_double_ipv4, nullptr},
    {"move_double_ipv6", true, test_move_double_ipv6, nullptr},
    {"move_conversion_parent_list", true, test_move_conversion_parent_list, nullptr},
    {"move_conversion_leaf", true, test_move_conversion_leaf, nullptr},
    {"move_bitmap_group", true, test_move_bitmap_group, nullptr},
};

TestRegistration registration(kMoveTests);

}  // namespace

}  // namespace pys
