#include "model_selftest.h"

#include "trie_shape.h"

#include <cstdio>
#include <map>
#include <random>
#include <tuple>

namespace pys {

namespace {

struct Checker {
  uint64_t errors = 0;
  void expect(bool ok, const std::string& what) {
    if (ok) return;
    if (errors < 40) printf("ERROR model: %s\n", what.c_str());
    ++errors;
  }
};

u128 key(uint32_t family, const char* text) {
  u128 value = 0;
  if (!parse_key(text, family, value)) printf("ERROR model: cannot parse %s\n", text);
  return value;
}

Command make(uint32_t opcode, uint32_t family, uint32_t vrf, const char* prefix, uint32_t length, uint32_t next_hop,
             uint32_t tag) {
  Command command;
  command.opcode = opcode;
  command.family = family;
  command.vrf = vrf;
  command.prefix = key(family, prefix);
  command.length = length;
  command.next_hop = next_hop;
  command.tag = tag;
  return command;
}

bool frame(CommandFramer& framer, const std::vector<Beat>& beats, std::vector<Command>& out) {
  Command command;
  bool any = false;
  for (const Beat& beat : beats)
    if (framer.push(beat, command)) {
      out.push_back(command);
      any = true;
    }
  return any;
}

// Linear scan over the route list, kept apart from the trie on purpose
LookupResult scan(const std::map<std::tuple<uint32_t, uint32_t, uint32_t, u128>, uint32_t>& table, uint32_t family,
                  uint32_t vrf, u128 address) {
  LookupResult best;
  bool found = false;
  for (const auto& route : table) {
    uint32_t route_family, route_vrf, length;
    u128 prefix;
    std::tie(route_family, route_vrf, length, prefix) = route.first;
    if (route_family != family || route_vrf != vrf) continue;
    if ((address & prefix_mask(length)) != prefix) continue;
    if (!found || length > best.length) {
      found = true;
      best.length = length;
      best.next_hop = route.second;
    }
  }
  if (found) best.status = best.length ? kHit : kDefault;
  return best;
}

void check_walkthrough(Checker& check) {
  RouteModel model;
  model.apply(make(kOpInsert, kIpv4, 0, "0.0.0.0", 0, 1, 1));
  model.apply(make(kOpInsert, kIpv4, 0, "192.168.0.0", 16, 2, 2));
  model.apply(make(kOpInsert, kIpv4, 0, "192.168.1.0", 24, 3, 3));
  model.apply(make(kOpInsert, kIpv4, 0, "192.168.1.128", 25, 4, 4));
  check.expect(model.lookup(kIpv4, 0, key(kIpv4, "192.168.1.200")) == LookupResult{kHit, 4, 25},
               "walk-through 192.168.1.200");
  check.expect(model.lookup(kIpv4, 0, key(kIpv4, "192.168.1.10")) == LookupResult{kHit, 3, 24},
               "walk-through 192.168.1.10");
  check.expect(model.lookup(kIpv4, 0, key(kIpv4, "8.8.8.8")) == LookupResult{kDefault, 1, 0}, "walk-through 8.8.8.8");
  check.expect(model.lookup(kIpv4, 1, key(kIpv4, "8.8.8.8")) == LookupResult{kMiss, 0, 0}, "empty VRF misses");
  check.expect(model.lookup(kIpv6, 0, key(kIpv6, "::")) == LookupResult{kMiss, 0, 0}, "other family misses");
}

void check_statuses(Checker& check) {
  RouteModel model;
  Completion done = model.apply(make(kOpInsert, kIpv6, 4095, "2001:db8::", 32, 10, 7));
  check.expect(done == Completion{1, kInserted, 7}, "insert " + done.str());
  done = model.apply(make(kOpInsert, kIpv6, 4095, "2001:db8::", 32, 11, 8));
  check.expect(done == Completion{2, kReplaced, 8}, "replace " + done.str());
  done = model.apply(make(kOpDelete, kIpv6, 4095, "2001:db9::", 32, 0, 9));
  check.expect(done == Completion{2, kNotFound, 9}, "absent delete " + done.str());
  done = model.apply(make(kOpDelete, kIpv6, 4094, "2001:db8::", 32, 0, 10));
  check.expect(done == Completion{2, kNotFound, 10}, "delete in another VRF " + done.str());
  u128 address = key(kIpv6, "2001:db8::1");
  check.expect(model.lookup(kIpv6, 4095, address, 0) == LookupResult{kMiss, 0, 0}, "version 0");
  check.expect(model.lookup(kIpv6, 4095, address, 1) == LookupResult{kHit, 10, 32}, "version 1");
  check.expect(model.lookup(kIpv6, 4095, address, 2) == LookupResult{kHit, 11, 32}, "version 2");
  done = model.apply(make(kOpDelete, kIpv6, 4095, "2001:db8:ffff::", 32, 0, 11));
  check.expect(done == Completion{3, kDeleted, 11}, "delete clears host bits " + done.str());
  check.expect(model.lookup(kIpv6, 4095, address) == LookupResult{kMiss, 0, 0}, "deleted");
  check.expect(model.lookup(kIpv6, 4095, address, 2) == LookupResult{kHit, 11, 32}, "old version kept");
  check.expect(model.route_count() == 0, "route count after delete");

  done = model.apply(make(kOpInsert, kIpv4, 3, "10.1.2.3", 8, 5, 12));
  check.expect(done == Completion{4, kInserted, 12}, "insert with host bits " + done.str());
  uint32_t next_hop = 0;
  check.expect(model.find(kIpv4, 3, key(kIpv4, "10.0.0.0"), 8, 4, next_hop) && next_hop == 5, "host bits cleared");
  check.expect(model.undo_last() && model.version() == 3 && model.route_count() == 0, "undo");
  check.expect(model.lookup(kIpv4, 3, key(kIpv4, "10.0.0.1")) == LookupResult{kMiss, 0, 0}, "undone insert");

  model.apply(make(kOpInsert, kIpv4, 3, "255.255.255.255", 32, 0xfffff, 13));
  check.expect(model.lookup(kIpv4, 3, key(kIpv4, "255.255.255.255")) == LookupResult{kHit, 0xfffff, 32}, "/32");
  model.apply(make(kOpInsert, kIpv6, 3, "ffff:ffff:ffff:ffff:ffff:ffff:ffff:ffff", 128, 6, 14));
  check.expect(model.lookup(kIpv6, 3, ~u128(0)) == LookupResult{kHit, 6, 128}, "/128");
  check.expect(model.lookup(kIpv6, 3, ~u128(0) - 1) == LookupResult{kMiss, 0, 0}, "/128 neighbour");
  check.expect(model.routes().size() == 2, "route list");

  // Completion decode of every code of the field
  static const char* names[kCplStatusCodes] = {"inserted",  "replaced",  "deleted",        "not-found",
                                               "no-memory", "malformed", "internal-error", "bad-status"};
  for (uint32_t code = 0; code < kCplStatusCodes; ++code) {
    uint64_t word = (uint64_t{0x89abcdef} << 32) | (uint64_t{code} << 16) | 0xbeef;
    Completion decoded = decode_completion(word);
    check.expect(decoded == Completion{0x89abcdef, code, 0xbeef}, "decode of status code " + std::to_string(code));
    check.expect(std::string(cpl_status_name(code)) == names[code], "name of status code " + std::to_string(code));
  }
}

void check_framing(Checker& check) {
  CommandFramer framer;
  std::vector<Command> out;

  // Well formed, with ignored bits set
  std::vector<Beat> beats = encode_command(kOpInsert, kIpv4, 12, key(kIpv4, "10.1.2.3"), 16, 99, 0xbeef);
  beats[1].data |= 0xffffffffull;
  beats[0].data |= 7ull << 56;
  frame(framer, beats, out);
  check.expect(out.size() == 1 && !out[0].malformed && out[0].prefix == key(kIpv4, "10.1.0.0") && out[0].length == 16 &&
                   out[0].tag == 0xbeef && out[0].next_hop == 99 && out[0].vrf == 12,
               "well formed IPv4 command");

  // Bad opcodes and lengths
  for (uint32_t opcode : {0u, 3u, 15u}) {
    out.clear();
    frame(framer, encode_command(opcode, kIpv6, 1, 0, 8, 1, 2), out);
    check.expect(out.size() == 1 && out[0].malformed, "opcode " + std::to_string(opcode));
  }
  out.clear();
  frame(framer, encode_command(kOpInsert, kIpv4, 1, 0, 33, 1, 2), out);
  frame(framer, encode_command(kOpDelete, kIpv6, 1, 0, 129, 1, 2), out);
  frame(framer, encode_command(kOpInsert, kIpv4, 1, 0, 32, 1, 2), out);
  frame(framer, encode_command(kOpInsert, kIpv6, 1, 0, 128, 1, 2), out);
  check.expect(out.size() == 4 && out[0].malformed && out[1].malformed && !out[2].malformed && !out[3].malformed,
               "length limits");

  // Early TLAST, one-beat commands
  out.clear();
  frame(framer, {{command_header(kOpInsert, kIpv4, 8, 0, 5, 1), true}}, out);
  frame(framer, {{command_header(kOpInsert, kIpv6, 8, 0, 6, 1), true}}, out);
  frame(framer, {{command_header(kOpInsert, kIpv6, 8, 0, 7, 1), false}, {0, true}}, out);
  check.expect(out.size() == 3 && out[0].malformed && out[1].malformed && out[2].malformed && out[0].tag == 5 &&
                   out[2].tag == 7 && framer.idle(),
               "early TLAST");

  // Missing TLAST discards up to the next TLAST and completes once
  out.clear();
  frame(framer, {{command_header(kOpInsert, kIpv4, 8, 0, 8, 1), false}, {0, false}}, out);
  check.expect(out.size() == 1 && out[0].malformed && !framer.idle(), "missing TLAST");
  frame(framer, {{command_header(kOpInsert, kIpv4, 8, 0, 9, 1), false}, {0, false}, {0, true}}, out);
  check.expect(out.size() == 1 && framer.idle(), "discarded beats");
  frame(framer, encode_command(kOpInsert, kIpv6, 2, 0, 0, 4, 10), out);
  check.expect(out.size() == 2 && !out[1].malformed && out[1].tag == 10, "framing resumes");
}

void check_random(Checker& check, uint64_t seed) {
  std::mt19937_64 rng(seed);
  RouteModel model;
  std::vector<std::map<std::tuple<uint32_t, uint32_t, uint32_t, u128>, uint32_t>> history(1);
  const u128 bases[] = {key(kIpv6, "2001:db8::"), key(kIpv6, "fe80::"), key(kIpv4, "10.0.0.0"),
                        key(kIpv4, "192.168.0.0")};

  for (int step = 0; step < 3000; ++step) {
    uint32_t family = rng() & 1;
    uint32_t vrf = rng() % 3;
    uint32_t width = family_width(family);
    uint32_t length = rng() % 4 == 0 ? static_cast<uint32_t>(rng() % (width + 1)) : width / 2 + rng() % (width / 2 + 1);
    u128 prefix = (bases[(family ? 0 : 2) + (rng() & 1)] ^ (static_cast<u128>(rng()) << 64) >> (rng() % 40 + 8)) &
                  prefix_mask(length);
    if (family == kIpv4) prefix &= prefix_mask(32);
    Command command;
    command.opcode = rng() % 3 ? kOpInsert : kOpDelete;
    command.family = family;
    command.vrf = vrf;
    command.prefix = prefix;
    command.length = length;
    command.next_hop = static_cast<uint32_t>(rng() & 0xfffff);

    auto table = history.back();
    auto route_key = std::make_tuple(family, vrf, length, prefix);
    bool present = table.count(route_key) != 0;
    Completion done = model.apply(command);
    uint32_t status = command.opcode == kOpInsert ? (present ? kReplaced : kInserted) : (present ? kDeleted : kNotFound);
    check.expect(done.status == status, "random status at step " + std::to_string(step));
    if (command.opcode == kOpInsert)
      table[route_key] = command.next_hop;
    else
      table.erase(route_key);
    if (status != kNotFound) history.push_back(table);
    check.expect(model.version() + 1 == history.size(), "random version at step " + std::to_string(step));

    for (int probe = 0; probe < 4; ++probe) {
      uint32_t version = static_cast<uint32_t>(rng() % history.size());
      u128 address = (prefix ^ (static_cast<u128>(rng()) >> (rng() % 64))) & prefix_mask(width);
      if (probe == 0) address = prefix;
      LookupResult want = scan(history[version], family, vrf, address);
      LookupResult got = model.lookup(family, vrf, address, version);
      check.expect(got == want, "random lookup " + key_string(family, address) + " version " +
                                    std::to_string(version) + ": trie " + got.str() + ", scan " + want.str());
    }
  }

  std::vector<Route> routes = model.routes();
  check.expect(routes.size() == history.back().size() && routes.size() == model.route_count(), "random route list");
}

// Expected trie of the walk-through table, worked by hand from the trie geometry
void check_shape(Checker& check) {
  std::vector<Route> routes = {{kIpv4, 9, key(kIpv4, "192.168.0.0"), 16, 1},
                               {kIpv4, 9, key(kIpv4, "192.168.1.0"), 24, 2},
                               {kIpv4, 9, key(kIpv4, "192.168.1.128"), 25, 3},
                               {kIpv4, 9, key(kIpv4, "10.0.0.0"), 8, 4}};
  std::vector<ShapeNode> nodes = expected_shape(routes);
  ShapeTotals totals = shape_totals(nodes, kIpv4, 9);
  check.expect(nodes.size() == 5, "walk-through shape has " + std::to_string(nodes.size()) + " nodes, not 5");
  check.expect(totals.kinds[kKindLeaf] == 2 && totals.kinds[kKindList] == 3 && totals.kinds[kKindBitmap] == 0,
               "walk-through shape kinds: " + totals.str());
  check.expect(totals.node_units == 14 && totals.result_entries == 4, "walk-through shape units: " + totals.str());

  // Seventeen /16s make a level-1 bitmap node below a level-0 list, and a churned node in the gap may stay one
  std::vector<Route> dense;
  for (uint32_t i = 0; i < 17; ++i) dense.push_back({kIpv6, 3, static_cast<u128>(0x2001u + i) << 112, 16, i});
  nodes = expected_shape(dense);
  check.expect(nodes.size() == 2 && nodes[0].kind == kKindList && nodes[1].kind == kKindBitmap &&
                   nodes[1].entries() == 17,
               "17 IPv6 /16s make a level-0 list and a level-1 bitmap node with 17 entries");
  for (uint32_t size : {kShrinkEntries + 1, kShrinkEntries}) {
    dense.resize(size);
    std::vector<ShapeNode> want = expected_shape(dense);
    std::vector<ShapeNode> kept = want;
    kept[1].kind = kKindBitmap;
    bool gap = size > kShrinkEntries;
    check.expect(compare_shape(kept, want, true).empty() == gap,
                 "a bitmap node with " + std::to_string(size) + " entries after churn");
    check.expect(!compare_shape(kept, want, false).empty(), "a bitmap node with " + std::to_string(size) +
                                                                 " entries on a fresh load");
  }
}

}  // namespace

uint64_t model_selftest(uint64_t seed) {
  Checker check;
  u128 value = 0;
  check.expect(parse_key("2001:db8::1", kIpv6, value) && value == ((static_cast<u128>(0x20010db8) << 96) | 1),
               "IPv6 text");
  check.expect(parse_key("1.2.3.4", kIpv4, value) && value == (static_cast<u128>(0x01020304) << 96), "IPv4 text");
  check.expect(!parse_key("1.2.3", kIpv4, value) && !parse_key("1::2::3", kIpv6, value), "bad text rejected");
  check_walkthrough(check);
  check_statuses(check);
  check_framing(check);
  check_random(check, seed);
  check_shape(check);
  printf("model self-check: %llu errors\n", static_cast<unsigned long long>(check.errors));
  return check.errors;
}

}  // namespace pys
