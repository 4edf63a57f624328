#include "Vpys_lpm_alloc_tb.h"
#include "Vpys_lpm_alloc_tb__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

// GEOMETRY
static const unsigned kBanks = 20;
static const unsigned kMems = 21;
static const unsigned kResult = 20;
static const unsigned kBankUnits = 32768;
static const unsigned kResultPairs = 196608;
static const unsigned kTopOrder = 15;
static const unsigned kLookupLatency = 46;
static const unsigned kReclaimDepth = 32;
static const unsigned kSweepLimit = 2200;
// Placement counts: usable blocks of order 6 or more, less one reserve block
static const unsigned kUsableOrder = 6;
static const long kUsableReserve = 1024;
static const long kReservationCap = 65535;
static const unsigned kPlaceEarly = 0;
static const unsigned kPlaceEmpty = 1;
static const unsigned kPlaceRoom = 2;
static const unsigned kHbRows = 2048;
static const unsigned kReadySlots = 3;
static const unsigned kReadyOrders[kReadySlots] = {0, 2, 4};
// Reserve orders: 63 bitmap nodes of 16 units, and 254 result entries in pairs
static const unsigned kBankReserveOrder = 10;
static const unsigned kResultReserveOrder = 7;
static const unsigned kMemBank = 0;
static const unsigned kMemRoot = 1;
static const unsigned kMemResult = 2;
static const unsigned kSrcAlloc = 2;
// One merge step (23 cycles) and the answer (9), with an always-ready bus
static const unsigned kPreemptBound = 32;
// Cycles by which the free counts on the ports may follow the ready blocks and the reclamation queue
static const unsigned kCountLag = 2;

// DPI SCOPES
static svScope g_alloc_scope = nullptr;
static svScope g_head_bits[21] = {};

extern "C" void pys_lpm_scope_register(const char* path, const char* kind, unsigned depth, unsigned width) {
  (void)depth;
  (void)width;
  std::string name(path);
  std::string what(kind);
  svScope scope = svGetScopeFromName(path);
  if (scope == nullptr) {
    std::fprintf(stderr, "ERROR: no DPI scope named %s\n", path);
    std::exit(1);
  }
  if (what == "alloc") {
    g_alloc_scope = scope;
  } else if (name.find("u_head_bits") != std::string::npos) {
    size_t at = name.find("g_mem[");
    if (at == std::string::npos) {
      std::fprintf(stderr, "ERROR: head-bit RAM %s outside a memory block\n", path);
      std::exit(1);
    }
    unsigned memory = std::stoul(name.substr(at + 6));
    if (memory < 21) {
      g_head_bits[memory] = scope;
    }
  }
}

// ERRORS
static unsigned g_errors = 0;
static std::string g_test = "setup";

static void fail(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::fprintf(stderr, "ERROR [%s]: ", g_test.c_str());
  std::vfprintf(stderr, fmt, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  g_errors++;
  if (g_errors > 20) {
    std::fprintf(stderr, "too many errors\n");
    std::exit(1);
  }
}

// REFERENCE MODEL OF FREE SPACE
// Owners per unit (bank) or pair (result). Free units are also counted per
// aligned block at every order, so the buddy state that a correct allocator
// must hold is the set of fully free blocks whose parent is not fully free.
enum Owner : uint8_t { kFree = 0, kAllocated = 1, kHeld = 2, kReady = 3 };

struct Space {
  unsigned size = 0;
  unsigned tops = 0;
  std::vector<uint8_t> owner;
  std::vector<uint64_t> held_since;
  std::vector<std::vector<uint32_t>> count;
  std::vector<long> full;
  long free_total = 0;
  long held_total = 0;

  void reset(unsigned units) {
    size = units;
    tops = units >> kTopOrder;
    owner.assign(units, kFree);
    held_since.assign(units, 0);
    count.assign(kTopOrder + 1, {});
    full.assign(kTopOrder + 1, 0);
    for (unsigned level = 0; level <= kTopOrder; level++) {
      count[level].assign(units >> level, 1u << level);
      full[level] = units >> level;
    }
    free_total = units;
    held_total = 0;
  }

  void change(unsigned unit, bool now_free) {
    for (unsigned level = 0; level <= kTopOrder; level++) {
      uint32_t& c = count[level][unit >> level];
      uint32_t whole = 1u << level;
      if (c == whole) {
        full[level]--;
      }
      c = now_free ? c + 1 : c - 1;
      if (c == whole) {
        full[level]++;
      }
    }
    free_total += now_free ? 1 : -1;
  }

  bool block_free(unsigned addr, unsigned order) const {
    return count[order][addr >> order] == (1u << order);
  }

  // Canonical free block: fully free, and its parent is not
  bool canonical(unsigned addr, unsigned order) const {
    if (addr % (1u << order) != 0 || addr + (1u << order) > size) {
      return false;
    }
    if (!block_free(addr, order)) {
      return false;
    }
    return order == kTopOrder || !block_free(addr & ~((2u << order) - 1), order + 1);
  }

  void collect(unsigned level, unsigned index, std::set<std::pair<unsigned, unsigned>>& out) const {
    uint32_t c = count[level][index];
    if (c == (1u << level)) {
      out.insert({index << level, level});
    } else if (c != 0 && level > 0) {
      collect(level - 1, 2 * index, out);
      collect(level - 1, 2 * index + 1, out);
    }
  }

  std::set<std::pair<unsigned, unsigned>> blocks() const {
    std::set<std::pair<unsigned, unsigned>> out;
    for (unsigned top = 0; top < tops; top++) {
      collect(kTopOrder, top, out);
    }
    return out;
  }

  // Smallest order at or above need that has a canonical free block
  int smallest_order(unsigned need) const {
    int best = -1;
    for (auto& block : blocks()) {
      if (block.second >= need && (best < 0 || (int)block.second < best)) {
        best = block.second;
      }
    }
    return best;
  }
};

static unsigned order_for(unsigned units) {
  unsigned order = 0;
  while ((1u << order) < units) {
    order++;
  }
  return order;
}

// DUT HARNESS
struct AllocReq {
  unsigned mem = kMemBank;
  unsigned lo = 0;
  unsigned hi = 0;
  unsigned pref = 0;
  unsigned mask = 0;
  unsigned policy = 0;
  unsigned size = 0;
  unsigned resv = 0;
  bool covered = true;
  bool reserve_ok = false;
};

struct FreeReq {
  unsigned mem = kMemBank;
  unsigned stage = 0;
  unsigned addr = 0;
  unsigned size = 0;
  unsigned resv = 0;
  bool deferred = false;
  bool unchecked = false;  // a bad free that the allocator must drop, kept out of the model
};

struct AllocRsp {
  bool ok = false;
  bool admitted = false;
  bool from_reserve = false;
  unsigned stage = 0;
  unsigned addr = 0;
};

struct ReadyBlock {
  unsigned memory;
  unsigned addr;   // units or pairs
  unsigned order;
};

struct Live {
  unsigned memory;  // 0 to 19 banks, 20 results
  unsigned base;    // units or pairs
  unsigned length;  // units or pairs
  unsigned resv;    // reserved units that its whole free gives back
};

struct Stats {
  std::vector<unsigned> samples;
  void add(unsigned value) { samples.push_back(value); }
  void print(const char* name) const {
    if (samples.empty()) {
      std::printf("  %-34s no samples\n", name);
      return;
    }
    unsigned low = *std::min_element(samples.begin(), samples.end());
    unsigned high = *std::max_element(samples.begin(), samples.end());
    double sum = 0;
    for (unsigned s : samples) {
      sum += s;
    }
    std::printf("  %-34s n=%zu min=%u avg=%.1f max=%u cycles\n", name, samples.size(), low, sum / samples.size(), high);
  }
};

class Bench {
 public:
  Vpys_lpm_alloc_tb* dut;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  unsigned error_pulses = 0;
  bool error_expected = false;
  double bus_ready_prob = 1.0;  // chance that the lookups leave a memory idle in a cycle
  int busy_memory = -1;         // a memory whose lookups never leave it idle

  // memory models
  std::vector<std::vector<uint64_t>> bank;
  std::vector<uint32_t> result;

  // reference model
  std::vector<Space> space;
  std::vector<Live> live;
  std::vector<long> reserved;  // reserved count of every bank
  unsigned underflows = 0;     // frees whose resv took a count below zero

  // drivers
  std::deque<AllocReq> alloc_queue;
  uint64_t alloc_presented = 0;  // first cycle the head request was valid
  std::deque<FreeReq> free_queue;
  struct Pending {
    AllocReq req;
    uint64_t accepted;
    uint64_t presented;
    bool predict;
    int expect_memory;  // -1 when no block fits
    bool expect_admitted;
    int expect_order;
    bool expect_ready;  // answered from a ready block at expect_addr
    unsigned expect_addr;
    bool giveback;      // refused at first, placed again after the ready blocks went back
    bool expect_reserve;  // granted only because reserve_ok was set
    std::vector<ReadyBlock> view;  // ready blocks hidden from the model for the order check
  };
  std::deque<Pending> outstanding;
  std::vector<std::pair<AllocReq, AllocRsp>> answers;
  int last_expect_reserve = -1;  // model's from_reserve for the last answer, -1 when not predicted
  uint64_t last_free_accept = 0;
  uint64_t sweep_end = 0;  // waits are counted from here at the latest

  // update ports, one per memory, with the wrapper's update register
  struct PortRequest {
    unsigned mem = 0;
    unsigned stage = 0;
    bool write = false;
    unsigned row = 0;
    unsigned mask = 0;
    uint32_t wdata[32] = {};
  };
  struct Port {
    bool held = false;
    PortRequest request;
    bool answer = false;
    bool answer_write = false;
    uint32_t answer_data[32] = {};
  };
  std::vector<Port> ports = std::vector<Port>(kMems);
  uint64_t bus_accesses = 0;

  // freed units past the reclamation queue, and units in ready blocks, over the last cycles
  std::vector<std::deque<long>> passed = std::vector<std::deque<long>>(kMems);
  std::vector<std::deque<long>> readied = std::vector<std::deque<long>>(kMems);

  Stats alloc_latency;
  Stats ready_latency;
  Stats giveback_latency;
  Stats alloc_busy;
  Stats free_immediate;
  Stats free_deferred;
  Stats stream_alloc_latency;
  Stats stream_alloc_wait;
  Stats burst_wait;
  Stats preempt_wait;
  bool free_backpressure = false;

  explicit Bench(uint64_t seed) : rng(seed) {
    dut = new Vpys_lpm_alloc_tb;
    bank.assign(kBanks, std::vector<uint64_t>(kBankUnits));
    result.assign(2 * kResultPairs, 0);
    for (auto& b : bank) {
      for (auto& unit : b) {
        unit = rng();
      }
    }
    for (auto& entry : result) {
      entry = rng() & 0xFFFFF;
    }
    reset_model();
  }

  ~Bench() {
    dut->final();
    delete dut;
  }

  uint64_t rand_below(uint64_t n) { return n ? rng() % n : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void reset_model() {
    space.assign(kMems, Space());
    for (unsigned m = 0; m < kBanks; m++) {
      space[m].reset(kBankUnits);
    }
    space[kResult].reset(kResultPairs);
    live.clear();
    reserved.assign(kBanks, 0);
    alloc_queue.clear();
    free_queue.clear();
    outstanding.clear();
    for (auto& port : ports) {
      port.held = false;
      port.answer = false;
    }
  }

  // ONE CLOCK CYCLE
  void step() {
    if (!alloc_queue.empty()) {
      const AllocReq& r = alloc_queue.front();
      if (!dut->alloc_valid_i) {
        alloc_presented = cycle;
      }
      dut->alloc_valid_i = 1;
      dut->alloc_mem_i = r.mem;
      dut->alloc_stage_lo_i = r.lo;
      dut->alloc_stage_hi_i = r.hi;
      dut->alloc_stage_pref_i = r.pref;
      dut->alloc_stage_mask_i = r.mask;
      dut->alloc_policy_i = r.policy;
      dut->alloc_size_i = r.size;
      dut->alloc_resv_i = r.resv;
      dut->alloc_covered_i = r.covered;
      dut->alloc_reserve_ok_i = r.reserve_ok;
    } else {
      dut->alloc_valid_i = 0;
      dut->alloc_mem_i = rand_below(4);
      dut->alloc_size_i = rand_below(65536);
    }
    if (!free_queue.empty()) {
      const FreeReq& f = free_queue.front();
      dut->free_valid_i = 1;
      dut->free_mem_i = f.mem;
      dut->free_stage_i = f.stage;
      dut->free_addr_i = f.addr;
      dut->free_size_i = f.size;
      dut->free_resv_i = f.resv;
      dut->free_deferred_i = f.deferred;
    } else {
      dut->free_valid_i = 0;
      dut->free_size_i = rand_below(65536);
    }
    std::vector<bool> idle(kMems);
    for (unsigned m = 0; m < kMems; m++) {
      Port& port = ports[m];
      idle[m] = (int)m != busy_memory && chance(bus_ready_prob);
      set_bit(dut->mem_req_ready_i, m, !port.held || idle[m]);
      set_bit(dut->mem_rsp_valid_i, m, port.answer);
      set_bit(dut->mem_rsp_write_i, m, port.answer_write);
      for (unsigned i = 0; i < 32; i++) {
        dut->mem_rsp_rdata_i[32 * m + i] = port.answer ? port.answer_data[i] : (uint32_t)rng();
      }
      port.answer = false;
    }
    dut->eval();

    if (dut->rst_ni) {
      check_count_floor();
    } else {
      for (unsigned m = 0; m < kMems; m++) {
        passed[m].clear();
        readied[m].clear();
      }
    }

    if (dut->rst_ni && dut->error_o) {
      error_pulses++;
      if (!error_expected) {
        fail("error_o raised at cycle %" PRIu64 " with no fault provoked", cycle);
      }
    }

    // responses, then handshakes of this cycle
    if (dut->rst_ni && dut->alloc_rsp_valid_o) {
      take_response();
    }
    if (dut->rst_ni && dut->alloc_valid_i && dut->alloc_ready_o) {
      accept_alloc();
    }
    if (dut->rst_ni && dut->free_valid_i && dut->free_ready_o) {
      accept_free();
    } else if (dut->rst_ni && dut->free_valid_i && dut->sweep_done_o) {
      free_backpressure = true;
      if (dut->free_deferred_i && dut->reclaim_level_o != kReclaimDepth) {
        fail("a deferred free is held off with %u deferred frees queued", dut->reclaim_level_o);
      }
    }
    if (dut->rst_ni && dut->reclaim_level_o > kReclaimDepth) {
      fail("reclaim_level_o = %u, above the queue depth", dut->reclaim_level_o);
    }
    if (dut->rst_ni && dut->idle_o && dut->reclaim_level_o != 0) {
      fail("idle_o with reclaim_level_o = %u", dut->reclaim_level_o);
    }
    bool any_request = false;
    for (unsigned m = 0; m < kMems; m++) {
      Port& port = ports[m];
      bool valid = get_bit(dut->mem_req_valid_o, m);
      bool ready = get_bit(dut->mem_req_ready_i, m);
      any_request |= valid;
      if (!dut->rst_ni) {
        port.held = false;
        continue;
      }
      if (port.held && idle[m]) {
        perform(m, port);
        port.held = false;
      }
      if (valid && ready) {
        take_request(m, port);
      }
    }
    if (!dut->rst_ni && (dut->alloc_ready_o || dut->free_ready_o || any_request || dut->alloc_rsp_valid_o)) {
      fail("a port is open during reset");
    }

    dut->clk_i = 1;
    dut->eval();
    cycle++;
    dut->clk_i = 0;
    dut->eval();
  }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles; i++) {
      step();
    }
  }

  // RESET AND SWEEP
  void reset(unsigned low_cycles, bool alloc_at_release) {
    dut->rst_ni = 0;
    dut->clk_i = 0;
    dut->eval();
    reset_model();
    for (unsigned i = 0; i < low_cycles; i++) {
      step();
    }
    dut->rst_ni = 1;
    if (alloc_at_release) {
      AllocReq r;
      r.mem = kMemBank;
      r.lo = 3;
      r.hi = 9;
      r.policy = 0;
      r.size = 5;
      alloc_queue.push_back(r);
    }
    unsigned waited = 0;
    while (!dut->sweep_done_o) {
      if (dut->alloc_ready_o) {
        fail("allocation port open before the sweep is done");
      }
      step();
      if (++waited > kSweepLimit + 8) {
        fail("sweep not done within %u cycles", kSweepLimit);
        return;
      }
    }
    if (waited > kSweepLimit) {
      fail("sweep took %u cycles", waited);
    }
    sweep_end = cycle;
    std::printf("  sweep done %u cycles after reset\n", waited);
  }

  // READY BLOCKS
  std::vector<ReadyBlock> ready_blocks() {
    std::vector<ReadyBlock> out;
    svSetScope(g_alloc_scope);
    for (unsigned m = 0; m < kMems; m++) {
      for (unsigned slot = 0; slot < kReadySlots; slot++) {
        svBit valid = 0;
        unsigned addr = 0;
        unsigned order = 0;
        pys_lpm_alloc_ready(m, slot, &valid, &addr, &order);
        if (!valid) {
          continue;
        }
        if (order != kReadyOrders[slot]) {
          fail("ready slot %u of memory %u holds order %u", slot, m, order);
        }
        out.push_back({m, addr, order});
      }
    }
    return out;
  }

  unsigned ready_units(unsigned memory) {
    unsigned total = 0;
    for (auto& b : ready_blocks()) {
      if (b.memory == memory) {
        total += 1u << b.order;
      }
    }
    return total;
  }

  // Takes ready blocks out of the model's free space. Each must cover free units only.
  void hide_ready(const std::vector<ReadyBlock>& blocks, const char* where) {
    for (auto& b : blocks) {
      Space& s = space[b.memory];
      unsigned length = 1u << b.order;
      if (b.addr % length != 0 || b.addr + length > s.size) {
        fail("%s: ready block %u order %u in memory %u is misplaced", where, b.addr, b.order, b.memory);
        continue;
      }
      for (unsigned u = b.addr; u < b.addr + length; u++) {
        if (s.owner[u] != kFree) {
          fail("%s: ready block %u order %u in memory %u covers unit %u with owner %u", where, b.addr, b.order,
               b.memory, u, s.owner[u]);
          continue;
        }
        s.owner[u] = kReady;
        s.change(u, false);
      }
    }
  }

  void show_ready(const std::vector<ReadyBlock>& blocks) {
    for (auto& b : blocks) {
      Space& s = space[b.memory];
      for (unsigned u = b.addr; u < b.addr + (1u << b.order) && u < s.size; u++) {
        if (s.owner[u] == kReady) {
          s.owner[u] = kFree;
          s.change(u, true);
        }
      }
    }
  }

  // ALLOCATION CHANNEL
  // A request without reserve_ok must leave a free block of the reserve order or more, when there
  // is one. A request that cannot is served only with reserve_ok, and then from the reserve.
  bool keeps_reserve(const AllocReq& r, unsigned k, unsigned memory, const std::vector<ReadyBlock>& blocks) {
    for (auto& b : blocks) {
      if (b.memory == memory && b.order >= k) {
        return true;
      }
    }
    unsigned reserve = memory == kResult ? kResultReserveOrder : kBankReserveOrder;
    int taken = space[memory].smallest_order(k);
    if (taken < (int)reserve) {
      return true;
    }
    unsigned big = 0;
    for (auto& block : space[memory].blocks()) {
      big += block.second >= reserve;
    }
    unsigned need = r.mem == kMemResult ? (r.size + 1) / 2 : r.size;
    unsigned used = (need + (1u << reserve) - 1) >> reserve << reserve;
    bool tail_keeps = (1u << taken) > used;
    return big - 1 + tail_keeps >= 1;
  }

  // Spare of a bank from its list blocks, with the ready blocks hidden
  long spare(unsigned memory) const {
    long usable = 0;
    for (auto& block : space[memory].blocks()) {
      if (block.second >= kUsableOrder) {
        usable += 1l << block.second;
      }
    }
    usable = std::max(0l, usable - kUsableReserve);
    return usable - std::min(reserved[memory], kReservationCap);
  }

  // Spare and free units as the allocator counts them, without the ready blocks
  long visible_spare(unsigned bank) {
    std::vector<ReadyBlock> blocks = ready_blocks();
    hide_ready(blocks, "spare");
    long value = spare(bank);
    show_ready(blocks);
    return value;
  }

  long visible_free(unsigned bank) { return space[bank].free_total - (long)ready_units(bank); }

  // Bank choice by the placement rules. A memory fits when it has a free
  // block of order k or more, or a ready block of order k or more, within the
  // reserve rule. A bank admits when it fits and the request is covered or its
  // spare holds the reservation and the size.
  int choose(const AllocReq& r, unsigned k, const std::vector<ReadyBlock>& blocks, bool& admitted) {
    auto ready_fits = [&](unsigned memory) {
      for (auto& b : blocks) {
        if (b.memory == memory && b.order >= k) {
          return true;
        }
      }
      return false;
    };
    auto spares = [&](unsigned memory) { return r.reserve_ok || keeps_reserve(r, k, memory, blocks); };
    auto available = [&](unsigned memory) {
      return (space[memory].full[k] > 0 || ready_fits(memory)) && spares(memory);
    };
    admitted = false;
    if (r.mem == kMemResult) {
      admitted = available(kResult);
      return admitted ? (int)kResult : -1;
    }
    std::vector<bool> fits(kBanks, false);
    std::vector<bool> admits(kBanks, false);
    std::vector<long> spare_of(kBanks, 0);
    for (unsigned b = r.lo; b <= r.hi && b < kBanks; b++) {
      fits[b] = !(r.mask >> b & 1) && available(b);
      spare_of[b] = spare(b);
      admits[b] = fits[b] && (r.covered || spare_of[b] >= (long)r.resv + (long)r.size);
    }
    auto most = [&](const std::vector<bool>& take, unsigned from, unsigned to, bool by_spare) {
      int best = -1;
      for (unsigned b = from; b <= to && b < kBanks; b++) {
        if (!take[b]) {
          continue;
        }
        long value = by_spare ? spare_of[b] : space[b].free_total;
        long held = best < 0 ? 0 : (by_spare ? spare_of[best] : space[best].free_total);
        if (best < 0 || value > held) {
          best = b;
        }
      }
      return best;
    };
    int best = -1;
    if (r.policy == kPlaceRoom) {
      best = most(admits, r.lo, r.hi, true);
    } else {
      // From the preferred stage first, then the banks before it
      auto pick = [&](unsigned from, unsigned to) {
        if (r.policy == kPlaceEmpty) {
          return most(admits, from, to, false);
        }
        for (unsigned b = from; b <= to && b < kBanks; b++) {
          if (admits[b]) {
            return (int)b;
          }
        }
        return -1;
      };
      unsigned from = std::max(r.lo, r.pref);
      best = pick(from, r.hi);
      if (best < 0 && from > r.lo) {
        best = pick(r.lo, std::min(r.hi, from - 1));
      }
    }
    admitted = best >= 0;
    if (best < 0) {
      best = most(fits, r.lo, r.hi, true);
    }
    return best;
  }

  // Expected answer from the placement rules, the ready blocks and the model state
  void predict(Pending& p) {
    const AllocReq& r = p.req;
    p.expect_memory = -1;
    p.expect_admitted = false;
    p.expect_order = -1;
    p.expect_ready = false;
    p.giveback = false;
    p.expect_reserve = false;
    p.view.clear();
    unsigned need = r.mem == kMemResult ? (r.size + 1) / 2 : r.size;
    if (need == 0 || need > (1u << kTopOrder) || r.mem == kMemRoot || r.mem > kMemResult) {
      return;
    }
    unsigned k = order_for(need);
    std::vector<ReadyBlock> blocks = ready_blocks();
    hide_ready(blocks, "predict");
    bool admitted = false;
    int memory = choose(r, k, blocks, admitted);
    if (memory >= 0) {
      int slot_order = -1;
      for (auto& b : blocks) {
        if (b.memory == (unsigned)memory && b.order >= k && (slot_order < 0 || (int)b.order < slot_order)) {
          slot_order = b.order;
          p.expect_addr = b.addr;
        }
      }
      if (slot_order >= 0) {
        p.expect_ready = true;
        p.expect_order = slot_order;
      } else {
        p.expect_order = space[memory].smallest_order(k);
        p.view = blocks;
        p.expect_reserve = r.reserve_ok && !keeps_reserve(r, k, memory, blocks);
      }
    }
    show_ready(blocks);
    if (memory < 0) {
      // Refused with ready blocks among the candidates: they go back and the request is placed again
      bool held = false;
      for (auto& b : blocks) {
        held |= r.mem == kMemResult ? b.memory == kResult : (b.memory >= r.lo && b.memory <= r.hi && b.memory < kBanks);
      }
      if (held) {
        p.giveback = true;
        memory = choose(r, k, {}, admitted);
        if (memory >= 0) {
          p.expect_order = space[memory].smallest_order(k);
          p.expect_reserve = r.reserve_ok && !keeps_reserve(r, k, memory, {});
        }
      }
    }
    p.expect_memory = memory;
    p.expect_admitted = admitted;
  }

  void accept_alloc() {
    Pending p;
    p.req = alloc_queue.front();
    alloc_queue.pop_front();
    p.accepted = cycle;
    p.presented = alloc_presented;
    p.predict = outstanding.empty() && quiet_model();
    if (p.predict) {
      predict(p);
    }
    outstanding.push_back(p);
  }

  bool quiet_model() const {
    for (auto& s : space) {
      if (s.held_total != 0) {
        return false;
      }
    }
    return free_queue.empty() && dut->idle_o;
  }

  void take_response() {
    if (outstanding.empty()) {
      fail("allocation response without a request");
      return;
    }
    Pending p = outstanding.front();
    outstanding.pop_front();
    AllocRsp rsp;
    rsp.ok = dut->alloc_rsp_ok_o;
    rsp.admitted = dut->alloc_rsp_admitted_o;
    rsp.from_reserve = dut->alloc_rsp_from_reserve_o;
    rsp.stage = dut->alloc_rsp_stage_o;
    rsp.addr = dut->alloc_rsp_addr_o;
    answers.push_back({p.req, rsp});
    if (p.predict && bus_ready_prob == 1.0) {
      if (p.giveback) {
        giveback_latency.add(cycle - p.accepted);
      } else if (p.expect_ready) {
        ready_latency.add(cycle - p.accepted);
      } else {
        alloc_latency.add(cycle - p.accepted);
      }
    } else if (!p.predict) {
      stream_alloc_latency.add(cycle - p.accepted);
      stream_alloc_wait.add(cycle - std::max(p.presented, sweep_end));
    }

    last_expect_reserve = p.predict ? (int)p.expect_reserve : -1;
    if (rsp.from_reserve && (!rsp.ok || !p.req.reserve_ok)) {
      fail("from_reserve set on an answer with ok %u to a request with reserve_ok %u", rsp.ok, p.req.reserve_ok);
    }
    if (p.predict && rsp.ok && rsp.from_reserve != p.expect_reserve) {
      fail("alloc mem %u stages %u..%u size %u reserve_ok %u: from_reserve %u, model expects %u", p.req.mem, p.req.lo,
           p.req.hi, p.req.size, p.req.reserve_ok, rsp.from_reserve, p.expect_reserve);
    }
    if (rsp.admitted && !rsp.ok) {
      fail("admitted set on an answer with ok clear");
    }
    if (p.predict) {
      if (rsp.ok && rsp.admitted != p.expect_admitted) {
        fail("alloc stages %u..%u pref %u mask %05x policy %u size %u resv %u covered %u: admitted %u, model expects %u",
             p.req.lo, p.req.hi, p.req.pref, p.req.mask, p.req.policy, p.req.size, p.req.resv, p.req.covered,
             rsp.admitted, p.expect_admitted);
      }
      if (rsp.ok != (p.expect_memory >= 0)) {
        fail("alloc mem %u stages %u..%u policy %u size %u: ok %u, model expects %u", p.req.mem, p.req.lo, p.req.hi,
             p.req.policy, p.req.size, rsp.ok, p.expect_memory >= 0);
        return;
      }
      if (rsp.ok && p.req.mem == kMemBank && (int)rsp.stage != p.expect_memory) {
        fail("alloc stages %u..%u pref %u mask %05x policy %u size %u resv %u covered %u: bank %u, model expects %d",
             p.req.lo, p.req.hi, p.req.pref, p.req.mask, p.req.policy, p.req.size, p.req.resv, p.req.covered,
             rsp.stage, p.expect_memory);
      }
    }
    if (!rsp.ok) {
      return;
    }

    unsigned memory = p.req.mem == kMemResult ? kResult : rsp.stage;
    unsigned need = p.req.mem == kMemResult ? (p.req.size + 1) / 2 : p.req.size;
    unsigned base = rsp.addr;
    if (p.req.mem == kMemResult) {
      if (rsp.addr & 1) {
        fail("result allocation at odd entry %u", rsp.addr);
      }
      base = rsp.addr / 2;
    } else if (p.req.mem != kMemBank || memory < p.req.lo || memory > p.req.hi || (p.req.mask >> memory & 1)) {
      fail("allocation answered ok outside its range or in a masked bank (stage %u)", memory);
      return;
    }
    Space& s = space[memory];
    if (base + need > s.size) {
      fail("allocation %u+%u beyond memory %u", base, need, memory);
      return;
    }
    if (p.predict && p.expect_ready) {
      if (base != p.expect_addr) {
        fail("allocation of %u in memory %u at %u, expected the ready block at %u", need, memory, base, p.expect_addr);
      }
    } else if (p.predict) {
      int j = p.expect_order;
      hide_ready(p.view, "answer");
      if (!s.canonical(base, j)) {
        fail("allocation of %u at %u in memory %u is not the start of a free block of order %d", need, base, memory,
             j);
      }
      show_ready(p.view);
    }
    for (unsigned u = base; u < base + need; u++) {
      if (s.owner[u] == kAllocated) {
        fail("allocation %u+%u in memory %u overlaps a live block at %u", base, need, memory, u);
        return;
      }
      if (s.owner[u] == kHeld && cycle - s.held_since[u] < kLookupLatency) {
        fail("allocation %u+%u in memory %u reuses %u only %" PRIu64 " cycles after its deferred free", base, need,
             memory, u, cycle - s.held_since[u]);
        return;
      }
    }
    for (unsigned u = base; u < base + need; u++) {
      if (s.owner[u] == kFree) {
        s.change(u, false);
      } else {
        s.held_total--;
      }
      s.owner[u] = kAllocated;
    }
    unsigned resv = p.req.mem == kMemBank ? p.req.resv : 0;
    reserved[memory] += p.req.mem == kMemBank ? resv : 0;
    live.push_back({memory, base, need, resv});
  }

  // FREE CHANNEL
  void accept_free() {
    FreeReq f = free_queue.front();
    free_queue.pop_front();
    last_free_accept = cycle;
    if (f.unchecked) {
      return;
    }
    unsigned memory = f.mem == kMemResult ? kResult : f.stage;
    if (f.mem == kMemBank && f.size != 0) {
      if ((long)f.resv > reserved[memory]) {
        underflows++;
        if (!error_expected) {
          fail("free of %u in bank %u gives back %u reserved units, the count holds %ld", f.addr, memory, f.resv,
               reserved[memory]);
        }
        reserved[memory] = 0;
      } else {
        reserved[memory] -= f.resv;
      }
    }
    unsigned base = f.mem == kMemResult ? f.addr / 2 : f.addr;
    unsigned length = f.mem == kMemResult ? (f.size + 1) / 2 : f.size;
    Space& s = space[memory];
    for (unsigned u = base; u < base + length; u++) {
      if (s.owner[u] != kAllocated) {
        fail("testbench frees %u in memory %u that is not allocated", u, memory);
      }
      s.owner[u] = kHeld;
      s.held_since[u] = f.deferred ? cycle : 0;
      s.held_total++;
    }
  }

  // Every queued free has been applied once the allocator is idle
  void settle() {
    for (unsigned m = 0; m < kMems; m++) {
      Space& s = space[m];
      if (s.held_total == 0) {
        continue;
      }
      for (unsigned u = 0; u < s.size; u++) {
        if (s.owner[u] == kHeld) {
          s.owner[u] = kFree;
          s.change(u, true);
        }
      }
      s.held_total = 0;
    }
  }

  void drain(unsigned limit = 2000000) {
    unsigned waited = 0;
    while (!alloc_queue.empty() || !free_queue.empty() || !outstanding.empty() || !dut->idle_o) {
      step();
      if (++waited > limit) {
        fail("allocator not idle after %u cycles", limit);
        return;
      }
    }
    settle();
  }

  // UPDATE PORT MODEL
  template <typename W>
  static bool get_bit(const W& words, unsigned bit) {
    return (words >> bit) & 1;
  }

  template <typename W>
  static void set_bit(W& words, unsigned bit, bool value) {
    words = (words & ~((W)1 << bit)) | ((W)value << bit);
  }

  void take_request(unsigned memory, Port& port) {
    PortRequest& r = port.request;
    unsigned source = (unsigned)((dut->mem_req_src_o >> (2 * memory)) & 3);
    if (source != kSrcAlloc) {
      fail("port %u request with source %u", memory, source);
    }
    r.mem = (unsigned)((dut->mem_req_mem_o >> (2 * memory)) & 3);
    r.stage = get_bits(dut->mem_req_stage_o, 5 * memory, 5);
    r.write = get_bit(dut->mem_req_write_o, memory);
    r.row = get_bits(dut->mem_req_row_o, 16 * memory, 16);
    r.mask = get_bits(dut->mem_req_mask_o, 16 * memory, 16);
    for (unsigned i = 0; i < 32; i++) {
      r.wdata[i] = dut->mem_req_wdata_o[32 * memory + i];
    }
    if (memory < kBanks ? (r.mem != kMemBank || r.stage != memory) : r.mem != kMemResult) {
      fail("port %u carries a request for kind %u stage %u", memory, r.mem, r.stage);
    }
    port.held = true;
  }

  void perform(unsigned memory, Port& port) {
    bus_accesses++;
    const PortRequest& r = port.request;
    std::fill(port.answer_data, port.answer_data + 32, 0);
    port.answer = true;
    port.answer_write = r.write;
    if (memory < kBanks) {
      if (r.row >= kBankUnits / 16) {
        fail("bank access out of range: stage %u row %u", memory, r.row);
        return;
      }
      if (r.write) {
        if (__builtin_popcount(r.mask) != 1) {
          fail("bank write with column mask %04x", r.mask);
        }
        for (unsigned c = 0; c < 16; c++) {
          if (!(r.mask >> c & 1)) {
            continue;
          }
          unsigned unit = r.row * 16 + c;
          check_write(memory, unit);
          bank[memory][unit] = (uint64_t)r.wdata[2 * c] | ((uint64_t)r.wdata[2 * c + 1] << 32);
        }
      }
      for (unsigned c = 0; c < 16; c++) {
        uint64_t unit = bank[memory][r.row * 16 + c];
        port.answer_data[2 * c] = (uint32_t)unit;
        port.answer_data[2 * c + 1] = (uint32_t)(unit >> 32);
      }
      return;
    }
    if (r.row >= kResultPairs / 4) {
      fail("result access out of range: row %u", r.row);
      return;
    }
    if (r.write) {
      unsigned pair = 0;
      bool pair_mask = false;
      for (unsigned q = 0; q < 4; q++) {
        if (r.mask == (3u << (2 * q))) {
          pair = q;
          pair_mask = true;
        }
      }
      if (!pair_mask) {
        fail("result write with lane mask %04x", r.mask);
      } else {
        check_write(kResult, r.row * 4 + pair);
      }
      for (unsigned lane = 0; lane < 8; lane++) {
        if (r.mask >> lane & 1) {
          result[r.row * 8 + lane] = get_bits(r.wdata, 20 * lane, 20);
        }
      }
    }
    for (unsigned lane = 0; lane < 8; lane++) {
      put_bits(port.answer_data, 20 * lane, 20, result[r.row * 8 + lane]);
    }
  }

  void check_write(unsigned memory, unsigned unit) {
    for (auto& b : ready_blocks()) {
      if (b.memory == memory && unit >= b.addr && unit < b.addr + (1u << b.order)) {
        fail("allocator writes %u in memory %u inside ready block %u order %u", unit, memory, b.addr, b.order);
      }
    }
    const Space& s = space[memory];
    if (s.owner[unit] == kAllocated) {
      fail("allocator writes live block at %u in memory %u", unit, memory);
    } else if (s.owner[unit] == kHeld && s.held_since[unit] != 0 && cycle - s.held_since[unit] < kLookupLatency) {
      fail("allocator writes %u in memory %u %" PRIu64 " cycles after its deferred free", unit, memory,
           cycle - s.held_since[unit]);
    }
  }

  template <typename W>
  static uint32_t get_bits(const W& words, unsigned low, unsigned count) {
    uint64_t value = 0;
    for (unsigned i = 0; i < count; i++) {
      unsigned bit = low + i;
      value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return (uint32_t)value;
  }

  static void put_bits(uint32_t* words, unsigned low, unsigned count, uint32_t value) {
    for (unsigned i = 0; i < count; i++) {
      unsigned bit = low + i;
      words[bit / 32] &= ~(1u << (bit % 32));
      words[bit / 32] |= ((value >> i) & 1u) << (bit % 32);
    }
  }

  // BACKDOOR
  unsigned dut_free(unsigned memory) {
    unsigned units = 0;
    svSetScope(g_alloc_scope);
    pys_lpm_alloc_free_units(memory, &units);
    return units;
  }

  unsigned dut_held(unsigned memory) {
    unsigned units = 0;
    svSetScope(g_alloc_scope);
    pys_lpm_alloc_held_units(memory, &units);
    return units;
  }

  unsigned dut_ready(unsigned memory) {
    unsigned units = 0;
    svSetScope(g_alloc_scope);
    pys_lpm_alloc_ready_units(memory, &units);
    return units;
  }

  unsigned dut_queued(unsigned memory) {
    unsigned units = 0;
    svSetScope(g_alloc_scope);
    pys_lpm_alloc_queued_units(memory, &units);
    return units;
  }

  // FREE COUNT FLOOR
  // The ports count a tail or a free in a range queue as free, so they never read below the memory
  // less its live blocks, its ready blocks and the frees still in the reclamation queue. The model
  // is read before this cycle's handshakes reach it, so an answer or a free taken by the queue
  // moves it in step with the ports. A free that leaves the queue and a ready block that comes or
  // goes reach the ports a cycle or two late, so the worst of the recent values is taken for them.
  static void remember(std::deque<long>& history, long value) {
    history.push_back(value);
    if (history.size() > kCountLag + 1) {
      history.pop_front();
    }
  }

  void check_count_floor() {
    for (unsigned m = 0; m < kMems; m++) {
      const Space& s = space[m];
      long scale = m == kResult ? 2 : 1;
      remember(passed[m], scale * s.held_total - (long)dut_queued(m));
      remember(readied[m], (long)dut_ready(m));
      long floor = scale * s.free_total + *std::min_element(passed[m].begin(), passed[m].end()) -
                   *std::max_element(readied[m].begin(), readied[m].end());
      long port = m < kBanks ? (long)get_bits(dut->bank_free_units_o, 16 * m, 16) : (long)dut->result_free_entries_o;
      if (port < floor) {
        fail("cycle %" PRIu64 ": memory %u free count %ld on the port, below the floor of %ld", cycle, m, port, floor);
      }
    }
  }

  // Free-list record of a unit or pair, read from the memory models
  struct Link {
    unsigned order;
    bool prev_valid;
    unsigned prev;
    bool next_valid;
    unsigned next;
  };

  Link read_link(unsigned memory, unsigned addr) {
    Link link;
    if (memory == kResult) {
      uint64_t word = (uint64_t)result[2 * addr] | ((uint64_t)result[2 * addr + 1] << 20);
      unsigned next = word & 0x3FFFF;
      unsigned prev = (word >> 18) & 0x3FFFF;
      link.order = (word >> 36) & 0xF;
      link.prev_valid = prev != 0x3FFFF;
      link.prev = prev;
      link.next_valid = next != 0x3FFFF;
      link.next = next;
    } else {
      uint64_t word = bank[memory][addr];
      link.next = word & 0x7FFF;
      link.next_valid = (word >> 15) & 1;
      link.prev = (word >> 16) & 0x7FFF;
      link.prev_valid = (word >> 31) & 1;
      link.order = (word >> 32) & 0xF;
    }
    return link;
  }

  // AUDIT
  // Walks every free list through the memory models and compares with the
  // model: same blocks, links both ways, head bits exactly at free heads.
  void audit(const char* where) {
    if (!dut->idle_o || !outstanding.empty()) {
      fail("audit at %s while the allocator is busy", where);
      return;
    }
    // The spare register follows the free counts one cycle after idle_o rises
    step();
    std::vector<std::set<unsigned>> heads(kMems);
    std::vector<ReadyBlock> blocks = ready_blocks();
    hide_ready(blocks, where);
    for (unsigned m = 0; m < kMems; m++) {
      const Space& s = space[m];
      unsigned before = g_errors;
      std::set<std::pair<unsigned, unsigned>> found;
      for (unsigned order = 0; order <= kTopOrder; order++) {
        svBit valid = 0;
        unsigned addr = 0;
        svSetScope(g_alloc_scope);
        pys_lpm_alloc_head(m, order, &valid, &addr);
        bool prev_valid = false;
        unsigned prev = 0;
        unsigned steps = 0;
        while (valid) {
          if (addr >= s.size || addr % (1u << order) != 0) {
            fail("%s: memory %u order %u list holds bad address %u", where, m, order, addr);
            break;
          }
          if (++steps > s.size) {
            fail("%s: memory %u order %u list loops", where, m, order);
            break;
          }
          Link link = read_link(m, addr);
          if (link.order != order) {
            fail("%s: memory %u block %u on list %u stores order %u", where, m, addr, order, link.order);
          }
          if (link.prev_valid != prev_valid || (prev_valid && link.prev != prev)) {
            fail("%s: memory %u block %u on list %u has prev %u/%u, expected %u/%u", where, m, addr, order,
                 link.prev_valid, link.prev, prev_valid, prev);
          }
          if (!found.insert({addr, order}).second) {
            fail("%s: memory %u block %u listed twice", where, m, addr);
            break;
          }
          heads[m].insert(addr);
          prev_valid = true;
          prev = addr;
          valid = link.next_valid;
          addr = link.next;
        }
        if (g_errors != before) {
          break;
        }
      }
      std::set<std::pair<unsigned, unsigned>> expected = s.blocks();
      if (found != expected) {
        for (auto& b : found) {
          if (!expected.count(b)) {
            fail("%s: memory %u lists free block %u order %u that the model does not have", where, m, b.first,
                 b.second);
            break;
          }
        }
        for (auto& b : expected) {
          if (!found.count(b)) {
            fail("%s: memory %u misses free block %u order %u", where, m, b.first, b.second);
            break;
          }
        }
      }
      unsigned scale = m == kResult ? 2 : 1;
      if (dut_free(m) != scale * s.free_total) {
        fail("%s: memory %u free count %u, model %ld", where, m, dut_free(m), scale * s.free_total);
      }
      long ready = 0;
      for (auto& b : blocks) {
        if (b.memory == m) {
          ready += 1l << b.order;
        }
      }
      if (dut_held(m) != scale * ready || s.held_total != 0) {
        fail("%s: memory %u holds %u units while idle, ready blocks %ld", where, m, dut_held(m), scale * ready);
      }
      long allocated = 0;
      for (auto& l : live) {
        if (l.memory == m) {
          allocated += l.length;
        }
      }
      if (allocated + s.free_total + ready != (long)s.size) {
        fail("%s: memory %u allocated %ld + free %ld + ready %ld is not %u", where, m, allocated, s.free_total, ready,
             s.size);
      }
      if (m < kBanks) {
        unsigned units = 0;
        int spare_units = 0;
        svSetScope(g_alloc_scope);
        pys_lpm_alloc_reserved(m, &units, &spare_units);
        if ((long)units != reserved[m] || spare_units != spare(m)) {
          fail("%s: bank %u reserved %u spare %d, model %ld and %ld", where, m, units, spare_units, reserved[m],
               spare(m));
        }
        unsigned port = get_bits(dut->bank_free_units_o, 16 * m, 16);
        if (port != s.free_total) {
          fail("%s: bank_free_units_o[%u] = %u, model %ld", where, m, port, s.free_total);
        }
      } else if (dut->result_free_entries_o != 2 * s.free_total) {
        fail("%s: result_free_entries_o = %u, model %ld", where, dut->result_free_entries_o, 2 * s.free_total);
      }
    }
    show_ready(blocks);

    // head bits, straight from the RAM of every memory
    for (unsigned m = 0; m < kMems; m++) {
      unsigned width = m == kResult ? 96 : 16;
      for (unsigned row = 0; row < kHbRows; row++) {
        svBitVecVal word[4] = {};
        svSetScope(g_head_bits[m]);
        pys_lpm_ram_peek(row, word);
        for (unsigned bit = 0; bit < width; bit++) {
          bool set = (word[bit / 32] >> (bit % 32)) & 1;
          unsigned addr = m == kResult ? (bit << 11) | row : (row << 4) | bit;
          bool head = heads[m].count(addr) != 0;
          if (set != head) {
            fail("%s: memory %u head bit of %u is %u, free head %u", where, m, addr, set, head);
            return;
          }
        }
      }
    }
  }

  // QUIET OPERATIONS
  AllocRsp alloc(unsigned mem, unsigned lo, unsigned hi, unsigned policy, unsigned size, bool reserve_ok = false) {
    AllocReq r;
    r.mem = mem;
    r.lo = lo;
    r.hi = hi;
    r.policy = policy;
    r.size = size;
    r.reserve_ok = reserve_ok;
    return request(r);
  }

  AllocRsp request(const AllocReq& r) {
    size_t count = answers.size();
    uint64_t start = cycle;
    alloc_queue.push_back(r);
    drain();
    if (bus_ready_prob == 1.0) {
      alloc_busy.add(cycle - start);
    }
    if (answers.size() != count + 1) {
      fail("allocation got %zu answers", answers.size() - count);
      return AllocRsp();
    }
    return answers.back().second;
  }

  void free_range(unsigned memory, unsigned base, unsigned length, bool deferred) {
    FreeReq f;
    f.mem = memory == kResult ? kMemResult : kMemBank;
    f.stage = memory == kResult ? 0 : memory;
    f.addr = memory == kResult ? 2 * base : base;
    f.size = memory == kResult ? result_size(length) : length;
    f.resv = resv_of(memory, base, length);
    f.deferred = deferred;
    uint64_t start = cycle;
    free_queue.push_back(f);
    drain();
    (deferred ? free_deferred : free_immediate).add(cycle - start);
    remove_live(memory, base, length);
  }

  // Entries for a number of pairs, sometimes odd, and within the 16-bit size
  unsigned result_size(unsigned pairs) {
    if (2 * pairs > 0xFFFF || chance(0.3)) {
      return 2 * pairs - 1;
    }
    return 2 * pairs;
  }

  // A free gives back the reservation of a record only when it frees the whole record
  unsigned resv_of(unsigned memory, unsigned base, unsigned length) const {
    for (auto& l : live) {
      if (l.memory == memory && l.base == base && l.length == length) {
        return l.resv;
      }
    }
    return 0;
  }

  // Splits the live records around a freed range. The first piece left keeps the reservation.
  void remove_live(unsigned memory, unsigned base, unsigned length) {
    std::vector<Live> next;
    for (auto& l : live) {
      if (l.memory != memory || l.base + l.length <= base || base + length <= l.base) {
        next.push_back(l);
        continue;
      }
      unsigned resv = (l.base == base && l.length == length) ? 0 : l.resv;
      if (l.base < base) {
        next.push_back({memory, l.base, base - l.base, resv});
        resv = 0;
      }
      if (l.base + l.length > base + length) {
        next.push_back({memory, base + length, l.base + l.length - (base + length), resv});
      }
    }
    live = next;
  }

  // Picks a live block, and a slice of it a third of the time
  bool pick_free(FreeReq& f, unsigned& memory, unsigned& base, unsigned& length) {
    if (live.empty()) {
      return false;
    }
    size_t index = rand_below(live.size());
    Live l = live[index];
    memory = l.memory;
    base = l.base;
    length = l.length;
    if (length > 1 && chance(0.33)) {
      unsigned offset = rand_below(length);
      unsigned span = 1 + rand_below(length - offset);
      base += offset;
      length = span;
    }
    f.mem = memory == kResult ? kMemResult : kMemBank;
    f.stage = memory == kResult ? 0 : memory;
    f.addr = memory == kResult ? 2 * base : base;
    f.size = memory == kResult ? result_size(length) : length;
    f.resv = resv_of(memory, base, length);
    f.deferred = chance(0.5);
    return true;
  }

  // Random placement fields: preferred stage around the range, sometimes a mask,
  // and reservations large enough to close banks
  AllocReq random_request(unsigned lo_span) {
    bool result = chance(0.25);
    AllocReq r;
    r.mem = result ? kMemResult : kMemBank;
    r.lo = rand_below(kBanks);
    r.hi = std::min<unsigned>(kBanks - 1, r.lo + rand_below(lo_span));
    if (chance(0.2)) {
      r.lo = r.hi = 1 + rand_below(3);
    }
    r.pref = std::min<unsigned>(31, r.lo + rand_below(r.hi - r.lo + 3));
    r.mask = chance(0.2) ? (unsigned)rand_below(1u << kBanks) : 0;
    r.policy = rand_below(3);
    r.size = random_size(result);
    r.covered = chance(0.4);
    r.resv = chance(0.5) ? 0 : (chance(0.8) ? rand_below(1025) : rand_below(2048));
    r.reserve_ok = chance(0.3);
    return r;
  }

  unsigned random_size(bool result) {
    unsigned pick = rand_below(10);
    if (pick < 4) {
      return 1 + rand_below(result ? 16 : 4);
    }
    if (pick < 7) {
      static const unsigned common[] = {1, 4, 16, 2, 64};
      return common[rand_below(5)];
    }
    if (pick < 9) {
      return 1 + rand_below(300);
    }
    return 1 + rand_below(5000);
  }
};

// TESTS
static void test_reset(Bench& tb) {
  g_test = "reset_sweep";
  tb.reset(5, false);
  tb.drain();
  tb.audit("after reset");
}

// A block of four units is cut into A (first two), B (third) and C (fourth).
// Free B, then A. A must not merge with B's pair while C is live, and C must
// survive the next allocations.
static void test_finding6(Bench& tb) {
  g_test = "finding6_buddy_order";
  const unsigned bank = 11;
  AllocRsp whole = tb.alloc(kMemBank, bank, bank, 0, 4);
  if (!whole.ok || whole.stage != bank || whole.addr % 4 != 0) {
    fail("setup expected an aligned block of four in bank %u, got %u/%u/%u", bank, whole.ok, whole.stage, whole.addr);
    return;
  }
  unsigned a = whole.addr;
  uint64_t marker = 0x0123456789ABCDEFull;
  tb.bank[bank][a + 3] = marker;
  tb.free_range(bank, a + 2, 1, false);
  tb.audit("after free B");
  tb.free_range(bank, a, 2, false);
  tb.audit("after free A");
  if (!tb.space[bank].canonical(a, 1) || !tb.space[bank].canonical(a + 2, 0)) {
    fail("model does not hold blocks %u order 1 and %u order 0", a, a + 2);
  }
  std::vector<AllocRsp> taken;
  for (unsigned i = 0; i < 4; i++) {
    taken.push_back(tb.alloc(kMemBank, bank, bank, 0, 4));
    if (!taken.back().ok || (taken.back().addr <= a + 3 && taken.back().addr + 4 > a + 3)) {
      fail("order-2 allocation returned %u/%u, which overlaps C", taken.back().ok, taken.back().addr);
    }
  }
  if (tb.bank[bank][a + 3] != marker) {
    fail("C was overwritten");
  }
  tb.audit("after order-2 allocations");
  tb.free_range(bank, a + 3, 1, false);
  for (auto& t : taken) {
    tb.free_range(bank, t.addr, 4, false);
  }
  tb.audit("after cleanup");
  if (tb.dut_free(bank) + tb.ready_units(bank) != kBankUnits) {
    fail("bank %u not whole again", bank);
  }
}

// Allocates, or gives back a slice when a refill overshoots, until exactly
// keep_free units are free and not held ready
static void fill_bank(Bench& tb, unsigned bank, unsigned keep_free) {
  for (unsigned guard = 0; guard < 1000; guard++) {
    long visible = tb.space[bank].free_total - (long)tb.ready_units(bank);
    if (visible == (long)keep_free) {
      return;
    }
    if (visible > (long)keep_free) {
      unsigned excess = visible - keep_free;
      unsigned size = 1;
      while (size * 2 <= excess && size * 2 <= 8192) {
        size *= 2;
      }
      AllocRsp r = tb.alloc(kMemBank, bank, bank, 1, size, true);
      if (!r.ok) {
        fail("could not fill bank %u", bank);
        return;
      }
      continue;
    }
    unsigned give = keep_free - visible;
    for (auto it = tb.live.rbegin(); it != tb.live.rend(); ++it) {
      if (it->memory == bank && it->length >= give) {
        Live l = *it;
        tb.free_range(bank, l.base + l.length - give, give, false);
        break;
      }
    }
  }
  fail("bank %u did not settle at %u free units", bank, keep_free);
}

static AllocReq bank_request(unsigned lo, unsigned hi, unsigned pref, unsigned policy, unsigned size, unsigned resv,
                             bool covered, unsigned mask = 0) {
  AllocReq r;
  r.lo = lo;
  r.hi = hi;
  r.pref = pref;
  r.policy = policy;
  r.size = size;
  r.resv = resv;
  r.covered = covered;
  r.mask = mask;
  return r;
}

static void expect_place(const AllocRsp& r, int bank, bool admitted, const char* what) {
  bool ok = bank >= 0;
  if (r.ok != ok || (ok && (r.stage != (unsigned)bank || r.admitted != admitted))) {
    fail("%s: answered ok %u bank %u admitted %u, expected ok %u bank %d admitted %u", what, r.ok, r.stage, r.admitted,
         ok, bank, admitted);
  }
}

// Single units in one bank whose reservations add up to total
static void reserve_bank(Bench& tb, unsigned bank, long total) {
  while (total > 0) {
    unsigned step = (unsigned)std::min(total, 2047l);
    AllocRsp r = tb.request(bank_request(bank, bank, bank, kPlaceEarly, 1, step, true));
    if (!r.ok) {
      fail("could not reserve %u units in bank %u", step, bank);
      return;
    }
    total -= step;
  }
}

// Gives back every record of a bank that holds a reservation
static void release_bank(Bench& tb, unsigned bank) {
  for (size_t i = tb.live.size(); i-- > 0;) {
    Live l = tb.live[i];
    if (l.memory == bank && l.resv != 0) {
      tb.free_range(bank, l.base, l.length, tb.chance(0.5));
    }
  }
}

static void test_placement(Bench& tb) {
  g_test = "placement_policy";
  // Fresh banks all admit, so the policies differ only in where they start
  expect_place(tb.request(bank_request(2, 6, 4, kPlaceEarly, 4, 0, false)), 4, true, "early from the preferred stage");
  expect_place(tb.request(bank_request(2, 6, 2, kPlaceEarly, 4, 0, false)), 2, true, "early from the low stage");
  expect_place(tb.request(bank_request(2, 6, 2, kPlaceEarly, 4, 0, false, 1u << 2)), 3, true, "early with bank 2 masked");
  expect_place(tb.request(bank_request(2, 6, 9, kPlaceEarly, 4, 0, false)), 2, true, "early with the preferred range empty");
  expect_place(tb.request(bank_request(5, 5, 0, kPlaceRoom, 4, 0, false)), 5, true, "one bank with room");
  expect_place(tb.request(bank_request(5, 5, 0, kPlaceRoom, 4, 0, false, 1u << 5)), -1, false, "one bank, masked");

  // Banks 4 to 6 get reservations beyond their usable headroom, with different spares
  reserve_bank(tb, 4, 33000);
  reserve_bank(tb, 5, 32000);
  reserve_bank(tb, 6, 34000);
  tb.audit("after reservations");
  if (tb.visible_spare(4) >= 0 || tb.visible_spare(5) >= 0 || tb.visible_spare(6) >= 0 || tb.visible_spare(5) <= tb.visible_spare(4)) {
    fail("setup expected negative spares with bank 5 the largest, got %ld %ld %ld", tb.visible_spare(4), tb.visible_spare(5),
         tb.visible_spare(6));
  }
  expect_place(tb.request(bank_request(2, 6, 4, kPlaceEarly, 4, 0, false)), 2, true,
               "early, nothing admits from the preferred stage");
  expect_place(tb.request(bank_request(4, 6, 4, kPlaceEarly, 4, 0, false)), 5, false, "early, no bank admits");
  expect_place(tb.request(bank_request(4, 6, 4, kPlaceEarly, 4, 0, true)), 4, true, "early, covered");
  int emptiest = 4;
  for (int b = 5; b <= 6; b++) {
    emptiest = tb.visible_free(b) > tb.visible_free(emptiest) ? b : emptiest;
  }
  expect_place(tb.request(bank_request(4, 6, 4, kPlaceEmpty, 4, 0, true)), emptiest, true, "empty, covered");
  expect_place(tb.request(bank_request(4, 6, 0, kPlaceRoom, 4, 0, false)), 5, false, "room, no bank admits");
  expect_place(tb.request(bank_request(4, 6, 0, kPlaceRoom, 4, 0, false, 1u << 5)), 4, false,
               "room, no bank admits, bank 5 masked");
  expect_place(tb.request(bank_request(6, 6, 6, kPlaceEmpty, 4, 0, false)), 6, false, "one bank that only fits");

  // Room takes the largest spare among the admitting banks, and a tie goes low
  reserve_bank(tb, 2, 1000);
  reserve_bank(tb, 3, 500);
  expect_place(tb.request(bank_request(2, 8, 0, kPlaceRoom, 4, 0, false)), 7, true, "room over banks 2 to 8");
  reserve_bank(tb, 7, 2000);
  reserve_bank(tb, 8, 2000);
  expect_place(tb.request(bank_request(2, 8, 0, kPlaceRoom, 4, 0, false)), 3, true, "room after banks 7 and 8 reserve");

  // The admission compare is inclusive. Bank 8 is brought to a spare of about 10,000.
  reserve_bank(tb, 8, tb.visible_spare(8) - 10000);
  long edge = tb.visible_spare(8);
  expect_place(tb.request(bank_request(8, 8, 8, kPlaceEarly, (unsigned)(edge - 1000), 1001, false)), 8, false,
               "spare one short of reservation and size");
  Live shortfall = tb.live.back();
  tb.free_range(8, shortfall.base, shortfall.length, false);
  edge = tb.visible_spare(8);
  expect_place(tb.request(bank_request(8, 8, 8, kPlaceEarly, (unsigned)(edge - 1000), 1000, false)), 8, true,
               "spare equal to reservation and size");

  // Empty takes the most free units among the admitting banks from the preferred stage, then before it
  fill_bank(tb, 9, 20000);
  fill_bank(tb, 10, 25000);
  fill_bank(tb, 11, 22000);
  expect_place(tb.request(bank_request(9, 11, 10, kPlaceEmpty, 4, 0, false)), 10, true, "empty from the preferred stage");
  expect_place(tb.request(bank_request(9, 11, 11, kPlaceEmpty, 4, 0, false)), 11, true, "empty, one preferred bank");
  reserve_bank(tb, 10, 30000);
  reserve_bank(tb, 11, 30000);
  expect_place(tb.request(bank_request(9, 11, 10, kPlaceEmpty, 4, 0, false)), 9, true,
               "empty, nothing admits from the preferred stage");
  expect_place(tb.request(bank_request(10, 11, 10, kPlaceEmpty, 4, 0, false)),
               tb.visible_spare(11) > tb.visible_spare(10) ? 11 : 10, false, "empty, no bank admits");

  // A candidate without a large enough block is passed over, whatever its spare
  fill_bank(tb, 12, 3000);
  expect_place(tb.request(bank_request(4, 12, 12, kPlaceEarly, 4096, 0, false)), 7, true,
               "early, the preferred bank holds no block of 4,096");
  expect_place(tb.request(bank_request(12, 12, 12, kPlaceEarly, 4096, 0, true)), -1, false, "no block of 4,096");

  // The reservation saturates at 65,535
  reserve_bank(tb, 13, 70000);
  tb.audit("after a reservation beyond 65,535");
  expect_place(tb.request(bank_request(13, 14, 13, kPlaceEarly, 4, 0, false)), 14, true, "saturated bank passed over");

  // Frees give the reservations back, and the banks admit again
  release_bank(tb, 4);
  release_bank(tb, 13);
  tb.audit("after the reservations of banks 4 and 13 are freed");
  expect_place(tb.request(bank_request(2, 6, 4, kPlaceEarly, 4, 0, false)), 4, true, "early after the frees");
  expect_place(tb.request(bank_request(13, 14, 13, kPlaceEarly, 4, 0, false)), 13, true, "bank 13 after the frees");

  // Other rules
  AllocRsp r = tb.alloc(kMemBank, 9, 8, 0, 1);
  if (r.ok) {
    fail("empty stage range answered ok");
  }
  r = tb.alloc(kMemRoot, 0, 19, 0, 1);
  if (r.ok) {
    fail("root table request answered ok");
  }
  r = tb.alloc(kMemBank, 0, 19, 0, 0);
  if (r.ok) {
    fail("zero-size request answered ok");
  }
  r = tb.alloc(kMemResult, 0, 0, 0, 7);
  if (!r.ok || !r.admitted || (r.addr & 1)) {
    fail("result allocation answered %u/%u/%u", r.ok, r.admitted, r.addr);
  }
  tb.audit("after placement");
}

static void free_everything(Bench& tb) {
  while (!tb.live.empty()) {
    Live l = tb.live.back();
    tb.free_range(l.memory, l.base, l.length, tb.chance(0.5));
  }
}

static void test_exhaustion(Bench& tb) {
  g_test = "exhaustion";
  const unsigned bank = 7;
  unsigned taken = 0;
  for (;;) {
    AllocRsp r = tb.alloc(kMemBank, bank, bank, 0, 1000);
    if (!r.ok) {
      break;
    }
    taken++;
  }
  if (taken != 31) {
    fail("bank took %u arrays of 1000 units without the reserve, expected 31", taken);
  }
  if (!tb.alloc(kMemBank, bank, bank, 0, 1000, true).ok) {
    fail("the last 1000 units were refused with reserve_ok");
  }
  tb.audit("bank exhausted for 1000");
  while (tb.alloc(kMemBank, bank, bank, 0, 1).ok) {
  }
  if (tb.space[bank].free_total != 0) {
    fail("bank reported full with %ld units free", tb.space[bank].free_total);
  }
  tb.audit("bank full");
  unsigned blocks = 0;
  while (tb.alloc(kMemResult, 0, 0, 0, 65535).ok) {
    blocks++;
  }
  if (blocks != 5 || !tb.alloc(kMemResult, 0, 0, 0, 65535, true).ok) {
    fail("result memory took %u top blocks without the reserve and not the sixth with it", blocks);
  }
  if (tb.alloc(kMemResult, 0, 0, 0, 1).ok) {
    fail("full result memory answered ok");
  }
  tb.audit("result memory full");
  free_everything(tb);
  tb.audit("after freeing everything");
}

// A deferred free must not come back before the pipeline latency has passed
static void test_deferred(Bench& tb) {
  g_test = "deferred_reclaim";
  const unsigned bank = 13;
  AllocRsp x = tb.alloc(kMemBank, bank, bank, 0, 16);
  if (!x.ok) {
    fail("setup allocation failed");
    return;
  }
  FreeReq f;
  f.mem = kMemBank;
  f.stage = bank;
  f.addr = x.addr;
  f.size = 16;
  f.deferred = true;
  tb.free_queue.push_back(f);
  while (!tb.free_queue.empty()) {
    tb.step();
  }
  uint64_t queued = tb.last_free_accept;
  AllocReq again;
  again.mem = kMemBank;
  again.lo = bank;
  again.hi = bank;
  again.size = 16;
  tb.alloc_queue.push_back(again);
  tb.remove_live(bank, x.addr, 16);
  uint64_t returned = 0;
  do {
    tb.step();
    unsigned held = tb.dut_held(bank) - tb.ready_units(bank);
    if (held < 16 && returned == 0) {
      returned = tb.cycle;
    }
    if (tb.cycle - queued < kLookupLatency && held < 16) {
      fail("only %u units held %" PRIu64 " cycles after the deferred free", held, tb.cycle - queued);
    }
    if (tb.cycle - queued >= 2 && tb.cycle - queued < kLookupLatency && tb.dut->reclaim_level_o != 1) {
      fail("reclaim_level_o = %u %" PRIu64 " cycles after one deferred free", tb.dut->reclaim_level_o,
           tb.cycle - queued);
    }
  } while (!tb.dut->idle_o || !tb.outstanding.empty() || !tb.alloc_queue.empty());
  tb.settle();
  if (returned == 0 || returned - queued < kLookupLatency) {
    fail("deferred free returned to the lists %" PRIu64 " cycles after it was queued", returned - queued);
  }
  std::printf("  deferred free back on the lists %" PRIu64 " cycles after it was queued\n", returned - queued);
  if (tb.answers.back().second.ok && tb.answers.back().second.addr == x.addr) {
    fail("reallocated the held block");
  }
  tb.audit("after deferred free");
  AllocRsp y = tb.alloc(kMemBank, bank, bank, 0, 16);
  if (!y.ok) {
    fail("allocation after the deferred free failed");
  }
  free_everything(tb);
  tb.audit("after deferred cleanup");
}

// Deferred frees faster than the queue drains: it fills, holds off the
// sender and loses nothing
static void test_queue_full(Bench& tb) {
  g_test = "reclaim_queue_full";
  const unsigned bank = 15;
  const unsigned blocks = 48;
  std::vector<unsigned> addrs;
  for (unsigned i = 0; i < blocks; i++) {
    AllocRsp r = tb.alloc(kMemBank, bank, bank, 0, 1 + (i % 3));
    if (!r.ok) {
      fail("setup allocation failed");
      return;
    }
    addrs.push_back(r.addr);
  }
  tb.free_backpressure = false;
  for (unsigned i = 0; i < blocks; i++) {
    FreeReq f;
    f.mem = kMemBank;
    f.stage = bank;
    f.addr = addrs[i];
    f.size = 1 + (i % 3);
    f.deferred = true;
    tb.free_queue.push_back(f);
    tb.remove_live(bank, addrs[i], f.size);
  }
  tb.drain();
  if (!tb.free_backpressure) {
    fail("the reclamation queue never held off a free");
  }
  tb.audit("after a full queue");
  if (tb.dut_free(bank) + tb.ready_units(bank) != kBankUnits) {
    fail("bank %u has %u units free, expected all", bank, tb.dut_free(bank));
  }
}

// Back-to-back allocations are answered while earlier tails still wait
static void test_burst(Bench& tb) {
  g_test = "allocation_burst";
  tb.drain();
  size_t first = tb.stream_alloc_wait.samples.size();
  for (unsigned i = 0; i < 4; i++) {
    AllocReq r;
    r.mem = i == 3 ? kMemResult : kMemBank;
    r.lo = 16 + i;
    r.hi = 16 + i;
    r.size = 1 + i;
    tb.alloc_queue.push_back(r);
  }
  tb.step();
  tb.drain();
  tb.audit("after burst");
  for (size_t i = first; i < tb.stream_alloc_wait.samples.size(); i++) {
    tb.burst_wait.add(tb.stream_alloc_wait.samples[i]);
  }
  free_everything(tb);
  tb.audit("after burst cleanup");
}

// A free that merges through twelve orders must step aside for an allocation
// in the same memory offered at any point of its chain. All but the first unit of a 4,096-unit
// block go back first, so the last unit merges all the way up.
static void test_preempt(Bench& tb) {
  g_test = "preempt_merge_chain";
  const unsigned bank = 5;
  for (unsigned offset = 0; offset < 380 && !g_errors; offset += 3) {
    AllocRsp block = tb.alloc(kMemBank, bank, bank, 0, 4096);
    if (!block.ok) {
      fail("setup allocation refused");
      return;
    }
    tb.free_range(bank, block.addr + 1, 4095, false);
    FreeReq f;
    f.mem = kMemBank;
    f.stage = bank;
    f.addr = block.addr;
    f.size = 1;
    f.deferred = false;
    tb.free_queue.push_back(f);
    while (!tb.free_queue.empty()) {
      tb.step();
    }
    tb.remove_live(bank, block.addr, 1);
    tb.run(offset);
    size_t first = tb.stream_alloc_wait.samples.size();
    AllocReq r;
    r.mem = offset % 2 ? kMemResult : kMemBank;
    r.lo = bank;
    r.hi = bank;
    r.size = 3 + offset % 5;
    tb.alloc_queue.push_back(r);
    tb.drain();
    for (size_t i = first; i < tb.stream_alloc_wait.samples.size(); i++) {
      unsigned wait = tb.stream_alloc_wait.samples[i];
      tb.preempt_wait.add(wait);
      if (wait > kPreemptBound) {
        fail("allocation offered %u cycles into a merge chain waited %u cycles", offset, wait);
      }
    }
    tb.audit("after preempted free");
    free_everything(tb);
  }
  if (tb.dut_free(bank) + tb.ready_units(bank) != kBankUnits) {
    fail("bank %u not whole again", bank);
  }
  tb.audit("after preemption");
}

// Every memory holds its ready blocks once idle. A request of a held order is
// answered from them, and the slot is refilled from the lists.
static void test_ready(Bench& tb) {
  g_test = "ready_blocks";
  tb.drain();
  std::vector<ReadyBlock> before = tb.ready_blocks();
  if (before.size() != kMems * kReadySlots) {
    fail("%zu ready blocks held, expected %u", before.size(), kMems * kReadySlots);
    return;
  }
  tb.audit("ready blocks held");
  const unsigned sizes[] = {1, 4, 16, 3, 2, 9};
  for (unsigned i = 0; i < 6 && !g_errors; i++) {
    const unsigned bank = 10;
    unsigned k = order_for(sizes[i]);
    unsigned expect = 0;
    unsigned slot_order = 99;
    for (auto& b : tb.ready_blocks()) {
      if (b.memory == bank && b.order >= k && b.order < slot_order) {
        slot_order = b.order;
        expect = b.addr;
      }
    }
    uint64_t start = tb.cycle;
    size_t count = tb.answers.size();
    AllocReq r;
    r.mem = kMemBank;
    r.lo = bank;
    r.hi = bank;
    r.size = sizes[i];
    tb.alloc_queue.push_back(r);
    while (tb.answers.size() == count && tb.cycle - start < 100) {
      tb.step();
    }
    AllocRsp a = tb.answers.back().second;
    if (!a.ok || a.stage != bank || a.addr != expect) {
      fail("size %u answered %u/%u/%u, expected the ready block at %u", sizes[i], a.ok, a.stage, a.addr, expect);
    }
    if (tb.cycle - start > 8) {
      fail("size %u from a ready block answered %" PRIu64 " cycles after valid", sizes[i], tb.cycle - start);
    }
    tb.drain();
    bool refilled = false;
    for (auto& b : tb.ready_blocks()) {
      refilled |= b.memory == bank && b.order == slot_order && b.addr != expect;
    }
    if (!refilled) {
      fail("order %u of bank %u not refilled", slot_order, bank);
    }
    tb.audit("after a ready allocation");
  }
  AllocRsp result = tb.alloc(kMemResult, 0, 0, 0, 2);
  if (!result.ok) {
    fail("result allocation refused");
  }
  free_everything(tb);
  tb.audit("after ready cleanup");
}

// Fill a fresh bank until the only free space is the aligned 32 units that
// hold its three ready blocks. A 32-unit request fits only once they go back,
// and it must not be refused.
static void test_giveback(Bench& tb) {
  g_test = "ready_giveback";
  const unsigned bank = 17;
  tb.reset(3, false);
  tb.drain();
  tb.audit("fresh bank");
  unsigned region = 0;
  bool found = false;
  for (unsigned base = 0; base < kBankUnits && !found; base += 32) {
    unsigned inside = 0;
    for (auto& b : tb.ready_blocks()) {
      inside += b.memory == bank && b.addr >= base && b.addr < base + 32;
    }
    if (inside == kReadySlots) {
      region = base;
      found = true;
    }
  }
  if (!found) {
    fail("the ready blocks of bank %u do not share an aligned 32-unit region", bank);
    return;
  }
  std::vector<ReadyBlock> held = tb.ready_blocks();
  tb.hide_ready(held, "fill");
  std::set<std::pair<unsigned, unsigned>> listed = tb.space[bank].blocks();
  tb.show_ready(held);
  for (auto& block : listed) {
    if (block.second >= 5) {
      AllocRsp a = tb.alloc(kMemBank, bank, bank, 1, 1u << block.second, true);
      if (!a.ok) {
        fail("fill allocation of %u refused", 1u << block.second);
        return;
      }
    }
  }
  long visible = tb.space[bank].free_total - (long)tb.ready_units(bank);
  if (tb.space[bank].free_total != 32 || tb.ready_units(bank) != 21) {
    fail("bank %u has %ld free with %u held ready, expected 32 and 21", bank, tb.space[bank].free_total,
         tb.ready_units(bank));
    return;
  }
  tb.audit("bank nearly full");
  AllocRsp a = tb.alloc(kMemBank, bank, bank, 0, 32, true);
  if (!a.ok || a.addr != region) {
    fail("32 units that fit were answered %u/%u, expected %u (%ld visible before)", a.ok, a.addr, region, visible);
  }
  tb.audit("after the giveback");
  AllocRsp b = tb.alloc(kMemBank, bank, bank, 0, 1);
  if (b.ok) {
    fail("a full bank answered ok at %u", b.addr);
  }
  free_everything(tb);
  tb.audit("after giveback cleanup");
}

// Normal requests fill a memory until they are refused. The block kept back
// must still take the largest allocation of a delete.
static void fill_normal(Bench& tb, unsigned mem, unsigned bank, unsigned largest) {
  for (unsigned size = largest; size >= 1 && !g_errors; size /= 2) {
    while (tb.alloc(mem, bank, bank, 1, size).ok && !g_errors) {
    }
  }
}

static void test_reserve(Bench& tb) {
  g_test = "reserve";
  const unsigned bank = 8;
  fill_normal(tb, kMemBank, bank, 8192);
  std::vector<ReadyBlock> held = tb.ready_blocks();
  tb.hide_ready(held, "reserve");
  unsigned big = 0;
  for (auto& block : tb.space[bank].blocks()) {
    big += block.second >= kBankReserveOrder;
  }
  long left = tb.space[bank].free_total;
  tb.show_ready(held);
  if (big != 1) {
    fail("bank %u keeps %u free blocks of order %u or more once normal requests are refused, expected 1", bank, big,
         kBankReserveOrder);
  }
  tb.audit("bank filled by normal requests");
  std::printf("  bank %u refuses normal requests with %ld units free\n", bank, left);
  AllocRsp quarter = tb.alloc(kMemBank, bank, bank, 0, 63 * 16, true);
  if (!quarter.ok) {
    fail("63 bitmap nodes for a delete refused");
  }
  tb.alloc(kMemBank, bank, bank, 0, 1);
  tb.audit("after the delete allocation");

  fill_normal(tb, kMemResult, 0, 65535);
  AllocRsp normal = tb.alloc(kMemResult, 0, 0, 0, 2);
  if (normal.ok) {
    fail("a normal result request was answered after the memory was filled");
  }
  AllocRsp results = tb.alloc(kMemResult, 0, 0, 0, 254, true);
  if (!results.ok) {
    fail("254 result entries for a delete refused");
  }
  tb.audit("after the delete result array");
  free_everything(tb);
  tb.audit("after reserve cleanup");
}

// Free blocks of the reserve order or more, with the ready blocks left out
static unsigned big_blocks(Bench& tb, unsigned memory) {
  unsigned reserve = memory == kResult ? kResultReserveOrder : kBankReserveOrder;
  std::vector<ReadyBlock> held = tb.ready_blocks();
  tb.hide_ready(held, "big blocks");
  unsigned big = 0;
  for (auto& block : tb.space[memory].blocks()) {
    big += block.second >= reserve;
  }
  tb.show_ready(held);
  return big;
}

static void expect_grant(Bench& tb, const AllocRsp& r, bool reserve, const char* what) {
  if (!r.ok) {
    fail("%s refused", what);
  } else if (tb.last_expect_reserve != (int)reserve) {
    fail("%s: the model gives from_reserve %d, the case needs %u", what, tb.last_expect_reserve, reserve);
  } else if (r.from_reserve != reserve) {
    fail("%s answered with from_reserve %u", what, r.from_reserve);
  }
}

// Every path that can serve a request with reserve_ok, in a bank filled by
// normal requests, and the refills held back while the reserve is out
static void test_from_reserve(Bench& tb) {
  g_test = "from_reserve_bank";
  const unsigned bank = 6;
  expect_grant(tb, tb.alloc(kMemBank, bank, bank, 0, 1, true), false, "ready block in an empty bank");

  fill_normal(tb, kMemBank, bank, 8192);
  long visible = tb.space[bank].free_total - (long)tb.ready_units(bank);
  if (big_blocks(tb, bank) != 1 || visible != 1024 || tb.ready_units(bank) != 0) {
    fail("filled bank keeps %u large blocks, %ld free units and %u ready, expected 1, 1024 and 0",
         big_blocks(tb, bank), visible, tb.ready_units(bank));
    return;
  }
  tb.audit("bank down to its reserve");

  // Last block of the reserve order
  AllocRsp cut = tb.alloc(kMemBank, bank, bank, 0, 8, true);
  expect_grant(tb, cut, true, "8 units from the last block of order 10");
  tb.drain();
  if (tb.ready_units(bank) != 0) {
    fail("bank %u refilled %u ready units from the tail of its reserve", bank, tb.ready_units(bank));
  }
  tb.audit("reserve out");

  // The copy is freed and the reserve merges again
  tb.free_range(bank, cut.addr, 8, true);
  if (big_blocks(tb, bank) != 1) {
    fail("the reserve of bank %u did not merge again", bank);
  }
  if (tb.alloc(kMemBank, bank, bank, 0, 8).ok) {
    fail("a normal request was served from the reserve");
  }

  // Refills resume once a small block is free
  for (auto& l : tb.live) {
    if (l.memory == bank && l.length >= 64 && l.base % 64 == 0) {
      tb.free_range(bank, l.base, 4, false);
      break;
    }
  }
  if (tb.ready_units(bank) == 0) {
    fail("bank %u refilled nothing after its reserve came back", bank);
  }
  expect_grant(tb, tb.alloc(kMemBank, bank, bank, 0, 1, true), false, "ready block in a full bank");

  // A list below the reserve order
  unsigned region = ~0u;
  for (auto& l : tb.live) {
    if (l.memory == bank && l.length >= 128 && l.base % 64 == 0) {
      region = l.base;
      break;
    }
  }
  if (region == ~0u) {
    fail("no live block of bank %u holds an aligned 64-unit slice", bank);
    return;
  }
  tb.free_range(bank, region, 64, false);
  AllocRsp small = tb.alloc(kMemBank, bank, bank, 0, 32, true);
  expect_grant(tb, small, false, "32 units from a list of order 6");
  if (small.ok && (small.addr < region || small.addr >= region + 64)) {
    fail("32 units at %u, expected the freed slice at %u", small.addr, region);
  }

  // Two blocks of the reserve order: the first one is not the reserve
  region = ~0u;
  for (auto& l : tb.live) {
    if (l.memory == bank && l.length >= 1024 && l.base % 1024 == 0) {
      region = l.base;
      break;
    }
  }
  if (region == ~0u) {
    fail("no live block of bank %u holds an aligned 1,024-unit slice", bank);
    return;
  }
  tb.free_range(bank, region, 1024, false);
  expect_grant(tb, tb.alloc(kMemBank, bank, bank, 0, 1000, true), false, "1000 units with a second large block");
  AllocRsp last = tb.alloc(kMemBank, bank, bank, 0, 1000, true);
  expect_grant(tb, last, true, "1000 units from the last large block");
  tb.free_range(bank, last.addr, 1000, true);
  tb.audit("second reserve grant freed");
  free_everything(tb);
  tb.audit("from_reserve bank cleanup");

  g_test = "from_reserve_result";
  fill_normal(tb, kMemResult, 0, 65535);
  if (big_blocks(tb, kResult) != 1 || tb.ready_units(kResult) != 0) {
    fail("filled result memory keeps %u large blocks and %u ready entries, expected 1 and 0",
         big_blocks(tb, kResult), tb.ready_units(kResult));
    return;
  }
  AllocRsp results = tb.alloc(kMemResult, 0, 0, 0, 15, true);
  expect_grant(tb, results, true, "15 entries from the last block of order 7");
  tb.drain();
  if (tb.ready_units(kResult) != 0) {
    fail("the result memory refilled %u ready entries from the tail of its reserve", tb.ready_units(kResult));
  }
  tb.free_range(kResult, results.addr / 2, 8, true);
  if (big_blocks(tb, kResult) != 1) {
    fail("the reserve of the result memory did not merge again");
  }
  tb.audit("result reserve back");
  free_everything(tb);
  tb.audit("from_reserve result cleanup");
}

// A fresh bank keeps its three ready blocks in the aligned 1,024 units at its
// start. Everything else is taken, so a request for 1,024 units fits only
// after the drain gives the ready blocks back, and then only from the reserve.
static void test_from_reserve_drain(Bench& tb) {
  g_test = "from_reserve_drain";
  const unsigned bank = 13;
  tb.reset(3, false);
  tb.drain();
  for (auto& b : tb.ready_blocks()) {
    if (b.memory == bank && b.addr >= 1024) {
      fail("ready block of bank %u at %u, outside the first 1,024 units", bank, b.addr);
      return;
    }
  }
  std::vector<ReadyBlock> held = tb.ready_blocks();
  tb.hide_ready(held, "drain fill");
  std::set<std::pair<unsigned, unsigned>> listed = tb.space[bank].blocks();
  tb.show_ready(held);
  for (auto& block : listed) {
    if (block.first >= 1024) {
      if (!tb.alloc(kMemBank, bank, bank, 1, 1u << block.second, true).ok) {
        fail("fill allocation of %u refused", 1u << block.second);
        return;
      }
    }
  }
  if (tb.space[bank].free_total != 1024 || tb.ready_units(bank) != 21) {
    fail("bank %u has %ld free with %u held ready, expected 1024 and 21", bank, tb.space[bank].free_total,
         tb.ready_units(bank));
    return;
  }
  tb.audit("reserve region fragmented by ready blocks");
  size_t drains = tb.giveback_latency.samples.size();
  AllocRsp whole = tb.alloc(kMemBank, bank, bank, 0, 1024, true);
  expect_grant(tb, whole, true, "1024 units after the drain");
  if (whole.ok && whole.addr != 0) {
    fail("1024 units at %u, expected 0", whole.addr);
  }
  if (tb.giveback_latency.samples.size() != drains + 1) {
    fail("the request did not go through the drain");
  }
  free_everything(tb);
  tb.audit("from_reserve drain cleanup");
}

// Allocates whole free blocks until the memory holds one free block of order
// 12 and otherwise only blocks below order 5. Blocks of 32 units or more never
// come from the ready blocks, and the ready blocks given back can then form
// nothing larger than 32 units.
static bool isolate_order12(Bench& tb, unsigned memory) {
  bool result = memory == kResult;
  for (unsigned guard = 0; guard < 200; guard++) {
    std::vector<ReadyBlock> held = tb.ready_blocks();
    tb.hide_ready(held, "isolate");
    std::vector<unsigned> count(kTopOrder + 1, 0);
    for (auto& block : tb.space[memory].blocks()) {
      count[block.second]++;
    }
    tb.show_ready(held);
    int larger = -1;
    for (unsigned order = 13; order <= kTopOrder && larger < 0; order++) {
      if (count[order]) {
        larger = order;
      }
    }
    unsigned take = 0;
    for (unsigned order = 11; order >= 5; order--) {
      if (count[order]) {
        take = order;
      }
    }
    if (!take && count[12] == 1 && larger < 0) {
      return true;
    }
    if (!take) {
      take = count[12] == 1 ? larger : 12;
    }
    unsigned size = result ? std::min(2u << take, 65535u) : 1u << take;
    AllocRsp r = tb.alloc(result ? kMemResult : kMemBank, result ? 0 : memory, result ? 0 : memory, 1, size, true);
    if (!r.ok) {
      fail("could not take a block of order %u in memory %u", take, memory);
      return false;
    }
  }
  fail("memory %u did not settle with one block of order 12", memory);
  return false;
}

// The memory is filled until its only large free block is one of 4,096. A
// takes 2,049 of it, and R asks for 1,024 at once. The only block that holds
// R is the last piece of A's tail, which may still be on its way back to the
// lists. R must be answered with that piece.
static void test_tail_returning(Bench& tb, unsigned memory) {
  g_test = memory == kResult ? "tail_returning_result" : "tail_returning_bank";
  bool result = memory == kResult;
  if (!isolate_order12(tb, memory)) {
    return;
  }
  tb.audit("one large block of 4,096 left");

  AllocReq a;
  a.mem = result ? kMemResult : kMemBank;
  a.lo = a.hi = result ? 0 : memory;
  a.policy = 1;
  a.size = result ? 2 * 2049 : 2049;
  a.reserve_ok = true;
  AllocReq r = a;
  r.size = result ? 2 * 1024 : 1024;
  size_t count = tb.answers.size();
  tb.alloc_queue.push_back(a);
  tb.alloc_queue.push_back(r);
  tb.drain();
  if (tb.answers.size() != count + 2) {
    fail("two requests got %zu answers", tb.answers.size() - count);
    return;
  }
  AllocRsp first = tb.answers[count].second;
  AllocRsp second = tb.answers[count + 1].second;
  unsigned scale = result ? 2 : 1;
  if (!first.ok || !second.ok) {
    fail("A answered %u and R answered %u, both must be served", first.ok, second.ok);
  } else if (second.addr != first.addr + scale * 3072) {
    fail("R at %u, expected the tail piece at %u", second.addr, first.addr + scale * 3072);
  }
  tb.audit("after the tail was used");
  free_everything(tb);
  tb.audit("tail cleanup");
}

// A full bank. A 1,024-unit slice of a live block is freed in the same cycle
// as a request for 1,024 units in that bank. The request must be served from
// the freed slice.
static void test_free_alloc_same_cycle(Bench& tb) {
  g_test = "free_alloc_same_cycle";
  const unsigned bank = 9;
  fill_bank(tb, bank, 0);
  if (g_errors) {
    return;
  }
  int pick = -1;
  for (size_t i = 0; i < tb.live.size(); i++) {
    const Live& l = tb.live[i];
    if (l.memory == bank && l.base % 1024 == 0 && l.length >= 2048) {
      pick = (int)i;
      break;
    }
  }
  if (pick < 0) {
    fail("no live block of bank %u holds an aligned 1,024-unit slice", bank);
    return;
  }
  Live l = tb.live[pick];
  tb.audit("bank full");

  FreeReq f;
  f.mem = kMemBank;
  f.stage = bank;
  f.addr = l.base;
  f.size = 1024;
  f.deferred = false;
  AllocReq r;
  r.mem = kMemBank;
  r.lo = r.hi = bank;
  r.policy = 0;
  r.size = 1024;
  r.reserve_ok = true;
  size_t count = tb.answers.size();
  tb.free_queue.push_back(f);
  tb.alloc_queue.push_back(r);
  tb.step();
  if (!tb.free_queue.empty() || !tb.alloc_queue.empty()) {
    fail("the free and the request were not both taken in the first cycle");
  }
  tb.remove_live(bank, l.base, 1024);
  tb.drain();
  if (tb.answers.size() != count + 1) {
    fail("the request got %zu answers", tb.answers.size() - count);
    return;
  }
  AllocRsp a = tb.answers.back().second;
  if (!a.ok || a.addr != l.base) {
    fail("request answered %u/%u, expected the freed slice at %u", a.ok, a.addr, l.base);
  }
  tb.audit("after the same-cycle free and request");
  free_everything(tb);
  tb.audit("same-cycle cleanup");
}

// One block is freed in every memory at once while the lookups never leave
// bank 3 idle. The other 20 memories must put their blocks back on the lists
// without waiting for bank 3, which catches up once it is idle again.
static void test_parallel_frees(Bench& tb) {
  g_test = "parallel_frees";
  const unsigned stuck = 3;
  const unsigned limit = 2000;
  std::vector<Live> blocks;
  for (unsigned m = 0; m < kMems && !g_errors; m++) {
    bool result = m == kResult;
    AllocRsp r = tb.alloc(result ? kMemResult : kMemBank, result ? 0 : m, result ? 0 : m, 0, result ? 200 : 100);
    if (!r.ok) {
      fail("setup allocation in memory %u refused", m);
      return;
    }
    blocks.push_back({m, result ? r.addr / 2 : r.addr, 100u});
  }
  tb.audit("one block in every memory");
  tb.busy_memory = stuck;
  for (auto& b : blocks) {
    FreeReq f;
    f.mem = b.memory == kResult ? kMemResult : kMemBank;
    f.stage = b.memory == kResult ? 0 : b.memory;
    f.addr = b.memory == kResult ? 2 * b.base : b.base;
    f.size = b.memory == kResult ? 200 : 100;
    f.deferred = false;
    tb.free_queue.push_back(f);
    tb.remove_live(b.memory, b.base, b.length);
  }
  uint64_t start = tb.cycle;
  bool others_done = false;
  while (!others_done && tb.cycle - start < limit) {
    tb.step();
    others_done = tb.free_queue.empty();
    for (unsigned m = 0; m < kMems && others_done; m++) {
      unsigned scale = m == kResult ? 2 : 1;
      if (m != stuck && tb.dut_held(m) != scale * tb.ready_units(m)) {
        others_done = false;
      }
    }
  }
  if (!others_done) {
    fail("frees in the idle memories not on their lists %u cycles after they were offered", limit);
  } else {
    std::printf("  20 memories back on their lists %" PRIu64 " cycles after the frees, bank %u still held %u\n",
                tb.cycle - start, stuck, tb.dut_held(stuck) - tb.ready_units(stuck));
  }
  if (tb.dut_held(stuck) == tb.ready_units(stuck)) {
    fail("bank %u freed its block while its port was never idle", stuck);
  }
  tb.busy_memory = -1;
  tb.drain();
  tb.audit("after parallel frees");
}

static void test_random_quiet(Bench& tb, unsigned operations) {
  g_test = "random_quiet";
  for (unsigned i = 0; i < operations; i++) {
    if (tb.live.empty() || tb.chance(0.55)) {
      tb.request(tb.random_request(6));
    } else {
      FreeReq f;
      unsigned memory = 0;
      unsigned base = 0;
      unsigned length = 0;
      tb.pick_free(f, memory, base, length);
      tb.free_range(memory, base, length, f.deferred);
    }
    tb.audit("random quiet");
    if (g_errors) {
      std::fprintf(stderr, "  stopped after operation %u\n", i);
      return;
    }
  }
  free_everything(tb);
  tb.audit("random quiet cleanup");
}

// Overlapping traffic with bus backpressure and periodic audits
static void test_random_stream(Bench& tb, unsigned rounds, bool reset_midway) {
  g_test = reset_midway ? "reset_mid_traffic" : "random_stream";
  tb.bus_ready_prob = 0.6;
  for (unsigned round = 0; round < rounds; round++) {
    unsigned cycles = 300 + tb.rand_below(1500);
    unsigned reset_at = reset_midway ? tb.rand_below(cycles) : ~0u;
    for (unsigned c = 0; c < cycles; c++) {
      if (c == reset_at) {
        tb.reset(1 + tb.rand_below(4), true);
        tb.drain();
        tb.audit("after reset in traffic");
        break;
      }
      if (tb.alloc_queue.empty() && tb.outstanding.size() < 2 && tb.chance(0.08)) {
        tb.alloc_queue.push_back(tb.random_request(8));
      }
      if (tb.free_queue.empty() && tb.chance(0.06)) {
        FreeReq f;
        unsigned memory = 0;
        unsigned base = 0;
        unsigned length = 0;
        if (tb.pick_free(f, memory, base, length)) {
          tb.free_queue.push_back(f);
          tb.remove_live(memory, base, length);
        }
      }
      tb.step();
    }
    tb.drain();
    tb.audit(reset_midway ? "reset round" : "stream round");
    if (g_errors) {
      return;
    }
  }
  tb.bus_ready_prob = 1.0;
  free_everything(tb);
  tb.audit("stream cleanup");
}

#include "alloc_error_tests.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  unsigned operations = 1500;
  unsigned rounds = 40;
  for (int i = 1; i < argc; i++) {
    std::string arg(argv[i]);
    if (arg.rfind("+seed=", 0) == 0) {
      seed = std::stoull(arg.substr(6));
    } else if (arg.rfind("+ops=", 0) == 0) {
      operations = std::stoul(arg.substr(5));
    } else if (arg.rfind("+rounds=", 0) == 0) {
      rounds = std::stoul(arg.substr(8));
    }
  }
  std::printf("alloc unit test, seed %" PRIu64 "\n", seed);
  Bench tb(seed);
  tb.dut->rst_ni = 1;
  tb.dut->clk_i = 0;
  tb.dut->eval();
  bool scopes = g_alloc_scope != nullptr;
  for (unsigned m = 0; m < kMems; m++) {
    scopes &= g_head_bits[m] != nullptr;
  }
  if (!scopes) {
    fail("backdoor scopes were not registered");
    return 1;
  }

  test_reset(tb);
  if (!g_errors) test_finding6(tb);
  if (!g_errors) test_placement(tb);
  if (!g_errors) free_everything(tb);
  if (!g_errors) test_exhaustion(tb);
  if (!g_errors) test_deferred(tb);
  if (!g_errors) test_queue_full(tb);
  if (!g_errors) test_burst(tb);
  if (!g_errors) test_preempt(tb);
  if (!g_errors) test_ready(tb);
  if (!g_errors) test_giveback(tb);
  if (!g_errors) test_reserve(tb);
  if (!g_errors) test_from_reserve(tb);
  if (!g_errors) test_from_reserve_drain(tb);
  if (!g_errors) test_tail_returning(tb, 5);
  if (!g_errors) test_tail_returning(tb, kResult);
  if (!g_errors) test_free_alloc_same_cycle(tb);
  if (!g_errors) test_parallel_frees(tb);
  if (!g_errors) test_internal_errors(tb);
  if (!g_errors) test_reservation_underflow(tb);
  if (!g_errors) test_random_quiet(tb, operations);
  if (!g_errors) test_random_stream(tb, rounds, false);
  if (!g_errors) test_random_stream(tb, rounds / 4 + 1, true);

  std::printf("latency with an always-ready bus:\n");
  tb.ready_latency.print("ready allocation request to answer");
  tb.alloc_latency.print("allocation request to answer");
  tb.giveback_latency.print("giveback and retry, request to answer");
  tb.alloc_busy.print("allocation request to idle");
  tb.free_immediate.print("immediate free to idle");
  tb.free_deferred.print("deferred free to idle");
  tb.burst_wait.print("burst of four, valid to answer");
  tb.preempt_wait.print("during a merge chain, valid to answer");
  std::printf("latency with bus ready 60%% of cycles, overlapping traffic:\n");
  tb.stream_alloc_latency.print("allocation request to answer");
  tb.stream_alloc_wait.print("allocation valid to answer");
  std::printf("%" PRIu64 " cycles, %" PRIu64 " bus accesses\n", tb.cycle, tb.bus_accesses);
  if (g_errors) {
    std::printf("FAIL: %u errors\n", g_errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
