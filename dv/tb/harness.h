#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "backdoor.h"
#include "lpm_model.h"

class VerilatedContext;
class Vpys_lpm_top;
class VerilatedFstC;

namespace pys {

constexpr uint32_t kLatency = 46;
constexpr uint32_t kSweepLimit = 4096;  // cycles from reset release to TREADY

struct TestAbort {
  explicit TestAbort(const std::string& text);
  std::string reason;
};

struct LookupKey {
  uint32_t family = kIpv4;
  uint32_t vrf = 0;
  u128 address = 0;
};

enum class LoadShape { kRandom, kEven, kBursts };

// One completed APB4 transfer as seen at the ports
struct ApbResult {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobes = 0;
  uint32_t read_data = 0;
  bool error = false;
  uint32_t waits = 0;
  uint64_t setup_cycle = 0;
};

struct Stats {
  uint64_t lookups_sent = 0;
  uint64_t results_checked = 0;
  uint64_t result_mismatches = 0;
  uint64_t commands = 0;
  uint64_t completions = 0;
  uint64_t no_memory = 0;
  uint64_t audits = 0;
  uint64_t status_count[kCplStatusCodes] = {};
  uint64_t unexpected_statuses = 0;  // completions with internal-error or an undefined code
  uint64_t result_count[4] = {};  // lookup results by status
  uint32_t min_latency = ~0u;
  uint32_t max_latency = 0;
  uint32_t family_min_latency[2] = {~0u, ~0u};
  uint32_t family_max_latency[2] = {0, 0};
  uint64_t family_results[2] = {0, 0};
  uint64_t newer_version_results = 0;  // lookups that reflected the commit landing during their flight
  uint64_t ready_after_reset = 0;
  uint64_t apb_accesses = 0;
  uint32_t most_nodes[4] = {};  // largest count of each node kind in one audit
  uint64_t reclaim_checks = 0;
  uint64_t unlinked_blocks = 0;  // commits that took blocks out of the reachable set
  uint64_t reused_blocks = 0;    // blocks built over units that an earlier commit unlinked
  uint64_t lag_blocks = 0;        // unlinked blocks followed to the free lists
  uint64_t lag_reused = 0;        // of those, taken again before a poll saw them free
  uint64_t lag_late = 0;          // still off the free lists when the bound ran out
  uint64_t max_lag = 0;           // cycles from a commit to the last of its blocks on the free lists
  uint64_t max_units_pending = 0; // bank units unlinked and not yet on the free lists
  uint64_t max_units_held = 0;    // bank units held by the allocator outside its ready blocks
};

class Harness {
 public:
  Harness(int argc, char** argv, uint64_t seed, const std::string& trace_file);
  ~Harness();

  // CLOCK AND RESET
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void set_reset(bool asserted);
  void reset(uint32_t low_cycles = 4);
  bool wait_command_ready();
  bool drain(uint64_t limit = 2000000);
  uint64_t cycle() const { return cycle_; }

  // LOOKUPS
  void lookup(const LookupKey& key);
  void lookup(uint32_t family, uint32_t vrf, u128 address) { lookup({family, vrf, address}); }
  void set_load(double rate, LoadShape shape, std::function<LookupKey(std::mt19937_64&)> generator);
  void stop_load() { load_rate_ = 0; }
  bool lookups_idle() const { return directed_.empty() && in_flight_.empty(); }

  // COMMANDS
  uint32_t next_tag() { return command_tag_++ & 0xffff; }
  void send(const std::vector<Beat>& beats);
  void insert(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, uint32_t next_hop);
  void remove(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length);
  void set_command_gaps(double probability, uint32_t max_gap) {
    gap_probability_ = probability;
    gap_max_ = max_gap;
  }
  size_t commands_outstanding() const { return expected_.size(); }
  size_t beats_queued() const { return beats_.size() + (command_valid_ ? 1 : 0); }
  bool command_ready() const { return command_ready_; }

  // COMPLETIONS
  void set_completion_ready(double probability) { completion_ready_rate_ = probability; }
  void hold_completions(uint64_t cycles) { completion_hold_until_ = cycle_ + cycles; }

  // APB
  void apb_access(bool write, uint32_t address, uint32_t data);
  void apb_access(bool write, uint32_t address, uint32_t data, uint32_t strobes);
  bool irq() const;
  void check_apb_stub(bool enable) { apb_check_stub_ = enable; }
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == 0; }

  // CHECKS
  void error(const std::string& text);
  [[noreturn]] void fatal(const std::string& text);
  uint64_t errors() const { return errors_; }
  bool audit(bool accounting, const std::string& when);
  // Audits, then compares the nodes of the given tables ({family, vrf}, all when empty) with the trie the
  // specification builds for the model's routes. Churned tables may keep bitmap nodes in the hysteresis gap.
  bool check_shape(const std::string& when, bool churned, const std::vector<std::pair<uint32_t, uint32_t>>& tables = {});
  void check_reclaim();
  bool wait_allocator_quiet(uint64_t limit);

  // RECLAMATION LAG
  // Follows every block that a commit unlinks until it lies in a free block or a ready block. A bound of zero
  // fails, because the check cannot decide anything without one.
  void start_lag_tracking(uint64_t bound);
  void stop_lag_tracking();
  bool lag_idle() const { return lag_pending_.empty(); }
  uint32_t design_version() const;

  RouteModel model;
  Stats stats;
  AuditReport last_audit;
  std::mt19937_64 rng;
  bool allow_no_memory = false;
  // The model takes each command when its completion arrives, so that a refused insert can be withdrawn
  // with later commands already queued. Lookups cannot be checked in this mode.
  bool apply_at_completion = false;
  bool audit_each_commit = true;
  // Every free block is compared with the blocks reachable in the versions that in-flight lookups may see,
  // in the cycles after each commit. Runs only with audit_each_commit.
  bool reclaim_check = true;
  uint32_t reclaim_window = kLatency + 4;
  uint32_t max_window_commits = 2;  // commits one lookup may overlap
  std::function<void(const LookupKey&, const LookupResult&, uint64_t)> on_result;
  uint64_t watchdog_limit = 40000;
  uint64_t cycle_limit = 20000000;
  std::function<void(const Command&, const Completion&)> on_completion;
  std::function<void(const ApbResult&)> on_apb;

 private:
  struct InFlight {
    uint64_t issue_cycle;
    uint32_t tag;
    LookupKey key;
    uint32_t issue_version;
  };
  struct Expected {
    Command command;
    Completion completion;
  };
  struct ApbAccess {
    bool write;
    uint32_t address;
    uint32_t data;
    uint32_t strobes;
  };

  void drive_inputs();
  void observe_outputs();
  bool wants_lookup();
  void check_result(const InFlight& lookup, const LookupResult& got, uint32_t version);
  void take_completion(uint64_t data, bool last, uint32_t version);
  void accept_beat(const Beat& beat);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpys_lpm_top> top_;
  std::unique_ptr<VerilatedFstC> trace_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  bool in_reset_ = true;
  uint64_t release_cycle_ = 0;
  bool ready_seen_ = true;
  bool reset_quiet_reported_ = false;
  bool pending_audit_ = false;
  std::string pending_audit_reason_;

  // Lookup side
  std::deque<LookupKey> directed_;
  std::deque<InFlight> in_flight_;
  double load_rate_ = 0;
  LoadShape load_shape_ = LoadShape::kRandom;
  double load_credit_ = 0;
  uint32_t burst_left_ = 0;
  uint32_t idle_left_ = 0;
  std::function<LookupKey(std::mt19937_64&)> generator_;
  uint32_t lookup_tag_ = 0;
  bool lookup_valid_ = false;
  InFlight lookup_now_{};
  uint32_t version_floor_ = 0;

  // Command side
  std::deque<Beat> beats_;
  bool command_valid_ = false;
  Beat command_now_;
  uint32_t gap_left_ = 0;
  double gap_probability_ = 0.2;
  uint32_t gap_max_ = 4;
  uint32_t command_tag_ = 1;
  bool command_ready_ = false;
  CommandFramer framer_;
  std::deque<Expected> expected_;

  // Completion side
  double completion_ready_rate_ = 0.8;
  uint64_t completion_hold_until_ = 0;
  bool completion_ready_now_ = false;
  bool completion_stalled_ = false;
  uint64_t completion_held_data_ = 0;

  // APB
  std::deque<ApbAccess> apb_queue_;
  ApbAccess apb_now_{};
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access
  uint32_t apb_wait_ = 0;
  uint64_t apb_setup_cycle_ = 0;
  bool apb_check_stub_ = false;
  bool irq_reported_ = false;

  // Reclamation check
  std::map<uint32_t, std::vector<Block>> reachable_;  // by version
  std::set<std::pair<uint32_t, uint32_t>> unlinked_units_;
  uint64_t reclaim_until_ = 0;
  bool commit_observed_ = false;
  void snapshot_reachable();

  // Reclamation lag
  struct Pending {
    Block block;  // units, or entries in the result memory
    uint64_t commit_cycle;
    uint32_t version;
  };
  bool lag_tracking_ = false;
  uint64_t lag_bound_ = 0;
  std::map<uint32_t, uint32_t> version_table_;             // committed version to {family, vrf} index
  std::map<uint32_t, std::vector<Block>> table_blocks_;   // last blocks seen per table
  std::vector<Pending> lag_pending_;
  void lag_commit(uint32_t version);
  void lag_poll();
  uint32_t free_block_end(uint32_t memory, uint32_t unit) const;

  // Versions and watchdog
  uint32_t last_version_ = 0;
  uint64_t last_version_change_ = 0;
  bool version_seen_change_ = false;
  uint64_t last_progress_ = 0;
  uint64_t stalled_cycles_ = 0;
};

}  // namespace pys
