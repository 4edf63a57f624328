#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

using u128 = unsigned __int128;

// GEOMETRY
static const int kStages = 20;
static const int kBankUnits = 32768;
static const int kBankRows = 2048;
static const int kRootEntries = 8192;
static const int kResultEntries = 393216;
static const int kResultRows = 49152;
static const int kMemResultIndex = 20;  // allocator model index of the result memory
static const int kTargetRoot = 20;      // bus target index of the root table
static const int kTargetResult = 21;
static const int kTargets = 22;
static const int kLookupLatency = 46;
static const int kRootListResv = 16;   // a level-0 list node's units for its conversion
static const int kReserveUnits = 1024;  // one reserve block per bank, never usable headroom

static const int kMemBank = 0;
static const int kMemRoot = 1;
static const int kMemResult = 2;

static const int kCodeNone = 0;
static const int kCodeLeaf = 1;
static const int kCodeList = 2;
static const int kCodeBitmap = 3;

static const int kEditNone = 0;
static const int kEditInsert = 1;
static const int kEditRemove = 2;

static const int kPlaceEarly = 0;
static const int kPlaceEmpty = 1;
static const int kPlaceRoom = 2;

// BIT ACCESS
// Field access on little-endian arrays of 32-bit words, as Verilator lays out wide ports.
static inline uint64_t get_bits(const uint32_t* words, int lo, int width) {
  uint64_t value = 0;
  int done = 0;
  while (done < width) {
    int pos = lo + done;
    int shift = pos & 31;
    int take = std::min(32 - shift, width - done);
    uint64_t mask = (take == 32) ? 0xffffffffull : ((1ull << take) - 1);
    value |= ((uint64_t(words[pos >> 5]) >> shift) & mask) << done;
    done += take;
  }
  return value;
}

static inline void set_bits(uint32_t* words, int lo, int width, uint64_t value) {
  int done = 0;
  while (done < width) {
    int pos = lo + done;
    int shift = pos & 31;
    int take = std::min(32 - shift, width - done);
    uint64_t mask = (take == 32) ? 0xffffffffull : ((1ull << take) - 1);
    uint32_t part = uint32_t((value >> done) & mask);
    words[pos >> 5] = (words[pos >> 5] & ~uint32_t(mask << shift)) | (part << shift);
    done += take;
  }
}

static inline u128 get_wide(const uint32_t* words, int lo, int width) {
  if (width <= 64) return get_bits(words, lo, width);
  u128 low = get_bits(words, lo, 64);
  u128 high = get_bits(words, lo + 64, width - 64);
  return low | (high << 64);
}

static inline void set_wide(uint32_t* words, int lo, int width, u128 value) {
  if (width <= 64) {
    set_bits(words, lo, width, uint64_t(value));
    return;
  }
  set_bits(words, lo, 64, uint64_t(value));
  set_bits(words, lo + 64, width - 64, uint64_t(value >> 64));
}

static inline u128 prefix_mask(int length) {
  if (length <= 0) return 0;
  if (length >= 128) return ~u128(0);
  return ~u128(0) << (128 - length);
}

static inline std::string key_text(u128 key, int family) {
  char text[64];
  if (family == 0) {
    uint32_t v4 = uint32_t(key >> 96);
    std::snprintf(text, sizeof text, "%u.%u.%u.%u", v4 >> 24, (v4 >> 16) & 255, (v4 >> 8) & 255, v4 & 255);
    return text;
  }
  std::string out;
  for (int group = 0; group < 8; group++) {
    unsigned value = unsigned(key >> (112 - 16 * group)) & 0xffff;
    std::snprintf(text, sizeof text, group ? ":%x" : "%x", value);
    out += text;
  }
  return out;
}

static inline std::string route_text(u128 prefix, int length, int family) {
  return key_text(prefix, family) + "/" + std::to_string(length);
}

// MEMORY MODEL
// Node banks in 64-bit units, the root table with its valid flops and the result memory in entries.
struct MemoryModel {
  std::vector<uint64_t> bank[kStages];
  std::vector<u128> root;
  std::vector<uint8_t> root_valid;
  std::vector<uint32_t> result;

  void randomize(std::mt19937_64& rng) {
    for (int stage = 0; stage < kStages; stage++) {
      bank[stage].resize(kBankUnits);
      for (auto& unit : bank[stage]) unit = rng();
    }
    root.resize(kRootEntries);
    root_valid.assign(kRootEntries, 0);
    for (auto& entry : root) entry = (u128(rng()) | (u128(rng()) << 64)) & ((u128(1) << 65) - 1);
    result.resize(kResultEntries);
    for (auto& entry : result) entry = uint32_t(rng()) & 0xfffff;
  }

  u128 root_read(int index) const { return root_valid[index] ? root[index] : u128(0); }

  void bank_read_units(int stage, uint32_t addr, int count, std::vector<uint32_t>& words) const {
    words.assign(2 * count, 0);
    for (int k = 0; k < count; k++) {
      uint64_t unit = bank[stage][(addr + k) % kBankUnits];
      words[2 * k] = uint32_t(unit);
      words[2 * k + 1] = uint32_t(unit >> 32);
    }
  }
};
