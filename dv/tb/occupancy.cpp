#include "occupancy.h"

#include <algorithm>
#include <iterator>

namespace pys {

uint64_t Occupancy::units() const {
  uint64_t total = 0;
  for (uint32_t units : bank_units) total += units;
  return total;
}

uint64_t Occupancy::held_units() const {
  uint64_t total = 0;
  for (uint32_t units : bank_held) total += units;
  return total;
}

std::string Occupancy::banks() const {
  std::string text;
  for (uint32_t stage = 0; stage < kStages; ++stage) text += (stage ? " " : "") + std::to_string(bank_units[stage]);
  return text;
}

Occupancy measure_occupancy(const MemoryView& memory) {
  Occupancy occupancy;
  for (uint32_t stage = 0; stage < kStages; ++stage) {
    occupancy.bank_units[stage] = kBankUnits - memory.free_units(stage);
    occupancy.bank_held[stage] = memory.held_units(stage);
  }
  occupancy.result_entries = kResultEntries - memory.free_units(kResultMemory);
  occupancy.result_held = memory.held_units(kResultMemory);
  return occupancy;
}

// ALLOCATOR WATCH
bool AllocatorWatch::sample(uint64_t cycle) {
  std::vector<uint32_t> counts;
  counts.reserve(2 * (kResultMemory + 1));
  uint64_t held_units = 0;
  for (uint32_t memory = 0; memory <= kResultMemory; ++memory) {
    counts.push_back(memory_.free_units(memory));
    counts.push_back(memory_.held_units(memory));
    if (memory < kResultMemory) held_units += counts.back();
  }
  most_held_units_ = std::max(most_held_units_, held_units);
  most_held_entries_ = std::max(most_held_entries_, counts.back());

  bool moved = counts != counts_;
  if (moved) last_change_ = cycle;
  counts_ = std::move(counts);
  return moved;
}

// RECLAMATION LAG
namespace {

bool block_less(const Block& a, const Block& b) {
  if (a.memory != b.memory) return a.memory < b.memory;
  if (a.first != b.first) return a.first < b.first;
  return a.count < b.count;
}

// Blocks sorted by memory and first unit, as the reachable walk and the free lists give them
bool covered(const std::vector<Block>& sorted, uint32_t memory, uint32_t unit) {
  Block key{memory, unit, ~0u};
  auto next = std::upper_bound(sorted.begin(), sorted.end(), key, block_less);
  if (next == sorted.begin()) return false;
  const Block& block = *std::prev(next);
  return block.memory == memory && unit >= block.first && unit < block.first + block.count;
}

}  // namespace

void ReclaimWatch::start() {
  live_ = reachable_blocks(memory_);
  std::sort(live_.begin(), live_.end(), block_less);
  pending_.clear();
}

void ReclaimWatch::commit(uint64_t cycle) {
  std::vector<Block> now = reachable_blocks(memory_);
  std::sort(now.begin(), now.end(), block_less);
  resolve(now, cycle);
  std::vector<Block> gone;
  std::set_difference(live_.begin(), live_.end(), now.begin(), now.end(), std::back_inserter(gone), block_less);
  for (const Block& block : gone) pending_.push_back({block, cycle, false, false});
  unlinked_ += gone.size();
  live_ = std::move(now);
}

void ReclaimWatch::sample(uint64_t cycle) {
  if (pending_.empty()) return;
  std::string problem;
  std::vector<Block> free = free_blocks(memory_, problem);
  if (!problem.empty() && problem_.empty()) problem_ = problem;
  std::sort(free.begin(), free.end(), block_less);
  resolve(free, cycle);
}

void ReclaimWatch::resolve(const std::vector<Block>& covering, uint64_t cycle) {
  size_t kept = 0;
  for (Pending& pending : pending_) {
    const Block& block = pending.block;
    pending.first_seen = pending.first_seen || covered(covering, block.memory, block.first);
    pending.last_seen = pending.last_seen || covered(covering, block.memory, block.first + block.count - 1);
    if (pending.first_seen && pending.last_seen) {
      ++returned_;
      if (cycle - pending.commit_cycle > most_lag_) {
        most_lag_ = cycle - pending.commit_cycle;
        most_lag_block_ = block;
      }
      lags_.push_back(cycle - pending.commit_cycle);
    } else {
      pending_[kept++] = pending;
    }
  }
  pending_.resize(kept);
}

uint64_t ReclaimWatch::lag_quantile(double fraction) const {
  if (lags_.empty()) return 0;
  std::vector<uint64_t> sorted = lags_;
  std::sort(sorted.begin(), sorted.end());
  return sorted[std::min(sorted.size() - 1, static_cast<size_t>(fraction * sorted.size()))];
}

uint64_t ReclaimWatch::oldest_pending(uint64_t cycle) const {
  uint64_t oldest = 0;
  for (const Pending& pending : pending_) oldest = std::max(oldest, cycle - pending.commit_cycle);
  return oldest;
}

}  // namespace pys
