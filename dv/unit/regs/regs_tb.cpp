#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpys_lpm_regs.h"
#include "Vpys_lpm_regs_pys_lpm_regs_counter.h"
#include "pys_lpm_regs.h"
#include "verilated.h"

namespace {

// INTERFACE CONSTANTS
constexpr unsigned kBanks = 20;
constexpr uint32_t kBankUnits = 32768;
constexpr uint32_t kResultEntries = 393216;
constexpr unsigned kCounters = 13;
constexpr unsigned kCounterBits = 48;
constexpr uint64_t kCounterMask = (uint64_t{1} << kCounterBits) - 1;
constexpr unsigned kErrors = 4;
constexpr unsigned kStatusNoMemory = 4;
constexpr unsigned kStatusMalformed = 5;
constexpr unsigned kStatusInternal = 6;
constexpr unsigned kMems = kBanks + 2;  // banks, result memory, root table
constexpr unsigned kStallCounter = 12;
constexpr unsigned kAddrSpace = 4096;

enum Error { kErrNoMemory, kErrMalformed, kErrEngine, kErrAlloc };

const uint32_t kCounterLow[kCounters] = {
    PYS_LPM_CNT_LKP_IPV4_MISS_LO_OFFSET, PYS_LPM_CNT_LKP_IPV4_DEFAULT_LO_OFFSET,
    PYS_LPM_CNT_LKP_IPV4_HIT_LO_OFFSET,  PYS_LPM_CNT_LKP_IPV6_MISS_LO_OFFSET,
    PYS_LPM_CNT_LKP_IPV6_DEFAULT_LO_OFFSET, PYS_LPM_CNT_LKP_IPV6_HIT_LO_OFFSET,
    PYS_LPM_CNT_CMD_INSERTED_LO_OFFSET,  PYS_LPM_CNT_CMD_REPLACED_LO_OFFSET,
    PYS_LPM_CNT_CMD_DELETED_LO_OFFSET,   PYS_LPM_CNT_CMD_NOT_FOUND_LO_OFFSET,
    PYS_LPM_CNT_CMD_NO_MEMORY_LO_OFFSET, PYS_LPM_CNT_CMD_MALFORMED_LO_OFFSET,
    PYS_LPM_CNT_UPD_STALL_LO_OFFSET};
const uint32_t kCounterHigh[kCounters] = {
    PYS_LPM_CNT_LKP_IPV4_MISS_HI_OFFSET, PYS_LPM_CNT_LKP_IPV4_DEFAULT_HI_OFFSET,
    PYS_LPM_CNT_LKP_IPV4_HIT_HI_OFFSET,  PYS_LPM_CNT_LKP_IPV6_MISS_HI_OFFSET,
    PYS_LPM_CNT_LKP_IPV6_DEFAULT_HI_OFFSET, PYS_LPM_CNT_LKP_IPV6_HIT_HI_OFFSET,
    PYS_LPM_CNT_CMD_INSERTED_HI_OFFSET,  PYS_LPM_CNT_CMD_REPLACED_HI_OFFSET,
    PYS_LPM_CNT_CMD_DELETED_HI_OFFSET,   PYS_LPM_CNT_CMD_NOT_FOUND_HI_OFFSET,
    PYS_LPM_CNT_CMD_NO_MEMORY_HI_OFFSET, PYS_LPM_CNT_CMD_MALFORMED_HI_OFFSET,
    PYS_LPM_CNT_UPD_STALL_HI_OFFSET};

const unsigned kErrShift[kErrors] = {
    PYS_LPM_ERR_STATUS_NO_MEMORY_SHIFT, PYS_LPM_ERR_STATUS_MALFORMED_SHIFT,
    PYS_LPM_ERR_STATUS_ENGINE_SHIFT, PYS_LPM_ERR_STATUS_ALLOC_SHIFT};
const unsigned kEnableShift[kErrors] = {
    PYS_LPM_IRQ_ENABLE_NO_MEMORY_SHIFT, PYS_LPM_IRQ_ENABLE_MALFORMED_SHIFT,
    PYS_LPM_IRQ_ENABLE_ENGINE_SHIFT, PYS_LPM_IRQ_ENABLE_ALLOC_SHIFT};
const unsigned kIrqShift[kErrors] = {
    PYS_LPM_IRQ_STATUS_NO_MEMORY_SHIFT, PYS_LPM_IRQ_STATUS_MALFORMED_SHIFT,
    PYS_LPM_IRQ_STATUS_ENGINE_SHIFT, PYS_LPM_IRQ_STATUS_ALLOC_SHIFT};
const unsigned kKind[kErrors] = {
    PYS_LPM_ERR_FIRST_KIND_NO_MEMORY, PYS_LPM_ERR_FIRST_KIND_MALFORMED,
    PYS_LPM_ERR_FIRST_KIND_ENGINE, PYS_LPM_ERR_FIRST_KIND_ALLOC};

uint64_t g_cycle = 0;
int g_errors = 0;

#define CHECK(cond, ...)                                    \
  do {                                                      \
    if (!(cond)) {                                          \
      if (g_errors < 20) {                                  \
        std::printf("ERROR cycle %" PRIu64 ": ", g_cycle);  \
        std::printf(__VA_ARGS__);                           \
        std::printf("\n");                                  \
      }                                                     \
      g_errors++;                                           \
    }                                                       \
  } while (0)

// REGISTER MAP FROM THE HEADER
struct RegInfo {
  std::string name;
  uint32_t reset;
  uint32_t ro;
  uint32_t rw;
  uint32_t w1c;
  uint32_t rearm;
  uint32_t writable() const { return rw | w1c | rearm; }
  uint32_t defined() const { return ro | rw | w1c | rearm; }
};

std::map<uint32_t, RegInfo> build_map() {
  std::map<uint32_t, RegInfo> map;
#define PYS_ADD(name, offset, count, stride, reset, ro, rw, w1c, rearm)          \
  for (uint32_t i = 0; i < (count); i++) {                                       \
    std::string label = #name;                                                   \
    if ((count) > 1) label += "[" + std::to_string(i) + "]";                     \
    map[(offset) + i * (stride)] = RegInfo{label, (reset), (ro), (rw), (w1c), (rearm)}; \
  }
  PYS_LPM_REG_LIST(PYS_ADD)
#undef PYS_ADD
  return map;
}

const std::map<uint32_t, RegInfo> kMap = build_map();

// PORT VALUES
struct Inputs {
  bool res_valid = false;
  unsigned res_family = 0;
  unsigned res_status = 0;
  bool cpl_event = false;
  unsigned cpl_status = 0;
  unsigned cpl_tag = 0;
  bool engine_busy = false;
  uint32_t mem_stall = 0;  // one bit per memory
  bool engine_error = false;
  uint32_t version = 0;
  unsigned cmd_level = 0;
  unsigned cpl_level = 0;
  unsigned reclaim_level = 0;
  bool sweep_done = false;
  bool alloc_idle = false;
  bool alloc_error = false;
  uint32_t bank_free[kBanks];
  uint32_t result_free = kResultEntries;

  Inputs() {
    for (auto& units : bank_free) units = kBankUnits;
  }
};

struct Apb {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  unsigned strb = 0;
};

// Counters that the events driven in one cycle advance
void events_of(const Inputs& in, bool event[kCounters]) {
  for (unsigned c = 0; c < kCounters; c++) event[c] = false;
  if (in.res_valid && in.res_status < 3) event[in.res_family * 3 + in.res_status] = true;
  if (in.cpl_event && in.cpl_status < 6) event[6 + in.cpl_status] = true;
  if (in.mem_stall) event[kStallCounter] = true;
}

// REFERENCE MODEL
// Cycle model of the register block as the register documentation describes it.
class Model {
 public:
  void reset() {
    q_ = Inputs();
    for (auto& value : count_) value = 0;
    for (auto& high : snapshot_) high = 0;
    err_ = 0;
    enable_ = 0;
    irq_ = false;
    first_ = Record();
    last_ = Record();
    for (auto& low : bank_low_) low = kBankUnits;
    result_low_ = kResultEntries;
    ready_ = false;
    error_ = false;
    rdata_ = 0;
  }

  void poke(unsigned counter, uint64_t value) { count_[counter] = value & kCounterMask; }

  bool pready() const { return ready_; }
  bool pslverr() const { return ready_ && error_; }
  uint32_t prdata() const { return rdata_; }
  bool irq() const { return irq_; }

  void step(const Inputs& in, const Apb& apb) {
    bool prepare = apb.psel && !ready_;
    bool take = ready_ && apb.psel && apb.penable && apb.pwrite && !error_;
    uint32_t mask = 0;
    for (unsigned b = 0; b < 4; b++)
      if (apb.strb & (1u << b)) mask |= 0xffu << (8 * b);
    uint32_t ones = apb.wdata & mask;

    // Errors
    bool event[kErrors] = {q_.cpl_event && q_.cpl_status == kStatusNoMemory,
                           q_.cpl_event && q_.cpl_status == kStatusMalformed, q_.engine_error,
                           q_.alloc_error};
    unsigned err_next = err_;
    unsigned enable_next = enable_;
    bool any = false;
    unsigned kind = PYS_LPM_ERR_FIRST_KIND_NONE;
    for (int e = kErrors - 1; e >= 0; e--) {
      if (take && apb.addr == PYS_LPM_ERR_STATUS_OFFSET && ((ones >> kErrShift[e]) & 1))
        err_next &= ~(1u << e);
      if (take && apb.addr == PYS_LPM_IRQ_ENABLE_OFFSET && ((mask >> kEnableShift[e]) & 1)) {
        enable_next = (enable_next & ~(1u << e)) | (((apb.wdata >> kEnableShift[e]) & 1) << e);
      }
      if (event[e]) {
        any = true;
        kind = kKind[e];
      }
    }
    for (unsigned e = 0; e < kErrors; e++)
      if (event[e]) err_next |= 1u << e;
    unsigned tag = (event[kErrNoMemory] || event[kErrMalformed]) ? q_.cpl_tag : 0;
    bool first_clear = take && apb.addr == PYS_LPM_ERR_FIRST_OFFSET &&
                       (ones & PYS_LPM_ERR_FIRST_VALID_MASK);
    bool last_clear = take && apb.addr == PYS_LPM_ERR_LAST_OFFSET &&
                      (ones & PYS_LPM_ERR_LAST_VALID_MASK);

    // Read captured in the setup cycle, from the state before the edge
    if (prepare) {
      auto it = kMap.find(apb.addr);
      bool mapped = it != kMap.end();
      error_ = !mapped || (apb.pwrite && it->second.writable() == 0);
      rdata_ = (mapped && !apb.pwrite) ? read_word(apb.addr) : 0;
      if (mapped && !apb.pwrite) {
        for (unsigned c = 0; c < kCounters; c++)
          if (apb.addr == kCounterLow[c]) snapshot_[c] = static_cast<uint32_t>(count_[c] >> 32);
      }
    }
    ready_ = prepare;

    err_ = err_next;
    enable_ = enable_next;
    irq_ = (err_ & enable_) != 0;
    if (any && (!first_.valid || first_clear)) {
      first_ = Record{true, kind, tag};
    } else if (first_clear) {
      first_ = Record();
    }
    if (any) {
      last_ = Record{true, kind, tag};
    } else if (last_clear) {
      last_ = Record();
    }

    // Low-water marks
    for (unsigned b = 0; b < kBanks; b++) {
      bool rearm = take && apb.addr == PYS_LPM_BANK_LOW_OFFSET(b);
      if (rearm || q_.bank_free[b] < bank_low_[b]) bank_low_[b] = q_.bank_free[b];
    }
    if ((take && apb.addr == PYS_LPM_RESULT_LOW_OFFSET) || q_.result_free < result_low_)
      result_low_ = q_.result_free;

    // Counters
    bool count_event[kCounters];
    events_of(q_, count_event);
    for (unsigned c = 0; c < kCounters; c++)
      if (count_event[c]) count_[c] = (count_[c] + 1) & kCounterMask;

    q_ = in;
  }

 private:
  struct Record {
    bool valid = false;
    unsigned kind = 0;
    unsigned tag = 0;
  };

  uint32_t read_word(uint32_t addr) const {
    if (addr == PYS_LPM_STATUS_OFFSET) {
      return (uint32_t(q_.engine_busy) << PYS_LPM_STATUS_ENGINE_BUSY_SHIFT) |
             (uint32_t(q_.sweep_done) << PYS_LPM_STATUS_SWEEP_DONE_SHIFT) |
             (uint32_t(q_.alloc_idle) << PYS_LPM_STATUS_ALLOC_IDLE_SHIFT) |
             (q_.cmd_level << PYS_LPM_STATUS_CMD_LEVEL_SHIFT) |
             (q_.cpl_level << PYS_LPM_STATUS_CPL_LEVEL_SHIFT) |
             (q_.reclaim_level << PYS_LPM_STATUS_RECLAIM_LEVEL_SHIFT);
    }
    if (addr == PYS_LPM_VERSION_OFFSET) return q_.version;
    uint32_t word = 0;
    if (addr == PYS_LPM_ERR_STATUS_OFFSET || addr == PYS_LPM_IRQ_ENABLE_OFFSET ||
        addr == PYS_LPM_IRQ_STATUS_OFFSET) {
      for (unsigned e = 0; e < kErrors; e++) {
        if (addr == PYS_LPM_ERR_STATUS_OFFSET) word |= ((err_ >> e) & 1) << kErrShift[e];
        if (addr == PYS_LPM_IRQ_ENABLE_OFFSET) word |= ((enable_ >> e) & 1) << kEnableShift[e];
        if (addr == PYS_LPM_IRQ_STATUS_OFFSET)
          word |= ((err_ & enable_) >> e & 1) << kIrqShift[e];
      }
      return word;
    }
    if (addr == PYS_LPM_ERR_FIRST_OFFSET) {
      return (first_.valid ? PYS_LPM_ERR_FIRST_VALID_MASK : 0) |
             (first_.kind << PYS_LPM_ERR_FIRST_KIND_SHIFT) | (first_.tag << PYS_LPM_ERR_FIRST_TAG_SHIFT);
    }
    if (addr == PYS_LPM_ERR_LAST_OFFSET) {
      return (last_.valid ? PYS_LPM_ERR_LAST_VALID_MASK : 0) |
             (last_.kind << PYS_LPM_ERR_LAST_KIND_SHIFT) | (last_.tag << PYS_LPM_ERR_LAST_TAG_SHIFT);
    }
    for (unsigned b = 0; b < kBanks; b++) {
      if (addr == PYS_LPM_BANK_FREE_OFFSET(b)) return q_.bank_free[b] << PYS_LPM_BANK_FREE_UNITS_SHIFT;
      if (addr == PYS_LPM_BANK_LOW_OFFSET(b)) return bank_low_[b] << PYS_LPM_BANK_LOW_UNITS_SHIFT;
    }
    if (addr == PYS_LPM_RESULT_FREE_OFFSET) return q_.result_free << PYS_LPM_RESULT_FREE_ENTRIES_SHIFT;
    if (addr == PYS_LPM_RESULT_LOW_OFFSET) return result_low_ << PYS_LPM_RESULT_LOW_ENTRIES_SHIFT;
    for (unsigned c = 0; c < kCounters; c++) {
      if (addr == kCounterLow[c]) return static_cast<uint32_t>(count_[c]);
      if (addr == kCounterHigh[c]) return snapshot_[c];
    }
    return 0;
  }

  Inputs q_;
  uint64_t count_[kCounters];
  uint32_t snapshot_[kCounters];
  unsigned err_;
  unsigned enable_;
  bool irq_;
  Record first_;
  Record last_;
  uint32_t bank_low_[kBanks];
  uint32_t result_low_;
  bool ready_;
  bool error_;
  uint32_t rdata_;
};

// BENCH
struct Response {
  uint32_t data;
  bool error;
};

class Bench {
 public:
  // Reset is released at first, so that the first reset is a falling edge that the
  // asynchronous reset of the flops sees.
  Bench(VerilatedContext* context, uint64_t seed) : dut_(new Vpys_lpm_regs(context)), rng_(seed) {
    dut_->rst_ni = 1;
    dut_->clk_i = 0;
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  // Random traffic on the status inputs, or quiet inputs for directed steps
  void set_traffic(bool on) { traffic_ = on; }

  // A read of first_addr may be set up in the last cycle of reset, and the next read of that
  // address then continues it.
  void reset(unsigned cycles, bool setup_in_reset = false, uint32_t first_addr = 0,
             bool poke = false) {
    in_rst_ = true;
    dut_->rst_ni = 0;
    apb_ = Apb();
    pending_setup_ = false;
    drive();
    dut_->eval();
    model_.reset();
    for (unsigned i = 0; i < cycles; i++) {
      if (setup_in_reset && i + 1 == cycles) {
        apb_ = Apb{true, false, false, first_addr, 0, 0xf};
        pending_setup_ = true;
      }
      tick();
    }
    for (auto& base : base_) base = 0;
    if (poke) poke_counters();
    in_rst_ = false;
    dut_->rst_ni = 1;
    dut_->eval();
    for (auto& count : port_count_) count = 0;
    history_.clear();
    history_base_ = g_cycle;
    resets_++;
  }

  // Start every counter just below a carry into its high word. This is done after the last
  // edge in reset, so that the counter's own step checks do not see the jump.
  void poke_counters() {
    uint64_t values[kCounters];
    for (unsigned c = 0; c < kCounters; c++) {
      values[c] = (uint64_t{rng_() % 0x10000} << 32) | (0xffffffffull - rng_() % 64);
      model_.poke(c, values[c]);
      base_[c] = values[c];
    }
#define PYS_POKE(n) dut_->__PVT__pys_lpm_regs__DOT__gen_counter__BRA__##n##__KET____DOT__u_counter->value_q = values[n];
    PYS_POKE(0) PYS_POKE(1) PYS_POKE(2) PYS_POKE(3) PYS_POKE(4) PYS_POKE(5) PYS_POKE(6)
    PYS_POKE(7) PYS_POKE(8) PYS_POKE(9) PYS_POKE(10) PYS_POKE(11) PYS_POKE(12)
#undef PYS_POKE
    dut_->eval();
  }

  // One APB transfer with optional idle cycles before it
  Response transfer(bool write, uint32_t addr, uint32_t data, unsigned strb, unsigned idle = 0) {
    uint64_t setup_cycle = g_cycle;
    if (pending_setup_ && !write && apb_.addr == addr) {
      apb_.penable = true;
    } else {
      for (unsigned i = 0; i < idle; i++) tick();
      apb_ = Apb{true, false, write, addr, data, strb};
      setup_cycle = g_cycle;
      tick();
      apb_.penable = true;
    }
    pending_setup_ = false;
    Response response{0, false};
    for (unsigned wait = 0;; wait++) {
      bool done = dut_->pready_o;
      response = Response{dut_->prdata_o, static_cast<bool>(dut_->pslverr_o)};
      if (!done && wait == 0) setup_cycle = g_cycle;  // waited access, decoded now
      tick();
      if (done) break;
      if (wait > 2) {
        CHECK(false, "access to 0x%03x never completed", addr);
        break;
      }
    }
    apb_.psel = false;
    apb_.penable = false;
    last_setup_ = setup_cycle;
    transfers_++;
    return response;
  }

  // Leave a transfer in its access phase, for a reset to cut it off
  void start_transfer(bool write, uint32_t addr, uint32_t data) {
    apb_ = Apb{true, false, write, addr, data, 0xf};
    tick();
    apb_.penable = true;
    drive();
    dut_->eval();
  }

  Response read(uint32_t addr, unsigned idle = 0) { return transfer(false, addr, 0, 0, idle); }
  Response write(uint32_t addr, uint32_t data, unsigned strb = 0xf, unsigned idle = 0) {
    return transfer(true, addr, data, strb, idle);
  }

  void tick() {
    if (traffic_ && !in_rst_) randomize_inputs();
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    check_outputs();

    if (!in_rst_) {
      bool event[kCounters];
      events_of(in_, event);
      for (unsigned c = 0; c < kCounters; c++) port_count_[c] += event[c];
      history_.push_back(std::vector<uint64_t>(port_count_, port_count_ + kCounters));
      model_.step(in_, apb_);
    }
    dut_->clk_i = 1;
    dut_->eval();
    g_cycle++;
    pulse_clear();
  }

  // Independent count: events driven at the ports up to two cycles before the read edge
  uint64_t expected_count(unsigned counter, uint64_t setup_cycle) const {
    uint64_t base = base_[counter];
    if (setup_cycle < history_base_ + 2) return base;
    size_t index = setup_cycle - 2 - history_base_;
    if (index >= history_.size()) index = history_.size() - 1;
    return (base + history_[index][counter]) & kCounterMask;
  }

  uint64_t base(unsigned counter) const { return base_[counter]; }
  uint64_t last_setup() const { return last_setup_; }
  Inputs& in() { return in_; }
  std::mt19937_64& rng() { return rng_; }
  bool irq() const { return dut_->irq_o; }
  uint64_t transfers() const { return transfers_; }
  uint64_t resets() const { return resets_; }

  uint32_t pick_address() {
    static const uint32_t kHot[] = {PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_IRQ_ENABLE_OFFSET,
                                    PYS_LPM_IRQ_STATUS_OFFSET, PYS_LPM_ERR_FIRST_OFFSET,
                                    PYS_LPM_ERR_LAST_OFFSET,   PYS_LPM_RESULT_LOW_OFFSET};
    unsigned choice = rng_() % 16;
    if (choice == 0) return (rng_() % kAddrSpace);  // anything, often unmapped or unaligned
    if (choice < 4) return kHot[rng_() % (sizeof(kHot) / sizeof(kHot[0]))];
    if (choice == 4) return PYS_LPM_BANK_LOW_OFFSET(rng_() % kBanks);
    auto it = kMap.begin();
    std::advance(it, rng_() % kMap.size());
    return it->first;
  }

  // Stimulus density, changed between phases
  unsigned lookup_rate = 50;
  unsigned command_rate = 10;
  unsigned stall_rate = 30;
  unsigned error_rate = 1;

 private:
  void randomize_inputs() {
    auto percent = [&](unsigned p) { return rng_() % 100 < p; };
    in_.res_valid = percent(lookup_rate);
    in_.res_family = rng_() % 2;
    in_.res_status = rng_() % 3;
    in_.cpl_event = percent(command_rate);
    in_.cpl_status = rng_() % 7;
    in_.cpl_tag = rng_() % 0x10000;
    in_.mem_stall = 0;
    if (percent(stall_rate)) {
      in_.mem_stall = 1u << (rng_() % kMems);
      if (percent(50)) in_.mem_stall |= static_cast<uint32_t>(rng_()) & ((1u << kMems) - 1);
    }
    in_.engine_busy = percent(50);
    in_.engine_error = rng_() % 1000 < error_rate;
    in_.alloc_error = rng_() % 1000 < error_rate;
    if (percent(3)) in_.version++;
    if (percent(10)) in_.cmd_level = rng_() % 5;
    if (percent(10)) in_.cpl_level = rng_() % 9;
    if (percent(10)) in_.reclaim_level = rng_() % 33;
    if (percent(1)) in_.sweep_done = true;
    in_.alloc_idle = in_.sweep_done && percent(70);
    for (auto& units : in_.bank_free) {
      if (percent(5)) {
        int step = static_cast<int>(rng_() % 513) - 256;
        int next = static_cast<int>(units) + step;
        units = static_cast<uint32_t>(std::min<int>(std::max(next, 0), kBankUnits));
      }
    }
    if (percent(5)) {
      int step = (static_cast<int>(rng_() % 2049) - 1024) * 2;
      int next = static_cast<int>(in_.result_free) + step;
      in_.result_free = static_cast<uint32_t>(std::min<int>(std::max(next, 0), kResultEntries));
    }
  }

  void pulse_clear() {
    if (!traffic_) {
      in_.res_valid = false;
      in_.cpl_event = false;
      in_.mem_stall = 0;
      in_.engine_error = false;
      in_.alloc_error = false;
    }
  }

  void drive() {
    dut_->res_valid_i = in_.res_valid;
    dut_->res_family_i = in_.res_family;
    dut_->res_status_i = in_.res_status;
    dut_->cpl_event_i = in_.cpl_event;
    dut_->cpl_status_i = in_.cpl_status;
    dut_->cpl_tag_i = in_.cpl_tag;
    dut_->engine_busy_i = in_.engine_busy;
    dut_->mem_stall_i = in_.mem_stall;
    dut_->engine_error_i = in_.engine_error;
    dut_->version_i = in_.version;
    dut_->cmd_level_i = in_.cmd_level;
    dut_->cpl_level_i = in_.cpl_level;
    dut_->reclaim_level_i = in_.reclaim_level;
    dut_->sweep_done_i = in_.sweep_done;
    dut_->alloc_idle_i = in_.alloc_idle;
    dut_->alloc_error_i = in_.alloc_error;
    for (unsigned w = 0; w < 10; w++) dut_->bank_free_units_i[w] = 0;
    for (unsigned b = 0; b < kBanks; b++)
      dut_->bank_free_units_i[b / 2] |= in_.bank_free[b] << (16 * (b % 2));
    dut_->result_free_entries_i = in_.result_free;

    dut_->psel_i = apb_.psel;
    dut_->penable_i = apb_.penable;
    dut_->pwrite_i = apb_.pwrite;
    dut_->paddr_i = apb_.addr;
    dut_->pwdata_i = apb_.wdata;
    dut_->pstrb_i = apb_.strb;
    dut_->pprot_i = rng_() % 8;
  }

  void check_outputs() {
    if (in_rst_) {
      CHECK(!dut_->pready_o && !dut_->pslverr_o && !dut_->irq_o,
            "outputs active in reset: pready %d pslverr %d irq %d", dut_->pready_o, dut_->pslverr_o,
            dut_->irq_o);
      return;
    }
    CHECK(dut_->pready_o == model_.pready(), "pready_o %d, expected %d", dut_->pready_o,
          model_.pready());
    CHECK(dut_->pslverr_o == model_.pslverr(), "pslverr_o %d, expected %d (address 0x%03x)",
          dut_->pslverr_o, model_.pslverr(), apb_.addr);
    if (model_.pready()) {
      CHECK(dut_->prdata_o == model_.prdata(), "prdata_o 0x%08x, expected 0x%08x (address 0x%03x)",
            dut_->prdata_o, model_.prdata(), apb_.addr);
    }
    CHECK(dut_->irq_o == model_.irq(), "irq_o %d, expected %d", dut_->irq_o, model_.irq());
  }

  std::unique_ptr<Vpys_lpm_regs> dut_;
  std::mt19937_64 rng_;
  Model model_;
  Inputs in_;
  Apb apb_;
  bool traffic_ = false;
  bool in_rst_ = false;
  uint64_t port_count_[kCounters] = {};
  uint64_t base_[kCounters] = {};
  std::vector<std::vector<uint64_t>> history_;
  uint64_t history_base_ = 0;
  bool pending_setup_ = false;
  uint64_t last_setup_ = 0;
  uint64_t transfers_ = 0;
  uint64_t resets_ = 0;
};

// TESTS
// Reset values and the first access after reset, at the header's offsets
void test_reset_values(Bench& bench) {
  bench.set_traffic(false);
  bench.in() = Inputs();
  bench.reset(4);
  for (const auto& [offset, info] : kMap) {
    Response response = bench.read(offset);
    CHECK(!response.error, "%s read gave pslverr", info.name.c_str());
    CHECK(response.data == info.reset, "%s reads 0x%08x after reset, header says 0x%08x",
          info.name.c_str(), response.data, info.reset);
  }
}

// Access types of every register as the header lists them
void test_access_types(Bench& bench) {
  bench.set_traffic(false);
  bench.in() = Inputs();
  bench.reset(3);

  // Set every sticky error and both records, and pull the free counts down
  bench.in().engine_error = true;
  bench.in().alloc_error = true;
  bench.tick();
  bench.in().cpl_event = true;
  bench.in().cpl_status = kStatusNoMemory;
  bench.tick();
  bench.in().cpl_event = true;
  bench.in().cpl_status = kStatusMalformed;
  for (auto& units : bench.in().bank_free) units = 100;
  bench.in().result_free = 200;
  bench.tick();
  bench.tick();
  bench.tick();
  for (auto& units : bench.in().bank_free) units = 5000;
  bench.in().result_free = 6000;
  for (int i = 0; i < 4; i++) bench.tick();

  for (const auto& [offset, info] : kMap) {
    Response before = bench.read(offset);
    Response wrote = bench.write(offset, 0xffffffff);
    CHECK(wrote.error == (info.writable() == 0), "%s write of ones: pslverr %d, header access %s",
          info.name.c_str(), wrote.error, info.writable() ? "writable" : "read-only");
    Response after = bench.read(offset);
    CHECK((after.data & ~info.defined()) == 0, "%s reserved bits read 0x%08x", info.name.c_str(),
          after.data & ~info.defined());
    CHECK((after.data & info.rw) == info.rw, "%s RW bits did not take ones", info.name.c_str());
    CHECK((after.data & info.w1c) == 0, "%s W1C bits not cleared: 0x%08x", info.name.c_str(),
          after.data & info.w1c);
    if (info.w1c && info.name == "ERR_STATUS") {
      CHECK((before.data & info.w1c) == info.w1c, "ERR_STATUS bits not set before clear: 0x%08x",
            before.data);
    }
    if (info.rearm) {
      CHECK((before.data & info.rearm) < (after.data & info.rearm),
            "%s rearm did not raise the mark (0x%08x to 0x%08x)", info.name.c_str(), before.data,
            after.data);
    }
    if (info.writable() == 0) {
      CHECK(after.data == before.data || offset == PYS_LPM_IRQ_STATUS_OFFSET,
            "%s read-only register changed on write", info.name.c_str());
    }
    Response zero = bench.write(offset, 0);
    CHECK(zero.error == (info.writable() == 0), "%s write of zero: pslverr %d", info.name.c_str(),
          zero.error);
    Response cleared = bench.read(offset);
    CHECK((cleared.data & info.rw) == 0, "%s RW bits did not take zeros", info.name.c_str());
  }

  // A rearmed mark equals the free count
  for (unsigned b = 0; b < kBanks; b++) {
    Response low = bench.read(PYS_LPM_BANK_LOW_OFFSET(b));
    CHECK(low.data == 5000, "BANK_LOW[%u] reads %u after rearm, expected 5000", b, low.data);
  }
  CHECK(bench.read(PYS_LPM_RESULT_LOW_OFFSET).data == 6000, "RESULT_LOW after rearm");

  // Byte strobes on RW and W1C bits
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xffffffff, 0x0);
  CHECK(bench.read(PYS_LPM_IRQ_ENABLE_OFFSET).data == 0, "IRQ_ENABLE written with no strobe");
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xffffffff, 0x1);
  CHECK(bench.read(PYS_LPM_IRQ_ENABLE_OFFSET).data == PYS_LPM_IRQ_ENABLE_RW_MASK,
        "IRQ_ENABLE low byte strobe");
  bench.in().engine_error = true;
  bench.tick();
  bench.tick();
  bench.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff, 0xe);
  CHECK(bench.read(PYS_LPM_ERR_STATUS_OFFSET).data == PYS_LPM_ERR_STATUS_ENGINE_MASK,
        "ERR_STATUS cleared without its byte strobe");
  bench.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff);
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
}

// Every word that the header does not list, and misaligned addresses, answer with an error
void test_unmapped(Bench& bench) {
  bench.set_traffic(true);
  unsigned unmapped = 0;
  for (uint32_t addr = 0; addr < kAddrSpace; addr += 4) {
    if (kMap.count(addr)) {
      uint32_t misaligned = addr + 1 + bench.rng()() % 3;
      Response read = bench.read(misaligned);
      CHECK(read.error && read.data == 0, "misaligned read of 0x%03x: pslverr %d data 0x%08x",
            misaligned, read.error, read.data);
      CHECK(bench.write(misaligned, 0xffffffff).error, "misaligned write of 0x%03x", misaligned);
      continue;
    }
    unmapped++;
    Response read = bench.read(addr);
    CHECK(read.error && read.data == 0, "unmapped read of 0x%03x: pslverr %d data 0x%08x", addr,
          read.error, read.data);
    CHECK(bench.write(addr, 0xffffffff).error, "unmapped write of 0x%03x without pslverr", addr);
  }
  CHECK(unmapped == kAddrSpace / 4 - kMap.size(), "unmapped word count");
}

// Each error source raises the interrupt only when enabled, and a clear lowers it
void test_interrupts(Bench& bench) {
  bench.set_traffic(false);
  bench.in() = Inputs();
  bench.reset(3);
  for (unsigned e = 0; e < kErrors; e++) {
    auto inject = [&](unsigned source, unsigned tag) {
      if (source == kErrNoMemory || source == kErrMalformed) {
        bench.in().cpl_event = true;
        bench.in().cpl_status = source == kErrNoMemory ? kStatusNoMemory : kStatusMalformed;
        bench.in().cpl_tag = tag;
      } else if (source == kErrEngine) {
        bench.in().engine_error = true;
      } else {
        bench.in().alloc_error = true;
      }
      bench.tick();
    };

    // Masked source first, so the interrupt stays low
    bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xf & ~(1u << kEnableShift[e]));
    inject(e, 0x1000 + e);
    for (int i = 0; i < 3; i++) bench.tick();
    CHECK(!bench.irq(), "irq_o high for masked source %u", e);
    Response status = bench.read(PYS_LPM_ERR_STATUS_OFFSET);
    CHECK(status.data == (1u << kErrShift[e]), "ERR_STATUS 0x%08x for source %u", status.data, e);
    Response first = bench.read(PYS_LPM_ERR_FIRST_OFFSET);
    unsigned tag = e < 2 ? 0x1000 + e : 0;
    CHECK(first.data == (PYS_LPM_ERR_FIRST_VALID_MASK | (kKind[e] << PYS_LPM_ERR_FIRST_KIND_SHIFT) | tag),
          "ERR_FIRST 0x%08x for source %u", first.data, e);

    // Enabling the source raises it from the sticky bit
    bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 1u << kEnableShift[e]);
    bench.tick();
    CHECK(bench.irq(), "irq_o low for enabled source %u", e);
    CHECK(bench.read(PYS_LPM_IRQ_STATUS_OFFSET).data == (1u << kIrqShift[e]), "IRQ_STATUS source %u", e);

    // A second error of another source is recorded last but not first
    unsigned other = (e + 1) % kErrors;
    inject(other, 0x2000 + other);
    bench.tick();
    bench.tick();
    Response last = bench.read(PYS_LPM_ERR_LAST_OFFSET);
    unsigned other_tag = other < 2 ? 0x2000 + other : 0;
    CHECK(last.data == (PYS_LPM_ERR_LAST_VALID_MASK | (kKind[other] << PYS_LPM_ERR_LAST_KIND_SHIFT) | other_tag),
          "ERR_LAST 0x%08x after source %u", last.data, other);
    CHECK(bench.read(PYS_LPM_ERR_FIRST_OFFSET).data == first.data, "ERR_FIRST changed by a later error");

    // Clearing the other source keeps the interrupt, clearing this one drops it
    bench.write(PYS_LPM_ERR_STATUS_OFFSET, 1u << kErrShift[other]);
    CHECK(bench.irq(), "irq_o dropped by clearing a masked source");
    bench.write(PYS_LPM_ERR_STATUS_OFFSET, 1u << kErrShift[e]);
    CHECK(!bench.irq(), "irq_o still high after clearing source %u", e);

    // Clear everything for the next source
    bench.write(PYS_LPM_ERR_STATUS_OFFSET, 0xf);
    bench.write(PYS_LPM_ERR_FIRST_OFFSET, PYS_LPM_ERR_FIRST_VALID_MASK);
    bench.write(PYS_LPM_ERR_LAST_OFFSET, PYS_LPM_ERR_LAST_VALID_MASK);
    CHECK(bench.read(PYS_LPM_ERR_FIRST_OFFSET).data == 0, "ERR_FIRST not cleared");
    CHECK(bench.read(PYS_LPM_ERR_STATUS_OFFSET).data == 0, "ERR_STATUS not cleared");
  }

  // A new error in the cycle of a clear wins over the clear
  bench.in().engine_error = true;
  bench.write(PYS_LPM_ERR_STATUS_OFFSET, PYS_LPM_ERR_STATUS_ENGINE_MASK);
  CHECK(bench.read(PYS_LPM_ERR_STATUS_OFFSET).data == PYS_LPM_ERR_STATUS_ENGINE_MASK,
        "ERR_STATUS lost an error that met its clear");
  bench.in().alloc_error = true;
  bench.write(PYS_LPM_ERR_FIRST_OFFSET, PYS_LPM_ERR_FIRST_VALID_MASK);
  CHECK(bench.read(PYS_LPM_ERR_FIRST_OFFSET).data ==
            (PYS_LPM_ERR_FIRST_VALID_MASK | (PYS_LPM_ERR_FIRST_KIND_ALLOC << PYS_LPM_ERR_FIRST_KIND_SHIFT)),
        "ERR_FIRST did not take an error that met its clear");
  bench.in().cpl_event = true;
  bench.in().cpl_status = kStatusMalformed;
  bench.in().cpl_tag = 0xbeef;
  bench.write(PYS_LPM_ERR_LAST_OFFSET, PYS_LPM_ERR_LAST_VALID_MASK);
  CHECK(bench.read(PYS_LPM_ERR_LAST_OFFSET).data ==
            (PYS_LPM_ERR_LAST_VALID_MASK | (PYS_LPM_ERR_LAST_KIND_MALFORMED << PYS_LPM_ERR_LAST_KIND_SHIFT) | 0xbeef),
        "ERR_LAST did not take an error that met its clear");

  // Errors arriving together are recorded by the lowest kind
  bench.write(PYS_LPM_ERR_LAST_OFFSET, PYS_LPM_ERR_LAST_VALID_MASK);
  bench.in().alloc_error = true;
  bench.in().engine_error = true;
  bench.in().cpl_event = true;
  bench.in().cpl_status = kStatusNoMemory;
  bench.in().cpl_tag = 0x1234;
  bench.tick();
  bench.tick();
  CHECK(bench.read(PYS_LPM_ERR_LAST_OFFSET).data ==
            (PYS_LPM_ERR_LAST_VALID_MASK | (PYS_LPM_ERR_LAST_KIND_NO_MEMORY << PYS_LPM_ERR_LAST_KIND_SHIFT) | 0x1234),
        "ERR_LAST kind for errors arriving together");
  bench.write(PYS_LPM_ERR_STATUS_OFFSET, 0xffffffff);
  bench.write(PYS_LPM_ERR_FIRST_OFFSET, 0xffffffff);
  bench.write(PYS_LPM_ERR_LAST_OFFSET, 0xffffffff);
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
}

// An internal-error completion counts nothing and raises no error, and a stall cycle counts once
// however many memories stall
void test_internal_and_stalls(Bench& bench) {
  bench.set_traffic(false);
  bench.in() = Inputs();
  bench.reset(3);
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0xf);

  for (int i = 0; i < 4; i++) {
    bench.in().cpl_event = true;
    bench.in().cpl_status = kStatusInternal;
    bench.in().cpl_tag = 0x4000 + i;
    bench.tick();
  }
  for (int i = 0; i < 3; i++) bench.tick();
  CHECK(bench.read(PYS_LPM_ERR_STATUS_OFFSET).data == 0, "ERR_STATUS set by an internal-error completion");
  CHECK(bench.read(PYS_LPM_ERR_FIRST_OFFSET).data == 0, "ERR_FIRST set by an internal-error completion");
  CHECK(bench.read(PYS_LPM_ERR_LAST_OFFSET).data == 0, "ERR_LAST set by an internal-error completion");
  CHECK(!bench.irq(), "irq_o raised by an internal-error completion");
  for (unsigned c = 0; c < kCounters; c++)
    CHECK(bench.read(kCounterLow[c]).data == 0, "counter %u counted an internal-error completion", c);

  unsigned stall_cycles = 0;
  for (unsigned m = 0; m < kMems; m++) {
    bench.in().mem_stall = 1u << m;
    bench.tick();
    stall_cycles++;
  }
  for (int i = 0; i < 3; i++) {
    bench.in().mem_stall = (1u << kMems) - 1;
    bench.tick();
    stall_cycles++;
  }
  bench.tick();
  bench.tick();
  uint32_t stalls = bench.read(kCounterLow[kStallCounter]).data;
  CHECK(stalls == stall_cycles, "CNT_UPD_STALL %u after %u stall cycles", stalls, stall_cycles);
  bench.write(PYS_LPM_IRQ_ENABLE_OFFSET, 0);
}

// Random traffic with counter reads checked against an independent count of the events
void test_random(Bench& bench, uint64_t cycles) {
  bench.set_traffic(true);
  uint64_t end = g_cycle + cycles;
  uint64_t next_reset = g_cycle;
  uint64_t wide_reads = 0;
  uint64_t carries = 0;
  while (g_cycle < end) {
    auto& rng = bench.rng();
    if (g_cycle >= next_reset) {
      uint32_t first_addr = bench.pick_address();
      if (rng() % 2) bench.start_transfer(rng() % 2, bench.pick_address(), static_cast<uint32_t>(rng()));
      bool poke = wide_reads == 0 || rng() % 2;
      bench.reset(1 + rng() % 4, rng() % 2, first_addr, poke);
      bench.lookup_rate = rng() % 101;
      bench.command_rate = rng() % 30;
      bench.stall_rate = rng() % 101;
      bench.error_rate = rng() % 5;
      next_reset = g_cycle + 2000 + rng() % 8000;
      // An access in the first cycle after reset
      bench.read(first_addr);
      continue;
    }
    unsigned choice = rng() % 10;
    unsigned idle = rng() % 3 ? 0 : rng() % 6;
    if (choice < 4) {
      // Two counters read with their halves interleaved, or one counter alone
      unsigned pair = rng() % 3 == 0 ? 2 : 1;
      unsigned counter[2] = {static_cast<unsigned>(rng() % kCounters), static_cast<unsigned>(rng() % kCounters)};
      if (pair == 2 && counter[1] == counter[0]) counter[1] = (counter[0] + 1) % kCounters;
      Response low[2];
      uint64_t setup[2];
      for (unsigned k = 0; k < pair; k++) {
        low[k] = bench.read(kCounterLow[counter[k]], k == 0 ? idle : rng() % 3);
        setup[k] = bench.last_setup();
      }
      for (unsigned k = 0; k < pair; k++) {
        Response high = bench.read(kCounterHigh[counter[k]], rng() % 4 ? 0 : rng() % 20);
        uint64_t value = (uint64_t{high.data} << 32) | low[k].data;
        uint64_t expected = bench.expected_count(counter[k], setup[k]);
        CHECK(value == expected, "counter %u reads 0x%012" PRIx64 ", driven events give 0x%012" PRIx64,
              counter[k], value, expected);
        if ((expected >> 32) != (bench.base(counter[k]) >> 32)) carries++;
        wide_reads++;
      }
    } else if (choice < 8) {
      bench.read(bench.pick_address(), idle);
    } else {
      uint32_t addr = bench.pick_address();
      uint32_t data = static_cast<uint32_t>(rng());
      bench.write(addr, data, rng() % 16, idle);
    }
  }
  std::printf("random: %" PRIu64 " wide reads, %" PRIu64 " after a carry\n", wide_reads, carries);
  CHECK(wide_reads > 100, "too few wide counter reads");
  CHECK(carries > 0, "no wide read after a carry into the high word");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) seed = std::strtoull(arg + 6, nullptr, 10);
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) cycles = std::strtoull(arg + 8, nullptr, 10);

  Bench bench(context.get(), seed);
  test_reset_values(bench);
  test_access_types(bench);
  test_interrupts(bench);
  test_unmapped(bench);
  test_internal_and_stalls(bench);
  test_random(bench, cycles);

  std::printf("seed %" PRIu64 ": %" PRIu64 " cycles, %" PRIu64 " transfers, %" PRIu64 " resets, %d errors\n",
              seed, g_cycle, bench.transfers(), bench.resets(), g_errors);
  if (g_errors) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
