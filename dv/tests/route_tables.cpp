#include "route_tables.h"

#include <algorithm>
#include <cmath>
#include <map>

namespace pys {

namespace {

struct Share {
  uint32_t length;
  uint32_t parts;  // per 10,000
};

// IPV4 PARAMETERS
const Share kBgpLengths[] = {
    {8, 5},     {10, 5},    {11, 5},  {12, 10},  {13, 15},  {14, 20}, {15, 20}, {16, 250},
    {17, 100},  {18, 130},  {19, 220}, {20, 500}, {21, 450}, {22, 1200}, {23, 1000}, {24, 5970},
    {25, 20},   {26, 20},   {27, 15},  {28, 15},  {29, 10},  {30, 10},  {32, 10},
};

const Share kBlockLengths[] = {
    {12, 300}, {13, 500}, {14, 800}, {15, 1000}, {16, 2400}, {17, 800},
    {18, 900}, {19, 1300}, {20, 1000}, {21, 500}, {22, 500},
};

constexpr uint32_t kPrefixesPerBlock = 5;
constexpr double kBlockWeightShape = 1.5;  // Pareto shape of the block weights
constexpr uint32_t kShortestInBlock = 16;  // shorter prefixes are placed alone
constexpr uint32_t kPlaceTries = 64;

// IPV6 PARAMETERS
constexpr uint32_t kCustomerProviders = 16;  // /32 each
constexpr uint32_t kCustomerPools = 8;       // /48 pools per provider
constexpr uint32_t kPoolCustomers = 64;      // /56 customers per pool
constexpr uint32_t kCustomerRoutes = 8;      // /64 routes per customer
constexpr uint32_t kAggregateProviders = 16; // /29 each
constexpr uint32_t kProviderRegions = 512;   // /41 regions per provider
constexpr uint32_t kRegionRoutes = 8;        // /48 routes per region

// RANDOM HELPERS
// Only the raw mt19937_64 sequence is used, because the standard distributions differ between libraries
uint64_t below(std::mt19937_64& rng, uint64_t bound) { return rng() % bound; }

double unit_interval(std::mt19937_64& rng) { return static_cast<double>(rng() >> 11) * 0x1.0p-53; }

u128 wide_random(std::mt19937_64& rng) { return (static_cast<u128>(rng()) << 64) | rng(); }

template <typename T>
void shuffle(std::vector<T>& items, std::mt19937_64& rng) {
  for (size_t i = items.size(); i > 1; --i) std::swap(items[i - 1], items[below(rng, i)]);
}

uint32_t next_hop(std::mt19937_64& rng) { return static_cast<uint32_t>(rng() & 0xfffff); }

// Exact counts per length, rounded by largest remainder, in random order
std::vector<uint32_t> quota_lengths(std::mt19937_64& rng, uint32_t count) {
  std::vector<uint32_t> lengths;
  std::vector<std::pair<uint64_t, uint32_t>> remainders;
  for (const Share& share : kBgpLengths) {
    uint64_t scaled = static_cast<uint64_t>(count) * share.parts;
    lengths.insert(lengths.end(), scaled / 10000, share.length);
    remainders.push_back({scaled % 10000, share.length});
  }
  std::stable_sort(remainders.begin(), remainders.end(),
                   [](const auto& a, const auto& b) { return a.first > b.first; });
  for (size_t i = 0; lengths.size() < count; ++i) lengths.push_back(remainders[i % remainders.size()].second);
  shuffle(lengths, rng);
  return lengths;
}

uint32_t pick_share(std::mt19937_64& rng, const Share* shares, size_t size) {
  uint64_t point = below(rng, 10000);
  for (size_t i = 0; i < size; ++i) {
    if (point < shares[i].parts) return shares[i].length;
    point -= shares[i].parts;
  }
  return shares[size - 1].length;
}

// First octet 1 to 223 without 10 and 127, the rest of the address random
u128 unicast_ipv4(std::mt19937_64& rng, uint32_t length) {
  uint32_t octet;
  do {
    octet = 1 + static_cast<uint32_t>(below(rng, 223));
  } while (octet == 10 || octet == 127);
  uint32_t address = (octet << 24) | static_cast<uint32_t>(rng() & 0xffffff);
  return (static_cast<u128>(address) << 96) & prefix_mask(length);
}

// Inside 2000::/3
u128 global_ipv6(std::mt19937_64& rng, uint32_t length) {
  u128 value = (wide_random(rng) >> 3) | (static_cast<u128>(1) << 125);
  return value & prefix_mask(length);
}

u128 field(uint64_t value, uint32_t low_bit_length) { return static_cast<u128>(value) << (128 - low_bit_length); }

}  // namespace

uint64_t table_seed(const std::string& name) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char c : name) {
    hash ^= c;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

// BGP-LIKE IPV4
BgpTableMaker::BgpTableMaker(const std::string& name, uint32_t count) : rng_(table_seed(name)), count_(count) {
  uint32_t blocks = std::max<uint32_t>(1, count / kPrefixesPerBlock);
  std::vector<double> weights;
  for (uint32_t i = 0; i < blocks; ++i) {
    uint32_t length = pick_share(rng_, kBlockLengths, sizeof kBlockLengths / sizeof kBlockLengths[0]);
    blocks_.push_back({unicast_ipv4(rng_, length), length});
    weights.push_back(std::pow(1.0 - unit_interval(rng_), -1.0 / kBlockWeightShape));
  }
  reach_.resize(33);
  for (uint32_t length = kShortestInBlock; length <= 32; ++length) {
    double total = 0;
    for (uint32_t i = 0; i < blocks; ++i) {
      if (blocks_[i].length <= length) total += weights[i];
      reach_[length].push_back(total);
    }
  }
}

u128 BgpTableMaker::place(uint32_t length) {
  if (length >= kShortestInBlock) {
    const std::vector<double>& reach = reach_[length];
    for (uint32_t attempt = 0; attempt < kPlaceTries && reach.back() > 0; ++attempt) {
      double point = unit_interval(rng_) * reach.back();
      size_t index = std::upper_bound(reach.begin(), reach.end(), point) - reach.begin();
      const Block& block = blocks_[std::min(index, blocks_.size() - 1)];
      u128 host = (static_cast<u128>(rng_() & 0xffffffff) << 96) & ~prefix_mask(block.length);
      u128 prefix = (block.base | host) & prefix_mask(length);
      if (!made_.count({prefix, length})) return prefix;
    }
  }

  // Short prefixes, and prefixes whose blocks are full, stand alone
  for (;;) {
    u128 prefix = unicast_ipv4(rng_, length);
    if (!made_.count({prefix, length})) return prefix;
  }
}

Route BgpTableMaker::make(uint32_t vrf, uint32_t length) {
  Route route;
  route.family = kIpv4;
  route.vrf = vrf;
  route.length = length;
  route.prefix = place(length);
  route.next_hop = next_hop(rng_);
  made_.insert({route.prefix, length});
  return route;
}

std::vector<Route> BgpTableMaker::table(uint32_t vrf) {
  std::vector<Route> routes;
  for (uint32_t length : quota_lengths(rng_, count_)) routes.push_back(make(vrf, length));
  return routes;
}

Route BgpTableMaker::another(uint32_t vrf) {
  return make(vrf, pick_share(rng_, kBgpLengths, sizeof kBgpLengths / sizeof kBgpLengths[0]));
}

// EVENLY SPREAD IPV4
std::vector<Route> even_ipv4_table(const std::string& name, uint32_t count, uint32_t vrf) {
  std::mt19937_64 rng(table_seed(name));
  std::set<std::pair<u128, uint32_t>> made;
  std::vector<Route> routes;
  for (uint32_t length : quota_lengths(rng, count)) {
    u128 prefix;
    do {
      prefix = (static_cast<u128>(rng() & 0xffffffff) << 96) & prefix_mask(length);
    } while (!made.insert({prefix, length}).second);
    routes.push_back({kIpv4, vrf, prefix, length, next_hop(rng)});
  }
  return routes;
}

// TABLES IN MANY VRFS
std::vector<Route> vrf_tables(const std::string& name, uint32_t vrfs, uint32_t ipv4_routes, uint32_t ipv6_routes) {
  const u128 documentation = static_cast<u128>(0x20010db8u) << 96;
  std::vector<Route> routes;
  for (uint32_t vrf = 0; vrf < vrfs; ++vrf) {
    std::string suffix = " vrf " + std::to_string(vrf);
    if (ipv4_routes) {
      std::vector<Route> table = BgpTableMaker(name + suffix, ipv4_routes).table(vrf);
      routes.insert(routes.end(), table.begin(), table.end());
    }
    if (ipv6_routes) {
      for (Route route : BgpTableMaker(name + " ipv6" + suffix, ipv6_routes).table(vrf)) {
        route.family = kIpv6;
        route.prefix = documentation | (route.prefix >> 32);
        route.length += 32;
        routes.push_back(route);
      }
    }
  }
  std::mt19937_64 rng(table_seed(name));
  shuffle(routes, rng);
  return routes;
}

// IPV6 PROFILES
// Providers hold /32s, each with /48 pools of /56 customers, and every customer announces /64s 0 to 7
std::vector<Route> ipv6_customer_table(const std::string& name, uint32_t vrf) {
  std::mt19937_64 rng(table_seed(name));
  std::vector<Route> routes;
  std::set<u128> providers;
  while (providers.size() < kCustomerProviders) providers.insert(global_ipv6(rng, 32));
  for (u128 provider : providers) {
    std::set<uint64_t> pools;
    while (pools.size() < kCustomerPools) pools.insert(below(rng, 1u << 16));
    for (uint64_t pool : pools) {
      std::set<uint64_t> customers;
      while (customers.size() < kPoolCustomers) customers.insert(below(rng, 256));
      for (uint64_t customer : customers) {
        u128 base = provider | field(pool, 48) | field(customer, 56);
        for (uint64_t subnet = 0; subnet < kCustomerRoutes; ++subnet)
          routes.push_back({kIpv6, vrf, base | field(subnet, 64), 64, next_hop(rng)});
      }
    }
  }
  shuffle(routes, rng);
  return routes;
}

// Providers hold /29s, each with /41 regions of eight /48s
std::vector<Route> ipv6_aggregate_table(const std::string& name, uint32_t vrf) {
  std::mt19937_64 rng(table_seed(name));
  std::vector<Route> routes;
  std::set<u128> providers;
  while (providers.size() < kAggregateProviders) providers.insert(global_ipv6(rng, 29));
  for (u128 provider : providers) {
    std::set<uint64_t> regions;
    while (regions.size() < kProviderRegions) regions.insert(below(rng, 1u << 12));
    for (uint64_t region : regions) {
      std::set<uint64_t> sites;
      while (sites.size() < kRegionRoutes) sites.insert(below(rng, 128));
      for (uint64_t site : sites)
        routes.push_back({kIpv6, vrf, provider | field(region, 41) | field(site, 48), 48, next_hop(rng)});
    }
  }
  shuffle(routes, rng);
  return routes;
}

std::vector<Route> ipv6_host_table(const std::string& name, uint32_t count, uint32_t vrf) {
  std::mt19937_64 rng(table_seed(name));
  std::set<u128> made;
  std::vector<Route> routes;
  while (routes.size() < count) {
    u128 address = global_ipv6(rng, 128);
    if (made.insert(address).second) routes.push_back({kIpv6, vrf, address, 128, next_hop(rng)});
  }
  return routes;
}

std::string length_histogram(const std::vector<Route>& routes) {
  std::map<uint32_t, uint32_t> counts;
  for (const Route& route : routes) ++counts[route.length];
  std::string text;
  for (const auto& [length, count] : counts)
    text += (text.empty() ? "/" : " /") + std::to_string(length) + " " + std::to_string(count);
  return text;
}

}  // namespace pys
