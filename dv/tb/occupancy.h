#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "backdoor.h"

namespace pys {

constexpr uint32_t kUnitBits = 64;
constexpr uint32_t kResultBits = 20;

// Space that is not on the free lists, which includes ready blocks and anything still held
struct Occupancy {
  uint32_t bank_units[kStages] = {};
  uint32_t bank_held[kStages] = {};
  uint32_t result_entries = 0;
  uint32_t result_held = 0;

  uint64_t units() const;
  uint64_t held_units() const;
  double bytes() const { return (units() * kUnitBits + static_cast<double>(result_entries) * kResultBits) / 8.0; }
  std::string banks() const;
};

Occupancy measure_occupancy(const MemoryView& memory);

// Free and held counts of every memory, sampled once a cycle while updates run
class AllocatorWatch {
 public:
  explicit AllocatorWatch(const MemoryView& memory) : memory_(memory) {}

  // Returns true when any count moved since the last sample
  bool sample(uint64_t cycle);

  uint64_t last_change() const { return last_change_; }
  uint64_t most_held_units() const { return most_held_units_; }
  uint32_t most_held_entries() const { return most_held_entries_; }

 private:
  const MemoryView& memory_;
  std::vector<uint32_t> counts_;
  uint64_t last_change_ = 0;
  uint64_t most_held_units_ = 0;
  uint32_t most_held_entries_ = 0;
};

// Cycles from the commit that unlinks a block until its first and its last unit have each been seen on a free
// list or in a table again. Units taken again between two samples are seen only at the next commit, and units
// parked in a ready block not at all, so the lag is an upper bound.
class ReclaimWatch {
 public:
  explicit ReclaimWatch(const MemoryView& memory) : memory_(memory) {}

  void start();
  void commit(uint64_t cycle);
  void sample(uint64_t cycle);

  uint64_t unlinked() const { return unlinked_; }
  uint64_t returned() const { return returned_; }
  uint64_t most_lag() const { return most_lag_; }
  uint64_t lag_quantile(double fraction) const;
  const Block& most_lag_block() const { return most_lag_block_; }
  size_t pending() const { return pending_.size(); }
  uint64_t oldest_pending(uint64_t cycle) const;
  const std::string& problem() const { return problem_; }

 private:
  struct Pending {
    Block block;
    uint64_t commit_cycle;
    bool first_seen;
    bool last_seen;
  };

  void resolve(const std::vector<Block>& covering, uint64_t cycle);

  const MemoryView& memory_;
  std::vector<Block> live_;
  std::vector<Pending> pending_;
  uint64_t unlinked_ = 0;
  uint64_t returned_ = 0;
  uint64_t most_lag_ = 0;
  Block most_lag_block_;
  std::vector<uint64_t> lags_;
  std::string problem_;
};

}  // namespace pys
