#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/pys_lpm_regs.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

constexpr uint64_t kFullRateWindow = 3000;  // cycles of full-rate lookups after a command is taken
constexpr uint32_t kEmptyVrfBase = 3000;    // tables that no test here ever loads

// Cycles after its presentation in which a lookup reads the root table and the result memory
constexpr uint32_t kRootReadOffset = 1;
constexpr uint32_t kResultReadOffset = 44;

// CNT_UPD_STALL READS
// Every read is checked against the one before it. A fixed lag shifts both samples alike, so the counter can
// rise by at most the cycles between the two setup phases.
class StallCounter {
 public:
  explicit StallCounter(Harness& harness) : harness_(harness) {
    harness_.on_apb = [this](const ApbResult& result) { done_.push_back(result); };
  }
  ~StallCounter() { harness_.on_apb = nullptr; }

  uint64_t read(uint32_t gap = 0) {
    ApbResult low = access(PYS_LPM_CNT_UPD_STALL_LO_OFFSET);
    harness_.run(gap);
    ApbResult high = access(PYS_LPM_CNT_UPD_STALL_HI_OFFSET);
    if (high.read_data & ~PYS_LPM_CNT_UPD_STALL_HI_RO_MASK)
      harness_.error("CNT_UPD_STALL_HI reserved bits read " + std::to_string(high.read_data));
    uint64_t value = (static_cast<uint64_t>(high.read_data) << 32) | low.read_data;
    if (have_last_ && value < last_value_) {
      harness_.error("CNT_UPD_STALL went back from " + std::to_string(last_value_) + " to " + std::to_string(value));
    } else if (have_last_ && value - last_value_ > low.setup_cycle - last_setup_) {
      harness_.error("CNT_UPD_STALL rose by " + std::to_string(value - last_value_) + " in " +
                     std::to_string(low.setup_cycle - last_setup_) + " cycles");
    }
    have_last_ = true;
    last_value_ = value;
    last_setup_ = low.setup_cycle;
    return value;
  }

  uint64_t last_setup() const { return last_setup_; }
  void forget() { have_last_ = false; }
  std::deque<ApbResult>& taken() { return done_; }

  ApbResult access(uint32_t address) {
    done_.clear();
    harness_.apb_access(false, address, 0);
    if (!harness_.run_until([this] { return !done_.empty(); }, 100, "APB read"))
      harness_.fatal("APB read of " + std::to_string(address) + " never completed");
    ApbResult result = done_.front();
    done_.clear();
    if (result.error || result.waits)
      harness_.error("read of " + std::to_string(address) + " gave pslverr_o " + std::to_string(result.error) +
                     " and " + std::to_string(result.waits) + " wait states");
    return result;
  }

 private:
  Harness& harness_;
  std::deque<ApbResult> done_;
  bool have_last_ = false;
  uint64_t last_value_ = 0;
  uint64_t last_setup_ = 0;
};

// HELPERS
LookupKey empty_table_key(std::mt19937_64& rng) {
  LookupKey key;
  key.family = rng() & 1;
  key.vrf = kEmptyVrfBase + static_cast<uint32_t>(rng() % 4);
  key.address = random_bits(rng);
  if (key.family == kIpv4) key.address &= prefix_mask(32);
  return key;
}

// Nothing in flight and the allocator quiet, so that no update request is left and any lag has passed
void quiesce(Harness& harness) {
  harness.stop_load();
  drain(harness);
  flush_lookups(harness);
  harness.run(2 * kLatency);
  harness.wait_allocator_quiet(50000);
}

// Cycle in which the last queued beat was taken
uint64_t wait_taken(Harness& harness) {
  if (!harness.run_until([&harness] { return harness.beats_queued() == 0; }, 20000, "the command beats to be taken"))
    harness.fatal("command not taken");
  return harness.cycle() - 1;
}

// A random command on the given tables, with deletes only once more than 40 routes are held
void random_command(Harness& harness, PrefixMaker& maker, KeyPool& pool, const std::vector<uint32_t>& vrfs) {
  std::mt19937_64& rng = harness.rng;
  uint32_t family = rng() & 1;
  uint32_t vrf = vrfs[rng() % vrfs.size()];
  uint32_t choice = rng() % 100;
  std::vector<Route> live;
  if (choice < 45 && harness.model.route_count() > 40) live = harness.model.routes();
  if (choice < 10 && !live.empty()) {
    const Route& route = live[rng() % live.size()];
    harness.insert(route.family, route.vrf, route.prefix, route.length, rng() & 0xfffff);
  } else if (choice < 45 && !live.empty()) {
    const Route& route = live[rng() % live.size()];
    harness.remove(route.family, route.vrf, route.prefix, route.length);
  } else if (choice < 48) {
    harness.insert(family, vrf, 0, 0, rng() & 0xfffff);
    pool.add(family, vrf, 0, 0);
  } else if (choice < 75) {
    u128 prefix = 0;
    uint32_t length = 0;
    maker.dense(rng, family, prefix, length);
    pool.add(family, vrf, prefix, length);
    harness.insert(family, vrf, prefix, length, rng() & 0xfffff);
  } else {
    uint32_t length = maker.length(rng, family);
    u128 prefix = maker.prefix(rng, family, length);
    pool.add(family, vrf, prefix, length);
    harness.insert(family, vrf, prefix, length, rng() & 0xfffff);
  }
}

bool room_for_command(Harness& harness) { return harness.commands_outstanding() + harness.beats_queued() / 2 < 4; }

// TESTS
// Without lookups every held request is performed in the next cycle, so nothing may be counted
void test_stall_no_lookups(Harness& harness, TestContext&) {
  start(harness);
  StallCounter counter(harness);
  PrefixMaker maker(harness.rng);
  KeyPool pool;
  std::vector<uint32_t> vrfs = {5, 6, 4095, static_cast<uint32_t>(harness.rng() % 2048)};
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
  if (counter.read() != 0) harness.error("CNT_UPD_STALL not zero after reset and the sweep");

  const uint32_t commands = 900;
  uint32_t sent = 0;
  uint32_t reads = 0;
  uint32_t overlaps = 0;
  uint64_t next_read = harness.cycle() + 500;
  while (sent < commands) {
    if (room_for_command(harness)) {
      random_command(harness, maker, pool, vrfs);
      ++sent;
    }
    if (harness.cycle() >= next_read && harness.apb_idle()) {
      uint64_t value = counter.read();
      if (value != 0) harness.error("CNT_UPD_STALL reads " + std::to_string(value) + " with no lookup sent");
      ++reads;

      // A deferred free waiting while the engine holds the next command
      uint32_t status = counter.access(PYS_LPM_STATUS_OFFSET).read_data;
      uint32_t reclaim = (status & PYS_LPM_STATUS_RECLAIM_LEVEL_MASK) >> PYS_LPM_STATUS_RECLAIM_LEVEL_SHIFT;
      uint32_t queued = (status & PYS_LPM_STATUS_CMD_LEVEL_MASK) >> PYS_LPM_STATUS_CMD_LEVEL_SHIFT;
      if (reclaim > 0 && queued > 0 && (status & PYS_LPM_STATUS_ENGINE_BUSY_MASK)) ++overlaps;
      next_read = harness.cycle() + 200 + harness.rng() % 600;
      continue;
    }
    harness.tick();
  }
  quiesce(harness);
  uint64_t value = counter.read();
  if (value != 0) harness.error("CNT_UPD_STALL reads " + std::to_string(value) + " after " +
                                std::to_string(commands) + " commands with no lookup");
  if (harness.stats.lookups_sent != 0) harness.error("the test sent lookups");

  const Stats& stats = harness.stats;
  printf("INFO %u commands, %llu inserted, %llu deleted, %u reads, %u with frees queued behind a busy engine\n",
         commands, static_cast<unsigned long long>(stats.status_count[kInserted]),
         static_cast<unsigned long long>(stats.status_count[kDeleted]), reads, overlaps);
  cover_statuses(harness, {kInserted, kReplaced, kDeleted});
  cover(harness, overlaps > 0, "deferred frees queued while the engine held a command and more waited");
  settle(harness, "after the command load");
}

// Lookups take the root table in every cycle while one command waits for it. The command cannot complete
// during the window, every cycle after the first count is counted, and no count falls outside the command.
struct FullRatePlan {
  std::function<LookupKey(std::mt19937_64&)> keys;
  std::function<void()> command;
  uint32_t status;
  bool quiet = true;  // no update request before the command, so the bounds around the command apply
};

void run_full_rate(Harness& harness, StallCounter& counter, const FullRatePlan& plan) {
  harness.set_completion_ready(1.0);
  harness.set_command_gaps(0, 0);
  uint64_t before = counter.read();

  // Lookups alone hold no update request
  harness.set_load(1.0, LoadShape::kEven, plan.keys);
  if (plan.quiet) {
    harness.run(400);
    if (counter.read() != before) harness.error("CNT_UPD_STALL moved under lookups with no update request");
  }

  uint64_t completion_cycle = 0;
  uint32_t status = ~0u;
  harness.on_completion = [&](const Command&, const Completion& completion) {
    completion_cycle = harness.cycle();
    status = completion.status;
  };
  plan.command();
  uint64_t taken = wait_taken(harness);
  uint64_t window_end = taken + kFullRateWindow;

  // Every cycle counts once the command holds a request on a memory that the lookups use in every cycle
  uint64_t previous = counter.read();
  bool counting = false;
  uint32_t exact_steps = 0;
  while (harness.cycle() + 300 < window_end && exact_steps < 6) {
    uint64_t previous_setup = counter.last_setup();
    harness.run(150);
    uint64_t value = counter.read();
    uint64_t cycles = counter.last_setup() - previous_setup;
    if (counting && value - previous != cycles)
      harness.error("CNT_UPD_STALL rose by " + std::to_string(value - previous) + " in " + std::to_string(cycles) +
                    " cycles while a command waited for memories that lookups use in every cycle");
    if (counting) ++exact_steps;
    counting = counting || value != previous;
    previous = value;
  }
  harness.run_until([&] { return harness.cycle() >= window_end; }, kFullRateWindow, "the end of the window");
  if (completion_cycle != 0) harness.error("the command completed while lookups used its memory in every cycle");
  bool allocator_idle = counter.access(PYS_LPM_STATUS_OFFSET).read_data & PYS_LPM_STATUS_ALLOC_IDLE_MASK;
  if (!plan.quiet) cover(harness, !allocator_idle, "the allocator still busy at the end of the window");

  harness.stop_load();
  harness.run_until([&] { return completion_cycle != 0; }, 20000, "the completion after the load stopped");
  harness.on_completion = nullptr;
  quiesce(harness);
  uint64_t counted = counter.read() - before;
  uint64_t span = completion_cycle - taken;
  if (status != plan.status)
    harness.error(std::string("the command completed as ") + cpl_status_name(status) + ", expected " +
                  cpl_status_name(plan.status));
  if (counted == 0) harness.error("CNT_UPD_STALL did not count a command held up by lookups");
  if (plan.quiet && counted > span)
    harness.error("CNT_UPD_STALL counted " + std::to_string(counted) + " cycles for a command that took " +
                  std::to_string(span) + " cycles from its last beat to its completion");
  cover(harness, exact_steps >= 3, "three exact steps of the counter during the window");
  printf("INFO %llu stalled cycles counted, %llu cycles from the last beat to the completion, window %llu\n",
         static_cast<unsigned long long>(counted), static_cast<unsigned long long>(span),
         static_cast<unsigned long long>(kFullRateWindow));
}

// A /0 insert writes only the root entry, and lookups to empty tables read only the root table
void test_stall_full_rate_root(Harness& harness, TestContext&) {
  start(harness);
  StallCounter counter(harness);
  if (counter.read() != 0) harness.error("CNT_UPD_STALL not zero after reset");
  uint32_t vrf = kEmptyVrfBase + 1;
  run_full_rate(harness, counter, {empty_table_key, [&] { harness.insert(kIpv4, vrf, 0, 0, 4001); }, kInserted});
  run_full_rate(harness, counter, {empty_table_key, [&] { harness.insert(kIpv4, vrf, 0, 0, 4002); }, kReplaced});
  settle(harness, "after the full-rate root commands");
}

// Three /8s make the level-0 node a list, so its prefixes have result entries. Keys in 11.128.0.0/9 have no
// child there, which keeps every lookup on the root table, one bank and the result memory.
void test_stall_full_rate_result(Harness& harness, TestContext&) {
  start(harness);
  StallCounter counter(harness);
  const uint32_t vrf = 20;
  for (const char* text : {"10.0.0.0", "11.0.0.0", "12.0.0.0"})
    harness.insert(kIpv4, vrf, address(harness, kIpv4, text), 8, 800);
  harness.insert(kIpv4, vrf, address(harness, kIpv4, "11.1.0.0"), 16, 801);
  drain(harness);
  quiesce(harness);

  u128 base = address(harness, kIpv4, "11.128.0.0");
  auto keys = [base](std::mt19937_64& rng) {
    LookupKey key;
    key.family = kIpv4;
    key.vrf = vrf;
    key.address = base | (random_bits(rng) & ~prefix_mask(9) & prefix_mask(32));
    return key;
  };
  uint64_t hits_before = harness.stats.result_count[kHit];
  u128 prefix = address(harness, kIpv4, "11.0.0.0");
  run_full_rate(harness, counter, {keys, [&] { harness.insert(kIpv4, vrf, prefix, 8, 900); }, kReplaced});
  run_full_rate(harness, counter, {keys, [&] { harness.insert(kIpv4, vrf, prefix, 8, 901); }, kReplaced});

  // The load starts as soon as a delete completes, so the delete's frees wait in a memory that the lookups use
  // while the next command waits for the root table. Two memories waiting still count once per cycle.
  harness.remove(kIpv4, vrf, address(harness, kIpv4, "12.0.0.0"), 8);
  drain(harness);
  run_full_rate(harness, counter, {keys, [&] { harness.insert(kIpv4, vrf, prefix, 8, 902); }, kReplaced, false});
  cover(harness, harness.stats.result_count[kHit] > hits_before + kFullRateWindow, "full-rate hits on 11.0.0.0/8");
  settle(harness, "after the full-rate result commands");
}

// Lookups in bursts over 30 percent of cycles. A lookup presented in cycle t reads the root table in t+1,
// stage s in t+3+2s and the result memory in t+44, and only those cycles can be counted.
void test_stall_partial_load(Harness& harness, TestContext&) {
  start(harness);
  StallCounter counter(harness);
  PrefixMaker maker(harness.rng);
  KeyPool pool;
  std::vector<uint32_t> vrfs = {7, 8, 4095, static_cast<uint32_t>(harness.rng() % 2048)};
  harness.set_completion_ready(0.9);

  std::vector<uint64_t> issued;
  harness.on_result = [&issued](const LookupKey&, const LookupResult&, uint64_t issue_cycle) {
    issued.push_back(issue_cycle);
  };

  // Empty tables first, where lookups read only the root table, then the loaded tables
  for (int phase = 0; phase < 2; ++phase) {
    bool root_only = phase == 0;
    quiesce(harness);
    issued.clear();
    uint64_t before = counter.read();
    uint64_t start_cycle = harness.cycle();
    if (root_only) {
      harness.set_load(0.3, LoadShape::kBursts, empty_table_key);
    } else {
      harness.set_load(0.3, LoadShape::kBursts, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    }

    uint32_t sent = 0;
    uint64_t next_read = harness.cycle() + 300;
    while (sent < 350) {
      if (room_for_command(harness)) {
        random_command(harness, maker, pool, vrfs);
        ++sent;
      }
      if (harness.cycle() >= next_read && harness.apb_idle()) {
        counter.read(harness.rng() % 4 == 0 ? static_cast<uint32_t>(harness.rng() % 40) : 0);
        next_read = harness.cycle() + 100 + harness.rng() % 900;
        continue;
      }
      harness.tick();
    }
    quiesce(harness);
    uint64_t counted = counter.read() - before;

    std::vector<bool> busy(harness.cycle() - start_cycle + kLatency + 1, false);
    for (uint64_t cycle : issued) {
      uint64_t offset = cycle - start_cycle;
      busy[offset + kRootReadOffset] = true;
      if (root_only) continue;
      for (uint32_t stage = 0; stage < kStages; ++stage) busy[offset + 3 + 2 * stage] = true;
      busy[offset + kResultReadOffset] = true;
    }
    uint64_t bound = std::count(busy.begin(), busy.end(), true);
    std::string what = root_only ? "lookups to empty tables" : "lookups to the loaded tables";
    if (counted > bound)
      harness.error("CNT_UPD_STALL counted " + std::to_string(counted) + " cycles with " + what +
                    ", which use a memory in only " + std::to_string(bound) + " cycles");
    cover(harness, counted > 0, "a stalled update with " + what);
    printf("INFO %s: %zu lookups over %llu cycles, %llu counted, bound %llu\n", what.c_str(), issued.size(),
           static_cast<unsigned long long>(harness.cycle() - start_cycle), static_cast<unsigned long long>(counted),
           static_cast<unsigned long long>(bound));
  }
  harness.on_result = nullptr;
  settle(harness, "after the partial load");
}

// The counter starts from zero after a reset that lands while a command waits, and counts again after it
void test_stall_reset(Harness& harness, TestContext&) {
  start(harness);
  StallCounter counter(harness);
  const uint32_t vrf = kEmptyVrfBase + 2;
  uint64_t release = harness.cycle();
  harness.set_completion_ready(1.0);
  harness.set_load(1.0, LoadShape::kEven, empty_table_key);
  harness.run(200);
  harness.insert(kIpv6, vrf, 0, 0, 5001);
  wait_taken(harness);
  harness.run(1500);

  // Wide read with a read of another counter between the halves
  ApbResult low = counter.access(PYS_LPM_CNT_UPD_STALL_LO_OFFSET);
  counter.access(PYS_LPM_CNT_LKP_IPV4_MISS_LO_OFFSET);
  counter.access(PYS_LPM_CNT_LKP_IPV4_MISS_HI_OFFSET);
  harness.run(30);
  ApbResult high = counter.access(PYS_LPM_CNT_UPD_STALL_HI_OFFSET);
  uint64_t held = (static_cast<uint64_t>(high.read_data) << 32) | low.read_data;
  if (held == 0 || held > low.setup_cycle - release)
    harness.error("CNT_UPD_STALL reads " + std::to_string(held) + " with a command waiting " +
                  std::to_string(low.setup_cycle - release) + " cycles after reset");
  if (harness.commands_outstanding() != 1) harness.error("the waiting command completed under full-rate lookups");

  // Reset while the command waits, with both halves set up in the first cycles after it
  harness.set_reset(true);
  harness.run(5);
  counter.taken().clear();
  harness.apb_access(false, PYS_LPM_CNT_UPD_STALL_LO_OFFSET, 0);
  harness.apb_access(false, PYS_LPM_CNT_UPD_STALL_HI_OFFSET, 0);
  harness.set_reset(false);
  uint64_t first_cycle = harness.cycle();
  harness.run_until([&] { return counter.taken().size() == 2; }, 20, "reads in the first cycles after reset");
  for (const ApbResult& result : counter.taken())
    if (result.read_data != 0 || result.error)
      harness.error("CNT_UPD_STALL read at " + std::to_string(result.address) + " after reset gives " +
                    std::to_string(result.read_data) + " with pslverr_o " + std::to_string(result.error));
  if (!counter.taken().empty() && counter.taken().front().setup_cycle != first_cycle)
    harness.error("the first read after reset was not set up in the first cycle");
  counter.taken().clear();
  counter.forget();

  // The lost command left no request, so full-rate lookups alone count nothing
  if (!harness.wait_command_ready()) harness.fatal("command port never became ready after reset");
  harness.run(1000);
  uint64_t idle = counter.read();
  if (idle != 0) harness.error("CNT_UPD_STALL reads " + std::to_string(idle) + " after reset with only lookups");

  // A new command counts from zero
  harness.stop_load();
  harness.run(2 * kLatency);
  run_full_rate(harness, counter, {empty_table_key, [&] { harness.insert(kIpv6, vrf, 0, 0, 5002); }, kInserted});
  settle(harness, "after the reset checks");
}

const TestEntry kStallTests[] = {
    {"stall_no_lookups", true, test_stall_no_lookups, nullptr},
    {"stall_full_rate_root", true, test_stall_full_rate_root, nullptr},
    {"stall_full_rate_result", true, test_stall_full_rate_result, nullptr},
    {"stall_partial_load", true, test_stall_partial_load, nullptr},
    {"stall_reset", true, test_stall_reset, nullptr},
};

const TestRegistration kRegistration(kStallTests);

}  // namespace

}  // namespace pys
