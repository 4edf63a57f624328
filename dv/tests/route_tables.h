#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "lpm_model.h"

namespace pys {

// A table seed is a hash of its name, so every generated table can be named in a log or a document
uint64_t table_seed(const std::string& name);

// BGP-like IPv4 prefixes, clustered in allocated blocks
class BgpTableMaker {
 public:
  BgpTableMaker(const std::string& name, uint32_t count);

  // The table of the constructor's count, in load order, with exact length shares
  std::vector<Route> table(uint32_t vrf);

  // One more prefix from the same blocks and length shares, never one already made
  Route another(uint32_t vrf);

 private:
  struct Block {
    u128 base;
    uint32_t length;
  };

  u128 place(uint32_t length);
  Route make(uint32_t vrf, uint32_t length);

  std::mt19937_64 rng_;
  uint32_t count_;
  std::vector<Block> blocks_;
  std::vector<std::vector<double>> reach_;  // cumulative block weight by prefix length
  std::set<std::pair<u128, uint32_t>> made_;
};

std::vector<Route> even_ipv4_table(const std::string& name, uint32_t count, uint32_t vrf);

// A small BGP-like table in each of VRFs 0 to vrfs - 1, loaded in one random order over all of them. The IPv6
// tables are BGP-like IPv4 tables moved below 2001:db8::/32.
std::vector<Route> vrf_tables(const std::string& name, uint32_t vrfs, uint32_t ipv4_routes, uint32_t ipv6_routes);

// IPv6 profiles
std::vector<Route> ipv6_customer_table(const std::string& name, uint32_t vrf);
std::vector<Route> ipv6_aggregate_table(const std::string& name, uint32_t vrf);
std::vector<Route> ipv6_host_table(const std::string& name, uint32_t count, uint32_t vrf);

// Prefixes per length, for the logs
std::string length_histogram(const std::vector<Route>& routes);

}  // namespace pys
