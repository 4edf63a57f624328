#pragma once

#include "Vpys_lpm_upd_engine.h"
#include "verilated.h"

#include "alloc_model.h"
#include "engine_env.h"
#include "trie_decode.h"

#include <cstdarg>
#include <deque>
#include <functional>
#include <memory>
#include <set>

// PORT LAYOUT
// Low bit of each field in the packed structs of pys_lpm_pkg.
namespace layout {
// cmd_t
const int kCmdTag = 0, kCmdNextHop = 16, kCmdLength = 36, kCmdPrefix = 44, kCmdVrf = 172, kCmdFamily = 184,
          kCmdOp = 185, kCmdMalformed = 189;
// cpl_t
const int kCplTag = 0, kCplStatus = 16, kCplSpare = 19, kCplVersion = 32;
// upd_req_t
const int kReqSrc = 0, kReqData = 2, kReqMask = 1026, kReqRow = 1042, kReqWrite = 1058, kReqStage = 1059,
          kReqMem = 1064, kReqWords = 34;
// upd_rsp_t
const int kRspData = 0, kRspWrite = 1024, kRspSrc = 1025, kRspWords = 33;
// alloc_req_t
const int kAllocReserve = 0, kAllocCovered = 1, kAllocResv = 2, kAllocSize = 13, kAllocPolicy = 29, kAllocMask = 31,
          kAllocPref = 51, kAllocHigh = 56, kAllocLow = 61, kAllocMem = 66, kAllocWords = 3;
// alloc_rsp_t
const int kGrantAddr = 0, kGrantStage = 19, kGrantOk = 24, kGrantAdmitted = 25, kGrantReserve = 26;
// free_req_t
const int kFreeDeferred = 0, kFreeResv = 1, kFreeSize = 12, kFreeAddr = 28, kFreeStage = 47, kFreeMem = 52;
// copy_req_t
const int kCopyData = 0, kCopyEditIndex = 1024, kCopyEdit = 1033, kCopyElem = 1035, kCopyCount = 1040,
          kCopyDst = 1049, kCopySrc = 1068, kCopySrcStage = 1087, kCopyStage = 1092, kCopyMem = 1097, kCopyWords = 35;
}  // namespace layout

enum Status { kInserted = 0, kReplaced = 1, kDeleted = 2, kNotFound = 3, kNoMemory = 4, kMalformed = 5, kInternal = 6 };

static const char* status_name(int status) {
  static const char* names[] = {"inserted", "replaced", "deleted", "not-found", "no-memory", "malformed", "internal error", "code 7"};
  return names[status & 7];
}

struct Command {
  bool malformed = false;
  int op = 1;  // 1 insert, 2 delete
  int family = 0;
  int vrf = 0;
  u128 prefix = 0;
  int length = 0;
  uint32_t next_hop = 0;
  uint32_t tag = 0;

  int table() const { return family * 4096 + vrf; }

  std::string text() const {
    std::string out = malformed ? "malformed " : "";
    out += op == 1 ? "insert " : (op == 2 ? "delete " : "op" + std::to_string(op) + " ");
    out += std::string(family ? "ipv6" : "ipv4") + " vrf " + std::to_string(vrf) + " ";
    out += route_text(prefix, length, family);
    if (op == 1) out += " nh " + std::to_string(next_hop);
    return out;
  }
};

struct WriteRecord {
  uint64_t cycle;
  int target;
  uint32_t row;
  bool fresh;
  int64_t answered = -1;
};

struct CopyRecord {
  uint64_t taken;
  int64_t done = -1;
};

struct CommandRecord {
  Command command;
  int index = 0;
  uint64_t taken = 0;
  int expected = 0;  // status without allocation failures
  std::vector<WriteRecord> writes;
  std::vector<CopyRecord> copies;
  std::vector<int> allocations;
  int allocation_requests = 0;
  int refusals = 0;
  int shrink_refusals = 0;  // refused blocks of a collapse, which fall back to the plain delete
  bool shrink_wait_pending = false;
  bool root_read_since_refusal = false;
  bool retry_pending = false;
  bool refuse_persist = false;
  bool idle_since_refusal = false;
  // An insert whose exact request for a group's stage is refused may ask once more for the same
  // size over a range that holds that stage, which moves the group
  bool move_pending = false;
  int move_stage = 0;
  uint32_t move_size = 0;
  bool move_persist_before = false;
  bool move_unadmitted = false;  // started by a grant that its bank did not admit
  bool fallback_pending = false;  // a level-0 conversion refused in its list's bank
  int fallbacks = 0;
  // A move started by an unadmitted copy whose window request is refused asks for the copy in its
  // own bank, covered
  bool own_pending = false;
  int own_stage = 0;
  bool own_persist_before = false;
  // A later array of a moved group refused in the group's new bank may send the command back to its
  // first request at once, with the blocks given back, and the group then lies after that bank
  int moved_stage = -1;
  uint32_t moved_size = 0;
  bool again_pending = false;
  bool again_persist_before = false;
  int again_floor = -1;
  // The refused bank may stay in the window when another moving group of the command held blocks
  // there, because those blocks go back on the restart
  std::vector<int> placed;  // grants that placed a moving group
  bool again_shared = false;
  int64_t commit = -1;
  int commits = 0;
  int anchor_target = -1;
  uint32_t anchor_row = 0;
  // A delete whose removal copy came from the reserve copies it back into the old block after the
  // commit, rewrites the anchor and frees the reserve block before it completes
  int reserve_allocation = -1;
  int restore_copy = -1;
  int restore_write = -1;
  bool reserve_freed = false;
  bool completed = false;
  uint64_t completed_cycle = 0;
};

struct Knobs {
  double busy[kTargets] = {};     // probability that lookups hold a memory in a cycle
  double stall_start = 0.0;       // chance per cycle that a long stall starts
  int stall_min = 500, stall_max = 3000;
  std::vector<int> stall_targets;
  double cpl_ready = 0.7;
  double cpl_hold = 0.0;          // chance per cycle that completions are refused for a long time
  double alloc_ready = 0.7;
  double free_ready = 0.7;
  double copy_ready = 0.7;
  int alloc_delay_min = 1;
  int alloc_delay_max = 12;
  int copy_delay_max = 30;
  double copy_slow = 0.05;        // chance of a copy taking a few hundred cycles
  bool copy_cost = false;         // copy time from its row count and the load instead of at random
  double foreign_rsp = 0.05;      // answers to other bus sources
  int perform_wait_max = 3;       // extra cycles a taken access may wait before it is performed
  int idle_low_max = 40;
  int gap_max = 3;                // idle cycles before a command
  bool refuse_all = false;
  int refuse_command = -1;        // command index for a refusal at its k-th allocation
  int refuse_at = 0;
  bool refuse_persist = true;
  double refuse_random = 0.0;     // chance to refuse an allocation of any command, once or for good
  bool reserve_grants = false;    // a delete's grant with reserve_ok set comes from the reserve
  bool admit_all = false;         // every grant reports its bank as admitting
};

// Allocation requests and frees as the allocator saw them, for the placement tests
struct RequestLog {
  int command = -1;
  int mem = 0;
  Placement place;
  uint32_t size = 0;
  int stage = -1;  // bank granted, -1 when refused
  bool admitted = false;
};

struct FreeLog {
  int command = -1;
  int mem = 0;
  int stage = 0;
  uint32_t addr = 0;
  uint32_t size = 0;
  uint32_t resv = 0;
  bool deferred = false;
};

class Bench {
 public:
  std::vector<RequestLog> requests;
  std::vector<FreeLog> frees;
  Knobs knobs;
  MemoryModel memory;
  AllocatorModel alloc;
  std::map<int, RouteSet> reference;
  std::set<int> tables;
  std::vector<CommandRecord> records;
  std::string test_name;
  unsigned errors = 0;
  uint64_t cycle = 0;
  uint32_t expected_version = 0;
  uint64_t stall_cycles = 0;
  uint64_t restores = 0;  // deletes that copied their array back out of the reserve
  int most_nodes[4] = {};  // largest count of each node kind seen in one audit
  int deepest = 0;
  uint64_t watchdog = 200000;
  bool audit_lookups = true;
  bool audit_each_command = true;
  bool trace = false;
  int lookups_per_table = 24;
  // Fault injection: overrides the inputs after they are driven, and the status a command must get
  std::function<void(Vpys_lpm_upd_engine&)> poke;
  int expect_override = -1;
  unsigned error_pulses = 0;
  bool error_expected = false;

  Bench(VerilatedContext* context, uint64_t seed, const std::string& name)
      : rng_(seed), test_name(name), top_(new Vpys_lpm_upd_engine(context)) {
    memory.randomize(rng_);
    alloc.reset();
  }

  ~Bench() { top_->final(); }

  // ERRORS
  void fail(const char* format, ...) {
    va_list args;
    va_start(args, format);
    char text[1024];
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    errors++;
    if (errors <= 12) {
      std::string context = records.empty() ? "" : " [command " + std::to_string(records.back().index) + ": " + records.back().command.text() + "]";
      std::fprintf(stderr, "ERROR %s cycle %llu: %s%s\n", test_name.c_str(), (unsigned long long)cycle, text, context.c_str());
    }
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint64_t random64() { return rng_(); }

  // RESET
  void reset() {
    // Raise reset first so that its assertion is a falling edge, which the asynchronous flops need
    quiet_inputs();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    for (int step = 0; step < 6; step++) {
      top_->clk_i = 0;
      top_->eval();
      if (top_->cmd_ready_o) fail("cmd_ready_o high in reset");
      top_->clk_i = 1;
      top_->eval();
      cycle++;
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    first_after_reset_ = true;
    last_version_ = top_->version_o;
    if (last_version_ != 0) fail("version_o is %u after reset", last_version_);
  }

  // Reset in mid-traffic: the command in flight is lost, and the neighbours reset with the engine
  void reset_all() {
    if (!records.empty()) records.back().completed = true;
    offer_ = false;
    alloc.reset();
    frees_.clear();
    requests.clear();
    frees.clear();
    std::fill(memory.root_valid.begin(), memory.root_valid.end(), 0);
    reference.clear();
    expected_version = 0;
    last_commit_ = -1;
    last_write_cycle_ = -1;
    last_answer_cycle_ = -1;
    commit_seen_ = false;
    rsp_pending_ = false;
    accesses_.clear();
    performing_ = false;
    req_held_ = alloc_held_ = free_held_ = copy_held_ = cpl_held_ = false;
    alloc_busy_ = false;
    copy_busy_ = false;
    copy_done_now_ = false;
    reset();
  }

  // Offers a command and resets the engine after the given number of cycles unless it completed
  bool exec_then_reset(const Command& command, int cycles) {
    unsigned errors_before = errors;
    if (!wait_idle() || !audit()) return false;
    offer_ = true;
    offered_ = command;
    size_t before = records.size();
    for (int step = 0; step < cycles; step++) {
      tick();
      if (records.size() != before && records.back().completed) return errors == errors_before;
    }
    reset_all();
    // A command is offered in the first cycle after reset
    offer_ = true;
    offered_ = command;
    offered_.tag ^= 0x5a5a;
    size_t base = records.size();
    uint64_t start = cycle;
    while (records.size() == base || !records.back().completed) {
      tick();
      if (cycle - start > watchdog) {
        fail("watchdog: command offered after reset not completed");
        return false;
      }
    }
    return errors == errors_before;
  }

  // CLOCK
  void tick() {
    top_->clk_i = 0;
    drive_inputs();
    top_->eval();
    decide_bus_ready();
    top_->eval();
    sample();
    top_->clk_i = 1;
    top_->eval();
    cycle++;
    first_after_reset_ = false;
    advance();
  }

  // COMMANDS
  // Runs one command to completion and audits once the engine is idle again.
  bool exec(const Command& command, int* status_out = nullptr) {
    unsigned errors_before = errors;
    if (!wait_idle()) return false;
    if (audit_each_command && !audit()) return false;
    int gap = range(0, knobs.gap_max);
    for (int step = 0; step < gap; step++) tick();
    offer_ = true;
    offered_ = command;
    size_t before = records.size();
    uint64_t start = cycle;
    while (records.size() == before || !records.back().completed) {
      tick();
      if (cycle - start > watchdog) {
        fail("watchdog: %s not completed after %llu cycles", command.text().c_str(), (unsigned long long)watchdog);
        return false;
      }
    }
    if (status_out) *status_out = last_status_;
    return errors == errors_before;
  }

  bool wait_idle() {
    uint64_t start = cycle;
    while (!engine_idle()) {
      tick();
      if (cycle - start > watchdog) {
        fail("watchdog: engine not idle after %llu cycles", (unsigned long long)watchdog);
        return false;
      }
    }
    return true;
  }

  // Waits for the reclamation model to drain as well, so that every free has landed
  bool settle() {
    if (!wait_idle()) return false;
    while (!frees_.empty()) tick();
    return audit();
  }

  bool engine_idle() {
    bool previous_done = records.empty() || records.back().completed;
    return previous_done && top_->cmd_ready_o && !offer_;
  }

  int expected_status(const Command& command) const {
    if (command.malformed) return kMalformed;
    auto table = reference.find(command.table());
    bool present = table != reference.end() && table->second.count(RouteKey(command.length, command.prefix));
    if (command.op == 1) return present ? kReplaced : kInserted;
    return present ? kDeleted : kNotFound;
  }

  // AUDIT
  bool audit() {
    unsigned before = errors;
    TrieDecoder decoder(memory);
    for (int table : tables) {
      int family = table / 4096;
      int vrf = table % 4096;
      RouteSet decoded = decoder.decode(family, vrf);
      const RouteSet& expected = reference[table];
      int shown = 0;
      for (const auto& route : expected) {
        auto found = decoded.find(route.first);
        if (found == decoded.end()) {
          if (shown++ < 4) fail("table %s vrf %d: %s missing from memory", family ? "ipv6" : "ipv4", vrf, route_text(route.first.second, route.first.first, family).c_str());
        } else if (found->second != route.second) {
          if (shown++ < 4) fail("table %s vrf %d: %s has next hop %u, expected %u", family ? "ipv6" : "ipv4", vrf, route_text(route.first.second, route.first.first, family).c_str(), found->second, route.second);
        }
      }
      for (const auto& route : decoded) {
        if (!expected.count(route.first) && shown++ < 4) {
          fail("table %s vrf %d: %s nh %u in memory but not in the reference", family ? "ipv6" : "ipv4", vrf, route_text(route.first.second, route.first.first, family).c_str(), route.second);
        }
      }
    }
    for (int code = 1; code < 4; code++) most_nodes[code] = std::max(most_nodes[code], decoder.kinds[code]);
    deepest = std::max(deepest, decoder.deepest);
    for (size_t k = 0; k < decoder.errors.size() && k < 4; k++) fail("node format: %s", decoder.errors[k].c_str());
    if (errors != before) return false;

    // OWNERSHIP
    audit_stamp_++;
    if (stamp_.empty()) {
      for (int memory_index = 0; memory_index < AllocatorModel::kMemories; memory_index++) {
        stamp_.emplace_back(AllocatorModel::capacity(memory_index), 0);
      }
      pair_stamp_.assign(kResultEntries / 2, 0);
    }
    int64_t reachable[AllocatorModel::kMemories] = {};
    for (const Block& block : decoder.blocks) {
      for (uint32_t unit = block.addr; unit < block.addr + block.size; unit++) {
        int32_t owner = alloc.owner[block.memory][unit];
        if (owner <= 0) {
          fail("%s at %s %d unit %u lies in %s memory", block.what.c_str(), block.memory == kMemResultIndex ? "result" : "stage",
               block.memory == kMemResultIndex ? 0 : block.memory, unit, owner == 0 ? "free" : "freed (queued)");
          return false;
        }
        if (stamp_[block.memory][unit] == audit_stamp_) {
          fail("%s at memory %d unit %u overlaps another reachable block", block.what.c_str(), block.memory, unit);
          return false;
        }
        stamp_[block.memory][unit] = audit_stamp_;
        if (block.memory == kMemResultIndex) {
          if (pair_stamp_[unit / 2] != audit_stamp_) reachable[block.memory] += 2;
          pair_stamp_[unit / 2] = audit_stamp_;
        } else {
          reachable[block.memory]++;
        }
      }
    }
    for (int memory_index = 0; memory_index < AllocatorModel::kMemories; memory_index++) {
      if (reachable[memory_index] != alloc.live_units[memory_index]) {
        fail("%s %d: %lld units allocated and not freed, %lld reachable (leak)", memory_index == kMemResultIndex ? "result memory" : "stage",
             memory_index, (long long)alloc.live_units[memory_index], (long long)reachable[memory_index]);
        return false;
      }
    }

    // LOOKUPS
    if (audit_lookups) {
      for (int table : tables) {
        int family = table / 4096;
        int vrf = table % 4096;
        const RouteSet& expected = reference[table];
        std::vector<RouteKey> keys;
        for (const auto& route : expected) keys.push_back(route.first);
        for (int probe = 0; probe < lookups_per_table; probe++) {
          u128 key = u128(random64()) << 64 | random64();
          if (!keys.empty() && probe % 3 != 0) {
            const RouteKey& route = keys[range(0, int(keys.size()) - 1)];
            int keep = std::max(0, route.first - (probe % 2 ? 0 : range(0, 3)));
            key = (route.second & prefix_mask(keep)) | (key & ~prefix_mask(keep));
          }
          if (family == 0) key &= prefix_mask(32);
          LookupResult want = brute_force_lookup(expected, key);
          LookupResult got = decoder.lookup(family, vrf, key);
          if (!(want == got)) {
            fail("lookup %s vrf %d %s: memory gives status %d /%d nh %u, expected status %d /%d nh %u", family ? "ipv6" : "ipv4", vrf,
                 key_text(key, family).c_str(), got.status, got.length, got.next_hop, want.status, want.length, want.next_hop);
            return false;
          }
        }
      }
    }

    // FAILED COMMANDS
    if (!records.empty() && records.back().completed && last_status_ == kNoMemory) {
      for (int id : records.back().allocations) {
        const Allocation& block = alloc.allocations[id];
        if (alloc.owner[block.memory][block.addr] == id) {
          fail("no-memory command kept block at memory %d unit %u (%u units)", block.memory, block.addr, block.size);
          return false;
        }
      }
    }
    return errors == before;
  }

  LookupResult model_lookup(int family, int vrf, u128 key) {
    TrieDecoder decoder(memory);
    return decoder.lookup(family, vrf, key);
  }

  int last_status() const { return last_status_; }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vpys_lpm_upd_engine> top_;
  bool first_after_reset_ = false;
  uint32_t last_version_ = 0;
  int last_status_ = -1;

  // driver
  bool offer_ = false;
  Command offered_;

  // bus
  bool busy_[kTargets] = {};
  uint64_t stall_until_[kTargets] = {};
  bool rsp_pending_ = false;
  bool rsp_write_ = false;
  uint32_t rsp_data_[32] = {};
  bool req_held_ = false;
  uint32_t req_last_[layout::kReqWords] = {};
  int64_t last_write_cycle_ = -1;
  int64_t last_answer_cycle_ = -1;
  struct PendingAccess {
    uint32_t words[layout::kReqWords];
    int target;
    bool write;
    bool valid;
    int record;
    int write_index;
    uint64_t earliest;
  };
  std::deque<PendingAccess> accesses_;
  bool performing_ = false;
  int answer_record_ = -1;
  int answer_write_index_ = -1;
  bool commit_seen_ = false;
  int64_t last_commit_ = -1;

  // allocator
  bool alloc_busy_ = false;
  uint64_t alloc_due_ = 0;
  uint32_t alloc_answer_ = 0;
  bool alloc_held_ = false;
  uint32_t alloc_last_[layout::kAllocWords] = {};
  bool free_held_ = false;
  uint64_t free_last_ = 0;
  uint64_t idle_low_until_ = 0;
  struct PendingFree {
    int memory;
    uint32_t addr;
    uint32_t size;
    uint64_t due;
    bool immediate;
  };
  std::vector<PendingFree> frees_;

  // copier
  bool copy_busy_ = false;
  uint64_t copy_due_ = 0;
  bool copy_done_now_ = false;
  uint32_t copy_req_[layout::kCopyWords] = {};
  bool copy_held_ = false;
  uint32_t copy_last_[layout::kCopyWords] = {};

  // completions
  bool cpl_held_ = false;
  uint64_t cpl_hold_until_ = 0;
  uint64_t cpl_last_ = 0;

  // audit
  std::vector<std::vector<uint32_t>> stamp_;
  std::vector<uint32_t> pair_stamp_;
  uint32_t audit_stamp_ = 0;

  CommandRecord* current() { return records.empty() ? nullptr : &records.back(); }

  void quiet_inputs() {
    top_->cmd_valid_i = 0;
    top_->cpl_ready_i = 0;
    top_->bus_req_ready_i = 0;
    top_->bus_rsp_valid_i = 0;
    top_->alloc_ready_i = 0;
    top_->alloc_rsp_valid_i = 0;
    top_->free_ready_i = 0;
    top_->alloc_idle_i = 1;
    top_->copy_ready_i = 0;
    top_->copy_done_i = 0;
  }

  // INPUTS
  void drive_inputs() {
    // command
    uint32_t* cmd = top_->cmd_i.data();
    top_->cmd_valid_i = offer_;
    if (offer_) {
      for (int word = 0; word < 6; word++) cmd[word] = 0;
      set_bits(cmd, layout::kCmdTag, 16, offered_.tag);
      set_bits(cmd, layout::kCmdNextHop, 20, offered_.next_hop);
      set_bits(cmd, layout::kCmdLength, 8, offered_.length);
      set_wide(cmd, layout::kCmdPrefix, 128, offered_.prefix);
      set_bits(cmd, layout::kCmdVrf, 12, offered_.vrf);
      set_bits(cmd, layout::kCmdFamily, 1, offered_.family);
      set_bits(cmd, layout::kCmdOp, 4, offered_.op);
      set_bits(cmd, layout::kCmdMalformed, 1, offered_.malformed);
    } else {
      for (int word = 0; word < 6; word++) cmd[word] = uint32_t(random64());
    }

    if (uniform() < knobs.cpl_hold) cpl_hold_until_ = cycle + range(200, 3000);
    top_->cpl_ready_i = cycle >= cpl_hold_until_ && uniform() < knobs.cpl_ready;

    // bus answer
    uint32_t* rsp = top_->bus_rsp_i.data();
    if (performing_) {
      performing_ = false;
      perform_access(accesses_.front());
      accesses_.pop_front();
    }
    if (rsp_pending_) {
      top_->bus_rsp_valid_i = 1;
      for (int word = 0; word < layout::kRspWords; word++) rsp[word] = word < 32 ? rsp_data_[word] : 0;
      set_bits(rsp, layout::kRspWrite, 1, rsp_write_);
      set_bits(rsp, layout::kRspSrc, 2, 0);
      rsp_pending_ = false;
      if (rsp_write_) answer_write();
    } else if (uniform() < knobs.foreign_rsp) {
      top_->bus_rsp_valid_i = 1;
      for (int word = 0; word < layout::kRspWords; word++) rsp[word] = uint32_t(random64());
      set_bits(rsp, layout::kRspSrc, 2, range(1, 2));
    } else {
      top_->bus_rsp_valid_i = 0;
      for (int word = 0; word < layout::kRspWords; word++) rsp[word] = uint32_t(random64());
    }

    // allocator
    top_->alloc_ready_i = !alloc_busy_ && uniform() < knobs.alloc_ready;
    top_->alloc_rsp_valid_i = alloc_busy_ && cycle == alloc_due_;
    top_->alloc_rsp_i = top_->alloc_rsp_valid_i ? alloc_answer_ : uint32_t(random64()) & 0x7ffffff;
    top_->free_ready_i = uniform() < knobs.free_ready;
    top_->alloc_idle_i = !alloc_busy_ && frees_.empty() && cycle >= idle_low_until_;

    // copier
    copy_done_now_ = copy_busy_ && cycle == copy_due_;
    if (copy_done_now_) perform_copy();
    top_->copy_done_i = copy_done_now_;
    top_->copy_ready_i = !copy_busy_ && uniform() < knobs.copy_ready;

    // lookup load
    for (int target = 0; target < kTargets; target++) {
      busy_[target] = cycle < stall_until_[target] || uniform() < knobs.busy[target];
    }

    // The oldest taken access is performed once its wait is over and its memory is idle, and is
    // answered in the next cycle. Later accesses wait behind it, so answers keep the order taken.
    if (!accesses_.empty()) {
      const PendingAccess& access = accesses_.front();
      performing_ = cycle >= access.earliest && !busy_[access.target];
    }
    if (!knobs.stall_targets.empty() && uniform() < knobs.stall_start) {
      int target = knobs.stall_targets[range(0, int(knobs.stall_targets.size()) - 1)];
      stall_until_[target] = cycle + range(knobs.stall_min, knobs.stall_max);
    }
    if (poke) poke(*top_);
  }

  static int target_of(const uint32_t* request, bool& valid) {
    int mem = int(get_bits(request, layout::kReqMem, 2));
    int stage = int(get_bits(request, layout::kReqStage, 5));
    valid = true;
    if (mem == kMemBank) {
      if (stage >= kStages) valid = false;
      return stage % kStages;
    }
    if (mem == kMemRoot) return kTargetRoot;
    if (mem == kMemResult) return kTargetResult;
    valid = false;
    return kTargetRoot;
  }

  void decide_bus_ready() {
    bool valid;
    int target = target_of(top_->bus_req_o.data(), valid);
    int queued = 0;
    for (const PendingAccess& access : accesses_) queued += access.target == target;
    bool leaving = performing_ && queued == 1 && accesses_.front().target == target;
    top_->bus_req_ready_i = !busy_[target] && (queued == 0 || leaving);
  }

  // SAMPLE
  void sample() {
    CommandRecord* record = current();

    if (first_after_reset_ && top_->cmd_ready_o) fail("cmd_ready_o high in the first cycle after reset");
    if (record && !record->completed) {
      if (top_->cmd_ready_o) fail("cmd_ready_o high while a command is in progress");
      if (!top_->busy_o) fail("busy_o low while a command is in progress");
    }

    // version and commit
    uint32_t version = top_->version_o;
    if (version != last_version_) {
      if (version != last_version_ + 1) fail("version_o jumped from %u to %u", last_version_, version);
      if (last_answer_cycle_ != int64_t(cycle) - 1) fail("version_o incremented without a write answer in the cycle before");
      if (!commit_seen_) fail("version_o incremented without commit_o in the cycle before");
      register_commit(int64_t(cycle) - 1);
    } else if (commit_seen_) {
      fail("commit_o pulsed but version_o did not increment in the next cycle");
    }
    last_version_ = version;
    commit_seen_ = top_->commit_o;
    if (top_->stall_o) stall_cycles++;
    if (top_->error_o) {
      error_pulses++;
      if (!error_expected) fail("error_o raised with no fault provoked");
    }

    // command
    if (top_->cmd_valid_i && top_->cmd_ready_o) {
      if (record && !record->completed) fail("command taken before the previous one completed");
      CommandRecord next;
      next.command = offered_;
      next.index = int(records.size());
      next.taken = cycle;
      next.expected = expect_override >= 0 ? expect_override : expected_status(offered_);
      records.push_back(next);
      if (trace) std::printf("%llu command %d: %s\n", (unsigned long long)cycle, next.index, offered_.text().c_str());
      tables.insert(offered_.table());
      offer_ = false;
      record = current();
    }

    // bus request
    uint32_t* request = top_->bus_req_o.data();
    if (req_held_ && !top_->bus_req_valid_o) fail("bus request withdrawn before it was taken");
    if (req_held_ && top_->bus_req_valid_o && !std::equal(request, request + layout::kReqWords, req_last_)) {
      fail("bus request changed before it was taken");
    }
    req_held_ = top_->bus_req_valid_o && !top_->bus_req_ready_i;
    std::copy(request, request + layout::kReqWords, req_last_);
    if (top_->bus_req_valid_o && top_->bus_req_ready_i) take_bus_request(request, record);
    if (top_->commit_o && last_answer_cycle_ != int64_t(cycle)) fail("commit_o pulsed without a write answer in the same cycle");

    // allocation
    const uint32_t* alloc_request = top_->alloc_req_o.data();
    if (alloc_held_ && (!top_->alloc_valid_o || !std::equal(alloc_request, alloc_request + layout::kAllocWords, alloc_last_))) {
      fail("allocation request changed before it was taken");
    }
    alloc_held_ = top_->alloc_valid_o && !top_->alloc_ready_i;
    std::copy(alloc_request, alloc_request + layout::kAllocWords, alloc_last_);
    if (top_->alloc_valid_o && top_->alloc_ready_i) take_allocation(alloc_request, record);
    if (top_->alloc_rsp_valid_i) alloc_busy_ = false;
    if (record && top_->alloc_idle_i && (record->retry_pending || record->shrink_wait_pending)) record->idle_since_refusal = true;

    // free
    uint64_t free_request = top_->free_req_o;
    if (free_held_ && (!top_->free_valid_o || free_request != free_last_)) fail("free request changed before it was taken");
    free_held_ = top_->free_valid_o && !top_->free_ready_i;
    free_last_ = free_request;
    if (top_->free_valid_o && top_->free_ready_i) take_free(free_request, record);

    // copy
    uint32_t* copy = top_->copy_req_o.data();
    if (copy_held_ && (!top_->copy_valid_o || !std::equal(copy, copy + layout::kCopyWords, copy_last_))) {
      fail("copy request changed before it was taken");
    }
    copy_held_ = top_->copy_valid_o && !top_->copy_ready_i;
    std::copy(copy, copy + layout::kCopyWords, copy_last_);
    if (copy_done_now_) {
      copy_busy_ = false;
      if (record && !record->copies.empty()) record->copies.back().done = int64_t(cycle);
    }
    if (top_->copy_valid_o && top_->copy_ready_i) take_copy(copy, record);

    // completion
    uint64_t completion = top_->cpl_o;
    if (cpl_held_ && (!top_->cpl_valid_o || completion != cpl_last_)) fail("completion changed before it was taken");
    cpl_held_ = top_->cpl_valid_o && !top_->cpl_ready_i;
    cpl_last_ = completion;
    bool completion_taken = top_->cpl_valid_o && top_->cpl_ready_i;
    if (completion_taken != bool(top_->cpl_event_o)) fail("cpl_event_o is %d while a completion is %staken", top_->cpl_event_o, completion_taken ? "" : "not ");
    if (completion_taken) complete(completion, record, version);
  }

  void register_commit(int64_t commit_cycle) {
    CommandRecord* record = current();
    if (!record || record->completed) {
      fail("commit with no command in progress");
      return;
    }
    // The commit is the answer of the anchor write, and the anchor write is the last write taken
    if (record->writes.empty() || record->writes.back().answered != commit_cycle) {
      fail("commit in cycle %lld is not the answer of the last write taken", (long long)commit_cycle);
      return;
    }
    int64_t anchor_taken = int64_t(record->writes.back().cycle);
    if (last_commit_ >= 0 && anchor_taken - last_commit_ < kLookupLatency) {
      fail("commit write taken %lld cycles after the previous commit, at least %d required", (long long)(anchor_taken - last_commit_), kLookupLatency);
    }
    last_commit_ = commit_cycle;
    record->commits++;
    record->commit = commit_cycle;
    record->anchor_target = record->writes.back().target;
    record->anchor_row = record->writes.back().row;
    if (record->commits > 1) fail("second commit in one command");
    for (size_t k = 0; k + 1 < record->writes.size(); k++) {
      const WriteRecord& write = record->writes[k];
      if (!write.fresh) fail("build write to target %d row %u (cycle %llu) outside the blocks taken for this command", write.target, write.row, (unsigned long long)write.cycle);
      if (write.answered < 0 || write.answered >= anchor_taken) fail("commit write taken in cycle %lld before the build write taken in cycle %llu was answered", (long long)anchor_taken, (unsigned long long)write.cycle);
    }
    for (const CopyRecord& copy : record->copies) {
      if (copy.done < 0 || copy.done > anchor_taken) fail("commit write taken before the copy taken in cycle %llu was done", (unsigned long long)copy.taken);
    }
  }

  bool take_bus_request(const uint32_t* request, CommandRecord* record) {
    bool valid;
    int target = target_of(request, valid);
    int mem = int(get_bits(request, layout::kReqMem, 2));
    bool write = get_bits(request, layout::kReqWrite, 1);
    uint32_t row = uint32_t(get_bits(request, layout::kReqRow, 16));
    uint32_t mask = uint32_t(get_bits(request, layout::kReqMask, 16));
    if (get_bits(request, layout::kReqSrc, 2) != 0) fail("bus request with source %d", int(get_bits(request, layout::kReqSrc, 2)));
    if (!valid) {
      fail("bus request to mem %d stage %d", mem, int(get_bits(request, layout::kReqStage, 5)));
      return write;
    }
    if (!record || record->completed) fail("bus %s with no command in progress", write ? "write" : "read");
    int owner_memory = target < kStages ? target : kMemResultIndex;
    bool fresh = true;
    int current_index = record ? record->index : -1;
    auto fresh_unit = [&](uint32_t unit) {
      int32_t owner = alloc.owner[owner_memory][unit];
      return owner > 0 && alloc.allocations[owner].command == current_index;
    };

    bool in_range = true;
    if (target < kStages) {
      in_range = row < uint32_t(kBankRows);
      if (!in_range) fail("bank request to row %u", row);
      if (in_range && write) {
        if ((mask & 0xffff) == 0) fail("bank write with an empty mask");
        for (int column = 0; column < 16; column++) {
          if (mask >> column & 1) fresh &= fresh_unit(row * 16 + column);
        }
      }
    } else if (target == kTargetRoot) {
      in_range = row < uint32_t(kRootEntries);
      if (!in_range) fail("root request to index %u", row);
      if (in_range && write) {
        fresh = false;
        if (record && int(row) != record->command.table()) fail("root write to entry %u, command table is %d", row, record->command.table());
      }
      if (in_range && !write && record && (record->refusals || record->shrink_refusals)) record->root_read_since_refusal = true;
    } else {
      in_range = row < uint32_t(kResultRows);
      if (!in_range) fail("result request to row %u", row);
      if (in_range && write) {
        if ((mask & 0xff) == 0) fail("result write with an empty lane mask");
        for (int lane = 0; lane < 8; lane++) {
          if (mask >> lane & 1) fresh &= fresh_unit(row * 8 + lane);
        }
      }
    }
    if (trace) {
      std::printf("%llu bus %s target %d row %u mask %04x\n", (unsigned long long)cycle, write ? "write" : "read", target, row, mask);
    }

    PendingAccess access;
    std::copy(request, request + layout::kReqWords, access.words);
    access.target = target;
    access.write = write;
    access.valid = in_range;
    access.record = record ? record->index : -1;
    access.write_index = -1;
    access.earliest = cycle + 1 + uint64_t(range(0, knobs.perform_wait_max));
    if (write) {
      last_write_cycle_ = int64_t(cycle);
      if (record) {
        if (record->commit >= 0 && restore_step(*record)) {
          const CopyRecord& copy = record->copies[record->restore_copy];
          if (record->restore_write >= 0) fail("second bus write after the commit of a delete that used the reserve");
          if (target != record->anchor_target || row != record->anchor_row) {
            fail("restore write to target %d row %u, the anchor is target %d row %u", target, row, record->anchor_target, record->anchor_row);
          }
          if (copy.done < 0) fail("restore write before the copy back was done");
          record->restore_write = int(record->writes.size());
        } else if (record->commit >= 0) {
          fail("bus write to target %d row %u after the commit", target, row);
        }
        access.write_index = int(record->writes.size());
        record->writes.push_back({cycle, target, row, fresh});
      }
    }
    accesses_.push_back(access);
    return write;
  }

  // Memory effect of a taken access, in the cycle it is performed
  void perform_access(const PendingAccess& access) {
    rsp_pending_ = true;
    rsp_write_ = access.write;
    answer_record_ = access.record;
    answer_write_index_ = access.write_index;
    for (int word = 0; word < 32; word++) rsp_data_[word] = 0;
    if (!access.valid) return;
    const uint32_t* data = access.words;
    int target = access.target;
    uint32_t row = uint32_t(get_bits(data, layout::kReqRow, 16));
    uint32_t mask = uint32_t(get_bits(data, layout::kReqMask, 16));
    if (target < kStages) {
      for (int column = 0; column < 16; column++) {
        uint32_t unit = row * 16 + column;
        if (access.write) {
          if (mask >> column & 1) memory.bank[target][unit] = get_bits(data, layout::kReqData + 64 * column, 64);
        } else {
          rsp_data_[2 * column] = uint32_t(memory.bank[target][unit]);
          rsp_data_[2 * column + 1] = uint32_t(memory.bank[target][unit] >> 32);
        }
      }
    } else if (target == kTargetRoot) {
      if (access.write) {
        memory.root[row] = get_wide(data, layout::kReqData, 65);
        memory.root_valid[row] = 1;
      } else {
        set_wide(rsp_data_, 0, 65, memory.root_read(row));
      }
    } else {
      for (int lane = 0; lane < 8; lane++) {
        uint32_t entry = row * 8 + lane;
        if (access.write) {
          if (mask >> lane & 1) memory.result[entry] = uint32_t(get_bits(data, layout::kReqData + 20 * lane, 20));
        } else {
          set_bits(rsp_data_, 20 * lane, 20, memory.result[entry]);
        }
      }
    }
  }

  void answer_write() {
    last_answer_cycle_ = int64_t(cycle);
    if (answer_record_ < 0 || answer_record_ >= int(records.size()) || answer_write_index_ < 0) return;
    CommandRecord& owner = records[answer_record_];
    if (answer_write_index_ < int(owner.writes.size())) owner.writes[answer_write_index_].answered = int64_t(cycle);
  }

  void take_allocation(const uint32_t* request, CommandRecord* record) {
    // The allocator answers only once every free it has taken has reached its lists, so a block
    // given back at once counts for the next request
    for (PendingFree& free : frees_) {
      if (free.immediate) free.due = 0;
    }
    advance();
    int mem = int(get_bits(request, layout::kAllocMem, 2));
    int low = int(get_bits(request, layout::kAllocLow, 5));
    int high = int(get_bits(request, layout::kAllocHigh, 5));
    int policy = int(get_bits(request, layout::kAllocPolicy, 2));
    uint32_t size = uint32_t(get_bits(request, layout::kAllocSize, 16));
    bool reserve_ok = get_bits(request, layout::kAllocReserve, 1);
    Placement place;
    place.stage_lo = low;
    place.stage_hi = high;
    place.stage_pref = int(get_bits(request, layout::kAllocPref, 5));
    place.mask = uint32_t(get_bits(request, layout::kAllocMask, kStages));
    place.policy = policy;
    place.resv = uint32_t(get_bits(request, layout::kAllocResv, 11));
    place.covered = get_bits(request, layout::kAllocCovered, 1);
    if (mem == kMemBank && place.stage_pref > high + 1) fail("allocation request prefers stage %d beyond stages %d to %d", place.stage_pref, low, high);
    if (mem == kMemBank && policy > kPlaceRoom) fail("allocation request with policy %d", policy);
    if (mem == kMemResult && (place.resv || place.mask)) fail("result allocation with a reservation or a bank mask");
    if (place.resv && place.resv != size && place.resv != kRootListResv) fail("allocation of %u units reserves %u", size, place.resv);
    requests.push_back({record ? record->index : -1, mem, place, size});
    bool shrink = record && record->command.op == 2 && !reserve_ok;
    if (alloc_busy_) fail("second allocation request while one is outstanding");
    if (!record || record->completed) fail("allocation request with no command in progress");
    if (record && record->commit >= 0) fail("allocation request after the commit");
    if (record && record->shrink_refusals && !record->root_read_since_refusal) {
      fail("allocation after a refused collapse without walking again from the root entry");
    }
    if (record && record->shrink_wait_pending) {
      record->shrink_wait_pending = false;
      if (!record->idle_since_refusal) fail("collapse tried again before alloc_idle_i was seen high");
    }
    bool again = false;
    if (record && record->again_pending) {
      record->again_pending = false;
      again = !record->idle_since_refusal || !record->root_read_since_refusal;
      if (!again) record->again_floor = -1;
    }
    if (again) {
      record->retry_pending = false;
      record->move_pending = false;
      record->refusals--;
      record->refuse_persist = record->again_persist_before;
      for (int id : record->allocations) {
        const Allocation& block = alloc.allocations[id];
        if (alloc.owner[block.memory][block.addr] == id) fail("move started again while block at memory %d unit %u was still held", block.memory, block.addr);
      }
    }
    bool move = false;
    bool fallback = false;
    if (record && record->move_pending) {
      record->move_pending = false;
      // A conversion refused at its parent's list array moves the group from its bitmap array, which
      // has another size
      move = mem == kMemBank && low < high && low <= record->move_stage && record->move_stage <= high &&
             (size == record->move_size || (!again && !record->move_unadmitted && policy == kPlaceRoom));
      // The bitmap node of a level-0 conversion is asked for early placement when the list's bank refuses it
      fallback = move && record->fallback_pending;
    }
    if (record) record->fallback_pending = false;
    bool own = record && record->own_pending && mem == kMemBank && low == high && low == record->own_stage && place.covered;
    if (record) record->own_pending = false;
    if (own) {
      record->retry_pending = false;
    } else if (fallback) {
      record->retry_pending = false;
      record->fallbacks++;
      if (policy != kPlaceEarly || low != 0 || place.covered) fail("level-0 conversion asks again over stages %d to %d, policy %d", low, high, policy);
    } else if (move) {
      record->retry_pending = false;
      if (!((place.mask >> record->move_stage) & 1)) fail("group moves over stages %d to %d with its old bank %d left in", low, high, record->move_stage);
      if (policy != kPlaceRoom) fail("group moves with policy %d", policy);
    } else if (record && record->retry_pending) {
      record->retry_pending = false;
      record->moved_stage = -1;
      if (!record->idle_since_refusal) fail("allocation retried before alloc_idle_i was seen high");
      if (!record->root_read_since_refusal) fail("allocation after a refusal without walking again from the root entry");
      for (int id : record->allocations) {
        const Allocation& block = alloc.allocations[id];
        if (alloc.owner[block.memory][block.addr] == id) fail("retry started while block at memory %d unit %u was still held", block.memory, block.addr);
      }
    }
    bool ok = true;
    if (size == 0) {
      fail("allocation request of size zero");
      ok = false;
    }
    if (mem == kMemBank && (low > high || high >= kStages)) {
      fail("allocation request for stages %d to %d", low, high);
      ok = false;
    }
    if (mem != kMemBank && mem != kMemResult) {
      fail("allocation request for mem %d", mem);
      ok = false;
    }
    int count = record ? ++record->allocation_requests : 0;
    bool refuse = knobs.refuse_all;
    if (record && record->index == knobs.refuse_command && count == knobs.refuse_at) {
      refuse = true;
      record->refuse_persist = knobs.refuse_persist;
    }
    if (record && record->refusals + record->shrink_refusals == 0 && uniform() < knobs.refuse_random) {
      refuse = true;
      record->refuse_persist = uniform() < 0.5;
    }
    if (record && record->refusals + record->shrink_refusals > 0 && record->refuse_persist) refuse = true;
    // A full bank sets refuse_persist, which must not decide the move to another bank
    if (move) refuse = knobs.refuse_all || (record->move_persist_before && record->refusals > 0);
    if (own) refuse = knobs.refuse_all || (record->own_persist_before && record->refusals > 1);
    uint32_t answer = 0;
    bool admitted = true;
    if (ok && !refuse) {
      int stage = 0;
      uint32_t addr = 0;
      int memory_index;
      uint32_t units = size;
      if (mem == kMemResult) {
        units = (size + 1) & ~1u;
        memory_index = kMemResultIndex;
        ok = alloc.find(memory_index, units, addr);
      } else {
        ok = alloc.choose(place, units, stage, addr, admitted);
        memory_index = stage;
      }
      if (ok) {
        uint32_t align = AllocatorModel::block_size(units);
        if (addr % align || (mem == kMemBank && (stage < low || stage > high))) fail("allocator model broke its own rules");
        int id = alloc.take(memory_index, addr, units, record ? record->index : -1, mem == kMemBank ? place.resv : 0);
        if (record) record->allocations.push_back(id);
        set_bits(&answer, layout::kGrantOk, 1, 1);
        set_bits(&answer, layout::kGrantAdmitted, 1, admitted || knobs.admit_all);
        requests.back().stage = stage;
        requests.back().admitted = admitted || knobs.admit_all;
        if (knobs.reserve_grants && reserve_ok && record && record->command.op == 2) {
          set_bits(&answer, layout::kGrantReserve, 1, 1);
          record->reserve_allocation = id;
        }
        set_bits(&answer, layout::kGrantStage, 5, mem == kMemResult ? 0 : stage);
        set_bits(&answer, layout::kGrantAddr, 19, addr);
      }
    } else {
      ok = false;
    }
    if (!ok && record && shrink) {
      if (!refuse) record->refuse_persist = true;
      record->shrink_refusals++;
      record->root_read_since_refusal = false;
      record->shrink_wait_pending = record->shrink_refusals == 1;
      record->idle_since_refusal = false;
    } else if (!ok && record) {
      bool persist_before = record->refuse_persist;
      if (!refuse) record->refuse_persist = true;
      record->refusals++;
      record->retry_pending = true;
      record->root_read_since_refusal = false;
      record->idle_since_refusal = false;
      if (move && record->move_unadmitted) {
        record->own_pending = true;
        record->own_stage = record->move_stage;
        record->own_persist_before = persist_before;
      }
      if (!move && record->command.op == 1 && mem == kMemBank && low == high) {
        record->move_pending = true;
        record->move_stage = low;
        record->move_size = size;
        record->move_persist_before = persist_before;
        record->fallback_pending = place.covered && place.resv == 0;
      }
    }
    bool exact_copy = record && record->command.op == 1 && mem == kMemBank && low == high && !place.covered;
    if (ok && !admitted && !knobs.admit_all && exact_copy && !move) {
      // A copy that its bank does not admit is given back and its group moves
      record->move_pending = true;
      record->move_unadmitted = true;
      record->move_stage = low;
      record->move_size = size;
      record->move_persist_before = record->refuse_persist;
    }
    if (ok && own) {
      record->refusals--;
      record->refuse_persist = record->own_persist_before;
    }
    if (ok && move && !record->move_unadmitted) {
      // The move took the place of the refusal before it
      record->refusals--;
      record->refuse_persist = record->move_persist_before;
    }
    if (move) record->move_unadmitted = false;
    if (ok && mem == kMemBank && low < high && record && record->again_floor >= 0 && size == record->moved_size) {
      // The request that places the moving group after a restart leaves out the bank that refused it
      if (!((place.mask >> (record->again_floor - 1)) & 1) && !record->again_shared) {
        fail("group moved again over stages %d to %d with mask %05x, without its last bank %d", low, high, place.mask, record->again_floor - 1);
      }
      record->again_floor = -1;
      record->moved_stage = int(get_bits(&answer, layout::kGrantStage, 5));
      record->placed.push_back(record->allocations.back());
    } else if (ok && move && !fallback) {
      record->moved_stage = int(get_bits(&answer, layout::kGrantStage, 5));
      record->moved_size = size;
      record->placed.push_back(record->allocations.back());
    }
    if (!ok && record && !shrink && record->moved_stage >= 0 && record->command.op == 1 && mem == kMemBank && low == high &&
        low == record->moved_stage) {
      record->again_pending = true;
      record->again_persist_before = record->move_persist_before;
      record->again_floor = low + 1;
      int held = 0;
      for (int id : record->placed) {
        const Allocation& block = alloc.allocations[id];
        if (block.memory == low && alloc.owner[block.memory][block.addr] == id) held++;
      }
      record->again_shared = held >= 2;
      record->move_pending = false;
    }
    if (trace) {
      std::printf("%llu alloc mem %d stages %d-%d policy %d size %u -> %s stage %u addr %u\n", (unsigned long long)cycle, mem, low, high, policy, size,
                  ok ? "ok" : "refused", unsigned(get_bits(&answer, layout::kGrantStage, 5)), unsigned(get_bits(&answer, layout::kGrantAddr, 19)));
    }
    alloc_busy_ = true;
    alloc_due_ = cycle + range(knobs.alloc_delay_min, knobs.alloc_delay_max);
    alloc_answer_ = answer;
    idle_low_until_ = alloc_due_ + range(0, knobs.idle_low_max);
    // Hold idle low for longer after a refusal, so that a retry that does not wait shows up
    if (!ok) idle_low_until_ += range(0, 300);
  }

  void take_free(uint64_t request, CommandRecord* record) {
    int mem = int((request >> layout::kFreeMem) & 3);
    int stage = int((request >> layout::kFreeStage) & 31);
    uint32_t addr = uint32_t((request >> layout::kFreeAddr) & 0x7ffff);
    uint32_t size = uint32_t((request >> layout::kFreeSize) & 0xffff);
    uint32_t resv = uint32_t((request >> layout::kFreeResv) & 0x7ff);
    bool deferred = (request >> layout::kFreeDeferred) & 1;
    if (trace) {
      std::printf("%llu free mem %d stage %d addr %u size %u resv %u deferred %d\n", (unsigned long long)cycle, mem, stage, addr, size, resv,
                  int(deferred));
    }
    frees.push_back({record ? record->index : -1, mem, stage, addr, size, resv, deferred});
    if (size == 0 || mem == kMemRoot) return;
    int memory_index = mem == kMemResult ? kMemResultIndex : stage;
    if (mem == kMemBank && stage >= kStages) {
      fail("free in stage %d", stage);
      return;
    }
    if (mem == kMemResult) {
      if (addr & 1) fail("result free at odd entry %u", addr);
      size = (size + 1) & ~1u;
    }
    if (addr + size > AllocatorModel::capacity(memory_index)) {
      fail("free past the end of memory %d: unit %u size %u", memory_index, addr, size);
      return;
    }
    int current_index = record ? record->index : -1;
    for (uint32_t unit = addr; unit < addr + size; unit++) {
      int32_t owner = alloc.owner[memory_index][unit];
      if (owner <= 0) {
        fail("%s free of memory %d units %u to %u: unit %u is %s", deferred ? "deferred" : "immediate", memory_index, addr, addr + size - 1, unit,
             owner == 0 ? "not allocated" : "already freed");
        return;
      }
      const Allocation& block = alloc.allocations[owner];
      if (deferred && block.command == current_index && !(record && owner == record->reserve_allocation)) {
        fail("deferred free of memory %d unit %u taken by this command", memory_index, unit);
        return;
      }
      if (deferred && record && owner == record->reserve_allocation) {
        bool written = record->restore_write >= 0 && record->writes[record->restore_write].answered >= 0;
        if (!written) fail("reserve block at memory %d unit %u freed before the anchor was restored", memory_index, unit);
        record->reserve_freed = true;
      }
      if (!deferred && block.command != current_index) {
        fail("immediate free of memory %d unit %u, a block published by command %d", memory_index, unit, block.command);
        return;
      }
    }
    if (deferred && (!record || record->commit < 0)) fail("deferred free of memory %d unit %u before the commit", memory_index, addr);
    if (!deferred && record && record->commit >= 0) fail("immediate free of memory %d unit %u after the commit", memory_index, addr);
    // A free returns the share of its allocation's reservation that its units held
    if (mem == kMemBank) {
      const Allocation& block = alloc.allocations[alloc.owner[memory_index][addr]];
      uint64_t share = uint64_t(block.resv) * size / block.size;
      if (resv != share) {
        fail("free of stage %d units %u to %u carries reservation %u, its allocation of %u units reserved %u", stage, addr, addr + size - 1, resv,
             block.size, block.resv);
      }
      if (alloc.reserved[memory_index] < int64_t(resv)) fail("stage %d reservation would go negative", stage);
    } else if (resv) {
      fail("result memory free carries reservation %u", resv);
    }
    alloc.queue(memory_index, addr, size, mem == kMemBank ? resv : 0);
    uint64_t due = deferred ? cycle + kLookupLatency + 1 + range(0, 30) : cycle + range(1, 10);
    frees_.push_back({memory_index, addr, size, due, !deferred});
  }

  // The restore of a delete that used the reserve starts with its copy back
  static bool restore_step(const CommandRecord& record) { return record.reserve_allocation >= 0 && record.restore_copy >= 0; }

  void take_copy(const uint32_t* request, CommandRecord* record) {
    std::copy(request, request + layout::kCopyWords, copy_req_);
    int mem = int(get_bits(request, layout::kCopyMem, 2));
    int stage = int(get_bits(request, layout::kCopyStage, 5));
    int source_stage = int(get_bits(request, layout::kCopySrcStage, 5));
    uint32_t source = uint32_t(get_bits(request, layout::kCopySrc, 19));
    uint32_t destination = uint32_t(get_bits(request, layout::kCopyDst, 19));
    uint32_t count = uint32_t(get_bits(request, layout::kCopyCount, 9));
    uint32_t element = uint32_t(get_bits(request, layout::kCopyElem, 5));
    int edit = int(get_bits(request, layout::kCopyEdit, 2));
    uint32_t edit_index = uint32_t(get_bits(request, layout::kCopyEditIndex, 9));
    if (trace) {
      std::printf("%llu copy mem %d stage %d from %d src %u dst %u count %u elem %u edit %d at %u\n", (unsigned long long)cycle, mem, stage, source_stage,
                  source, destination,
                  count, element, edit, edit_index);
    }
    copy_busy_ = true;
    copy_due_ = cycle + (uniform() < knobs.copy_slow ? range(100, 400) : range(1, knobs.copy_delay_max));
    if (!record || record->completed) fail("copy request with no command in progress");
    bool restore = false;
    if (record) {
      restore = record->commit >= 0 && record->reserve_allocation >= 0 && record->restore_copy < 0;
      if (restore) {
        const Allocation& block = alloc.allocations[record->reserve_allocation];
        if (source != block.addr || edit != kEditNone) fail("copy back from %u with edit %d, the reserve block is at %u", source, edit, block.addr);
        if (int64_t(cycle) - record->commit < kLookupLatency) {
          fail("copy back %lld cycles after the commit, before every lookup left the old array", (long long)(int64_t(cycle) - record->commit));
        }
        record->restore_copy = int(record->copies.size());
      } else if (record->commit >= 0) {
        fail("copy request after the commit");
      }
      record->copies.push_back({cycle});
    }
    bad_copy_ = true;
    if (mem == kMemBank) {
      if (stage >= kStages || source_stage >= kStages || (element != 1 && element != 4 && element != 16)) {
        fail("copy from stage %d to stage %d with element size %u", source_stage, stage, element);
        return;
      }
    } else if (mem == kMemResult) {
      element = 1;
    } else {
      fail("copy in mem %d", mem);
      return;
    }
    if (edit == 3 || (edit == kEditInsert && edit_index > count) || (edit == kEditRemove && edit_index >= count)) {
      fail("copy edit %d at %u of %u elements", edit, edit_index, count);
      return;
    }
    uint32_t out = count + (edit == kEditInsert) - (edit == kEditRemove);
    if (knobs.copy_cost) {
      // A read and a write per destination row after a start-up of three cycles, stretched by the lookup load
      uint32_t row_units = mem == kMemResult ? 8 : 16;
      uint32_t rows = (out * element + row_units - 1) / row_units;
      double load = knobs.busy[mem == kMemResult ? kTargetResult : stage];
      copy_due_ = cycle + 1 + uint64_t((3 + 2 * rows) / (1.0 - load));
    }
    int memory_index = mem == kMemResult ? kMemResultIndex : stage;
    int source_index = mem == kMemResult ? kMemResultIndex : source_stage;
    uint32_t limit = AllocatorModel::capacity(memory_index);
    if (source % element || destination % element || source + count * element > limit || destination + out * element > limit) {
      fail("copy from %u to %u of %u elements of %u units is misaligned or out of range", source, destination, count, element);
      return;
    }
    if (source_index == memory_index && source < destination + out * element && destination < source + count * element)
      fail("copy source and destination overlap");
    int current_index = record ? record->index : -1;
    for (uint32_t unit = source; unit < source + count * element; unit++) {
      if (alloc.owner[source_index][unit] <= 0) {
        fail("copy source at memory %d unit %u is not allocated", source_index, unit);
        return;
      }
    }
    for (uint32_t unit = destination; unit < destination + out * element; unit++) {
      int32_t owner = alloc.owner[memory_index][unit];
      if (restore && (owner <= 0 || alloc.allocations[owner].command == current_index)) {
        fail("copy back into memory %d unit %u, which is not a live block of an earlier command", memory_index, unit);
        return;
      }
      if (!restore && (owner <= 0 || alloc.allocations[owner].command != current_index)) {
        fail("copy destination at memory %d unit %u is not a block taken for this command", memory_index, unit);
        return;
      }
    }
    bad_copy_ = false;
  }
  bool bad_copy_ = false;

  void perform_copy() {
    if (bad_copy_) return;
    const uint32_t* request = copy_req_;
    int mem = int(get_bits(request, layout::kCopyMem, 2));
    int stage = int(get_bits(request, layout::kCopyStage, 5));
    int source_stage = int(get_bits(request, layout::kCopySrcStage, 5));
    uint32_t source = uint32_t(get_bits(request, layout::kCopySrc, 19));
    uint32_t destination = uint32_t(get_bits(request, layout::kCopyDst, 19));
    uint32_t count = uint32_t(get_bits(request, layout::kCopyCount, 9));
    uint32_t element = mem == kMemResult ? 1 : uint32_t(get_bits(request, layout::kCopyElem, 5));
    int edit = int(get_bits(request, layout::kCopyEdit, 2));
    uint32_t edit_index = uint32_t(get_bits(request, layout::kCopyEditIndex, 9));
    std::vector<std::vector<uint64_t>> elements;
    for (uint32_t k = 0; k < count; k++) {
      std::vector<uint64_t> value(element);
      for (uint32_t unit = 0; unit < element; unit++) {
        uint32_t at = source + k * element + unit;
        value[unit] = mem == kMemResult ? memory.result[at] : memory.bank[source_stage][at];
      }
      elements.push_back(value);
    }
    if (edit == kEditInsert) {
      std::vector<uint64_t> value(element);
      for (uint32_t unit = 0; unit < element; unit++) {
        value[unit] = mem == kMemResult ? get_bits(request, layout::kCopyData, 20) : get_bits(request, layout::kCopyData + 64 * unit, 64);
      }
      elements.insert(elements.begin() + edit_index, value);
    } else if (edit == kEditRemove) {
      elements.erase(elements.begin() + edit_index);
    }
    for (uint32_t k = 0; k < elements.size(); k++) {
      for (uint32_t unit = 0; unit < element; unit++) {
        uint32_t at = destination + k * element + unit;
        if (mem == kMemResult) {
          memory.result[at] = uint32_t(elements[k][unit]);
        } else {
          memory.bank[stage][at] = elements[k][unit];
        }
      }
    }
  }

  void complete(uint64_t completion, CommandRecord* record, uint32_t version) {
    int status = int((completion >> layout::kCplStatus) & 7);
    uint32_t tag = uint32_t(completion & 0xffff);
    uint32_t reported = uint32_t(completion >> layout::kCplVersion);
    last_status_ = status;
    if (!record || record->completed) {
      fail("completion with no command in progress");
      return;
    }
    record->completed = true;
    record->completed_cycle = cycle;
    const Command& command = record->command;
    if ((completion >> layout::kCplSpare) & 0x1fff) fail("completion spare bits set");
    if (tag != command.tag) fail("completion tag %u, expected %u", tag, command.tag);

    int expected = record->expected;
    bool refused_twice = record->refusals >= 2;
    if (record->refusals && (knobs.refuse_all || record->refuse_persist || refused_twice)) expected = kNoMemory;
    if (status != expected) {
      fail("status %s, expected %s (%d allocation requests, %d refused)", status_name(status), status_name(expected), record->allocation_requests, record->refusals);
    }
    if (status == kNoMemory && record->refusals < 2) fail("no-memory after %d refused allocation(s), the retry was skipped", record->refusals);

    bool commits = expected == kInserted || expected == kReplaced || expected == kDeleted;
    if (commits) expected_version++;
    if (reported != expected_version) fail("completion version %u, expected %u", reported, expected_version);
    if (version != expected_version) fail("version_o %u at completion, expected %u", version, expected_version);
    if (commits && record->commits != 1) fail("%d commits for a command that changes the table", record->commits);
    if (record->reserve_allocation >= 0 && record->commit >= 0) {
      const Allocation& block = alloc.allocations[record->reserve_allocation];
      if (record->restore_write < 0 || !record->reserve_freed) {
        fail("delete that used the reserve completed with restore write %d and reserve block freed %d", record->restore_write >= 0, record->reserve_freed);
      } else if (alloc.owner[block.memory][block.addr] != 0) {
        fail("delete that used the reserve completed before its reserve block was back on the free lists");
      }
      restores++;
    }
    if (!commits) {
      if (record->commits) fail("%s command committed", status_name(expected));
      if (!record->writes.empty()) fail("%s command made %zu bus writes", status_name(expected), record->writes.size());
      if (!record->copies.empty()) fail("%s command requested %zu copies", status_name(expected), record->copies.size());
    }

    // reference update
    RouteSet& table = reference[command.table()];
    RouteKey key(command.length, command.prefix);
    if (expected == kInserted || expected == kReplaced) table[key] = command.next_hop;
    if (expected == kDeleted) table.erase(key);
  }

  // AFTER THE EDGE
  void advance() {
    for (size_t k = 0; k < frees_.size();) {
      if (frees_[k].due <= cycle) {
        PendingFree& free = frees_[k];
        // Freed blocks are scribbled, as the real allocator writes its links there.
        for (uint32_t unit = free.addr; unit < free.addr + free.size; unit++) {
          if (free.memory == kMemResultIndex) {
            memory.result[unit] = uint32_t(random64()) & 0xfffff;
          } else {
            memory.bank[free.memory][unit] = random64();
          }
        }
        alloc.release(free.memory, free.addr, free.size);
        frees_.erase(frees_.begin() + k);
      } else {
        k++;
      }
    }
  }
};
