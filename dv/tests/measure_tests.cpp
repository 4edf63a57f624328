#include <algorithm>
#include <cstdio>

#include "../../sw/pys_lpm_regs.h"
#include "capacity_report.h"
#include "occupancy.h"
#include "route_tables.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr uint32_t kTableVrf = 1;
constexpr uint32_t kTableSize = 16384;
constexpr uint64_t kQuietCycles = 2000;  // unchanged allocator counts that count as quiet
constexpr uint64_t kQuietLimit = 200000;
constexpr uint32_t kUpdates = 2000;
constexpr double kPortGroupLoad = 0.744;  // 297.6 Mpps at 400 MHz
constexpr double kCyclesPerUpdate = 400.0;
constexpr double kBytesPerPrefix = 16.0;
constexpr uint32_t kCapacityWindow = 16;
constexpr uint32_t kRefusalLimit = 1000;
constexpr uint32_t kRefusalsReported = 3;  // refusals printed with their path and free blocks
constexpr uint32_t kProgressRoutes = 16384;
constexpr uint64_t kReclaimSample = 32;  // cycles between free-list walks of the reclamation watch

// HELPERS
const Backdoor& backdoor_or_fail(Harness& harness) {
  std::string missing = Backdoor::instance().missing(true);
  if (!missing.empty()) harness.fatal("occupancy cannot be measured, backdoor incomplete: " + missing);
  return Backdoor::instance();
}

void start_measure(Harness& harness) {
  start(harness);
  backdoor_or_fail(harness);
  harness.audit_each_commit = false;
  harness.set_completion_ready(1.0);
  harness.set_command_gaps(0, 0);
}

// Every route must be inserted, so the model predicts every completion
void load_all(Harness& harness, const std::vector<Route>& routes, const std::string& name) {
  uint64_t begin = harness.cycle();
  for (const Route& route : routes) harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
  if (!harness.drain(400 * routes.size() + 100000)) harness.fatal("table " + name + " did not load");
  printf("INFO table %s: %zu routes loaded in %llu cycles\n", name.c_str(), routes.size(),
         static_cast<unsigned long long>(harness.cycle() - begin));
}

// Runs until the free and held counts have stood still for kQuietCycles, and returns the cycle they last moved
uint64_t wait_quiet(Harness& harness, AllocatorWatch& watch) {
  uint64_t begin = harness.cycle();
  watch.sample(harness.cycle());
  while (harness.cycle() - watch.last_change() < kQuietCycles) {
    if (harness.cycle() - begin > kQuietLimit) {
      harness.error("allocator counts still moving " + std::to_string(kQuietLimit) + " cycles after the last command");
      break;
    }
    harness.tick();
    watch.sample(harness.cycle());
  }
  return watch.last_change();
}

Occupancy report_occupancy(Harness& harness, const std::string& name, size_t routes) {
  Occupancy occupancy = measure_occupancy(Backdoor::instance());
  const AuditReport& audit = harness.last_audit;
  uint64_t reachable_units = 0;
  for (uint32_t units : audit.bank_units) reachable_units += units;
  printf("MEASURE %s: %zu routes, %llu bank units and %u result entries occupied, %.0f bytes, %.2f bytes per route\n",
         name.c_str(), routes, static_cast<unsigned long long>(occupancy.units()), occupancy.result_entries,
         occupancy.bytes(), routes ? occupancy.bytes() / routes : 0.0);
  printf("INFO %s: reachable %llu units and %u entries, held %llu units and %u entries, %u leaves, %u lists, "
         "%u bitmaps\n",
         name.c_str(), static_cast<unsigned long long>(reachable_units), audit.result_entries,
         static_cast<unsigned long long>(occupancy.held_units()), occupancy.result_held, audit.kinds[1],
         audit.kinds[2], audit.kinds[3]);
  printf("INFO %s: occupied units per bank %s\n", name.c_str(), occupancy.banks().c_str());
  return occupancy;
}

uint32_t apb_read(Harness& harness, uint32_t address) {
  bool done = false;
  ApbResult result;
  harness.on_apb = [&](const ApbResult& answer) {
    done = true;
    result = answer;
  };
  harness.apb_access(false, address, 0);
  if (!harness.run_until([&done] { return done; }, 100, "APB read")) harness.fatal("APB read never completed");
  harness.on_apb = nullptr;
  if (result.error) harness.error("APB read of " + std::to_string(address) + " completed with pslverr_o");
  return result.read_data;
}

// The low word latches the high word, so the two reads need not be back to back
uint64_t stall_count(Harness& harness) {
  uint64_t low = apb_read(harness, PYS_LPM_CNT_UPD_STALL_LO_OFFSET);
  return low | static_cast<uint64_t>(apb_read(harness, PYS_LPM_CNT_UPD_STALL_HI_OFFSET)) << 32;
}

// Free units and the largest free block order of every memory, to show where an allocation could fail
std::string free_space(const MemoryView& memory) {
  std::string text;
  for (uint32_t target = 0; target <= kResultMemory; ++target) {
    int largest = -1;
    uint32_t head = 0;
    for (uint32_t order = 0; order <= 15; ++order)
      if (memory.free_head(target, order, head)) largest = static_cast<int>(order);
    text += (target ? ", " : "") + std::string(target == kResultMemory ? "result " : "bank " + std::to_string(target) + " ") +
            std::to_string(memory.free_units(target)) + " free, order " + std::to_string(largest);
  }
  return text;
}

// DENSITY
void measure_density(Harness& harness, const std::vector<Route>& routes, const std::string& name, bool judged) {
  start_measure(harness);
  printf("INFO table %s lengths: %s\n", name.c_str(), length_histogram(routes).c_str());
  load_all(harness, routes, name);
  AllocatorWatch watch(Backdoor::instance());
  wait_quiet(harness, watch);
  harness.audit(true, "after loading " + name);
  if (harness.model.route_count() != routes.size())
    harness.error("model holds " + std::to_string(harness.model.route_count()) + " routes after loading " +
                  std::to_string(routes.size()));
  Occupancy occupancy = report_occupancy(harness, name, routes.size());
  double per_prefix = occupancy.bytes() / routes.size();
  if (judged && per_prefix > kBytesPerPrefix)
    harness.error("density target missed: " + std::to_string(per_prefix) + " bytes per prefix, limit 16");
}

void test_density_bgp(Harness& harness, TestContext&) {
  BgpTableMaker maker("bgp-ipv4-16k", kTableSize);
  measure_density(harness, maker.table(kTableVrf), "bgp-ipv4-16k", true);
}

void test_density_even(Harness& harness, TestContext& context) {
  uint32_t count = context.routes ? context.routes : kTableSize;
  std::string name = count == kTableSize ? "even-ipv4-16k" : "even-ipv4-" + std::to_string(count);
  measure_density(harness, even_ipv4_table(name, count, kTableVrf), name, false);
}

// UPDATE RATE
void test_measure_updates(Harness& harness, TestContext&) {
  start_measure(harness);
  const Backdoor& backdoor = Backdoor::instance();
  BgpTableMaker maker("bgp-ipv4-16k", kTableSize);
  std::vector<Route> table = maker.table(kTableVrf);
  load_all(harness, table, "bgp-ipv4-16k");
  AllocatorWatch settle_watch(backdoor);
  wait_quiet(harness, settle_watch);

  // Half inserts of new prefixes from the same blocks, half deletes of loaded ones, mixed
  std::mt19937_64 order(table_seed("update-order"));
  std::vector<uint32_t> picks(table.size());
  for (uint32_t i = 0; i < picks.size(); ++i) picks[i] = i;
  for (uint32_t i = 0; i < kUpdates / 2; ++i) std::swap(picks[i], picks[i + order() % (picks.size() - i)]);
  std::vector<std::pair<bool, Route>> updates;
  for (uint32_t i = 0; i < kUpdates / 2; ++i) {
    updates.push_back({true, maker.another(kTableVrf)});
    updates.push_back({false, table[picks[i]]});
  }
  for (size_t i = updates.size(); i > 1; --i) std::swap(updates[i - 1], updates[order() % i]);

  KeyPool pool;
  for (const Route& route : table) pool.add(route.family, route.vrf, route.prefix, route.length);
  for (const auto& update : updates)
    if (update.first) pool.add(kIpv4, kTableVrf, update.second.prefix, update.second.length);
  harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  harness.run(2 * kLatency);
  uint64_t stalls_before = stall_count(harness);

  // The clock runs from the first command beat to the last move of the allocator counts
  AllocatorWatch watch(backdoor);
  ReclaimWatch reclaim(backdoor);
  reclaim.start();
  uint32_t version = harness.design_version();
  auto step = [&] {
    harness.tick();
    watch.sample(harness.cycle());
    if (harness.design_version() != version) {
      version = harness.design_version();
      reclaim.commit(harness.cycle());
    }
    if (harness.cycle() % kReclaimSample == 0) reclaim.sample(harness.cycle());
  };

  uint64_t begin = harness.cycle();
  uint64_t lookups_before = harness.stats.lookups_sent;
  uint64_t checked_before = harness.stats.results_checked;
  uint32_t version_before = version;
  for (const auto& [insert, route] : updates) {
    if (insert)
      harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
    else
      harness.remove(route.family, route.vrf, route.prefix, route.length);
  }
  watch.sample(harness.cycle());
  uint64_t limit = begin + 4 * static_cast<uint64_t>(kCyclesPerUpdate) * kUpdates;
  while (harness.commands_outstanding() || harness.beats_queued()) {
    if (harness.cycle() > limit) harness.fatal("2,000 updates did not complete within four times the target");
    step();
  }
  uint64_t last_completion = harness.cycle();
  while (harness.cycle() - std::max(last_completion, watch.last_change()) < kQuietCycles) {
    if (harness.cycle() - last_completion > kQuietLimit) {
      harness.error("allocator counts still moving " + std::to_string(kQuietLimit) + " cycles after the last completion");
      break;
    }
    step();
  }
  uint64_t quiet = std::max(last_completion, watch.last_change());
  reclaim.sample(harness.cycle());
  uint64_t stalls = stall_count(harness) - stalls_before;

  uint64_t cycles = quiet - begin;
  double per_update = static_cast<double>(cycles) / kUpdates;
  double lookup_share = static_cast<double>(harness.stats.lookups_sent - lookups_before) / (harness.cycle() - begin);
  printf("MEASURE %u updates in %llu cycles, %.1f cycles each, %.2f million per second at 400 MHz\n", kUpdates,
         static_cast<unsigned long long>(cycles), per_update, 400.0 / per_update);
  printf("MEASURE last completion at %llu cycles, allocator quiet %llu cycles later\n",
         static_cast<unsigned long long>(last_completion - begin),
         static_cast<unsigned long long>(quiet - last_completion));
  printf("MEASURE lookups in %.1f percent of cycles, %llu results checked against the model, %u commits\n",
         100.0 * lookup_share, static_cast<unsigned long long>(harness.stats.results_checked - checked_before),
         harness.design_version() - version_before);
  printf("MEASURE most held at once: %llu bank units and %u result entries (reclamation queue, tails on their way "
         "back and ready blocks)\n",
         static_cast<unsigned long long>(watch.most_held_units()), watch.most_held_entries());
  printf("MEASURE reclamation lag of %llu unlinked blocks: median %llu, 99th percentile %llu, most %llu cycles, "
         "%zu not yet seen free, oldest %llu cycles\n",
         static_cast<unsigned long long>(reclaim.unlinked()), static_cast<unsigned long long>(reclaim.lag_quantile(0.5)),
         static_cast<unsigned long long>(reclaim.lag_quantile(0.99)),
         static_cast<unsigned long long>(reclaim.most_lag()), reclaim.pending(),
         static_cast<unsigned long long>(reclaim.oldest_pending(harness.cycle())));
  const Block& slowest = reclaim.most_lag_block();
  printf("INFO slowest block to return: %s %u, %u %s\n",
         slowest.memory == kResultMemory ? "result entry" : ("bank " + std::to_string(slowest.memory) + " unit").c_str(),
         slowest.first, slowest.count, slowest.memory == kResultMemory ? "entries" : "units");
  printf("MEASURE %llu cycles in which a memory held an update request that lookups kept waiting (CNT_UPD_STALL)\n",
         static_cast<unsigned long long>(stalls));
  printf("INFO not visible to this test: accesses in flight in the engine\n");
  if (!reclaim.problem().empty()) harness.error("reclamation watch: " + reclaim.problem());
  if (per_update > kCyclesPerUpdate)
    harness.error("update rate below one million per second: " + std::to_string(per_update) + " cycles per update");
  if (lookup_share < kPortGroupLoad - 0.001) harness.error("lookup load fell below 74.4 percent of cycles");

  harness.stop_load();
  settle(harness, "after the update rate run");
}

// CAPACITY
// A checked load keeps lookups in 74.4 percent of cycles against the model. Its inserts go one at a time, so that
// the model can withdraw a refused one, and the others keep up to 16 outstanding with the model following the
// completions.
void run_capacity(Harness& harness, const std::vector<Route>& routes, const std::string& name, bool checked = false) {
  start_measure(harness);
  harness.allow_no_memory = true;
  harness.apply_at_completion = !checked;
  harness.cycle_limit = ~0ull;
  const uint32_t window = checked ? 1 : kCapacityWindow;
  printf("INFO table %s lengths: %s\n", name.c_str(), length_histogram(routes).c_str());
  KeyPool pool;
  if (checked)
    harness.set_load(kPortGroupLoad, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  uint64_t lookups_before = harness.stats.lookups_sent;
  uint64_t checked_before = harness.stats.results_checked;

  uint64_t completions = 0;
  uint64_t refusals = 0;
  harness.on_completion = [&](const Command& command, const Completion& completion) {
    ++completions;
    if (completion.status != kNoMemory) return;
    if (refusals++ == 0)
      printf("MEASURE %s: first no-memory at route %llu, cycle %llu, with %zu routes held\n", name.c_str(),
             static_cast<unsigned long long>(completions), static_cast<unsigned long long>(harness.cycle()),
             harness.model.route_count());
    if (refusals == 1) printf("INFO %s at the first no-memory: %s\n", name.c_str(), free_space(Backdoor::instance()).c_str());
    if (refusals <= kRefusalsReported) {
      printf("INFO %s no-memory %llu at route %llu\n", name.c_str(), static_cast<unsigned long long>(refusals),
             static_cast<unsigned long long>(completions));
      report_refusal(Backdoor::instance(), command, name);
    }
  };

  uint64_t begin = harness.cycle();
  size_t offered = 0;
  while (offered < routes.size() && refusals < kRefusalLimit) {
    if (harness.beats_queued() == 0 && harness.commands_outstanding() < window) {
      const Route& route = routes[offered++];
      harness.insert(route.family, route.vrf, route.prefix, route.length, route.next_hop);
      if (checked) pool.add(route.family, route.vrf, route.prefix, route.length);
      if (offered % kProgressRoutes == 0) {
        Occupancy occupancy = measure_occupancy(Backdoor::instance());
        printf("INFO %s: %zu routes offered, %zu held, %llu refused, cycle %llu, %.2f bytes per route held\n",
               name.c_str(), offered, harness.model.route_count(), static_cast<unsigned long long>(refusals),
               static_cast<unsigned long long>(harness.cycle()),
               occupancy.bytes() / std::max<size_t>(1, harness.model.route_count()));
      }
    }
    harness.tick();
  }
  if (!harness.drain(1000000)) harness.fatal("capacity load did not drain");
  harness.apply_at_completion = false;
  printf("INFO %s: %zu of %zu routes offered in %llu cycles\n", name.c_str(), offered, routes.size(),
         static_cast<unsigned long long>(harness.cycle() - begin));
  if (checked) {
    double share = static_cast<double>(harness.stats.lookups_sent - lookups_before) / (harness.cycle() - begin);
    harness.stop_load();
    flush_lookups(harness);
    printf("MEASURE %s: lookups in %.1f percent of cycles through the load, %llu results checked against the model\n",
           name.c_str(), 100.0 * share, static_cast<unsigned long long>(harness.stats.results_checked - checked_before));
    if (share < kPortGroupLoad - 0.001) harness.error("lookup load fell below 74.4 percent of cycles");
  }

  AllocatorWatch watch(Backdoor::instance());
  wait_quiet(harness, watch);
  harness.audit(true, "after loading " + name);
  size_t held = harness.model.route_count();
  report_occupancy(harness, name, held);
  printf("MEASURE %s: %zu routes held of %zu, %llu refused%s\n", name.c_str(), held, routes.size(),
         static_cast<unsigned long long>(refusals),
         refusals >= kRefusalLimit ? ", load stopped at the refusal limit" : "");
  if (held < routes.size())
    harness.error("capacity target missed: " + std::to_string(held) + " of " + std::to_string(routes.size()) +
                  " routes held");
}

void test_capacity_ipv4(Harness& harness, TestContext&) {
  BgpTableMaker maker("bgp-ipv4-256k", 262144);
  run_capacity(harness, maker.table(kTableVrf), "bgp-ipv4-256k");
}

void test_capacity_customers(Harness& harness, TestContext&) {
  run_capacity(harness, ipv6_customer_table("customers-ipv6", kTableVrf), "customers-ipv6");
}

void test_capacity_aggregates(Harness& harness, TestContext&) {
  run_capacity(harness, ipv6_aggregate_table("aggregates-ipv6", kTableVrf), "aggregates-ipv6");
}

void test_capacity_hosts(Harness& harness, TestContext&) {
  run_capacity(harness, ipv6_host_table("hosts-ipv6", 65536, kTableVrf), "hosts-ipv6");
}

void test_capacity_vrfs(Harness& harness, TestContext&) {
  run_capacity(harness, vrf_tables("bgp-ipv4-vrfs", 4096, 64, 0), "bgp-ipv4-vrfs");
}

void test_capacity_mixed(Harness& harness, TestContext&) {
  run_capacity(harness, vrf_tables("mixed-vrfs", 1024, 128, 32), "mixed-vrfs", true);
}

const TestEntry kMeasureTests[] = {
    {"density_bgp", true, test_density_bgp, nullptr},
    {"density_even", true, test_density_even, nullptr},
    {"measure_updates", true, test_measure_updates, nullptr},
    {"capacity_ipv4", true, test_capacity_ipv4, nullptr},
    {"capacity_customers", true, test_capacity_customers, nullptr},
    {"capacity_aggregates", true, test_capacity_aggregates, nullptr},
    {"capacity_hosts", true, test_capacity_hosts, nullptr},
    {"capacity_vrfs", true, test_capacity_vrfs, nullptr},
    {"capacity_mixed", true, test_capacity_mixed, nullptr},
};

const TestRegistration kRegistration(kMeasureTests);

}  // namespace

}  // namespace pys
