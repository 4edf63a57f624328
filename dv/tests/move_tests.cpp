#include <algorithm>
#include <cstdio>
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
  // A fill of one bank cannot force both moves, so the rest of the run would prove nothing
  for (uint32_t bank : banks)
    if (bank != banks.front())
      harness.fatal("the groups under test sit in banks " + std::to_string(banks.front()) + " and " +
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
void test_move_removal_conversion_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, {Scenario::kRemoval, Scenario::kConversion}, "move_removal_conversion_ipv4");
}
void test_move_removal_conversion_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, {Scenario::kRemoval, Scenario::kConversion}, "move_removal_conversion_ipv6");
}
void test_move_double_ipv4(Harness& harness, TestContext&) {
  test_moves(harness, kIpv4, Scenario::kDouble, "move_double_ipv4");
}
void test_move_double_ipv6(Harness& harness, TestContext&) {
  test_moves(harness, kIpv6, Scenario::kDouble, "move_double_ipv6");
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
};

TestRegistration registration(kMoveTests);

}  // namespace

}  // namespace pys
