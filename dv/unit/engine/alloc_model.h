#pragma once

#include "engine_env.h"

// Independent stand-in for the node allocator: first fit on aligned power-of-two
// boundaries over free runs, with the bank choice of the placement policies.
struct Allocation {
  int memory = 0;      // 0 to 19 a bank, 20 the result memory
  uint32_t addr = 0;
  uint32_t size = 0;   // units, or entries rounded up to pairs
  int command = 0;
};

class AllocatorModel {
 public:
  static const int kMemories = 21;
  static const int32_t kQueued = -1;  // in the reclamation model
  static const int32_t kFilled = -2;  // held by the test to steer placement

  std::vector<int32_t> owner[kMemories];
  std::map<uint32_t, uint32_t> runs[kMemories];
  int64_t free_units[kMemories] = {};
  int64_t live_units[kMemories] = {};
  std::vector<Allocation> allocations;

  static uint32_t capacity(int memory) { return memory == kMemResultIndex ? kResultEntries : kBankUnits; }

  static uint32_t block_size(uint32_t size) {
    uint32_t block = 1;
    while (block < size) block <<= 1;
    return block;
  }

  void reset() {
    allocations.assign(1, Allocation());
    for (int memory = 0; memory < kMemories; memory++) {
      owner[memory].assign(capacity(memory), 0);
      runs[memory].clear();
      runs[memory][0] = capacity(memory);
      free_units[memory] = capacity(memory);
      live_units[memory] = 0;
    }
  }

  bool find(int memory, uint32_t size, uint32_t& addr) const {
    uint32_t align = block_size(size);
    for (const auto& run : runs[memory]) {
      uint64_t start = (uint64_t(run.first) + align - 1) / align * align;
      if (start + size <= uint64_t(run.first) + run.second) {
        addr = uint32_t(start);
        return true;
      }
    }
    return false;
  }

  int take(int memory, uint32_t addr, uint32_t size, int command) {
    auto it = std::prev(runs[memory].upper_bound(addr));
    uint32_t start = it->first;
    uint32_t end = it->first + it->second;
    runs[memory].erase(it);
    if (start < addr) runs[memory][start] = addr - start;
    if (addr + size < end) runs[memory][addr + size] = end - addr - size;
    Allocation record;
    record.memory = memory;
    record.addr = addr;
    record.size = size;
    record.command = command;
    allocations.push_back(record);
    int id = int(allocations.size()) - 1;
    for (uint32_t unit = addr; unit < addr + size; unit++) owner[memory][unit] = id;
    free_units[memory] -= size;
    live_units[memory] += size;
    return id;
  }

  // Leaves only the first keep units of a fresh memory free
  void fill(int memory, uint32_t keep) {
    uint32_t end = capacity(memory);
    runs[memory].clear();
    runs[memory][0] = keep;
    for (uint32_t unit = keep; unit < end; unit++) owner[memory][unit] = kFilled;
    free_units[memory] = keep;
  }

  // Bank choice: earliest candidate with headroom, or the emptiest, ties to the lower stage
  bool choose(int stage_lo, int stage_hi, int policy, uint32_t size, int& stage, uint32_t& addr) const {
    int best = -1;
    uint32_t best_addr = 0;
    for (int candidate = stage_lo; candidate <= stage_hi && candidate < kStages; candidate++) {
      uint32_t where;
      if (!find(candidate, size, where)) continue;
      if (policy == kPlaceEarly && free_units[candidate] >= kEarlyHeadroom) {
        stage = candidate;
        addr = where;
        return true;
      }
      if (best < 0 || free_units[candidate] > free_units[best]) {
        best = candidate;
        best_addr = where;
      }
    }
    if (best < 0) return false;
    stage = best;
    addr = best_addr;
    return true;
  }

  // Units leave the live set when a free is taken and become free when it matures
  void queue(int memory, uint32_t addr, uint32_t size) {
    for (uint32_t unit = addr; unit < addr + size; unit++) owner[memory][unit] = kQueued;
    live_units[memory] -= size;
  }

  void release(int memory, uint32_t addr, uint32_t size) {
    for (uint32_t unit = addr; unit < addr + size; unit++) owner[memory][unit] = 0;
    free_units[memory] += size;
    uint32_t start = addr;
    uint32_t length = size;
    auto next = runs[memory].lower_bound(addr);
    if (next != runs[memory].begin()) {
      auto before = std::prev(next);
      if (before->first + before->second == addr) {
        start = before->first;
        length += before->second;
        runs[memory].erase(before);
      }
    }
    next = runs[memory].lower_bound(addr);
    if (next != runs[memory].end() && next->first == addr + size) {
      length += next->second;
      runs[memory].erase(next);
    }
    runs[memory][start] = length;
  }

  int64_t total_live() const {
    int64_t total = 0;
    for (int memory = 0; memory < kMemories; memory++) total += live_units[memory];
    return total;
  }
};
