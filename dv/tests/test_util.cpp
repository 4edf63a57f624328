#include "test_util.h"

#include <algorithm>
#include <fstream>
#include <set>
#include <sstream>
#include <tuple>

namespace pys {

u128 address(Harness& harness, uint32_t family, const std::string& text) {
  u128 value = 0;
  if (!parse_key(text, family, value)) harness.fatal("cannot parse address " + text);
  return value;
}

void start(Harness& harness) {
  harness.reset(8);
  if (!harness.wait_command_ready()) harness.fatal("command port never became ready after reset");
}

void drain(Harness& harness) {
  if (!harness.drain()) harness.fatal("commands or lookups did not drain");
}

// Lets the reclamation queue empty, then checks memory ownership and accounting
void settle(Harness& harness, const std::string& when) {
  drain(harness);
  harness.run(4 * kLatency);
  harness.wait_allocator_quiet(50000);
  harness.audit(true, when);
}

u128 random_bits(std::mt19937_64& rng) { return (static_cast<u128>(rng()) << 64) | rng(); }

// Lookups at the prefix, at its last address, inside it and just outside it
void probe(Harness& harness, uint32_t family, uint32_t vrf, u128 prefix, uint32_t length) {
  u128 mask = prefix_mask(length);
  u128 inside = family == kIpv4 ? prefix_mask(32) : ~u128(0);
  harness.lookup(family, vrf, prefix);
  harness.lookup(family, vrf, (prefix | ~mask) & inside);
  harness.lookup(family, vrf, (prefix | (random_bits(harness.rng) & ~mask)) & inside);
  if (length > 0) harness.lookup(family, vrf, prefix ^ (static_cast<u128>(1) << (128 - length)));
}

// A test fails when an event it exists to reach never happened
void cover(Harness& harness, bool reached, const std::string& what) {
  if (!reached) harness.error("not reached: " + what);
}

void cover_statuses(Harness& harness, std::initializer_list<uint32_t> statuses) {
  for (uint32_t status : statuses)
    cover(harness, harness.stats.status_count[status] > 0, std::string("a completion with status ") + cpl_status_name(status));
}

void cover_results(Harness& harness, std::initializer_list<uint32_t> statuses) {
  for (uint32_t status : statuses)
    cover(harness, harness.stats.result_count[status] > 0, std::string("a lookup result ") + lookup_status_name(status));
}

void flush_lookups(Harness& harness) {
  harness.run_until([&harness] { return harness.lookups_idle(); }, 100000, "directed lookups");
}

// Route tables in text: "route FAMILY VRF PREFIX/LENGTH NEXT_HOP", "delete FAMILY VRF PREFIX/LENGTH",
// "lookup FAMILY VRF ADDRESS"
void run_case(Harness& harness, const TestContext& context, const std::string& file) {
  std::string path = context.cases + "/" + file;
  std::ifstream input(path);
  if (context.cases.empty() || !input) harness.fatal("cannot open case file " + file);

  std::string line;
  int number = 0;
  bool lookups_pending = false;
  while (std::getline(input, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string verb, family_text, target;
    uint32_t vrf = 0, next_hop = 0;
    fields >> verb >> family_text >> vrf >> target;
    if (verb == "route") fields >> next_hop;
    uint32_t family = family_text == "ipv6" ? kIpv6 : kIpv4;
    std::string rest;
    bool bad = fields.fail() || (fields >> rest) || (family_text != "ipv4" && family_text != "ipv6") || vrf > 4095;
    if (bad) harness.fatal(file + " line " + std::to_string(number) + " not understood: " + line);

    if (verb == "lookup") {
      harness.lookup(family, vrf, address(harness, family, target));
      lookups_pending = true;
      continue;
    }
    size_t slash = target.find('/');
    if (slash == std::string::npos || (verb != "route" && verb != "delete"))
      harness.fatal(file + " line " + std::to_string(number) + " not understood: " + line);
    u128 prefix = address(harness, family, target.substr(0, slash));
    uint32_t length = std::stoul(target.substr(slash + 1));
    if (lookups_pending) flush_lookups(harness);
    lookups_pending = false;
    if (verb == "route")
      harness.insert(family, vrf, prefix, length, next_hop);
    else
      harness.remove(family, vrf, prefix, length);
    drain(harness);
  }
  flush_lookups(harness);
}

// IPv6 pair that differs only in the last bits, so the second insert builds a chain of lists down to level 15
u128 chain_base(uint32_t index) { return static_cast<u128>(index & 511) << 119 | static_cast<u128>(0xabcd) << 64; }

void add_chain(Harness& harness, uint32_t vrf, uint32_t index, uint32_t next_hop) {
  harness.insert(kIpv6, vrf, chain_base(index) | 1, 128, next_hop);
  harness.insert(kIpv6, vrf, chain_base(index) | 2, 128, next_hop + 1);
}

// Internal nodes land in early banks, which pushes the emptiest bank, and so leaves, late
void prefill_early_banks(Harness& harness, uint32_t vrf) {
  for (uint32_t index = 0; index < 6; ++index) add_chain(harness, vrf, index, 500 + 2 * index);
  drain(harness);
}

void track_shape(Harness& harness, ShapeTracker& tracker) {
  auto earlier = harness.on_completion;
  harness.on_completion = [&tracker, earlier](const Command& command, const Completion& completion) {
    if (completion.status <= kDeleted) tracker.commit(command);
    if (earlier) earlier(command, completion);
  };
}

bool check_tracked_shape(Harness& harness, const ShapeTracker& tracker, const std::string& when,
                         const TableList& tables) {
  if (!harness.audit(false, when)) return false;
  auto wanted = [&tables](uint32_t family, uint32_t vrf) {
    return tables.empty() || std::find(tables.begin(), tables.end(), std::make_pair(family, vrf)) != tables.end();
  };

  // The tracker sees completions and the audit sees memory, so both must hold the same routes
  std::set<std::tuple<uint32_t, uint32_t, u128, uint32_t>> tracked, modelled;
  for (const Route& route : tracker.routes())
    if (wanted(route.family, route.vrf)) tracked.insert({route.family, route.vrf, route.prefix, route.length});
  for (const Route& route : harness.model.routes(harness.design_version()))
    if (route.length > 0 && wanted(route.family, route.vrf))
      modelled.insert({route.family, route.vrf, route.prefix, route.length});
  if (tracked != modelled) {
    harness.error("node shape " + when + ": the shape tracker holds " + std::to_string(tracked.size()) +
                  " routes and the model " + std::to_string(modelled.size()));
    return false;
  }

  std::vector<ShapeNode> found, expected;
  for (const ShapeNode& node : harness.last_audit.shape)
    if (wanted(node.family, node.vrf)) found.push_back(node);
  for (const ShapeNode& node : tracker.shape())
    if (wanted(node.family, node.vrf)) expected.push_back(node);
  std::vector<std::string> problems = compare_shape(found, expected, false);
  for (const std::string& problem : problems) harness.error("node shape " + when + ": " + problem);
  return problems.empty();
}

}  // namespace pys
