#pragma once

#include "engine_env.h"

// Independent stand-in for the node allocator: first fit on aligned power-of-two
// boundaries over free runs, with the bank choice of the placement policies.
struct Allocation {
  int memory = 0;      // 0 to 19 a bank, 20 the result memory
  uint32_t addr = 0;
  uint32_t size = 0;   // units, or entries rounded up to pairs
  uint32_t resv = 0;   // units added to the bank's reservation
  int command = 0;
};

// What a request asks of the bank choice
struct Placement {
  int stage_lo = 0;
  int stage_hi = 0;
  int stage_pref = 0;
  uint32_t mask = 0;  // banks left out
  int policy = 0;
  uint32_t resv = 0;
  bool covered = false;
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
  int64_t reserved[kMemories] = {};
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
      reserved[memory] = 0;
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

  int take(int memory, uint32_t addr, uint32_t size, int command, uint32_t resv = 0) {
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
    record.resv = resv;
    reserved[memory] += resv;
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

  // Free units in aligned 64-unit blocks, less one reserve block of 1,024 units
  int64_t usable(int memory) const {
    int64_t total = 0;
    for (const auto& run : runs[memory]) {
      uint64_t start = (uint64_t(run.first) + 63) / 64 * 64;
      uint64_t end = (uint64_t(run.first) + run.second) / 64 * 64;
      if (end > start) total += int64_t(end - start);
    }
    return std::max<int64_t>(0, total - kReserveUnits);
  }

  int64_t spare(int memory) const { return usable(memory) - reserved[memory]; }

  bool admits(int memory, uint32_t size, const Placement& place) const {
    return place.covered || spare(memory) >= int64_t(size) + int64_t(place.resv);
  }

  // Bank choice by the placement policies, ties to the lower stage. A bank that does not admit the
  // block is taken only when no bank does, by the largest spare.
  bool choose(const Placement& place, uint32_t size, int& stage, uint32_t& addr, bool& admitted) const {
    std::vector<int> fits;
    for (int candidate = place.stage_lo; candidate <= place.stage_hi && candidate < kStages; candidate++) {
      uint32_t where;
      if ((place.mask >> candidate) & 1) continue;
      if (find(candidate, size, where)) fits.push_back(candidate);
    }
    if (fits.empty()) return false;
    int pick = -1;
    auto better = [&](int candidate, int current) {
      if (current < 0) return true;
      if (place.policy == kPlaceEmpty) return free_units[candidate] > free_units[current];
      return spare(candidate) > spare(current);
    };
    if (place.policy == kPlaceRoom) {
      for (int candidate : fits)
        if (admits(candidate, size, place) && better(candidate, pick)) pick = candidate;
    } else {
      for (int pass = 0; pass < 2 && pick < 0; pass++) {
        int from = pass == 0 ? place.stage_pref : place.stage_lo;
        for (int candidate : fits) {
          if (candidate < from || !admits(candidate, size, place)) continue;
          if (place.policy == kPlaceEarly) {
            pick = candidate;
            break;
          }
          if (better(candidate, pick)) pick = candidate;
        }
      }
    }
    admitted = pick >= 0;
    if (pick < 0) {
      for (int candidate : fits)
        if (pick < 0 || spare(candidate) > spare(pick)) pick = candidate;
    }
    stage = pick;
    find(pick, size, addr);
    return true;
  }

  // Units leave the live set when a free is taken and become free when it matures
  void queue(int memory, uint32_t addr, uint32_t size, uint32_t resv = 0) {
    reserved[memory] -= resv;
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
