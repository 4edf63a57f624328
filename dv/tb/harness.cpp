#include "harness.h"

#include <algorithm>
#include <cstdio>

#include "Vpys_lpm_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#else
class VerilatedFstC {};
#endif

namespace pys {

constexpr uint64_t kPrintedErrors = 40;
constexpr uint64_t kAbortErrors = 2000;
constexpr uint64_t kFreeSettle = 1000;  // longer than the slowest deferred free

TestAbort::TestAbort(const std::string& text) : reason(text) {}

Harness::Harness(int argc, char** argv, uint64_t seed, const std::string& trace_file) : rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(true);
  top_ = std::make_unique<Vpys_lpm_top>(context_.get(), "pys_lpm_top");
#if VM_TRACE
  if (!trace_file.empty()) {
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedFstC>();
    top_->trace(trace_.get(), 99);
    trace_->open(trace_file.c_str());
  }
#else
  if (!trace_file.empty()) fprintf(stderr, "note: built without trace support, +trace ignored\n");
#endif

  // Time zero runs the backdoor registrations. Reset asserts in the first cycle, so that its falling edge
  // reaches every asynchronous reset.
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->lkp_valid_i = 0;
  top_->s_axis_cmd_tvalid_i = 0;
  top_->m_axis_cpl_tready_i = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->eval();
}

Harness::~Harness() {
#if VM_TRACE
  if (trace_) trace_->close();
#endif
  top_->final();
}

// ERRORS
void Harness::error(const std::string& text) {
  if (errors_ < kPrintedErrors) printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  if (errors_ == kPrintedErrors) printf("ERROR further errors not printed\n");
  ++errors_;
  if (errors_ == kAbortErrors) throw TestAbort("too many errors");
}

void Harness::fatal(const std::string& text) {
  error(text);
  throw TestAbort(text);
}

uint32_t Harness::design_version() const { return top_->table_version_o; }

// CLOCK
void Harness::tick() {
  top_->clk_i = 0;
  drive_inputs();
  top_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  context_->timeInc(1);
  observe_outputs();

  top_->clk_i = 1;
  top_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  context_->timeInc(1);
  ++cycle_;

  if (pending_audit_) {
    pending_audit_ = false;
    audit(false, pending_audit_reason_);
  }

  if (commit_observed_ && lag_tracking_) lag_commit(last_version_);
  if (lag_tracking_ && cycle_ % 2 == 0) lag_poll();
  if (commit_observed_) {
    commit_observed_ = false;
    if (audit_each_commit && reclaim_check) {
      snapshot_reachable();
      reclaim_until_ = cycle_ + reclaim_window;
    }
  }
  if (cycle_ <= reclaim_until_ && !in_reset_ && audit_each_commit && reclaim_check) check_reclaim();

  bool pending = command_valid_ || !beats_.empty() || !expected_.empty();
  bool held = cycle_ < completion_hold_until_ || completion_ready_rate_ <= 0;
  if (pending && !held && !in_reset_) {
    if (++stalled_cycles_ > watchdog_limit)
      fatal("watchdog: no command beat or completion for " + std::to_string(watchdog_limit) + " cycles with " +
            std::to_string(expected_.size()) + " commands outstanding and " + std::to_string(beats_queued()) +
            " beats queued");
  } else {
    stalled_cycles_ = 0;
  }
  if (cycle_ > cycle_limit) fatal("cycle limit of " + std::to_string(cycle_limit) + " reached");
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  error("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
  return false;
}

// RESET
void Harness::set_reset(bool asserted) {
  in_reset_ = asserted;
  beats_.clear();
  command_valid_ = false;
  gap_left_ = 0;
  if (!asserted) {
    release_cycle_ = cycle_;
    ready_seen_ = false;
    return;
  }

  // Everything in flight is lost
  in_flight_.clear();
  expected_.clear();
  framer_.reset();
  model.reset();
  reachable_.clear();
  unlinked_units_.clear();
  reclaim_until_ = 0;
  commit_observed_ = false;
  version_table_.clear();
  table_blocks_.clear();
  lag_pending_.clear();
  version_floor_ = 0;
  last_version_ = 0;
  version_seen_change_ = false;
  completion_stalled_ = false;
  apb_queue_.clear();
  apb_phase_ = 0;
  reset_quiet_reported_ = false;
}

void Harness::reset(uint32_t low_cycles) {
  set_reset(true);
  run(low_cycles);
  set_reset(false);
}

bool Harness::wait_command_ready() {
  return run_until([this] { return command_ready_; }, kSweepLimit + 8, "s_axis_cmd_tready_o after reset");
}

bool Harness::drain(uint64_t limit) {
  // Lookups from a running load never drain, so only directed ones are waited for then
  return run_until(
      [this] {
        return beats_queued() == 0 && expected_.empty() && directed_.empty() && (load_rate_ > 0 || in_flight_.empty());
      },
      limit, "commands and lookups to drain");
}

// STIMULUS
void Harness::lookup(const LookupKey& key) { directed_.push_back(key); }

void Harness::set_load(double rate, LoadShape shape, std::function<LookupKey(std::mt19937_64&)> generator) {
  load_rate_ = rate;
  load_shape_ = shape;
  generator_ = std::move(generator);
  load_credit_ = 0;
  burst_left_ = 0;
  idle_left_ = 0;
}

void Harness::send(const std::vector<Beat>& beats) {
  for (const Beat& beat : beats) beats_.push_back(beat);
}

void Harness::insert(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, uint32_t next_hop) {
  send(encode_command(kOpInsert, family, vrf, prefix, length, next_hop, next_tag()));
}

void Harness::remove(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length) {
  send(encode_command(kOpDelete, family, vrf, prefix, length, 0, next_tag()));
}

void Harness::apb_access(bool write, uint32_t address, uint32_t data) { apb_access(write, address, data, 0xf); }

void Harness::apb_access(bool write, uint32_t address, uint32_t data, uint32_t strobes) {
  apb_queue_.push_back({write, address, data, strobes});
}

bool Harness::irq() const { return top_->irq_o; }

bool Harness::wants_lookup() {
  if (load_rate_ <= 0 || !generator_) return false;
  switch (load_shape_) {
    case LoadShape::kEven:
      load_credit_ += load_rate_;
      if (load_credit_ >= 1.0) {
        load_credit_ -= 1.0;
        return true;
      }
      return false;
    case LoadShape::kBursts:
      if (burst_left_ == 0 && idle_left_ == 0) {
        burst_left_ = 1 + static_cast<uint32_t>(rng() % 96);
        idle_left_ = load_rate_ >= 1.0 ? 0 : static_cast<uint32_t>(burst_left_ * (1.0 - load_rate_) / load_rate_);
      }
      if (burst_left_) {
        --burst_left_;
        return true;
      }
      --idle_left_;
      return false;
    default:
      return std::uniform_real_distribution<double>(0, 1)(rng) < load_rate_;
  }
}

void Harness::drive_inputs() {
  top_->rst_ni = in_reset_ ? 0 : 1;

  // Lookup
  lookup_valid_ = false;
  LookupKey key;
  if (!directed_.empty()) {
    key = directed_.front();
    directed_.pop_front();
    lookup_valid_ = true;
  } else if (wants_lookup()) {
    key = generator_(rng);
    lookup_valid_ = true;
  }
  top_->lkp_valid_i = lookup_valid_;
  if (lookup_valid_) {
    lookup_now_.issue_cycle = cycle_;
    lookup_now_.tag = lookup_tag_++ & 0xffff;
    lookup_now_.key = key;
    top_->lkp_family_i = key.family;
    top_->lkp_vrf_i = key.vrf;
    for (int word = 0; word < 4; ++word) top_->lkp_addr_i[word] = static_cast<uint32_t>(key.address >> (32 * word));
    top_->lkp_tag_i = lookup_now_.tag;
  } else {
    // Idle lookup fields carry noise so that nothing depends on them
    top_->lkp_family_i = rng() & 1;
    top_->lkp_vrf_i = rng() & 0xfff;
    top_->lkp_tag_i = rng() & 0xffff;
  }

  // Command beat, held until taken
  if (!command_valid_ && !beats_.empty()) {
    if (gap_left_ > 0) {
      --gap_left_;
    } else {
      command_now_ = beats_.front();
      beats_.pop_front();
      command_valid_ = true;
    }
  }
  top_->s_axis_cmd_tvalid_i = command_valid_;
  top_->s_axis_cmd_tdata_i = command_valid_ ? command_now_.data : rng();
  top_->s_axis_cmd_tlast_i = command_valid_ ? command_now_.last : (rng() & 1);

  // Completion backpressure
  bool held = cycle_ < completion_hold_until_;
  completion_ready_now_ =
      !held && std::uniform_real_distribution<double>(0, 1)(rng) < completion_ready_rate_;
  top_->m_axis_cpl_tready_i = completion_ready_now_;

  // APB
  if (apb_phase_ == 0 && !apb_queue_.empty() && !in_reset_) {
    apb_now_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
    apb_wait_ = 0;
    apb_setup_cycle_ = cycle_;
  }
  top_->psel_i = apb_phase_ != 0;
  top_->penable_i = apb_phase_ == 2;
  top_->pwrite_i = apb_now_.write;
  top_->paddr_i = apb_now_.address & 0xfff;
  top_->pwdata_i = apb_now_.data;
  top_->pstrb_i = apb_now_.write ? apb_now_.strobes : 0;
  top_->pprot_i = 0;
}

// MONITORS
void Harness::observe_outputs() {
  uint32_t version = top_->table_version_o;
  command_ready_ = top_->s_axis_cmd_tready_o;

  if (in_reset_) {
    bool quiet = !top_->res_valid_o && !top_->m_axis_cpl_tvalid_o && !top_->s_axis_cmd_tready_o && !top_->irq_o &&
                 version == 0;
    if (!quiet && !reset_quiet_reported_) {
      reset_quiet_reported_ = true;
      error("outputs not quiet in reset: res_valid_o " + std::to_string(top_->res_valid_o) + " cpl_tvalid " +
            std::to_string(top_->m_axis_cpl_tvalid_o) + " cmd_tready " + std::to_string(top_->s_axis_cmd_tready_o) +
            " irq_o " + std::to_string(top_->irq_o) + " table_version_o " + std::to_string(version));
    }
    command_valid_ = false;
    return;
  }

  // Command port after reset
  if (!ready_seen_) {
    uint64_t waited = cycle_ - release_cycle_;
    if (command_ready_) {
      ready_seen_ = true;
      stats.ready_after_reset = waited;
    } else if (waited == kSweepLimit + 1) {
      error("s_axis_cmd_tready_o still low " + std::to_string(waited) + " cycles after reset");
    }
  }

  // Table version
  if (version != last_version_) {
    if (version != last_version_ + 1)
      error("table_version_o moved from " + std::to_string(last_version_) + " to " + std::to_string(version));
    if (version_seen_change_ && cycle_ - last_version_change_ < kLatency)
      error("commits only " + std::to_string(cycle_ - last_version_change_) + " cycles apart");
    if (version > model.version() && !apply_at_completion)
      error("table_version_o " + std::to_string(version) + " is ahead of the commands sent (model version " +
            std::to_string(model.version()) + ")");
    version_seen_change_ = true;
    commit_observed_ = true;
    last_version_change_ = cycle_;
    last_version_ = version;
  }

  // Lookup accepted in this cycle
  if (lookup_valid_) {
    lookup_now_.issue_version = version;
    in_flight_.push_back(lookup_now_);
    ++stats.lookups_sent;
  }

  // Result
  if (top_->res_valid_o) {
    uint32_t tag = top_->res_tag_o;
    LookupResult got;
    got.status = top_->res_status_o;
    got.next_hop = top_->res_next_hop_o;
    got.length = top_->res_length_o;
    size_t position = 0;
    while (position < in_flight_.size() && in_flight_[position].tag != tag) ++position;
    if (position == in_flight_.size()) {
      error("result with tag " + std::to_string(tag) + " matches no lookup in flight");
    } else {
      for (size_t skipped = 0; skipped < position; ++skipped)
        error("result for tag " + std::to_string(in_flight_[skipped].tag) + " overtaken by tag " + std::to_string(tag));
      InFlight lookup = in_flight_[position];
      in_flight_.erase(in_flight_.begin(), in_flight_.begin() + position + 1);
      uint32_t latency = static_cast<uint32_t>(cycle_ - lookup.issue_cycle);
      stats.min_latency = std::min(stats.min_latency, latency);
      stats.max_latency = std::max(stats.max_latency, latency);
      uint32_t family = lookup.key.family & 1;
      stats.family_min_latency[family] = std::min(stats.family_min_latency[family], latency);
      stats.family_max_latency[family] = std::max(stats.family_max_latency[family], latency);
      ++stats.family_results[family];
      if (latency != kLatency)
        error("result for tag " + std::to_string(tag) + " after " + std::to_string(latency) + " cycles");
      check_result(lookup, got, version);
      if (on_result) on_result(lookup.key, got, lookup.issue_cycle);
    }
  }
  while (!in_flight_.empty() && cycle_ > in_flight_.front().issue_cycle + kLatency) {
    const InFlight& lost = in_flight_.front();
    error("no result for lookup tag " + std::to_string(lost.tag) + " of " +
          key_string(lost.key.family, lost.key.address) + " presented in cycle " + std::to_string(lost.issue_cycle));
    in_flight_.pop_front();
  }

  // Command beat
  if (command_valid_ && command_ready_) {
    command_valid_ = false;
    stalled_cycles_ = 0;
    if (gap_probability_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < gap_probability_)
      gap_left_ = 1 + static_cast<uint32_t>(rng() % std::max<uint32_t>(gap_max_, 1));
    accept_beat(command_now_);
  }

  // Completion
  bool completion_valid = top_->m_axis_cpl_tvalid_o;
  uint64_t completion_data = top_->m_axis_cpl_tdata_o;
  if (completion_stalled_ && (!completion_valid || completion_data != completion_held_data_))
    error("completion changed or dropped before it was taken");
  completion_stalled_ = completion_valid && !completion_ready_now_;
  completion_held_data_ = completion_data;
  if (completion_valid && completion_ready_now_) {
    stalled_cycles_ = 0;
    take_completion(completion_data, top_->m_axis_cpl_tlast_o, version);
  }

  // APB
  if (apb_phase_ == 1) {
    apb_phase_ = 2;
  } else if (apb_phase_ == 2) {
    if (top_->pready_o) {
      ++stats.apb_accesses;
      if (apb_check_stub_) {
        if (!top_->pslverr_o)
          error(std::string("APB ") + (apb_now_.write ? "write" : "read") + " of address " +
                std::to_string(apb_now_.address) + " completed without pslverr_o");
        if (!apb_now_.write && top_->prdata_o != 0)
          error("APB read of address " + std::to_string(apb_now_.address) + " returned " +
                std::to_string(top_->prdata_o) + " instead of zero");
        if (apb_wait_ != 0) error("APB access took " + std::to_string(apb_wait_) + " wait cycles");
      }
      if (on_apb)
        on_apb({apb_now_.write, apb_now_.address, apb_now_.data, apb_now_.write ? apb_now_.strobes : 0,
                static_cast<uint32_t>(top_->prdata_o), static_cast<bool>(top_->pslverr_o), apb_wait_,
                apb_setup_cycle_});
      apb_phase_ = 0;
    } else if (++apb_wait_ > 64) {
      error("APB access to address " + std::to_string(apb_now_.address) + " got no pready_o in 64 cycles");
      apb_phase_ = 0;
    }
  }
  if (apb_check_stub_ && top_->irq_o) {
    if (!irq_reported_) error("irq_o high while the register block is a stub");
    irq_reported_ = true;
  }
}

void Harness::check_result(const InFlight& lookup, const LookupResult& got, uint32_t version) {
  ++stats.results_checked;
  ++stats.result_count[got.status & 3];
  uint32_t low = lookup.issue_version;
  uint32_t high = std::min(version, model.version());
  std::string what = "lookup " + key_string(lookup.key.family, lookup.key.address) + " vrf " +
                     std::to_string(lookup.key.vrf) + " tag " + std::to_string(lookup.tag) + " presented in cycle " +
                     std::to_string(lookup.issue_cycle);
  if (high < low || high - low > max_window_commits) {
    error(what + ": versions " + std::to_string(low) + " to " + std::to_string(high) + " span more than " +
          std::to_string(max_window_commits) + (max_window_commits == 1 ? " commit" : " commits"));
    high = low + 2;
  }

  for (uint32_t candidate = std::max(low, version_floor_); candidate <= high; ++candidate) {
    if (model.lookup(lookup.key.family, lookup.key.vrf, lookup.key.address, candidate) == got) {
      if (candidate > low) ++stats.newer_version_results;
      version_floor_ = candidate;
      return;
    }
  }

  ++stats.result_mismatches;
  for (uint32_t candidate = low; candidate < std::max(low, version_floor_) && candidate <= high; ++candidate) {
    if (model.lookup(lookup.key.family, lookup.key.vrf, lookup.key.address, candidate) == got) {
      error(what + ": returned version " + std::to_string(candidate) + " after an earlier lookup saw version " +
            std::to_string(version_floor_));
      return;
    }
  }
  std::string expected;
  for (uint32_t candidate = low; candidate <= high && candidate <= model.version(); ++candidate) {
    if (!expected.empty()) expected += " or ";
    expected += model.lookup(lookup.key.family, lookup.key.vrf, lookup.key.address, candidate).str() + " (version " +
                std::to_string(candidate) + ")";
  }
  error(what + ": expected " + expected + ", observed " + got.str());
}

void Harness::accept_beat(const Beat& beat) {
  Command command;
  if (!framer_.push(beat, command)) return;
  ++stats.commands;
  Completion completion;
  if (!apply_at_completion) completion = model.apply(command);
  if (!apply_at_completion && completion.status <= kDeleted)
    version_table_[completion.version] = (command.family << 12) | command.vrf;
  expected_.push_back({command, completion});
}

void Harness::take_completion(uint64_t data, bool last, uint32_t version) {
  Completion got = decode_completion(data);
  if (!last) error("completion without m_axis_cpl_tlast_o");
  if ((data >> 19) & 0x1fff) error("completion reserved bits [31:19] not zero");
  if (expected_.empty()) {
    error("completion " + got.str() + " with no command outstanding");
    return;
  }

  Expected expected = expected_.front();
  expected_.pop_front();
  if (apply_at_completion) expected.completion = model.apply(expected.command);
  ++stats.completions;
  ++stats.status_count[got.status];

  bool refused = got.status == kNoMemory && expected.completion.status == kInserted &&
                 got.tag == expected.completion.tag && got.version + 1 == expected.completion.version;
  bool last_applied = apply_at_completion || expected_.empty();
  // No command reaches the internal-error status through the ports, so it fails every test by name
  if (got.status >= kInternalError) {
    ++stats.unexpected_statuses;
    error("command " + expected.command.str() + ": expected " + expected.completion.str() + ", observed " +
          got.str() + ", an unexpected status");
  } else if (refused && allow_no_memory && last_applied && model.version() == expected.completion.version) {
    model.undo_last();
    ++stats.no_memory;
  } else if (!(got == expected.completion)) {
    std::string reason = refused && !allow_no_memory ? " (no-memory outside a fill test)" : "";
    error("command " + expected.command.str() + ": expected " + expected.completion.str() + ", observed " +
          got.str() + reason);
  }

  bool committed = got.status <= kDeleted;
  (void)version;
  if (on_completion) on_completion(expected.command, got);
  if (committed && audit_each_commit) {
    pending_audit_ = true;
    pending_audit_reason_ = "after " + expected.command.str();
  }
}

// AUDIT
// The allocator has no idle output at the ports, so it counts as quiet once its free and held counts have not
// moved for longer than the slowest deferred free takes
bool Harness::wait_allocator_quiet(uint64_t limit) {
  const Backdoor& backdoor = Backdoor::instance();
  if (!backdoor.missing(true).empty()) return false;
  auto counts = [&backdoor] {
    std::vector<uint32_t> values;
    for (uint32_t memory = 0; memory <= kResultMemory; ++memory) {
      values.push_back(backdoor.free_units(memory));
      values.push_back(backdoor.held_units(memory));
    }
    return values;
  };
  std::vector<uint32_t> before = counts();
  for (uint64_t waited = 0; waited < limit; waited += kFreeSettle) {
    run(kFreeSettle);
    std::vector<uint32_t> after = counts();
    if (after == before) return true;
    before = after;
  }
  error("allocator counts still moving after " + std::to_string(limit) + " cycles");
  return false;
}

bool Harness::audit(bool accounting, const std::string& when) {
  ++stats.audits;
  last_audit = audit_tables(model, design_version(), accounting);
  const AuditReport& report = last_audit;
  for (int code = 0; code < 4; ++code) stats.most_nodes[code] = std::max(stats.most_nodes[code], report.kinds[code]);
  for (const std::string& problem : report.errors) error("audit " + when + ": " + problem);
  return report.errors.empty();
}

bool Harness::check_shape(const std::string& when, bool churned,
                          const std::vector<std::pair<uint32_t, uint32_t>>& tables) {
  if (!audit(false, when)) return false;
  auto wanted = [&tables](const ShapeNode& node) {
    return tables.empty() ||
           std::find(tables.begin(), tables.end(), std::make_pair(node.family, node.vrf)) != tables.end();
  };
  std::vector<ShapeNode> found, expected;
  for (const ShapeNode& node : last_audit.shape)
    if (wanted(node)) found.push_back(node);
  for (const ShapeNode& node : expected_shape(model.routes(design_version())))
    if (wanted(node)) expected.push_back(node);
  std::vector<std::string> problems = compare_shape(found, expected, churned);
  for (const std::string& problem : problems) error("node shape " + when + ": " + problem);
  return problems.empty();
}

// RECLAMATION CHECK
void Harness::snapshot_reachable() {
  const Backdoor& backdoor = Backdoor::instance();
  std::string missing = backdoor.missing(true);
  if (!missing.empty()) {
    error("reclamation check cannot run, backdoor incomplete: " + missing);
    reclaim_check = false;
    return;
  }
  uint32_t version = last_version_;
  std::vector<Block> now = reachable_blocks(backdoor);

  // Units the commit unlinked, and units unlinked earlier that are in use again
  std::set<std::pair<uint32_t, uint32_t>> before, after;
  auto previous = reachable_.find(version - 1);
  if (previous != reachable_.end())
    for (const Block& block : previous->second)
      for (uint32_t unit = block.first; unit < block.first + block.count; ++unit) before.insert({block.memory, unit});
  for (const Block& block : now) {
    bool reused = false;
    for (uint32_t unit = block.first; unit < block.first + block.count; ++unit) {
      after.insert({block.memory, unit});
      if (!before.count({block.memory, unit}) && unlinked_units_.erase({block.memory, unit})) reused = true;
    }
    stats.reused_blocks += reused;
  }
  bool unlinked = false;
  for (const auto& unit : before)
    if (!after.count(unit)) {
      unlinked_units_.insert(unit);
      unlinked = true;
    }
  stats.unlinked_blocks += unlinked;
  reachable_[version] = std::move(now);
}

void Harness::check_reclaim() {
  uint32_t oldest = last_version_;
  for (const InFlight& lookup : in_flight_) oldest = std::min(oldest, lookup.issue_version);
  // The snapshot before the oldest stays for the unlink count of the next commit
  while (!reachable_.empty() && reachable_.begin()->first + 1 < oldest) reachable_.erase(reachable_.begin());

  // Version 0 holds nothing. A missing snapshot means the check was switched on in mid-test.
  std::vector<const std::vector<Block>*> versions;
  for (uint32_t version = std::max(oldest, 1u); version <= last_version_; ++version) {
    auto found = reachable_.find(version);
    if (found == reachable_.end()) {
      error("reclamation check cannot run, no snapshot of version " + std::to_string(version));
      reclaim_check = false;
      return;
    }
    versions.push_back(&found->second);
  }

  std::string problem;
  std::vector<Block> free = free_blocks(Backdoor::instance(), problem);
  if (!problem.empty()) error("reclamation check: " + problem);
  ++stats.reclaim_checks;
  std::string conflict;
  if (reclaim_conflict(free, versions, conflict))
    error("reclamation check: " + conflict + ", which a lookup in flight since version " + std::to_string(oldest) +
          " can reach");
}

// RECLAMATION LAG
void Harness::start_lag_tracking(uint64_t bound) {
  const Backdoor& backdoor = Backdoor::instance();
  std::string missing = backdoor.missing(true);
  if (!missing.empty()) fatal("reclamation lag cannot be tracked, backdoor incomplete: " + missing);
  if (bound == 0) fatal("reclamation lag cannot be checked without a bound");
  if (apply_at_completion) fatal("reclamation lag needs the model to take commands as they are sent");
  lag_bound_ = bound;
  lag_pending_.clear();
  table_blocks_.clear();
  for (uint32_t index = 0; index < kRootEntries; ++index)
    if (backdoor.root_valid(index)) table_blocks_[index] = reachable_blocks_of_table(backdoor, index);
  lag_tracking_ = true;
}

void Harness::stop_lag_tracking() {
  lag_tracking_ = false;
  lag_pending_.clear();
}

void Harness::lag_commit(uint32_t version) {
  auto table = version_table_.find(version);
  if (table == version_table_.end()) {
    error("reclamation lag: no command known for version " + std::to_string(version));
    return;
  }
  uint32_t index = table->second;
  version_table_.erase(version_table_.begin(), std::next(table));
  std::vector<Block> now = reachable_blocks_of_table(Backdoor::instance(), index);

  // A pending block that is live again was freed and taken between two polls
  auto overlaps = [](const Block& a, const Block& b) {
    return a.memory == b.memory && a.first < b.first + b.count && b.first < a.first + a.count;
  };
  for (size_t i = 0; i < lag_pending_.size();) {
    bool live = false;
    for (const Block& block : now) live = live || overlaps(lag_pending_[i].block, block);
    if (!live) {
      ++i;
      continue;
    }
    ++stats.lag_reused;
    ++stats.lag_blocks;
    stats.max_lag = std::max(stats.max_lag, cycle_ - lag_pending_[i].commit_cycle);
    lag_pending_.erase(lag_pending_.begin() + i);
  }

  // Units of the previous blocks that the new ones do not cover
  std::vector<Block> before = std::move(table_blocks_[index]);
  table_blocks_[index] = now;
  auto by_start = [](const Block& a, const Block& b) {
    return a.memory != b.memory ? a.memory < b.memory : a.first < b.first;
  };
  std::sort(now.begin(), now.end(), by_start);
  for (const Block& old : before) {
    uint32_t start = old.first;
    uint32_t end = old.first + old.count;
    for (const Block& kept : now) {
      if (kept.memory != old.memory || kept.first + kept.count <= start) continue;
      if (kept.first >= end) break;
      if (kept.first > start) lag_pending_.push_back({{old.memory, start, kept.first - start}, cycle_, version});
      start = std::max(start, kept.first + kept.count);
    }
    if (start < end) lag_pending_.push_back({{old.memory, start, end - start}, cycle_, version});
  }
}

// A unit, or a result pair, lies in a free block when some aligned block around it starts with a set head bit
// and holds its own order there. Returns the end of that block, or of the ready block that holds the unit, and
// zero when the unit is not free.
uint32_t Harness::free_block_end(uint32_t memory, uint32_t unit) const {
  const Backdoor& backdoor = Backdoor::instance();
  for (uint32_t order = 0; order <= 15; ++order) {
    uint32_t head = unit & ~((1u << order) - 1);
    if (!backdoor.head_bit(memory, head)) continue;
    uint32_t stored;
    if (memory == kResultMemory)
      stored = (backdoor.result_entry(2 * head + 1) >> 16) & 15;
    else
      stored = static_cast<uint32_t>(backdoor.bank_unit(memory, head) >> 32) & 15;
    if (stored == order) return head + (1u << order);
  }
  for (uint32_t slot = 0; slot < 3; ++slot) {
    uint32_t addr, order;
    if (backdoor.ready_block(memory, slot, addr, order) && unit >= addr && unit < addr + (1u << order))
      return addr + (1u << order);
  }
  return 0;
}

void Harness::lag_poll() {
  const Backdoor& backdoor = Backdoor::instance();
  uint64_t pending_units = 0;
  for (size_t i = 0; i < lag_pending_.size();) {
    Pending& pending = lag_pending_[i];
    bool result = pending.block.memory == kResultMemory;
    uint32_t first = result ? pending.block.first / 2 : pending.block.first;
    uint32_t end = result ? (pending.block.first + pending.block.count + 1) / 2 : first + pending.block.count;
    bool all_free = true;
    for (uint32_t unit = first; unit < end && all_free;) {
      unit = free_block_end(pending.block.memory, unit);
      all_free = unit != 0;
    }
    uint64_t lag = cycle_ - pending.commit_cycle;
    if (all_free) {
      ++stats.lag_blocks;
      stats.max_lag = std::max(stats.max_lag, lag);
      lag_pending_.erase(lag_pending_.begin() + i);
      continue;
    }
    if (lag == lag_bound_ || lag == lag_bound_ + 1) {
      ++stats.lag_late;
      error("reclamation lag: " + std::string(result ? "result memory" : "bank " + std::to_string(pending.block.memory)) +
            " block " + std::to_string(pending.block.first) + " of " + std::to_string(pending.block.count) +
            " unlinked by version " + std::to_string(pending.version) + " is not free " + std::to_string(lag) +
            " cycles after its commit");
    }
    if (!result) pending_units += pending.block.count;
    ++i;
  }
  stats.max_units_pending = std::max(stats.max_units_pending, pending_units);

  uint64_t held = 0;
  for (uint32_t stage = 0; stage < kStages; ++stage) held += backdoor.held_units(stage) - backdoor.ready_units(stage);
  stats.max_units_held = std::max(stats.max_units_held, held);
}

}  // namespace pys
