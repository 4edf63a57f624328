#include <algorithm>
#include <cstdio>

#include "capacity_report.h"
#include "route_tables.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr uint32_t kTableSize = 16384;
constexpr uint32_t kChurnedVrf = 130;
constexpr uint32_t kSecondVrf = 131;
constexpr uint32_t kChurnCommands = 10000;
constexpr uint32_t kFreshCandidates = 4096;
constexpr size_t kChurnLimit = 2048;  // starting routes out, and new routes in, at once
constexpr uint32_t kRefusalsReported = 3;
constexpr double kChurnLookupLoad = 0.25;

void quiet(Harness& harness) {
  harness.audit_each_commit = false;
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
}

void send_paced(Harness& harness, const Route& route, bool insert, size_t depth) {
  if (insert)
    harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
  else
    harness.remove(route.family, route.vrf, route.prefix, route.length);
  harness.run_until([&] { return harness.commands_outstanding() + harness.beats_queued() / 3 < depth; }, 200000,
                    "commands in flight to complete");
}

void print_banks(Harness& harness, const std::string& when) {
  std::string usage;
  for (uint32_t stage = 0; stage < kStages; ++stage)
    usage += " " + std::to_string(harness.last_audit.bank_units[stage]);
  printf("INFO %s, reachable units per bank:%s\n", when.c_str(), usage.c_str());
}

std::vector<size_t> prefix_order(const std::vector<Route>& routes) {
  std::vector<size_t> order(routes.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::sort(order.begin(), order.end(), [&routes](size_t a, size_t b) {
    return std::make_pair(routes[a].prefix, routes[a].length) < std::make_pair(routes[b].prefix, routes[b].length);
  });
  return order;
}

// CHURN
// Starting routes go out and come back with their own next hop, and new routes come and go again, mostly in
// runs of prefix-order neighbours and seven steps outward in ten, so that whole nodes empty and fill. The
// table ends as it started.
void churn(Harness& harness, const std::vector<Route>& start, const std::vector<Route>& fresh, uint32_t commands) {
  std::mt19937_64& rng = harness.rng;
  std::vector<size_t> start_order = prefix_order(start);
  std::vector<size_t> fresh_order = prefix_order(fresh);
  std::vector<bool> is_out(start.size(), false);
  std::vector<bool> is_added(fresh.size(), false);
  std::vector<size_t> out, added;
  size_t start_at = 0, fresh_at = 0;
  uint32_t sent = 0;

  auto next_in_run = [&rng](const std::vector<size_t>& order, size_t& at) {
    at = rng() % 16 ? (at + 1) % order.size() : rng() % order.size();
    return order[at];
  };
  auto take = [&rng](std::vector<size_t>& from) {
    size_t at = rng() % from.size();
    size_t value = from[at];
    from[at] = from.back();
    from.pop_back();
    return value;
  };
  auto send = [&](const Route& route, bool insert) {
    send_paced(harness, route, insert, 4);
    ++sent;
  };

  while (sent + out.size() + added.size() < commands) {
    uint32_t choice = rng() % 4;
    if ((choice & 1) && rng() % 1024 < 0.4 * 1024) choice &= 2;
    if (choice == 0 && out.size() < kChurnLimit) {
      size_t index = next_in_run(start_order, start_at);
      if (is_out[index]) continue;
      is_out[index] = true;
      out.push_back(index);
      send(start[index], false);
    } else if (choice == 1 && !out.empty()) {
      size_t index = take(out);
      is_out[index] = false;
      send(start[index], true);
    } else if (choice == 2 && added.size() < kChurnLimit) {
      size_t index = next_in_run(fresh_order, fresh_at);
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
  while (!out.empty()) send(start[take(out)], true);
  while (!added.empty()) send(fresh[take(added)], false);
  drain(harness);
  printf("INFO churn: %u commands on vrf %u\n", sent, start.front().vrf);
}

// SECOND TABLE AFTER CHURN
void test_capacity_second_vrf(Harness& harness, TestContext&) {
  harness.cycle_limit = 200000000;
  start(harness);
  quiet(harness);
  BgpTableMaker maker("bgp-ipv4-16k", kTableSize);
  std::vector<Route> first = maker.table(kChurnedVrf);
  std::vector<Route> fresh;
  for (uint32_t i = 0; i < kFreshCandidates; ++i) fresh.push_back(maker.another(kChurnedVrf));

  for (const Route& route : first) send_paced(harness, route, true, 6);
  settle(harness, "after the first load");
  KeyPool pool;
  for (const Route& route : first) pool.add(kIpv4, kChurnedVrf, route.prefix, route.length);
  harness.set_load(kChurnLookupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  churn(harness, first, fresh, kChurnCommands);
  harness.stop_load();
  flush_lookups(harness);
  settle(harness, "after the churn");
  print_banks(harness, "after the churn");

  // The same routes in a second table, keeping only the ones the block accepts
  std::vector<Route> second = BgpTableMaker("bgp-ipv4-16k", kTableSize).table(kSecondVrf);
  harness.allow_no_memory = true;
  harness.apply_at_completion = true;
  size_t completed = 0, refused = 0, first_refused = 0;
  harness.on_completion = [&](const Command& command, const Completion& completion) {
    if (command.vrf == kSecondVrf) ++completed;
    if (completion.status != kNoMemory) return;
    if (++refused == 1) {
      first_refused = completed;
      printf("MEASURE second table: first no-memory at its route %zu, with %zu routes held in both tables\n",
             completed, harness.model.route_count());
    }
    if (refused <= kRefusalsReported) report_refusal(Backdoor::instance(), command, "second table");
  };
  for (const Route& route : second) send_paced(harness, route, true, 6);
  drain(harness);
  harness.on_completion = nullptr;
  harness.apply_at_completion = false;
  harness.allow_no_memory = false;

  settle(harness, "after the second load");
  print_banks(harness, "after the second load");
  printf("MEASURE second table: %zu of %zu routes refused, first at route %zu, %zu routes held in both tables\n",
         refused, second.size(), first_refused, harness.model.route_count());
  if (refused)
    harness.error(std::to_string(refused) + " routes of the second table refused with about " +
                  std::to_string(harness.model.route_count()) + " routes in memory");
}

const TestEntry kCapacityTests[] = {
    {"capacity_second_vrf", true, test_capacity_second_vrf, nullptr},
};

TestRegistration registration(kCapacityTests);

}  // namespace

}  // namespace pys
