#pragma once

#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "tests.h"

namespace pys {

// HELPERS
u128 address(Harness& harness, uint32_t family, const std::string& text);
void start(Harness& harness);
void drain(Harness& harness);
void settle(Harness& harness, const std::string& when);
u128 random_bits(std::mt19937_64& rng);
void probe(Harness& harness, uint32_t family, uint32_t vrf, u128 prefix, uint32_t length);
void cover(Harness& harness, bool reached, const std::string& what);
void cover_statuses(Harness& harness, std::initializer_list<uint32_t> statuses);
void cover_results(Harness& harness, std::initializer_list<uint32_t> statuses);
void flush_lookups(Harness& harness);
void run_case(Harness& harness, const TestContext& context, const std::string& file);
u128 chain_base(uint32_t index);
void add_chain(Harness& harness, uint32_t vrf, uint32_t index, uint32_t next_hop);
void prefill_early_banks(Harness& harness, uint32_t vrf);

// NODE KIND TRACKING
using TableList = std::vector<std::pair<uint32_t, uint32_t>>;  // {family, vrf}, every table when empty
// Feeds each command that commits to the tracker, keeping any completion hook already set
void track_shape(Harness& harness, ShapeTracker& tracker);
// Audits, then compares the tables in memory node by node, kinds included, with the tracker's trie
bool check_tracked_shape(Harness& harness, const ShapeTracker& tracker, const std::string& when,
                         const TableList& tables);


// Random lookups near known prefixes, in their tables and in others
struct KeyPool {
  std::vector<Route> prefixes;
  std::vector<std::pair<uint32_t, uint32_t>> tables;

  void add(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length) {
    prefixes.push_back({family, vrf, prefix, length, 0});
    auto table = std::make_pair(family, vrf);
    if (std::find(tables.begin(), tables.end(), table) == tables.end()) tables.push_back(table);
  }

  LookupKey pick(std::mt19937_64& rng) const {
    LookupKey key;
    if (prefixes.empty() || rng() % 16 == 0) {
      key.family = rng() & 1;
      key.vrf = tables.empty() || rng() % 2 ? rng() & 0xfff : tables[rng() % tables.size()].second;
      key.address = random_bits(rng);
    } else {
      const Route& route = prefixes[rng() % prefixes.size()];
      key.family = route.family;
      key.vrf = route.vrf;
      u128 host = random_bits(rng);
      uint32_t choice = rng() % 8;
      if (choice == 0) host = 0;
      if (choice == 1) host = ~u128(0);
      key.address = (route.prefix & prefix_mask(route.length)) | (host & ~prefix_mask(route.length));
      if (choice == 2 && route.length > 0) key.address ^= static_cast<u128>(1) << (128 - route.length);
      if (rng() % 32 == 0) key.vrf = (key.vrf + 1) & 0xfff;
    }
    if (key.family == kIpv4) key.address &= prefix_mask(32);
    return key;
  }
};


// Clustered prefixes, so that lists, bitmaps and chains appear
struct PrefixMaker {
  std::vector<u128> bases[2];

  explicit PrefixMaker(std::mt19937_64& rng) {
    for (uint32_t family = 0; family < 2; ++family)
      for (int i = 0; i < 6; ++i) bases[family].push_back(random_bits(rng) & prefix_mask(family ? 128 : 32));
  }

  uint32_t length(std::mt19937_64& rng, uint32_t family) const {
    static const uint32_t v4[] = {8, 12, 15, 16, 17, 20, 22, 23, 24, 24, 24, 25, 26, 28, 31, 32, 32};
    static const uint32_t v6[] = {16, 24, 32, 40, 47, 48, 48, 56, 63, 64, 64, 72, 96, 120, 127, 128, 128};
    if (rng() % 8 == 0) return static_cast<uint32_t>(1 + rng() % family_width(family));
    return family == kIpv4 ? v4[rng() % 17] : v6[rng() % 17];
  }

  // Prefixes in the region of one of two fixed nodes, which fill until they turn into bitmap nodes
  void dense(std::mt19937_64& rng, uint32_t family, u128& prefix, uint32_t& length) const {
    uint32_t which = rng() & 1;
    uint32_t level = family == kIpv4 ? 1 + which : 1 + 2 * which;
    uint32_t depth = 8 * level + 1;
    uint32_t extra = static_cast<uint32_t>(rng() % 10);
    length = extra < 8 ? depth + extra : depth + 8 + static_cast<uint32_t>(rng() % 8);
    prefix = ((bases[family][which] & prefix_mask(depth)) | (random_bits(rng) & ~prefix_mask(depth))) &
             prefix_mask(length) & prefix_mask(family_width(family));
  }

  u128 prefix(std::mt19937_64& rng, uint32_t family, uint32_t length) const {
    u128 base = bases[family][rng() % bases[family].size()];
    uint32_t shared = static_cast<uint32_t>(rng() % (family_width(family) + 1));
    u128 value = (base & prefix_mask(shared)) | (random_bits(rng) & ~prefix_mask(shared));
    return value & prefix_mask(length) & prefix_mask(family_width(family));
  }
};

}  // namespace pys
