#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "../../sw/pys_lpm_regs.h"
#include "test_util.h"
#include "tests.h"

namespace pys {

namespace {

// REGISTER MAP FROM THE HEADER
struct RegInfo {
  std::string name;
  uint32_t offset;
  uint32_t reset;
  uint32_t ro;
  uint32_t rw;
  uint32_t w1c;
  uint32_t rearm;
  uint32_t writable() const { return rw | w1c | rearm; }
  uint32_t defined() const { return ro | rw | w1c | rearm; }
};

std::vector<RegInfo> register_map() {
  std::vector<RegInfo> map;
#define PYS_ADD(name, offset, count, stride, reset, ro, rw, w1c, rearm)                    \
  for (uint32_t index = 0; index < (count); ++index) {                                     \
    std::string label = #name;                                                             \
    if ((count) > 1) label += "[" + std::to_string(index) + "]";                           \
    map.push_back({label, (offset) + index * (stride), (reset), (ro), (rw), (w1c), (rearm)}); \
  }
  PYS_LPM_REG_LIST(PYS_ADD)
#undef PYS_ADD
  return map;
}

bool mapped(const std::vector<RegInfo>& map, uint32_t address) {
  for (const RegInfo& info : map)
    if (info.offset == address) return true;
  return false;
}

// Counters in the order of the header, lookups first by family and then by status
constexpr unsigned kCounters = 13;
constexpr unsigned kLookupCounters = 6;
constexpr unsigned kFirstCommandCounter = 6;
constexpr unsigned kStallCounter = 12;

const uint32_t kCounterLow[kCounters] = {
    PYS_LPM_CNT_LKP_IPV4_MISS_LO_OFFSET,  PYS_LPM_CNT_LKP_IPV4_DEFAULT_LO_OFFSET, PYS_LPM_CNT_LKP_IPV4_HIT_LO_OFFSET,
    PYS_LPM_CNT_LKP_IPV6_MISS_LO_OFFSET,  PYS_LPM_CNT_LKP_IPV6_DEFAULT_LO_OFFSET, PYS_LPM_CNT_LKP_IPV6_HIT_LO_OFFSET,
    PYS_LPM_CNT_CMD_INSERTED_LO_OFFSET,   PYS_LPM_CNT_CMD_REPLACED_LO_OFFSET,    PYS_LPM_CNT_CMD_DELETED_LO_OFFSET,
    PYS_LPM_CNT_CMD_NOT_FOUND_LO_OFFSET,  PYS_LPM_CNT_CMD_NO_MEMORY_LO_OFFSET,   PYS_LPM_CNT_CMD_MALFORMED_LO_OFFSET,
    PYS_LPM_CNT_UPD_STALL_LO_OFFSET};
const uint32_t kCounterHigh[kCounters] = {
    PYS_LPM_CNT_LKP_IPV4_MISS_HI_OFFSET,  PYS_LPM_CNT_LKP_IPV4_DEFAULT_HI_OFFSET, PYS_LPM_CNT_LKP_IPV4_HIT_HI_OFFSET,
    PYS_LPM_CNT_LKP_IPV6_MISS_HI_OFFSET,  PYS_LPM_CNT_LKP_IPV6_DEFAULT_HI_OFFSET, PYS_LPM_CNT_LKP_IPV6_HIT_HI_OFFSET,
    PYS_LPM_CNT_CMD_INSERTED_HI_OFFSET,   PYS_LPM_CNT_CMD_REPLACED_HI_OFFSET,    PYS_LPM_CNT_CMD_DELETED_HI_OFFSET,
    PYS_LPM_CNT_CMD_NOT_FOUND_HI_OFFSET,  PYS_LPM_CNT_CMD_NO_MEMORY_HI_OFFSET,   PYS_LPM_CNT_CMD_MALFORMED_HI_OFFSET,
    PYS_LPM_CNT_UPD_STALL_HI_OFFSET};

std::string hex(uint32_t value) {
  char text[16];
  snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

uint32_t error_record(uint32_t kind, uint32_t tag) {
  return PYS_LPM_ERR_FIRST_VALID_MASK | (kind << PYS_LPM_ERR_FIRST_KIND_SHIFT) | (tag << PYS_LPM_ERR_FIRST_TAG_SHIFT);
}

// APB4 MASTER
// Transfers run one at a time. Every transfer must complete without wait states.
class RegPort {
 public:
  explicit RegPort(Harness& harness) : harness_(harness) {
    harness_.on_apb = [this](const ApbResult& result) { done_.push_back(result); };
  }
  ~RegPort() { harness_.on_apb = nullptr; }

  ApbResult access(bool write, uint32_t address, uint32_t data, uint32_t strobes = 0xf) {
    done_.clear();
    harness_.apb_access(write, address, data, strobes);
    if (!harness_.run_until([this] { return !done_.empty(); }, 100, "APB transfer"))
      harness_.fatal(std::string("APB ") + (write ? "write" : "read") + " of " + hex(address) + " never completed");
    ApbResult result = done_.front();
    done_.clear();
    if (result.waits != 0)
      harness_.error("APB transfer to " + hex(address) + " took " + std::to_string(result.waits) + " wait states");
    return result;
  }

  uint32_t read(uint32_t address) {
    ApbResult result = access(false, address, 0);
    if (result.error) harness_.error("read of " + hex(address) + " completed with pslverr_o");
    return result.read_data;
  }

  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xf) {
    if (access(true, address, data, strobes).error)
      harness_.error("write of " + hex(address) + " completed with pslverr_o");
  }

  // Low word, then high word after a gap. Returns the value and the setup cycle of the low word.
  uint64_t wide(unsigned counter, uint32_t gap, uint64_t& setup_cycle) {
    ApbResult low = access(false, kCounterLow[counter], 0);
    setup_cycle = low.setup_cycle;
    harness_.run(gap);
    ApbResult high = access(false, kCounterHigh[counter], 0);
    if (low.error || high.error) harness_.error("wide read of counter " + std::to_string(counter) + " with pslverr_o");
    return (static_cast<uint64_t>(high.read_data) << 32) | low.read_data;
  }

  uint64_t wide(unsigned counter) {
    uint64_t setup_cycle = 0;
    return wide(counter, 0, setup_cycle);
  }

  void expect(uint32_t address, uint32_t expected, const std::string& what) {
    uint32_t got = read(address);
    if (got != expected) harness_.error(what + " reads " + hex(got) + ", expected " + hex(expected));
  }

 private:
  Harness& harness_;
  std::deque<ApbResult> done_;
};

// EVENT COUNTS FROM THE MODEL
// Every result and completion counted here has passed the harness's comparison with the reference model, so
// the counts are the model's. A result at the ports in cycle t is seen by a read set up in cycle t+2.
class EventLog {
 public:
  explicit EventLog(Harness& harness) : harness_(harness) {
    harness_.on_result = [this](const LookupKey& key, const LookupResult& got, uint64_t) {
      if (got.status > kHit) return;
      unsigned counter = (key.family & 1) * 3 + got.status;
      results_.push_back({harness_.cycle(), counter});
      ++totals_[counter];
    };
    harness_.on_completion = [this](const Command&, const Completion& completion) {
      if (completion.status <= kMalformed) ++totals_[kFirstCommandCounter + completion.status];
    };
  }
  ~EventLog() {
    harness_.on_result = nullptr;
    harness_.on_completion = nullptr;
  }

  void clear() {
    results_.clear();
    for (uint64_t& total : totals_) total = 0;
  }

  uint64_t lookups_seen_by(unsigned counter, uint64_t setup_cycle) const {
    uint64_t count = 0;
    for (const auto& event : results_)
      if (event.counter == counter && event.cycle + 2 <= setup_cycle) ++count;
    return count;
  }

  uint64_t total(unsigned counter) const { return totals_[counter]; }

 private:
  struct Event {
    uint64_t cycle;
    unsigned counter;
  };
  Harness& harness_;
  std::vector<Event> results_;
  uint64_t totals_[kCounters] = {};
};

void check_wide(Harness& harness, RegPort& port, const EventLog& log, unsigned counter, uint32_t gap) {
  uint64_t setup_cycle = 0;
  uint64_t value = port.wide(counter, gap, setup_cycle);
  uint64_t expected = log.lookups_seen_by(counter, setup_cycle);
  if (value != expected)
    harness.error("lookup counter " + std::to_string(counter) + " read at cycle " + std::to_string(setup_cycle) +
                  " is " + std::to_string(value) + ", the model's results give " + std::to_string(expected));
}

void check_totals(Harness& harness, RegPort& port, const EventLog& log, unsigned first, unsigned last) {
  for (unsigned counter = first; counter < last; ++counter) {
    uint64_t value = port.wide(counter);
    if (value != log.total(counter))
      harness.error("counter " + std::to_string(counter) + " reads " + std::to_string(value) + ", the model gives " +
                    std::to_string(log.total(counter)));
  }
}

std::vector<Beat> malformed_command(Harness& harness, uint32_t tag) {
  u128 prefix = address(harness, kIpv4, "198.51.100.0");
  return encode_command(3, kIpv4, 7, prefix, 24, 5, tag);
}

// TESTS
// Every register read from the first cycle after reset, while the sweep still runs
void test_reg_reset_values(Harness& harness, TestContext&) {
  std::vector<RegInfo> map = register_map();
  std::vector<ApbResult> results;
  harness.on_apb = [&results](const ApbResult& result) { results.push_back(result); };

  harness.set_reset(true);
  harness.run(6);
  for (const RegInfo& info : map) harness.apb_access(false, info.offset, 0);
  harness.set_reset(false);
  uint64_t first_cycle = harness.cycle();
  harness.run_until([&] { return results.size() == map.size(); }, 4 * map.size() + 16, "reads after reset");
  if (harness.command_ready()) harness.error("the sweep ended before every register was read");

  for (size_t index = 0; index < results.size() && index < map.size(); ++index) {
    const ApbResult& result = results[index];
    const RegInfo& info = map[index];
    if (result.error) harness.error(info.name + " read with pslverr_o after reset");
    if (result.waits) harness.error(info.name + " read took " + std::to_string(result.waits) + " wait states");
    if (result.read_data != info.reset)
      harness.error(info.name + " reads " + hex(result.read_data) + " after reset, the header gives " + hex(info.reset));
  }
  if (!results.empty() && results[0].setup_cycle != first_cycle)
    harness.error("the first read was set up " + std::to_string(results[0].setup_cycle - first_cycle) +
                  " cycles after reset instead of in the first cycle");
  harness.on_apb = nullptr;
  RegPort after(harness);

  // Status once the sweep is done and the allocator is idle
  if (!harness.wait_command_ready()) harness.fatal("command port never became ready after reset");
  harness.run(2);
  uint32_t status = after.read(PYS_LPM_STATUS_OFFSET);
  if (!(status & PYS_LPM_STATUS_SWEEP_DONE_MASK)) harness.error("STATUS.SWEEP_DONE clear with the command port open");
  bool idle = harness.run_until([&] { return after.read(PYS_LPM_STATUS_OFFSET) & PYS_LPM_STATUS_ALLOC_IDLE_MASK; },
                                20000, "STATUS.ALLOC_IDLE after the sweep");
  status = after.read(PYS_LPM_STATUS_OFFSET);
  if (idle && status != (PYS_LPM_STATUS_SWEEP_DONE_MASK | PYS_LPM_STATUS_ALLOC_IDLE_MASK))
    harness.error("STATUS reads " + hex(status) + " on an idle block after the sweep");
  printf("INFO STATUS %s, BANK_FREE[0] %u, RESULT_FREE %u on an idle empty block\n", hex(status).c_str(),
         after.read(PYS_LPM_BANK_FREE_OFFSET(0)), after.read(PYS_LPM_RESULT_FREE_OFFSET));
}

// FREE COUNTS AFTER RESET
// Once the allocator is idle every memory holds one ready block of each of orders 0, 2 and 4, which its free
// count leaves out. In the result memory these are arrays of 2, 8 and 32 entries.
constexpr uint32_t kReadyUnits = 1 + 4 + 16;
constexpr uint32_t kReadyEntries = 2 * kReadyUnits;
constexpr uint64_t kIdleLimit = 20000;  // cycles from SWEEP_DONE to ALLOC_IDLE

struct FreeCount {
  std::string name;
  std::string mark_name;
  uint32_t offset;
  uint32_t mark_offset;
  uint32_t full;
  uint32_t idle;
};

std::vector<FreeCount> free_counts() {
  std::vector<FreeCount> counts;
  for (uint32_t bank = 0; bank < PYS_LPM_BANK_FREE_COUNT; ++bank) {
    std::string index = "[" + std::to_string(bank) + "]";
    counts.push_back({"BANK_FREE" + index, "BANK_LOW" + index, PYS_LPM_BANK_FREE_OFFSET(bank),
                      PYS_LPM_BANK_LOW_OFFSET(bank), PYS_LPM_BANK_FREE_RESET, PYS_LPM_BANK_FREE_RESET - kReadyUnits});
  }
  counts.push_back({"RESULT_FREE", "RESULT_LOW", PYS_LPM_RESULT_FREE_OFFSET, PYS_LPM_RESULT_LOW_OFFSET,
                    PYS_LPM_RESULT_FREE_RESET, PYS_LPM_RESULT_FREE_RESET - kReadyEntries});
  return counts;
}

ApbResult read_checked(Harness& harness, RegPort& port, uint32_t address, const std::string& name) {
  ApbResult result = port.access(false, address, 0);
  if (result.error) harness.error(name + " read with pslverr_o");
  return result;
}

// Reads run back to back from the first cycle after reset. Only the first bad read of a run is reported in full.
void check_free_after_reset(Harness& harness, bool lookups) {
  const std::string when = lookups ? " with a lookup in every cycle" : " with no lookups";
  std::vector<FreeCount> counts = free_counts();
  if (lookups) {
    harness.set_load(1.0, LoadShape::kEven, [](std::mt19937_64& rng) {
      LookupKey key;
      key.family = rng() & 1;
      key.vrf = rng() & 0xfff;
      key.address = random_bits(rng);
      if (key.family == kIpv4) key.address &= prefix_mask(32);
      return key;
    });
  } else {
    harness.stop_load();
  }
  harness.reset(8);
  RegPort port(harness);
  const uint64_t release_cycle = harness.cycle();
  const uint64_t lookups_before = harness.stats.lookups_sent;
  const uint64_t misses_before = harness.stats.result_count[kMiss];

  // Sweep
  uint32_t status = 0;
  while (!(status & PYS_LPM_STATUS_SWEEP_DONE_MASK)) {
    if (harness.cycle() - release_cycle > kSweepLimit + 8)
      harness.fatal("STATUS.SWEEP_DONE still clear " + std::to_string(harness.cycle() - release_cycle) +
                    " cycles after reset" + when);
    status = read_checked(harness, port, PYS_LPM_STATUS_OFFSET, "STATUS").read_data;
  }
  const uint64_t sweep_cycle = harness.cycle();

  // Every count between its idle and reset values until the allocator is idle
  std::vector<uint32_t> bad_reads(counts.size(), 0);
  std::vector<uint32_t> lowest(counts.size(), ~0u);
  uint32_t rounds = 0;
  bool reported = false;
  while (!(status & PYS_LPM_STATUS_ALLOC_IDLE_MASK)) {
    if (harness.cycle() - sweep_cycle > kIdleLimit)
      harness.fatal("STATUS.ALLOC_IDLE still clear " + std::to_string(harness.cycle() - sweep_cycle) +
                    " cycles after SWEEP_DONE" + when);
    for (size_t index = 0; index < counts.size(); ++index) {
      const FreeCount& count = counts[index];
      ApbResult result = read_checked(harness, port, count.offset, count.name);
      lowest[index] = std::min(lowest[index], result.read_data);
      if (result.read_data >= count.idle && result.read_data <= count.full) continue;
      if (bad_reads[index]++ == 0 && !reported) {
        reported = true;
        harness.error(count.name + " reads " + std::to_string(result.read_data) + " in a read set up in cycle " +
                      std::to_string(result.setup_cycle) + ", " + std::to_string(result.setup_cycle - release_cycle) +
                      " cycles after reset" + when + ", expected " + std::to_string(count.idle) + " to " +
                      std::to_string(count.full));
      }
    }
    status = read_checked(harness, port, PYS_LPM_STATUS_OFFSET, "STATUS").read_data;
    if (!(status & PYS_LPM_STATUS_SWEEP_DONE_MASK))
      harness.error("STATUS.SWEEP_DONE cleared after it was read set" + when);
    ++rounds;
  }
  const uint64_t idle_cycle = harness.cycle();

  size_t bad_counts = 0;
  for (size_t index = 0; index < counts.size(); ++index) {
    if (!bad_reads[index]) continue;
    ++bad_counts;
    printf("INFO %s out of range in %u of %u reads%s, lowest %u\n", counts[index].name.c_str(), bad_reads[index],
           rounds, when.c_str(), lowest[index]);
  }
  if (bad_counts > 1)
    harness.error(std::to_string(bad_counts) + " of " + std::to_string(counts.size()) +
                  " free counts read out of range between SWEEP_DONE and ALLOC_IDLE" + when);

  // At rest every count is at its idle value and every mark equals its count
  harness.run(8);
  std::vector<uint32_t> resting;
  for (const FreeCount& count : counts) {
    uint32_t value = read_checked(harness, port, count.offset, count.name).read_data;
    resting.push_back(value);
    if (value != count.idle)
      harness.error(count.name + " reads " + std::to_string(value) + " at rest" + when + ", expected " +
                    std::to_string(count.idle));
  }
  size_t bad_marks = 0;
  for (size_t index = 0; index < counts.size(); ++index) {
    const FreeCount& count = counts[index];
    uint32_t mark = read_checked(harness, port, count.mark_offset, count.mark_name).read_data;
    if (mark == resting[index]) continue;
    if (bad_marks++ == 0)
      harness.error(count.mark_name + " reads " + std::to_string(mark) + " at rest" + when + ", " + count.name +
                    " reads " + std::to_string(resting[index]));
    printf("INFO %s reads %u at rest%s\n", count.mark_name.c_str(), mark, when.c_str());
  }
  if (bad_marks > 1)
    harness.error(std::to_string(bad_marks) + " of " + std::to_string(counts.size()) +
                  " low-water marks differ from their counts at rest" + when);
  printf("INFO%s: SWEEP_DONE read set %llu cycles after reset, ALLOC_IDLE %llu cycles later, %u rounds of reads\n",
         when.c_str(), static_cast<unsigned long long>(sweep_cycle - release_cycle),
         static_cast<unsigned long long>(idle_cycle - sweep_cycle), rounds);

  // Lookups ran in every cycle and all of them missed
  if (lookups) {
    uint64_t presented = harness.stats.lookups_sent - lookups_before;
    uint64_t cycles = harness.cycle() - release_cycle;
    if (presented != cycles)
      harness.error(std::to_string(presented) + " lookups presented in " + std::to_string(cycles) +
                    " cycles after reset");
    harness.stop_load();
    flush_lookups(harness);
    uint64_t misses = harness.stats.result_count[kMiss] - misses_before;
    if (misses != presented)
      harness.error(std::to_string(misses) + " of " + std::to_string(presented) + " lookups after reset returned miss");
  }
  cover(harness, rounds > 0, "a free count read between SWEEP_DONE and ALLOC_IDLE" + when);
}

void test_reg_free_after_reset(Harness& harness, TestContext&) {
  check_free_after_reset(harness, false);
  check_free_after_reset(harness, true);
}

// Write ones and zeros to every register and check the access type that the header gives it
void test_reg_access_types(Harness& harness, TestContext&) {
  start(harness);
  RegPort port(harness);
  std::vector<RegInfo> map = register_map();

  // Sticky errors and both records set, so that the W1C bits have something to clear
  harness.send(malformed_command(harness, 0x0a11));
  drain(harness);
  harness.wait_allocator_quiet(50000);

  for (const RegInfo& info : map) {
    uint32_t before = port.read(info.offset);
    ApbResult ones = port.access(true, info.offset, 0xffffffff);
    if (ones.error != (info.writable() == 0))
      harness.error(info.name + " write of ones " + (ones.error ? "completed with" : "completed without") + " pslverr_o");
    uint32_t after = port.read(info.offset);
    if (after & ~info.defined()) harness.error(info.name + " reserved bits read " + hex(after & ~info.defined()));
    if ((after & info.rw) != info.rw) harness.error(info.name + " RW bits did not take ones, " + hex(after));
    if (after & info.w1c) harness.error(info.name + " W1C bits not cleared by ones, " + hex(after));
    if (info.w1c && !(before & info.w1c)) harness.error(info.name + " had no W1C bit set before the clear");
    if ((after & info.ro) != (before & info.ro) && info.offset != PYS_LPM_IRQ_STATUS_OFFSET &&
        info.offset != PYS_LPM_ERR_FIRST_OFFSET && info.offset != PYS_LPM_ERR_LAST_OFFSET)
      harness.error(info.name + " RO bits changed from " + hex(before) + " to " + hex(after) + " on a write");
    if (info.rearm) {
      uint32_t free_address = info.offset == PYS_LPM_RESULT_LOW_OFFSET ? PYS_LPM_RESULT_FREE_OFFSET
                                                                       : info.offset - PYS_LPM_BANK_LOW_OFFSET(0) +
                                                                             PYS_LPM_BANK_FREE_OFFSET(0);
      uint32_t free_now = port.read(free_address);
      if (after != free_now) harness.error(info.name + " reads " + hex(after) + " after a write, free count " + hex(free_now));
    }
    ApbResult zeros = port.access(true, info.offset, 0);
    if (zeros.error != (info.writable() == 0))
      harness.error(info.name + " write of zeros " + (zeros.error ? "completed with" : "completed without") + " pslverr_o");
    uint32_t cleared = port.read(info.offset);
    if (cleared & info.rw) harness.error(info.name + " RW bits did not take zeros, " + hex(cleared));
  }

  // Byte strobes on the RW register
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xffffffff, 0x0);
  port.expect(PYS_LPM_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE after a write with no strobe");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xffffffff, 0xe);
  port.expect(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK & 0xffffff00u, "IRQ_ENABLE after upper strobes");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xffffffff, 0x1);
  port.expect(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK, "IRQ_ENABLE after the low strobe");

  // Byte strobes on a W1C bit
  harness.send(malformed_command(harness, 0x0a12));
  drain(harness);
  port.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff, 0xe);
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_MALFORMED_MASK, "ERR_STATUS after a clear without its strobe");
  port.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff, 0x1);
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, 0, "ERR_STATUS after a clear with its strobe");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
}

// Every word outside the map, and a misaligned address inside every register
void test_reg_unmapped(Harness& harness, TestContext&) {
  start(harness);
  RegPort port(harness);
  std::vector<RegInfo> map = register_map();
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK);

  uint32_t unmapped = 0;
  for (uint32_t word = 0; word < 0x1000; word += 4) {
    uint32_t target = word;
    if (mapped(map, word)) {
      target = word + 1 + static_cast<uint32_t>(harness.rng() % 3);
    } else {
      ++unmapped;
    }
    ApbResult read = port.access(false, target, 0);
    if (!read.error || read.read_data != 0)
      harness.error("read of " + hex(target) + " gave pslverr_o " + std::to_string(read.error) + " and data " +
                    hex(read.read_data));
    if (!port.access(true, target, 0).error) harness.error("write of " + hex(target) + " completed without pslverr_o");
  }
  if (unmapped + map.size() != 1024) harness.error("the header lists registers outside the 4 KiB space");

  // A refused write changes nothing
  port.expect(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK, "IRQ_ENABLE after refused writes");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
}

struct CounterRun {
  uint32_t commands;
  uint64_t lookup_cycles;  // lookups in every cycle and no commands, when not zero
};

// Random lookups and commands, with wide counter reads while the counters move
void run_counters(Harness& harness, const CounterRun& plan) {
  start(harness);
  RegPort port(harness);
  EventLog log(harness);
  std::mt19937_64& rng = harness.rng;
  PrefixMaker maker(rng);
  KeyPool pool;
  std::vector<uint32_t> vrfs = {0, 4095, static_cast<uint32_t>(rng() & 0xfff), static_cast<uint32_t>(rng() & 0xfff)};
  auto pick = [&pool](std::mt19937_64& generator) { return pool.pick(generator); };
  pool.add(kIpv6, 4095, 0, 0);
  harness.insert(kIpv6, 4095, 0, 0, 77);
  drain(harness);
  for (int i = 0; i < 40; ++i) {
    uint32_t family = rng() & 1;
    uint32_t length = maker.length(rng, family);
    u128 prefix = maker.prefix(rng, family, length);
    pool.add(family, vrfs[0], prefix, length);
    harness.insert(family, vrfs[0], prefix, length, i + 1);
  }
  drain(harness);

  // Completions held back until both queues are full and the engine holds one more. The engine can take
  // a few hundred cycles to finish the command that it holds, so the hold lasts well beyond that.
  if (plan.commands > 0) {
    harness.hold_completions(8000);
    for (int i = 0; i < 16; ++i) {
      u128 prefix = address(harness, kIpv4, "172.16.0.0") | (static_cast<u128>(i) << 104);
      pool.add(kIpv4, vrfs[1], prefix, 24);
      harness.insert(kIpv4, vrfs[1], prefix, 24, 100 + i);
    }
    const uint32_t full = (8u << PYS_LPM_STATUS_CPL_LEVEL_SHIFT) | (4u << PYS_LPM_STATUS_CMD_LEVEL_SHIFT) |
                          PYS_LPM_STATUS_ENGINE_BUSY_MASK;
    const uint32_t levels = PYS_LPM_STATUS_CPL_LEVEL_MASK | PYS_LPM_STATUS_CMD_LEVEL_MASK |
                            PYS_LPM_STATUS_ENGINE_BUSY_MASK;
    harness.run_until([&] { return (port.read(PYS_LPM_STATUS_OFFSET) & levels) == full; }, 2000,
                      "STATUS with 8 completions and 4 commands queued and the engine busy");
    harness.run(3000);
    uint32_t status = port.read(PYS_LPM_STATUS_OFFSET);
    if ((status & levels) != full) harness.error("STATUS reads " + hex(status) + " while completions are held back");
    printf("INFO completions held back: %llu commands taken, STATUS %s\n",
           static_cast<unsigned long long>(harness.stats.commands), hex(status).c_str());
    harness.hold_completions(0);
    drain(harness);
  }

  // Updates stall while lookups take every cycle, so the full-rate run sends no commands
  bool full_rate = plan.lookup_cycles > 0;
  uint64_t end_cycle = harness.cycle() + plan.lookup_cycles;
  harness.set_load(full_rate ? 1.0 : 0.744, LoadShape::kEven, pick);

  uint32_t sent = 0;
  uint32_t wide_reads = 0;
  uint64_t phase_end = harness.cycle() + 3000;
  int phase = 0;
  while (full_rate ? harness.cycle() < end_cycle : sent < plan.commands) {
    if (harness.cycle() >= phase_end && !full_rate) {
      phase = (phase + 1) % 3;
      static const double rates[] = {0.744, 0.5, 1.0};
      harness.set_load(rates[phase], phase == 1 ? LoadShape::kBursts : LoadShape::kEven, pick);
      harness.set_completion_ready(phase == 1 ? 0.3 : 0.9);
      phase_end = harness.cycle() + (phase == 2 ? 800 : 3000);
    }
    if (!full_rate && harness.commands_outstanding() + harness.beats_queued() / 2 < 4) {
      uint32_t family = rng() & 1;
      uint32_t vrf = vrfs[rng() % vrfs.size()];
      uint32_t choice = rng() % 100;
      std::vector<Route> live;
      if (choice < 40 && harness.model.route_count() > 0) live = harness.model.routes();
      if (choice < 15 && !live.empty()) {
        const Route& route = live[rng() % live.size()];
        harness.insert(route.family, route.vrf, route.prefix, route.length, rng() & 0xfffff);
      } else if (choice < 40 && !live.empty()) {
        const Route& route = live[rng() % live.size()];
        harness.remove(route.family, route.vrf, route.prefix, route.length);
      } else if (choice < 45) {
        uint32_t length = maker.length(rng, family);
        harness.remove(family, vrf, maker.prefix(rng, family, length), length);
      } else if (choice < 48) {
        harness.send(malformed_command(harness, harness.next_tag()));
      } else if (choice < 50) {
        harness.insert(family, vrf, 0, 0, rng() & 0xfffff);
        pool.add(family, vrf, 0, 0);
      } else {
        uint32_t length = maker.length(rng, family);
        u128 prefix = maker.prefix(rng, family, length);
        pool.add(family, vrf, prefix, length);
        harness.insert(family, vrf, prefix, length, rng() & 0xfffff);
      }
      ++sent;
    }

    // Reads run back to back or with gaps, and sometimes wait between the two halves
    if (harness.apb_idle() && rng() % 8 == 0) {
      uint32_t gap = rng() % 4 == 0 ? static_cast<uint32_t>(rng() % 40) : 0;
      check_wide(harness, port, log, static_cast<unsigned>(rng() % kLookupCounters), gap);
      ++wide_reads;
      continue;
    }
    harness.tick();
  }
  harness.set_completion_ready(0.9);
  drain(harness);
  harness.stop_load();
  flush_lookups(harness);
  harness.run(4);

  // Totals after the run
  check_totals(harness, port, log, 0, kStallCounter);
  uint32_t version = port.read(PYS_LPM_VERSION_OFFSET);
  if (version != harness.model.version())
    harness.error("VERSION reads " + std::to_string(version) + ", the model committed " +
                  std::to_string(harness.model.version()));

  // Stalls happen only while lookups hold the memories, and every one is a cycle since reset
  uint64_t stalls = port.wide(kStallCounter);
  harness.wait_allocator_quiet(50000);
  uint64_t quiet_stalls = port.wide(kStallCounter);
  harness.run(2000);
  if (port.wide(kStallCounter) != quiet_stalls) harness.error("CNT_UPD_STALL moved with no lookups and no commands");
  if (quiet_stalls > harness.cycle()) harness.error("CNT_UPD_STALL exceeds the cycles since reset");

  // A delete queues at least one deferred free, and STATUS.ALLOC_IDLE is clear while the queue holds one
  u128 probe = address(harness, kIpv4, "198.51.100.0");
  harness.insert(kIpv4, vrfs[0], probe, 24, 4242);
  drain(harness);
  harness.remove(kIpv4, vrfs[0], probe, 24);
  uint32_t highest_level = 0;
  harness.run_until(
      [&] {
        uint32_t status = port.read(PYS_LPM_STATUS_OFFSET);
        uint32_t level = (status & PYS_LPM_STATUS_RECLAIM_LEVEL_MASK) >> PYS_LPM_STATUS_RECLAIM_LEVEL_SHIFT;
        bool idle = status & PYS_LPM_STATUS_ALLOC_IDLE_MASK;
        highest_level = std::max(highest_level, level);
        if (idle && level != 0) harness.error("STATUS reads " + hex(status) + ", ALLOC_IDLE with RECLAIM_LEVEL nonzero");
        return highest_level > 0 && idle && harness.commands_outstanding() == 0;
      },
      5000, "STATUS.RECLAIM_LEVEL to count the frees of a delete and return to zero");
  if (highest_level > 32) harness.error("STATUS.RECLAIM_LEVEL read " + std::to_string(highest_level) + ", above 32");
  printf("INFO STATUS.RECLAIM_LEVEL reached %u after one delete\n", highest_level);

  cover(harness, stalls > 0, "an update stalled by lookups");
  cover(harness, wide_reads > 100, "a hundred wide reads while counting");
  cover(harness, full_rate || log.total(kFirstCommandCounter + kMalformed) > 0, "a malformed command counted");
  printf("INFO %u wide reads, %llu stalled cycles, version %u\n", wide_reads, static_cast<unsigned long long>(stalls),
         version);
  for (unsigned counter = 0; counter < kStallCounter; ++counter)
    printf("INFO counter %u: %llu\n", counter, static_cast<unsigned long long>(log.total(counter)));
  settle(harness, "after the counter run");
}

void test_reg_counters(Harness& harness, TestContext&) { run_counters(harness, {700, 0}); }
void test_reg_wide_reads(Harness& harness, TestContext&) { run_counters(harness, {0, 30000}); }

// A malformed command sets its sticky bit and records, and the interrupt follows the enable and the clear
void test_reg_interrupts(Harness& harness, TestContext&) {
  start(harness);
  RegPort port(harness);
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, 0, "ERR_STATUS after reset");
  if (harness.irq()) harness.error("irq_o high after reset");

  // Masked first
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK & ~PYS_LPM_IRQ_ENABLE_MALFORMED_MASK);
  uint32_t first_tag = harness.next_tag();
  harness.send(malformed_command(harness, first_tag));
  harness.insert(kIpv4, 7, address(harness, kIpv4, "198.51.100.0"), 24, 9);
  drain(harness);
  harness.run(4);
  if (harness.irq()) harness.error("irq_o high for a masked malformed error");
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_MALFORMED_MASK, "ERR_STATUS after a malformed command");
  port.expect(PYS_LPM_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS with the error masked");
  port.expect(PYS_LPM_ERR_FIRST_OFFSET, error_record(PYS_LPM_ERR_FIRST_KIND_MALFORMED, first_tag), "ERR_FIRST");
  port.expect(PYS_LPM_ERR_LAST_OFFSET, error_record(PYS_LPM_ERR_LAST_KIND_MALFORMED, first_tag), "ERR_LAST");

  // Enabled, the sticky bit raises the interrupt in the cycle after the write
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_MALFORMED_MASK);
  if (!harness.irq()) harness.error("irq_o low after enabling a set error");
  port.expect(PYS_LPM_IRQ_STATUS_OFFSET, PYS_LPM_IRQ_STATUS_MALFORMED_MASK, "IRQ_STATUS with the error enabled");

  // A later error changes the last record only
  uint32_t second_tag = harness.next_tag();
  harness.send(malformed_command(harness, second_tag));
  drain(harness);
  harness.run(4);
  port.expect(PYS_LPM_ERR_FIRST_OFFSET, error_record(PYS_LPM_ERR_FIRST_KIND_MALFORMED, first_tag), "ERR_FIRST after a second error");
  port.expect(PYS_LPM_ERR_LAST_OFFSET, error_record(PYS_LPM_ERR_LAST_KIND_MALFORMED, second_tag), "ERR_LAST after a second error");

  // Clearing another bit keeps the interrupt, clearing this one drops it
  port.write(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_NO_MEMORY_MASK | PYS_LPM_ERR_STATUS_ENGINE_MASK |
                                            PYS_LPM_ERR_STATUS_ALLOC_MASK);
  if (!harness.irq()) harness.error("irq_o dropped by a clear of another bit");
  port.write(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_MALFORMED_MASK);
  if (harness.irq()) harness.error("irq_o still high after the clear");
  port.write(PYS_LPM_ERR_FIRST_OFFSET, PYS_LPM_ERR_FIRST_VALID_MASK);
  port.write(PYS_LPM_ERR_LAST_OFFSET, PYS_LPM_ERR_LAST_VALID_MASK);
  port.expect(PYS_LPM_ERR_FIRST_OFFSET, 0, "ERR_FIRST after its clear");
  port.expect(PYS_LPM_ERR_LAST_OFFSET, 0, "ERR_LAST after its clear");

  // An error that arrives while enabled raises the interrupt by itself
  uint32_t third_tag = harness.next_tag();
  harness.send(malformed_command(harness, third_tag));
  harness.run_until([&harness] { return harness.irq(); }, 2000, "irq_o after an enabled malformed error");
  drain(harness);
  port.expect(PYS_LPM_ERR_FIRST_OFFSET, error_record(PYS_LPM_ERR_FIRST_KIND_MALFORMED, third_tag), "ERR_FIRST after its clear and a new error");

  // Successful commands set nothing
  port.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff);
  harness.insert(kIpv4, 7, address(harness, kIpv4, "203.0.113.0"), 24, 10);
  harness.remove(kIpv4, 7, address(harness, kIpv4, "203.0.113.0"), 24);
  harness.remove(kIpv4, 7, address(harness, kIpv4, "203.0.113.0"), 24);
  drain(harness);
  harness.run(4);
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, 0, "ERR_STATUS after inserted, deleted and not-found completions");
  if (harness.irq()) harness.error("irq_o high with no error set");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
  settle(harness, "after the interrupt checks");
}

// FULL MEMORY
// The register checks of a refusal share the one fill to no-memory with the delete checks, because the fill is
// the longest part of the CI run.
void test_memory_exhausted(Harness& harness, TestContext& context) {
  start(harness);
  RegPort port(harness);
  harness.allow_no_memory = true;
  harness.apply_at_completion = true;
  harness.audit_each_commit = false;
  harness.set_command_gaps(0, 0);
  harness.set_completion_ready(1.0);
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_NO_MEMORY_MASK);
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, 0, "ERR_STATUS before the fill");

  // Pairs of /48s that differ in their last bits, so the second of each builds lists on levels 1 to 5. Every
  // level window of IPv6 internal nodes then fills at the same pace, which needs the fewest commands.
  // +fill_length=128 builds chains down to level 15 instead.
  const uint32_t limit = 40000;
  const uint32_t length = context.fill_length;
  if (length < 48 || length > 128) harness.fatal("fill length must lie in 48 to 128");
  uint32_t sent = 0;
  std::vector<Route> refused;
  std::vector<uint32_t> refused_tags;
  harness.on_completion = [&](const Command& command, const Completion& completion) {
    if (completion.status != kNoMemory) return;
    refused.push_back({command.family, command.vrf, command.prefix, command.length, command.next_hop});
    refused_tags.push_back(command.tag);
  };
  while (refused.empty() && sent < limit) {
    if (harness.commands_outstanding() + harness.beats_queued() / 3 < 4) {
      uint32_t chain = sent / 2;
      uint32_t member = 1 + sent % 2;
      u128 prefix = (static_cast<u128>(chain & 511) << 119) | (static_cast<u128>(0x5a5a5a5a) << 88) |
                    (static_cast<u128>(member) << (128 - length));
      harness.insert(kIpv6, 200 + chain / 512, prefix, length, (sent + 1) & 0xfffff);
      ++sent;
      if (sent % 2000 == 0)
        printf("INFO cycle %llu: %u inserts sent\n", static_cast<unsigned long long>(harness.cycle()), sent);
    }
    harness.tick();
  }
  drain(harness);
  harness.on_completion = nullptr;
  harness.run(4);
  printf("INFO fill: %u inserts, %zu routes held, %zu refused, first refused tag %u, cycle %llu\n", sent,
         harness.model.route_count(), refused.size(), refused_tags.empty() ? 0 : refused_tags.front(),
         static_cast<unsigned long long>(harness.cycle()));
  if (refused.empty()) harness.fatal("memory never ran out within " + std::to_string(limit) + " inserts");

  // Error registers and interrupt of the refusal
  if (!harness.irq()) harness.error("irq_o low after a no-memory completion");
  port.expect(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_NO_MEMORY_MASK, "ERR_STATUS after no-memory");
  port.expect(PYS_LPM_ERR_FIRST_OFFSET, error_record(PYS_LPM_ERR_FIRST_KIND_NO_MEMORY, refused_tags.front()),
              "ERR_FIRST after no-memory");
  port.expect(PYS_LPM_ERR_LAST_OFFSET, error_record(PYS_LPM_ERR_LAST_KIND_NO_MEMORY, refused_tags.back()),
              "ERR_LAST after no-memory");
  uint64_t no_memory = port.wide(kFirstCommandCounter + kNoMemory);
  if (no_memory != refused_tags.size())
    harness.error("CNT_CMD_NO_MEMORY reads " + std::to_string(no_memory) + " for " +
                  std::to_string(refused_tags.size()) + " refused commands");

  // Low-water marks sit at or below the free counts of a full memory
  for (uint32_t bank = 0; bank < kStages; ++bank) {
    uint32_t low = port.read(PYS_LPM_BANK_LOW_OFFSET(bank));
    uint32_t free_units = port.read(PYS_LPM_BANK_FREE_OFFSET(bank));
    if (low > free_units) harness.error("BANK_LOW[" + std::to_string(bank) + "] " + std::to_string(low) + " above BANK_FREE " + std::to_string(free_units));
  }
  uint32_t result_low = port.read(PYS_LPM_RESULT_LOW_OFFSET);
  cover(harness, result_low < kResultEntries, "RESULT_LOW below the empty count");

  // Clearing drops the interrupt
  port.write(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_NO_MEMORY_MASK);
  if (harness.irq()) harness.error("irq_o still high after NO_MEMORY was cleared");
  port.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);

  // The remaining statuses on the full memory, then every CNT_CMD_* counter against the decoded completions
  std::vector<Route> live = harness.model.routes();
  if (live.size() < 2) harness.fatal("fewer than two routes held after the fill");
  const Route kept = live.front();
  const Route gone = live.back();
  harness.insert(kept.family, kept.vrf, kept.prefix, kept.length, (kept.next_hop + 1) & 0xfffff);
  harness.remove(gone.family, gone.vrf, gone.prefix, gone.length);
  harness.remove(gone.family, gone.vrf, gone.prefix, gone.length);
  harness.send(malformed_command(harness, harness.next_tag()));
  drain(harness);
  harness.run(4);
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound, kNoMemory, kMalformed});
  for (uint32_t status = kInserted; status <= kMalformed; ++status) {
    uint64_t value = port.wide(kFirstCommandCounter + status);
    if (value != harness.stats.status_count[status])
      harness.error(std::string("CNT_CMD counter of status ") + cpl_status_name(status) + " reads " +
                    std::to_string(value) + " for " + std::to_string(harness.stats.status_count[status]) +
                    " completions");
  }

  // The table is unchanged after the refusals
  harness.apply_at_completion = false;
  harness.audit(false, "after no-memory");
  std::string usage;
  for (uint32_t stage = 0; stage < kStages; ++stage) usage += " " + std::to_string(harness.last_audit.bank_units[stage]);
  printf("INFO units reachable per bank:%s, result entries %u\n", usage.c_str(), harness.last_audit.result_entries);
  for (const Route& lost : refused) probe(harness, lost.family, lost.vrf, lost.prefix, lost.length);
  flush_lookups(harness);

  // Deletes succeed on a full memory
  harness.allow_no_memory = false;
  std::vector<Route> routes = harness.model.routes();
  for (size_t i = 0; i < routes.size() && i < 32; ++i) {
    harness.remove(routes[i].family, routes[i].vrf, routes[i].prefix, routes[i].length);
    drain(harness);
  }
  harness.audit(false, "after deletes on a full memory");
  if (harness.errors()) harness.fatal("deletes failed on a full memory, the rest of the test would only repeat it");

  // Then everything goes and every block returns. With +commands= only that many routes go, whole tables of the
  // first VRFs in the model's order, and the accounting audit still finds any unit that a delete fails to return.
  routes = harness.model.routes();
  size_t deletes = routes.size();
  if (context.commands > 0 && context.commands < deletes) deletes = context.commands;
  for (size_t i = 0; i < deletes; ++i) {
    harness.remove(routes[i].family, routes[i].vrf, routes[i].prefix, routes[i].length);
    harness.run_until([&harness] { return harness.commands_outstanding() + harness.beats_queued() / 3 < 4; }, 100000,
                      "deletes to complete");
  }
  settle(harness, "after deleting " + std::to_string(deletes) + " of " + std::to_string(routes.size()) + " routes");
  if (harness.model.route_count() != routes.size() - deletes)
    harness.error("model holds " + std::to_string(harness.model.route_count()) + " routes after " +
                  std::to_string(deletes) + " of " + std::to_string(routes.size()) + " were deleted");
}

// RESET
// Reset lands with every port busy, then every port is used in the first cycle after it
void test_reg_reset_traffic(Harness& harness, TestContext&) {
  start(harness);
  EventLog log(harness);
  KeyPool pool;
  PrefixMaker maker(harness.rng);
  std::vector<ApbResult> results;
  bool irq_at_reset = false;

  for (int round = 0; round < 4; ++round) {
    harness.on_apb = [&results](const ApbResult& result) { results.push_back(result); };
    harness.set_load(0.9, LoadShape::kRandom, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    harness.set_completion_ready(0.5);
    harness.send(malformed_command(harness, harness.next_tag()));
    for (int i = 0; i < 24; ++i) {
      uint32_t family = harness.rng() & 1;
      uint32_t length = maker.length(harness.rng, family);
      u128 prefix = maker.prefix(harness.rng, family, length);
      pool.add(family, 91, prefix, length);
      harness.insert(family, 91, prefix, length, i + 1);
    }
    harness.apb_access(true, PYS_LPM_IRQ_ENABLE_OFFSET, PYS_LPM_IRQ_ENABLE_RW_MASK);
    for (int i = 0; i < 1500; ++i) harness.apb_access(false, kCounterLow[harness.rng() % kCounters], 0);
    harness.run(600 + harness.rng() % 2000);

    // The transfer under way is cut off in its setup or its access phase
    harness.run_until([&harness] { return !harness.apb_idle(); }, 100, "an APB transfer in flight");
    harness.run(round & 1);
    size_t completed = results.size();
    irq_at_reset = irq_at_reset || harness.irq();
    harness.set_reset(true);
    log.clear();
    harness.run(2 + round * 3);
    if (results.size() != completed) harness.error("an APB transfer completed in reset");
    results.clear();

    // First cycle after reset: a lookup, a command beat, completion ready and an APB read
    harness.stop_load();
    harness.set_completion_ready(1.0);
    for (int i = 0; i < 4; ++i) harness.lookup(pool.pick(harness.rng));
    harness.insert(kIpv4, 91, address(harness, kIpv4, "10.91.0.0"), 16, 99);
    harness.apb_access(false, PYS_LPM_STATUS_OFFSET, 0);
    harness.apb_access(false, PYS_LPM_IRQ_ENABLE_OFFSET, 0);
    harness.apb_access(false, PYS_LPM_ERR_STATUS_OFFSET, 0);
    harness.apb_access(false, PYS_LPM_VERSION_OFFSET, 0);
    harness.apb_access(false, PYS_LPM_CNT_CMD_MALFORMED_LO_OFFSET, 0);
    harness.set_reset(false);
    uint64_t first_cycle = harness.cycle();
    harness.run_until([&results] { return results.size() == 5; }, 40, "APB reads after reset");
    const uint32_t expected[5] = {PYS_LPM_STATUS_RESET, PYS_LPM_IRQ_ENABLE_RESET, PYS_LPM_ERR_STATUS_RESET,
                                  PYS_LPM_VERSION_RESET, PYS_LPM_CNT_CMD_MALFORMED_LO_RESET};
    for (size_t index = 0; index < results.size() && index < 5; ++index) {
      const ApbResult& result = results[index];
      if (result.error || result.waits || result.read_data != expected[index])
        harness.error("round " + std::to_string(round) + ": read of " + hex(result.address) + " after reset gave " +
                      hex(result.read_data) + " with pslverr_o " + std::to_string(result.error) + " and " +
                      std::to_string(result.waits) + " wait states, expected " + hex(expected[index]));
    }
    if (!results.empty() && results[0].setup_cycle != first_cycle)
      harness.error("the first APB transfer after reset was not set up in the first cycle");
    if (harness.irq()) harness.error("irq_o high after reset");
    harness.on_apb = nullptr;
    RegPort after(harness);

    // The counters restart from zero and count only what came after reset
    drain(harness);
    flush_lookups(harness);
    harness.run(4);
    check_totals(harness, after, log, 0, kStallCounter);
    after.expect(PYS_LPM_VERSION_OFFSET, harness.model.version(), "VERSION after reset and one insert");
    after.expect(PYS_LPM_ERR_STATUS_OFFSET, 0, "ERR_STATUS after reset");
    settle(harness, "after reset with every port busy");
    pool.prefixes.clear();
    pool.add(kIpv4, 91, address(harness, kIpv4, "10.91.0.0"), 16);
  }
  cover(harness, irq_at_reset, "irq_o high when reset asserted");
}

// FREE COUNTS AND LOW-WATER MARKS
// Node banks 0 to 19, then the result memory
constexpr uint32_t kFreeCounts = kStages + 1;

uint32_t free_offset(uint32_t memory) {
  return memory < kStages ? PYS_LPM_BANK_FREE_OFFSET(memory) : PYS_LPM_RESULT_FREE_OFFSET;
}

uint32_t low_offset(uint32_t memory) {
  return memory < kStages ? PYS_LPM_BANK_LOW_OFFSET(memory) : PYS_LPM_RESULT_LOW_OFFSET;
}

uint32_t memory_size(uint32_t memory) { return memory < kStages ? kBankUnits : kResultEntries; }

uint32_t ready_size(uint32_t memory) { return memory < kStages ? kReadyUnits : kReadyEntries; }

std::string memory_name(uint32_t memory) {
  return memory < kStages ? "bank " + std::to_string(memory) : std::string("the result memory");
}

// At rest the engine holds nothing and the allocator is idle, so its reclamation queue is empty. Two reads
// some cycles apart must agree, so that a free passing from the engine to the queue is not missed.
void wait_at_rest(Harness& harness, RegPort& port, const std::string& when) {
  const uint32_t busy = PYS_LPM_STATUS_ENGINE_BUSY_MASK | PYS_LPM_STATUS_CMD_LEVEL_MASK |
                        PYS_LPM_STATUS_CPL_LEVEL_MASK | PYS_LPM_STATUS_RECLAIM_LEVEL_MASK;
  auto rest = [&] {
    uint32_t status = port.read(PYS_LPM_STATUS_OFFSET);
    return !(status & busy) && (status & PYS_LPM_STATUS_ALLOC_IDLE_MASK);
  };
  bool reached = harness.run_until(
      [&] {
        if (harness.commands_outstanding() || harness.beats_queued() || !rest()) return false;
        harness.run(8);
        return rest();
      },
      50000, "the block at rest " + when);
  if (!reached) harness.fatal("the block never came to rest " + when);
  harness.run(4);
}

// Each mark is rearmed at rest before a command and read at rest after it. It must lie at or below both counts
// and at or above before + after + ready - size. The bound holds because the unused part of a popped block
// counts as free, and every unit allocated by a command that neither moves a group nor uses the reserve is
// reachable before or after it.
void test_reg_free_marks_updates(Harness& harness, TestContext& context) {
  start(harness);
  RegPort port(harness);
  std::mt19937_64& rng = harness.rng;
  PrefixMaker maker(rng);
  KeyPool pool;
  std::vector<uint32_t> vrfs = {0, 4095, static_cast<uint32_t>(rng() & 0xfff), static_cast<uint32_t>(rng() & 0xfff),
                                static_cast<uint32_t>(rng() & 0xfff)};
  auto pick = [&pool](std::mt19937_64& generator) { return pool.pick(generator); };
  harness.set_load(0.744, LoadShape::kEven, pick);
  const uint32_t commands = context.commands ? context.commands : 300;

  uint32_t changed[kFreeCounts] = {};  // commands after which the count differed
  int64_t least_margin[kFreeCounts];    // mark minus its lower bound
  for (int64_t& margin : least_margin) margin = INT64_MAX;
  uint32_t transient = 0;  // marks found below both counts
  wait_at_rest(harness, port, "after the sweep");

  for (uint32_t sent = 0; sent < commands; ++sent) {
    if (sent % 40 == 0) {
      static const double rates[] = {0.744, 0.9, 0.6};
      static const LoadShape shapes[] = {LoadShape::kEven, LoadShape::kRandom, LoadShape::kBursts};
      uint32_t phase = (sent / 40) % 3;
      harness.set_load(rates[phase], shapes[phase], pick);
      harness.set_completion_ready(phase == 1 ? 0.5 : 0.9);
    }

    // Rearm and read at rest
    uint32_t before[kFreeCounts];
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) port.write(low_offset(memory), rng());
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) before[memory] = port.read(free_offset(memory));
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) {
      uint32_t mark = port.read(low_offset(memory));
      if (mark != before[memory])
        harness.error("low-water mark of " + memory_name(memory) + " reads " + std::to_string(mark) +
                      " after a rearm at rest, free count " + std::to_string(before[memory]));
    }

    // One command
    uint32_t family = rng() & 1;
    uint32_t vrf = vrfs[rng() % vrfs.size()];
    uint32_t choice = rng() % 100;
    std::vector<Route> live;
    if (choice < 40) live = harness.model.routes();
    std::string what;
    if (choice < 10 && !live.empty()) {
      const Route& route = live[rng() % live.size()];
      harness.insert(route.family, route.vrf, route.prefix, route.length, rng() & 0xfffff);
      what = "replace of " + route.str();
    } else if (choice < 40 && !live.empty()) {
      const Route& route = live[rng() % live.size()];
      harness.remove(route.family, route.vrf, route.prefix, route.length);
      what = "delete of " + route.str();
    } else if (choice < 45) {
      uint32_t length = maker.length(rng, family);
      u128 prefix = maker.prefix(rng, family, length);
      harness.remove(family, vrf, prefix, length);
      what = "delete of " + route_string(family, vrf, prefix, length);
    } else {
      uint32_t length = rng() % 2 ? static_cast<uint32_t>(rng() % (family_width(family) + 1)) : maker.length(rng, family);
      u128 prefix = maker.prefix(rng, family, length);
      if (rng() % 4 == 0) {
        maker.dense(rng, family, prefix, length);
        vrf = vrfs[0];
      }
      pool.add(family, vrf, prefix, length);
      harness.insert(family, vrf, prefix, length, rng() & 0xfffff);
      what = "insert of " + route_string(family, vrf, prefix, length);
    }
    const std::string when = "after command " + std::to_string(sent) + ", the " + what;
    wait_at_rest(harness, port, when);

    // Counts and marks at rest after the command
    uint32_t after[kFreeCounts];
    uint32_t low[kFreeCounts];
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) after[memory] = port.read(free_offset(memory));
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) low[memory] = port.read(low_offset(memory));
    for (uint32_t memory = 0; memory < kFreeCounts; ++memory) {
      const int64_t size = memory_size(memory);
      const int64_t ready = ready_size(memory);
      const int64_t bound = static_cast<int64_t>(before[memory]) + after[memory] + ready - size;
      const uint32_t highest = std::min(before[memory], after[memory]);
      const std::string counts = " (free count " + std::to_string(before[memory]) + " before and " +
                                 std::to_string(after[memory]) + " after)";
      if (after[memory] > size - ready)
        harness.error("free count of " + memory_name(memory) + " reads " + std::to_string(after[memory]) + " " +
                      when + ", above its size less the ready blocks");
      if (memory == kStages && after[memory] % 2)
        harness.error("RESULT_FREE reads the odd count " + std::to_string(after[memory]) + " " + when);
      if (low[memory] < bound)
        harness.error("low-water mark of " + memory_name(memory) + " reads " + std::to_string(low[memory]) + " " +
                      when + ", below its bound of " + std::to_string(bound) + counts);
      if (low[memory] > highest)
        harness.error("low-water mark of " + memory_name(memory) + " reads " + std::to_string(low[memory]) + " " +
                      when + ", above a free count" + counts);
      least_margin[memory] = std::min(least_margin[memory], static_cast<int64_t>(low[memory]) - bound);
      if (after[memory] != before[memory]) ++changed[memory];
      if (low[memory] < highest) ++transient;
    }
  }
  harness.stop_load();
  flush_lookups(harness);

  uint32_t banks_changed = 0;
  std::string margins;
  for (uint32_t memory = 0; memory < kFreeCounts; ++memory) {
    if (memory < kStages && changed[memory]) ++banks_changed;
    if (changed[memory])
      margins += " " + std::string(memory < kStages ? std::to_string(memory) : "result") + ":" +
                 std::to_string(changed[memory]) + "/" + std::to_string(least_margin[memory]);
  }
  printf("INFO %u commands, %zu routes at the end, %u marks below both counts\n", commands,
         harness.model.route_count(), transient);
  printf("INFO commands that changed each count, and least margin of its mark over the bound:%s\n", margins.c_str());
  cover(harness, banks_changed >= 4, "free counts changed in four banks");
  cover(harness, changed[kStages] > 0, "a change of RESULT_FREE");
  cover(harness, transient > 0, "a low-water mark below the counts before and after its command");
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound});
  cover_results(harness, {kHit, kDefault, kMiss});
  settle(harness, "after the free-count run");
}

const TestEntry kRegTests[] = {
    {"reg_reset_values", true, test_reg_reset_values, nullptr},
    {"reg_free_after_reset", true, test_reg_free_after_reset, nullptr},
    {"reg_access_types", true, test_reg_access_types, nullptr},
    {"reg_unmapped", true, test_reg_unmapped, nullptr},
    {"reg_counters", true, test_reg_counters, nullptr},
    {"reg_wide_reads", true, test_reg_wide_reads, nullptr},
    {"reg_interrupts", true, test_reg_interrupts, nullptr},
    {"memory_exhausted", true, test_memory_exhausted, nullptr},
    {"reg_reset_traffic", true, test_reg_reset_traffic, nullptr},
    {"reg_free_marks_updates", true, test_reg_free_marks_updates, nullptr},
};

const TestRegistration kRegistration(kRegTests);

}  // namespace

}  // namespace pys
