#include "engine_bench.h"

#include <cstring>
#include <functional>
#include <set>

// ADDRESSES
static u128 parse_v4(const char* text) {
  unsigned a, b, c, d;
  std::sscanf(text, "%u.%u.%u.%u", &a, &b, &c, &d);
  return u128((a << 24) | (b << 16) | (c << 8) | d) << 96;
}

static u128 parse_v6(const std::string& text) {
  std::vector<unsigned> head, tail;
  size_t gap = text.find("::");
  auto split = [](const std::string& part, std::vector<unsigned>& out) {
    size_t start = 0;
    while (start < part.size()) {
      size_t end = part.find(':', start);
      if (end == std::string::npos) end = part.size();
      out.push_back(unsigned(std::stoul(part.substr(start, end - start), nullptr, 16)));
      start = end + 1;
    }
  };
  if (gap == std::string::npos) {
    split(text, head);
  } else {
    split(text.substr(0, gap), head);
    split(text.substr(gap + 2), tail);
  }
  std::vector<unsigned> groups = head;
  groups.resize(8 - tail.size(), 0);
  groups.insert(groups.end(), tail.begin(), tail.end());
  u128 value = 0;
  for (unsigned group : groups) value = (value << 16) | group;
  return value;
}

static uint32_t g_tag = 0;

static Command route(int op, int family, int vrf, u128 prefix, int length, uint32_t next_hop = 0) {
  Command command;
  command.op = op;
  command.family = family;
  command.vrf = vrf;
  command.length = length;
  command.prefix = prefix & prefix_mask(length);
  command.next_hop = op == 1 ? next_hop : 0;
  command.tag = (g_tag++ * 40503u) & 0xffff;
  return command;
}

static Command v4(int op, int vrf, const char* prefix, int length, uint32_t next_hop = 0) {
  return route(op, 0, vrf, parse_v4(prefix), length, next_hop);
}

static Command v6(int op, int vrf, const char* prefix, int length, uint32_t next_hop = 0) {
  return route(op, 1, vrf, parse_v6(prefix), length, next_hop);
}

// HELPERS
static bool expect(Bench& bench, const Command& command, int status) {
  int got = -1;
  bool ok = bench.exec(command, &got);
  if (ok && got != status) {
    bench.fail("%s completed %s, the test expects %s", command.text().c_str(), status_name(got), status_name(status));
    return false;
  }
  return ok;
}

static bool expect_lookup(Bench& bench, int family, int vrf, u128 key, int status, int length, uint32_t next_hop) {
  if (!bench.settle()) return false;
  LookupResult got = bench.model_lookup(family, vrf, key);
  if (got.status != status || got.length != length || got.next_hop != next_hop) {
    bench.fail("lookup %s: memory gives status %d /%d nh %u, expected status %d /%d nh %u", key_text(key, family).c_str(), got.status, got.length,
               got.next_hop, status, length, next_hop);
    return false;
  }
  return true;
}

// A table whose last route is gone has both root pointers at none and no /0 route, with its next hop cleared
static bool expect_empty_root(Bench& bench, int family, int vrf) {
  u128 entry = bench.memory.root_read(family * 4096 + vrf);
  int code0 = int(entry >> 41) & 3;
  int code1 = int(entry >> 63) & 3;
  uint32_t default_hop = uint32_t(entry >> 1) & 0xfffff;
  if ((entry & 1) || default_hop || code0 || code1) {
    bench.fail("%s vrf %d holds no route, but its root entry has /0 flag %d, next hop %u and pointer codes %d and %d", family ? "ipv6" : "ipv4", vrf,
               int(entry & 1), default_hop, code0, code1);
    return false;
  }
  return true;
}

static bool delete_all(Bench& bench, int family, int vrf) {
  std::vector<RouteKey> keys;
  for (const auto& entry : bench.reference[family * 4096 + vrf]) keys.push_back(entry.first);
  for (size_t k = keys.size(); k > 1; k--) std::swap(keys[k - 1], keys[bench.range(0, int(k) - 1)]);
  for (const RouteKey& key : keys) {
    if (!expect(bench, route(2, family, vrf, key.second, key.first), kDeleted)) return false;
  }
  return expect_empty_root(bench, family, vrf);
}

static bool expect_empty(Bench& bench) {
  if (!bench.settle()) return false;
  if (bench.alloc.total_live() != 0) {
    bench.fail("%lld units still allocated with every table empty", (long long)bench.alloc.total_live());
    return false;
  }
  return true;
}

static void random_load(Bench& bench, double busy) {
  for (int target = 0; target < kTargets; target++) bench.knobs.busy[target] = bench.uniform() * busy;
}

// TABLE SHAPE
// Node kinds that a fresh load of a route set builds, worked out from the routes alone.
struct Shape {
  int leaves = 0;
  int lists = 0;
  int bitmaps = 0;
  int64_t node_units = 0;
  int64_t result_pairs = 0;
  int small_bitmaps = 0;
  int gap_bitmaps = 0;
};

static int shape_byte(u128 prefix, int level) {
  int value = 0;
  for (int bit = 8 * level + 1; bit <= 8 * level + 8; bit++) value = value << 1 | (bit <= 127 ? int(prefix >> (127 - bit)) & 1 : 0);
  return value;
}

static void shape_region(const std::vector<RouteKey>& routes, int level, int family, Shape& shape) {
  int leaf_units = family ? 4 : 1;
  if (routes.empty()) return;
  if (routes.size() == 1) {
    shape.leaves++;
    shape.node_units += leaf_units;
    return;
  }
  int prefixes = 0;
  std::map<int, std::vector<RouteKey>> children;
  for (const RouteKey& route : routes) {
    if (route.first <= 8 * level + 8) {
      prefixes++;
    } else {
      children[shape_byte(route.second, level)].push_back(route);
    }
  }
  bool bitmap = prefixes + int(children.size()) > 16;
  (bitmap ? shape.bitmaps : shape.lists)++;
  shape.node_units += bitmap ? 16 : 4;
  shape.result_pairs += (prefixes + 1) / 2;
  for (const auto& child : children) shape_region(child.second, level + 1, family, shape);
}

static Shape fresh_shape(const RouteSet& routes, int family) {
  Shape shape;
  std::vector<RouteKey> halves[2];
  for (const auto& route : routes) {
    if (route.first.first == 0) continue;
    halves[int(route.first.second >> 127) & 1].push_back(route.first);
  }
  for (const auto& half : halves) shape_region(half, 0, family, shape);
  return shape;
}

static Shape memory_shape(Bench& bench, int family, int vrf) {
  TrieDecoder decoder(bench.memory);
  decoder.decode(family, vrf);
  Shape shape;
  shape.leaves = decoder.kinds[kCodeLeaf];
  shape.lists = decoder.kinds[kCodeList];
  shape.bitmaps = decoder.kinds[kCodeBitmap];
  shape.small_bitmaps = decoder.small_bitmaps;
  shape.gap_bitmaps = decoder.gap_bitmaps;
  for (const Block& block : decoder.blocks) {
    if (block.memory == kMemResultIndex) {
      shape.result_pairs += (block.size + 1) / 2;
    } else {
      shape.node_units += block.size;
    }
  }
  return shape;
}

static std::string shape_text(const Shape& shape) {
  char text[160];
  std::snprintf(text, sizeof text, "%d leaves, %d lists, %d bitmap nodes, %lld node units, %lld result pairs", shape.leaves, shape.lists, shape.bitmaps,
                (long long)shape.node_units, (long long)shape.result_pairs);
  return text;
}

// The memory holds the fresh shape, except that nodes of 13 to 16 entries may be bitmap nodes at 12 units more each.
// A bitmap node of 12 entries or fewer is never allowed.
static bool expect_shape(Bench& bench, int family, int vrf, const char* what) {
  if (!bench.settle()) return false;
  Shape want = fresh_shape(bench.reference[family * 4096 + vrf], family);
  Shape got = memory_shape(bench, family, vrf);
  int extra = got.bitmaps - want.bitmaps;
  bool ok = got.leaves == want.leaves && got.lists + got.bitmaps == want.lists + want.bitmaps && extra == got.gap_bitmaps &&
            got.small_bitmaps == 0 && got.node_units == want.node_units + 12 * extra && got.result_pairs == want.result_pairs;
  if (!ok) {
    bench.fail("%s vrf %d %s: memory holds %s (%d bitmap nodes of 13 to 16 entries, %d of 12 or fewer), a fresh load holds %s", family ? "ipv6" : "ipv4",
               vrf, what, shape_text(got).c_str(), got.gap_bitmaps, got.small_bitmaps, shape_text(want).c_str());
  }
  return ok;
}

// DIRECTED TESTS
static bool test_walkthrough(Bench& bench) {
  random_load(bench, 0.5);
  if (!expect(bench, v4(1, 0, "0.0.0.0", 0, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 0, "192.168.0.0", 16, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 0, "192.168.1.0", 24, 3), kInserted)) return false;
  if (!expect(bench, v4(1, 0, "192.168.1.128", 25, 4), kInserted)) return false;
  if (!expect_lookup(bench, 0, 0, parse_v4("192.168.1.200"), 2, 25, 4)) return false;
  if (!expect_lookup(bench, 0, 0, parse_v4("192.168.1.10"), 2, 24, 3)) return false;
  if (!expect_lookup(bench, 0, 0, parse_v4("8.8.8.8"), 1, 0, 1)) return false;

  if (!expect(bench, v6(1, 21, "2000::", 3, 300), kInserted)) return false;
  if (!expect(bench, v6(1, 21, "2001:db8:0:1::5", 128, 301), kInserted)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::5"), 2, 128, 301)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::4"), 2, 3, 300)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("3fff::1"), 2, 3, 300)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("4000::1"), 0, 0, 0)) return false;
  if (!expect(bench, v6(1, 21, "2001:db8:0:1::6", 128, 302), kInserted)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::5"), 2, 128, 301)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::6"), 2, 128, 302)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::7"), 2, 3, 300)) return false;
  if (!expect(bench, v6(1, 21, "2001:db8::", 32, 303), kInserted)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:ffff::1"), 2, 32, 303)) return false;
  if (!expect(bench, v6(2, 21, "2001:db8:0:1::5", 128), kDeleted)) return false;
  if (!expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::5"), 2, 32, 303)) return false;
  return expect_lookup(bench, 1, 21, parse_v6("2001:db8:0:1::6"), 2, 128, 302);
}

static bool test_default_route(Bench& bench) {
  random_load(bench, 0.5);
  for (int family = 0; family < 2; family++) {
    u128 other = family ? parse_v6("2001:db8::") : parse_v4("10.0.0.0");
    int other_length = family ? 32 : 8;
    u128 key = family ? parse_v6("2001:db8::77") : parse_v4("10.9.9.9");
    u128 far = family ? parse_v6("8000::1") : parse_v4("200.1.1.1");
    if (!expect(bench, route(2, family, 5, 0, 0), kNotFound)) return false;
    if (!expect(bench, route(1, family, 5, 0, 0, 7), kInserted)) return false;
    if (!expect_lookup(bench, family, 5, key, 1, 0, 7)) return false;
    if (!expect(bench, route(1, family, 5, 0, 0, 8), kReplaced)) return false;
    if (!expect(bench, route(1, family, 5, other, other_length, 9), kInserted)) return false;
    if (!expect_lookup(bench, family, 5, far, 1, 0, 8)) return false;
    if (!expect_lookup(bench, family, 5, key, 2, other_length, 9)) return false;
    if (!expect(bench, route(2, family, 5, 0, 0), kDeleted)) return false;
    if (!expect_lookup(bench, family, 5, far, 0, 0, 0)) return false;
    if (!expect(bench, route(2, family, 5, 0, 0), kNotFound)) return false;
    if (!expect(bench, route(1, family, 5, 0, 0, 10), kInserted)) return false;
    if (!expect(bench, route(2, family, 5, other, other_length), kDeleted)) return false;
    if (!expect_lookup(bench, family, 5, key, 1, 0, 10)) return false;
    if (!expect(bench, route(2, family, 5, 0, 0), kDeleted)) return false;
    if (!expect_lookup(bench, family, 5, key, 0, 0, 0)) return false;
  }
  return expect_empty(bench);
}

static bool test_host_routes(Bench& bench) {
  random_load(bench, 0.4);
  const char* hosts4[] = {"0.0.0.0", "255.255.255.255", "10.1.2.3", "10.1.2.2", "10.1.3.3", "128.0.0.1", "127.255.255.255"};
  uint32_t next_hop = 100;
  for (const char* host : hosts4) {
    if (!expect(bench, v4(1, 7, host, 32, next_hop++), kInserted)) return false;
  }
  for (int k = 0; k < 12; k++) {
    if (!expect(bench, route(1, 0, 7, u128(bench.random64()) << 64, 32, next_hop++), kInserted)) return false;
  }
  if (!expect_lookup(bench, 0, 7, parse_v4("10.1.2.3"), 2, 32, 102)) return false;
  const char* hosts6[] = {"::", "ffff:ffff:ffff:ffff:ffff:ffff:ffff:ffff", "2001:db8::1", "2001:db8::", "2001:db8::8000", "8000::"};
  for (const char* host : hosts6) {
    if (!expect(bench, v6(1, 7, host, 128, next_hop++), kInserted)) return false;
  }
  for (int k = 0; k < 8; k++) {
    u128 key = u128(bench.random64()) << 64 | bench.random64();
    if (!expect(bench, route(1, 1, 7, key, 128, next_hop++), kInserted)) return false;
  }
  if (!expect_lookup(bench, 1, 7, parse_v6("2001:db8::1"), 2, 128, 121)) return false;
  if (!delete_all(bench, 0, 7) || !delete_all(bench, 1, 7)) return false;
  return expect_empty(bench);
}

static bool test_stride_edges(Bench& bench) {
  random_load(bench, 0.4);
  uint32_t next_hop = 1;
  u128 base4 = parse_v4("172.31.129.77");
  for (int length = 1; length <= 32; length++) {
    if (!expect(bench, route(1, 0, 8, base4, length, next_hop++), kInserted)) return false;
  }
  int edges[] = {7, 9, 15, 17, 23, 25, 31};
  for (int length : edges) {
    if (!expect(bench, route(1, 0, 9, u128(bench.random64()) << 64, length, next_hop++), kInserted)) return false;
  }
  u128 base6 = parse_v6("2001:db8:85a3:8d3:1319:8a2e:370:7348");
  int lengths6[] = {1, 7, 8, 9, 15, 16, 17, 23, 24, 25, 31, 32, 33, 47, 48, 49, 55, 56, 57, 63, 64, 65, 71, 72, 73,
                    79, 87, 95, 103, 111, 119, 120, 121, 127, 128};
  for (int length : lengths6) {
    if (!expect(bench, route(1, 1, 8, base6, length, next_hop++), kInserted)) return false;
  }
  for (int length : lengths6) {
    u128 key = u128(bench.random64()) << 64 | bench.random64();
    if (!expect(bench, route(1, 1, 9, key, length, next_hop++), kInserted)) return false;
  }
  if (!delete_all(bench, 0, 8) || !delete_all(bench, 0, 9) || !delete_all(bench, 1, 8) || !delete_all(bench, 1, 9)) return false;
  return expect_empty(bench);
}

static bool test_replace_absent(Bench& bench) {
  random_load(bench, 0.4);
  for (int family = 0; family < 2; family++) {
    u128 base = family ? parse_v6("2001:db8:1:2::") : parse_v4("10.1.2.0");
    int length = family ? 64 : 24;
    if (!expect(bench, route(2, family, 30, base, length), kNotFound)) return false;
    if (!expect(bench, route(1, family, 30, base, length, 1), kInserted)) return false;
    if (!expect(bench, route(1, family, 30, base, length, 2), kReplaced)) return false;
    if (!expect(bench, route(1, family, 30, base, length, 2), kReplaced)) return false;
    if (!expect(bench, route(2, family, 30, base, length + 1), kNotFound)) return false;
    if (!expect(bench, route(2, family, 30, base, length - 1), kNotFound)) return false;
    if (!expect(bench, route(2, family, 30, base ^ (u128(1) << 127), length), kNotFound)) return false;
    if (!expect(bench, route(2, family, 31, base, length), kNotFound)) return false;
    if (!expect(bench, route(1, family, 30, base, length - 8, 3), kInserted)) return false;
    if (!expect(bench, route(1, family, 30, base | (u128(1) << (127 - length)), length + 1, 4), kInserted)) return false;
    if (!expect(bench, route(1, family, 30, base, length - 8, 5), kReplaced)) return false;
    if (!expect(bench, route(1, family, 30, base | (u128(1) << (127 - length)), length + 1, 6), kReplaced)) return false;
    if (!expect(bench, route(2, family, 30, base | (u128(1) << (127 - length - 1)), length + 2), kNotFound)) return false;
    if (!expect(bench, route(2, family, 30, base, length), kDeleted)) return false;
    if (!expect(bench, route(2, family, 30, base, length), kNotFound)) return false;
    if (!delete_all(bench, family, 30)) return false;
  }
  return expect_empty(bench);
}

static bool test_malformed(Bench& bench) {
  random_load(bench, 0.3);
  if (!expect(bench, v4(1, 40, "10.0.0.0", 8, 1), kInserted)) return false;
  if (!expect(bench, v6(1, 40, "2001:db8::", 32, 2), kInserted)) return false;
  std::vector<Command> bad;
  Command command = v4(1, 40, "10.1.0.0", 16, 3);
  command.malformed = true;
  bad.push_back(command);
  command = v4(2, 40, "10.0.0.0", 8);
  command.malformed = true;
  bad.push_back(command);
  command = v6(2, 40, "2001:db8::", 32);
  command.malformed = true;
  bad.push_back(command);
  int ops[] = {0, 3, 7, 15};
  for (int op : ops) {
    command = v4(1, 40, "10.2.0.0", 16, 4);
    command.op = op;
    command.malformed = true;
    bad.push_back(command);
  }
  command = v4(1, 40, "10.3.0.0", 16, 5);
  command.length = 33;
  command.malformed = true;
  bad.push_back(command);
  command = v6(1, 40, "2001:db8:1::", 48, 6);
  command.length = 200;
  command.malformed = true;
  bad.push_back(command);
  command = v4(1, 40, "0.0.0.0", 0, 7);
  command.malformed = true;
  bad.push_back(command);
  for (const Command& malformed : bad) {
    if (!expect(bench, malformed, kMalformed)) return false;
    if (!expect(bench, v4(1, 41, "10.9.0.0", 16, g_tag & 0xfffff), bench.reference[41].empty() ? kInserted : kReplaced)) return false;
  }
  if (!expect_lookup(bench, 0, 40, parse_v4("10.1.2.3"), 2, 8, 1)) return false;
  return expect_lookup(bench, 1, 40, parse_v6("2001:db8::1"), 2, 32, 2);
}

static bool test_node_kinds(Bench& bench) {
  random_load(bench, 0.4);
  char text[32];

  // leaf under a root pointer, then a chain of lists where two /24s part
  if (!expect(bench, v4(1, 10, "10.1.2.0", 24, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 10, "10.1.3.0", 24, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 10, "10.1.3.128", 25, 3), kInserted)) return false;
  if (!delete_all(bench, 0, 10)) return false;

  // level-0 list fills to 16 and becomes a bitmap node
  for (int k = 10; k <= 30; k++) {
    std::snprintf(text, sizeof text, "%d.0.0.0", k);
    if (!expect(bench, v4(1, 11, text, 8, 100 + k), kInserted)) return false;
  }
  if (!delete_all(bench, 0, 11)) return false;

  // conversion under a parent, all /16s below 10.128 so they share one level-1 node
  if (!expect(bench, v4(1, 12, "10.0.0.0", 8, 1), kInserted)) return false;
  for (int k = 0; k <= 20; k++) {
    std::snprintf(text, sizeof text, "10.%d.0.0", k * 6);
    if (!expect(bench, v4(1, 12, text, 16, 200 + k), kInserted)) return false;
  }
  if (!delete_all(bench, 0, 12)) return false;

  // leaf children fill a node across quarters
  for (int k = 0; k <= 24; k++) {
    std::snprintf(text, sizeof text, "10.1.%d.1", k * 5);
    if (!expect(bench, v4(1, 13, text, 32, 300 + k), kInserted)) return false;
  }
  if (!expect(bench, v4(1, 13, "10.1.0.0", 16, 399), kInserted)) return false;
  if (!delete_all(bench, 0, 13)) return false;

  // chains of lists for ::1/128 and ::2/128
  if (!expect(bench, v6(1, 14, "::1", 128, 1), kInserted)) return false;
  if (!expect(bench, v6(1, 14, "::2", 128, 2), kInserted)) return false;
  if (!expect(bench, v6(1, 14, "::3", 128, 3), kInserted)) return false;
  if (!expect_lookup(bench, 1, 14, parse_v6("::2"), 2, 128, 2)) return false;
  if (!delete_all(bench, 1, 14)) return false;

  // a /128 below a level-0 node, then a split deep below it
  if (!expect(bench, v6(1, 15, "2000::", 3, 10), kInserted)) return false;
  if (!expect(bench, v6(1, 15, "2001:db8::5", 128, 11), kInserted)) return false;
  if (!expect_lookup(bench, 1, 15, parse_v6("2001:db8::5"), 2, 128, 11)) return false;
  if (!expect(bench, v6(1, 15, "2001:db8::6", 128, 12), kInserted)) return false;
  if (!expect(bench, v6(1, 15, "2001:db8::4:0:0", 96, 13), kInserted)) return false;
  if (!delete_all(bench, 1, 15)) return false;
  return expect_empty(bench);
}

// Banks are pre-filled so that every bank is short of headroom and the late banks are the emptiest
static bool test_late_placement(Bench& bench) {
  random_load(bench, 0.3);
  for (int stage = 0; stage < kStages; stage++) bench.alloc.fill(stage, 256 + 128 * stage);
  if (!expect(bench, v4(1, 70, "10.0.0.0", 8, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 70, "10.1.2.0", 24, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 70, "10.1.3.0", 24, 3), kInserted)) return false;
  if (!expect_lookup(bench, 0, 70, parse_v4("10.1.3.9"), 2, 24, 3)) return false;
  if (!expect(bench, v4(1, 71, "192.168.1.128", 25, 4), kInserted)) return false;
  if (!expect(bench, v4(1, 71, "192.168.1.0", 24, 3), kInserted)) return false;
  if (!expect(bench, v4(1, 71, "192.168.0.0", 16, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 71, "192.168.1.200", 32, 5), kInserted)) return false;
  if (!expect_lookup(bench, 0, 71, parse_v4("192.168.1.201"), 2, 25, 4)) return false;
  if (!expect(bench, v6(1, 70, "2001:db8::1", 128, 6), kInserted)) return false;
  if (!expect(bench, v6(1, 70, "2001:db8::2", 128, 7), kInserted)) return false;
  if (!expect(bench, v6(1, 70, "2001:db8::", 32, 8), kInserted)) return false;
  if (!delete_all(bench, 0, 70) || !delete_all(bench, 0, 71) || !delete_all(bench, 1, 70)) return false;
  return expect_empty(bench);
}

// Fills one node with all 255 prefix positions and all 256 children, then empties it
static bool fill_node(Bench& bench, int family, int vrf, u128 base, int level) {
  int start = 8 * level + 1;  // bits fixed on entry to the node
  uint32_t next_hop = 1;
  std::vector<Command> commands;
  for (int relative = 0; relative < 8; relative++) {
    for (uint32_t bits = 0; bits < (1u << relative); bits++) {
      u128 prefix = (base & prefix_mask(start)) | (relative ? u128(bits) << (128 - start - relative) : u128(0));
      commands.push_back(route(1, family, vrf, prefix, start + relative, next_hop++));
    }
  }
  int width = family ? 128 : 32;
  for (uint32_t index = 0; index < 256; index++) {
    u128 child = (base & prefix_mask(start)) | (u128(index) << (120 - start));
    int length = std::min(width, start + 8 + 4);
    commands.push_back(route(1, family, vrf, child, length, next_hop++));
    if (index % 3 == 0) commands.push_back(route(1, family, vrf, child | (u128(1) << (128 - length)), length, next_hop++));
  }
  for (size_t k = commands.size(); k > 1; k--) std::swap(commands[k - 1], commands[bench.range(0, int(k) - 1)]);
  for (const Command& command : commands) {
    if (!expect(bench, command, kInserted)) return false;
  }
  return delete_all(bench, family, vrf);
}

static bool test_big_node(Bench& bench) {
  random_load(bench, 0.3);
  bench.lookups_per_table = 8;
  if (!fill_node(bench, 0, 50, parse_v4("10.0.0.0"), 1)) return false;
  if (!fill_node(bench, 1, 50, parse_v6("2001:db8:1234:5678:9abc:def0::"), 9)) return false;
  return expect_empty(bench);
}

// ALLOCATION REFUSED
// Refuses the k-th allocation of one command, for every k until the command needs fewer.
static bool refusal_sweep(Bench& bench, const std::function<bool(int)>& prepare, const std::function<Command(int)>& make, bool persist,
                          int minimum, const char* what) {
  int refused = 0;
  for (int k = 1; k < 64; k++) {
    if (!prepare(k)) return false;
    bench.knobs.refuse_command = int(bench.records.size());
    bench.knobs.refuse_at = k;
    bench.knobs.refuse_persist = persist;
    Command command = make(k);
    bool ok = bench.exec(command);
    bench.knobs.refuse_command = -1;
    if (!ok) return false;
    // A level-0 conversion refused in its list's bank asks for early placement instead of a retry
    const CommandRecord& record = bench.records.back();
    if (record.refusals == 0 && record.fallbacks == 0) break;
    refused++;
    if (!bench.settle()) return false;
    if (persist && !expect(bench, make(k), bench.expected_status(make(k)))) return false;
  }
  std::printf("%s: refused at allocations 1 to %d\n", what, refused);
  // A shortfall is reported and the test goes on with its other cases
  if (refused < minimum) bench.fail("%s: only %d allocations to refuse, at least %d expected", what, refused, minimum);
  return true;
}

static bool test_alloc_refused(Bench& bench) {
  random_load(bench, 0.3);

  // IPv6 split into a chain of 16 lists and a leaf array: 17 allocations
  auto prepare6 = [&](int k) { return expect(bench, route(1, 1, 200 + k, parse_v6("::1"), 128, 1), kInserted); };
  auto make6 = [&](int k) { return route(1, 1, 200 + k, parse_v6("::2"), 128, 2); };
  if (!refusal_sweep(bench, prepare6, make6, true, 17, "ipv6 chain, refused for good")) return false;

  // the same with one refusal, which the retry must get past
  auto prepare_once = [&](int k) { return expect(bench, route(1, 1, 300 + k, parse_v6("::1"), 128, 1), kInserted); };
  auto make_once = [&](int k) { return route(1, 1, 300 + k, parse_v6("::2"), 128, 2); };
  if (!refusal_sweep(bench, prepare_once, make_once, false, 17, "ipv6 chain, refused once")) return false;

  // IPv4 list under a parent converting to a bitmap node, with a sibling list kept in the parent
  auto prepare4 = [&](int k) {
    int vrf = 400 + k;
    if (!expect(bench, v4(1, vrf, "10.0.0.0", 8, 1), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "11.1.0.0", 16, 2), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "11.2.0.0", 16, 3), kInserted)) return false;
    char text[32];
    for (int entry = 0; entry < 16; entry++) {
      std::snprintf(text, sizeof text, "10.%d.0.0", entry * 7);
      if (!expect(bench, v4(1, vrf, text, 16, 10 + entry), kInserted)) return false;
    }
    return true;
  };
  // The converted list is the first element of the parent's list array, so that
  // array shrinks in place as a slice and only B and the result array are taken
  auto make4 = [&](int k) { return v4(1, 400 + k, "10.120.0.0", 16, 31); };
  if (!refusal_sweep(bench, prepare4, make4, true, 2, "ipv4 conversion under a parent")) return false;

  // IPv4 leaf below a node split into a chain of two lists, with result and leaf arrays
  auto prepare_split = [&](int k) {
    int vrf = 600 + k;
    if (!expect(bench, v4(1, vrf, "10.0.0.0", 8, 1), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "10.1.2.3", 32, 2), kInserted)) return false;
    return expect(bench, v4(1, vrf, "10.1.2.0", 24, 4), kInserted);
  };
  auto make_split = [&](int k) { return v4(1, 600 + k, "10.1.2.7", 32, 3); };
  if (!refusal_sweep(bench, prepare_split, make_split, true, 2, "ipv4 split below a node")) return false;

  // level-0 list converting to a standalone bitmap node
  auto prepare_root = [&](int k) {
    char text[32];
    for (int entry = 0; entry < 16; entry++) {
      std::snprintf(text, sizeof text, "%d.0.0.0", 20 + entry);
      if (!expect(bench, v4(1, 700 + k, text, 8, 10 + entry), kInserted)) return false;
    }
    return true;
  };
  auto make_root = [&](int k) { return v4(1, 700 + k, "40.0.0.0", 8, 31); };
  if (!refusal_sweep(bench, prepare_root, make_root, false, 2, "ipv4 conversion at level 0, refused once")) return false;

  // memory full: inserts fail, a next-hop change needs no block
  if (!expect(bench, v4(1, 500, "10.0.0.0", 8, 1), kInserted)) return false;
  bench.knobs.refuse_all = true;
  if (!expect(bench, v4(1, 500, "10.1.0.0", 16, 2), kNoMemory)) return false;
  if (!expect(bench, v6(1, 500, "2001:db8::", 32, 3), kNoMemory)) return false;
  if (!expect(bench, v4(1, 500, "10.0.0.0", 8, 4), kReplaced)) return false;
  bench.knobs.refuse_all = false;
  if (!expect(bench, v4(1, 500, "10.1.0.0", 16, 2), kInserted)) return false;
  return bench.settle();
}

// RANDOM TRAFFIC
struct Cluster {
  int family;
  int vrf;
  u128 base;
  int depth;
  bool dense;  // every prefix within one node and the level below it
};

static Command random_command(Bench& bench, const std::vector<Cluster>& clusters, double delete_share) {
  const Cluster* pick = &clusters[bench.range(0, int(clusters.size()) - 1)];
  while (bench.uniform() < 0.7 && !pick->dense) pick = &clusters[bench.range(0, int(clusters.size()) - 1)];
  const Cluster& cluster = *pick;
  int width = cluster.family ? 128 : 32;
  const RouteSet& table = bench.reference[cluster.family * 4096 + cluster.vrf];
  if (bench.uniform() < 0.02) {
    Command command = route(bench.range(1, 2), cluster.family, cluster.vrf, cluster.base, bench.range(0, width), 1);
    command.malformed = true;
    if (bench.uniform() < 0.5) command.op = bench.range(3, 15);
    return command;
  }
  if (bench.uniform() < delete_share) {
    if (!table.empty() && bench.uniform() < 0.8) {
      auto it = table.begin();
      std::advance(it, bench.range(0, int(table.size()) - 1));
      return route(2, cluster.family, cluster.vrf, it->first.second, it->first.first);
    }
  }
  int length;
  if (bench.uniform() < 0.02) {
    length = 0;
  } else if (cluster.family == 0) {
    static const int common[] = {8, 16, 20, 22, 23, 24, 24, 24, 25, 26, 28, 30, 31, 32, 32};
    length = bench.uniform() < 0.7 ? common[bench.range(0, 14)] : bench.range(1, 32);
  } else {
    static const int common[] = {16, 32, 40, 48, 48, 56, 60, 64, 64, 96, 112, 120, 127, 128, 128};
    length = bench.uniform() < 0.7 ? common[bench.range(0, 14)] : bench.range(1, 128);
  }
  if (cluster.dense) length = std::min(width, cluster.depth + bench.range(0, 11));
  u128 noise = u128(bench.random64()) << 64 | bench.random64();
  int depth = std::min(cluster.depth, length);
  u128 prefix = (cluster.base & prefix_mask(depth)) | (noise & ~prefix_mask(depth));
  // Few distinct bits below the cluster keep nodes small enough to go through list and bitmap
  if (!cluster.dense && bench.uniform() < 0.5) prefix &= prefix_mask(std::min(width, depth + bench.range(1, 10))) | ~prefix_mask(width);
  if (cluster.family == 0) prefix &= prefix_mask(32);
  int op = bench.uniform() < delete_share ? 2 : 1;
  return route(op, cluster.family, cluster.vrf, prefix, length, uint32_t(bench.random64() & 0xfffff));
}

static std::vector<Cluster> make_clusters(Bench& bench) {
  std::vector<Cluster> clusters;
  int vrfs4[] = {1, 2, 4095};
  int vrfs6[] = {1, 3};
  for (int vrf : vrfs4) {
    for (int k = 0; k < 4; k++) clusters.push_back({0, vrf, u128(bench.random64()) << 64, bench.range(4, 22), false});
    clusters.push_back({0, vrf, u128(bench.random64()) << 64, 8 * bench.range(0, 2) + 1, true});
  }
  for (int vrf : vrfs6) {
    for (int k = 0; k < 4; k++) clusters.push_back({1, vrf, u128(bench.random64()) << 64 | bench.random64(), bench.range(8, 110), false});
    clusters.push_back({1, vrf, u128(bench.random64()) << 64 | bench.random64(), 8 * bench.range(1, 14) + 1, true});
  }
  return clusters;
}

static bool test_random(Bench& bench, int commands) {
  std::vector<Cluster> clusters = make_clusters(bench);
  for (int index = 0; index < commands; index++) {
    if (index % 250 == 0) {
      random_load(bench, 0.6);
      bench.knobs.refuse_random = (index / 250) % 2 ? 0.05 : 0.0;
      bench.knobs.cpl_ready = 0.3 + 0.7 * bench.uniform();
      bench.knobs.cpl_hold = (index / 250) % 3 == 2 ? 0.002 : 0.0;
    }
    double delete_share = (index / 500) % 2 ? 0.45 : 0.2;
    Command command = random_command(bench, clusters, delete_share);
    if (!bench.exec(command)) return false;
  }
  bench.knobs.refuse_random = 0.0;
  std::printf("largest node counts in one audit: %d leaves, %d lists, %d bitmap nodes, deepest level %d\n", bench.most_nodes[kCodeLeaf],
              bench.most_nodes[kCodeList], bench.most_nodes[kCodeBitmap], bench.deepest);
  if (!bench.most_nodes[kCodeList] || !bench.most_nodes[kCodeBitmap] || bench.deepest < 8) {
    bench.fail("random traffic did not reach lists, bitmap nodes and IPv6 chains");
  }
  for (const Cluster& cluster : clusters) {
    if (!delete_all(bench, cluster.family, cluster.vrf)) return false;
  }
  return expect_empty(bench);
}

static bool test_bus_stall(Bench& bench) {
  bench.knobs.stall_start = 0.0005;
  bench.knobs.stall_min = 2000;
  bench.knobs.stall_max = 8000;
  for (int target = 0; target < kTargets; target++) bench.knobs.stall_targets.push_back(target);
  bench.watchdog = 400000;
  std::vector<Cluster> clusters = make_clusters(bench);
  for (int index = 0; index < 300; index++) {
    if (!bench.exec(random_command(bench, clusters, 0.3))) return false;
  }
  if (!bench.settle()) return false;
  std::printf("stall_o high in %llu cycles\n", (unsigned long long)bench.stall_cycles);
  if (bench.stall_cycles == 0) {
    bench.fail("stall_o never rose during long bus stalls");
    return false;
  }
  return true;
}

static bool test_reset(Bench& bench) {
  std::vector<Cluster> clusters = make_clusters(bench);
  for (int index = 0; index < 600; index++) {
    if (index % 100 == 0) random_load(bench, 0.5);
    Command command = random_command(bench, clusters, 0.3);
    bool ok = index % 40 == 39 ? bench.exec_then_reset(command, bench.range(1, 60)) : bench.exec(command);
    if (!ok) return false;
  }
  return bench.settle();
}

// SHRINK ON DELETE
static bool test_collapse(Bench& bench) {
  random_load(bench, 0.4);
  struct Step {
    int op;
    const char* prefix;
    int length;
  };
  struct Case {
    int family;
    int vrf;
    std::vector<Step> steps;
  };
  // Each delete below leaves a node with one prefix or one leaf child
  std::vector<Case> cases = {
      {0, 30, {{1, "10.1.2.0", 24}, {1, "10.1.3.0", 24}, {2, "10.1.3.0", 24}}},
      {0, 35, {{1, "10.0.0.0", 8}, {1, "11.1.0.0", 16}, {2, "11.1.0.0", 16}, {1, "11.0.0.0", 8}, {2, "11.0.0.0", 8}}},
      {0, 36, {{1, "10.0.0.0", 8}, {1, "10.1.0.0", 16}, {1, "10.1.2.0", 24}, {2, "10.1.2.0", 24}}},
      {0, 31, {{1, "10.0.0.0", 8}, {1, "10.1.0.0", 16}, {2, "10.1.0.0", 16}, {1, "10.1.0.0", 16}, {2, "10.0.0.0", 8}}},
      {0, 32, {{1, "10.0.0.0", 8}, {1, "11.0.0.0", 8}, {1, "12.1.2.0", 24}, {1, "12.1.3.0", 24}, {2, "12.1.3.0", 24}, {1, "12.1.3.0", 24},
               {2, "12.1.2.0", 24}}},
      {0, 33, {{1, "10.0.0.0", 8}, {1, "10.1.1.0", 24}, {1, "10.1.2.0", 24}, {1, "10.2.0.0", 16}, {2, "10.1.2.0", 24}, {2, "10.2.0.0", 16}}},
      {0, 34, {{1, "10.1.2.0", 24}, {1, "10.1.2.0", 25}, {1, "10.1.2.128", 25}, {2, "10.1.2.0", 25}, {2, "10.1.2.128", 25}}},
      {1, 30, {{1, "::1", 128}, {1, "::2", 128}, {1, "::3", 128}, {2, "::3", 128}, {2, "::2", 128}}},
      {1, 31, {{1, "2001:db8::", 32}, {1, "2001:db8:1::", 48}, {2, "2001:db8:1::", 48}, {1, "2001:db8:1::", 48}, {2, "2001:db8::", 32}}},
      {1, 32, {{1, "2001:db8::", 32}, {1, "2400::", 12}, {1, "2001:db8:0:1::", 64}, {1, "2001:db8:0:2::", 64}, {2, "2001:db8:0:1::", 64}}},
  };
  for (const Case& test : cases) {
    for (const Step& step : test.steps) {
      Command command = test.family ? v6(step.op, test.vrf, step.prefix, step.length, 500) : v4(step.op, test.vrf, step.prefix, step.length, 500);
      if (!expect(bench, command, step.op == 1 ? kInserted : kDeleted)) return false;
      if (!expect_shape(bench, test.family, test.vrf, command.text().c_str())) return false;
    }
    if (!delete_all(bench, test.family, test.vrf)) return false;
  }

  // Random inserts and deletes in small pools, shape checked after every command
  for (int round = 0; round < 12; round++) {
    int family = round % 2;
    int vrf = 40 + round;
    int width = family ? 128 : 32;
    u128 base = family ? parse_v6("2001:db8::") : parse_v4("10.0.0.0");
    int depth = family ? bench.range(16, 100) : bench.range(4, 20);
    std::vector<RouteKey> pool;
    for (int k = 0; k < 10; k++) {
      int length = bench.range(depth + 1, width);
      u128 noise = u128(bench.random64()) << 64 | bench.random64();
      int keep = std::min(length, depth + bench.range(0, 12));
      u128 prefix = (base & prefix_mask(depth)) | (noise & ~prefix_mask(depth) & prefix_mask(keep));
      pool.push_back(RouteKey(length, prefix & prefix_mask(length)));
    }
    for (int op = 0; op < 120; op++) {
      const RouteKey& key = pool[bench.range(0, int(pool.size()) - 1)];
      bool present = bench.reference[family * 4096 + vrf].count(key) != 0;
      Command command = route(present ? 2 : 1, family, vrf, key.second, key.first, uint32_t(bench.random64() & 0xfffff));
      if (!bench.exec(command)) return false;
      if (!expect_shape(bench, family, vrf, command.text().c_str())) return false;
    }
    if (!delete_all(bench, family, vrf)) return false;
  }
  return expect_empty(bench);
}

// A bitmap node that deletes bring down to 12 entries must become a list again
static bool test_bitmap_shrink(Bench& bench) {
  random_load(bench, 0.3);
  char text[48];
  // Prefixes only: a level-0 node under the root entry in IPv4 and a level-4 node under a chain in IPv6
  for (int family = 0; family < 2; family++) {
    int vrf = 80 + family;
    if (!expect(bench, route(1, family, vrf, 0, 0, 599), kInserted)) return false;
    for (int k = 0; k < 17; k++) {
      Command command;
      if (family) {
        std::snprintf(text, sizeof text, "2001:db8:%x::", 0x100 * k);
        command = v6(1, vrf, text, 40, 600 + k);
      } else {
        std::snprintf(text, sizeof text, "%d.0.0.0", 10 + k);
        command = v4(1, vrf, text, 8, 600 + k);
      }
      if (!expect(bench, command, kInserted)) return false;
    }
    if (!expect_shape(bench, family, vrf, "with 17 entries")) return false;
    for (int k = 0; k < 5; k++) {
      Command command;
      if (family) {
        std::snprintf(text, sizeof text, "2001:db8:%x::", 0x100 * (k * 3 + 1));
        command = v6(2, vrf, text, 40);
      } else {
        std::snprintf(text, sizeof text, "%d.0.0.0", 10 + k * 3 + 1);
        command = v4(2, vrf, text, 8);
      }
      if (!expect(bench, command, kDeleted)) return false;
      if (!expect_shape(bench, family, vrf, command.text().c_str())) return false;
    }
    if (!delete_all(bench, family, vrf)) return false;
  }

  // Leaf children in every quarter, one list child and two prefixes, in a level-1 node under a level-0
  // node in IPv4 and a level-5 node in IPv6. The deletes take leaves from several quarters.
  for (int family = 0; family < 2; family++) {
    int vrf = 82 + family;
    std::vector<Command> leaves;
    std::vector<Command> others;
    // Child index 2k * 9 of the node, so the leaves fall in all four quarters
    for (int k = 0; k < 14; k++) {
      if (family) {
        std::snprintf(text, sizeof text, "2001:db8:77%02x:100::", k * 9);
        leaves.push_back(v6(1, vrf, text, 56, 700 + k));
      } else {
        std::snprintf(text, sizeof text, "10.%d.1.0", k * 9);
        leaves.push_back(v4(1, vrf, text, 24, 700 + k));
      }
    }
    if (family) {
      others = {v6(1, vrf, "2001:db8:777d:100::", 56, 720), v6(1, vrf, "2001:db8:777d:200::", 56, 721), v6(1, vrf, "2001:db8:7700::", 41, 722),
                v6(1, vrf, "2001:db8:7740::", 42, 723), v6(1, vrf, "2001:db8::", 32, 724), v6(1, vrf, "2400::", 16, 725)};
    } else {
      others = {v4(1, vrf, "10.125.1.0", 24, 720), v4(1, vrf, "10.125.2.0", 24, 721), v4(1, vrf, "10.0.0.0", 9, 722),
                v4(1, vrf, "10.64.0.0", 10, 723), v4(1, vrf, "10.0.0.0", 8, 724), v4(1, vrf, "11.0.0.0", 8, 725)};
    }
    for (const Command& command : others) {
      if (!expect(bench, command, kInserted)) return false;
    }
    for (const Command& command : leaves) {
      if (!expect(bench, command, kInserted)) return false;
    }
    if (!expect_shape(bench, family, vrf, "with 17 entries")) return false;
    static const int order[] = {13, 0, 7, 4, 10, 1};
    for (int index : order) {
      Command command = leaves[index];
      command.op = 2;
      if (!expect(bench, command, kDeleted)) return false;
      if (!expect_shape(bench, family, vrf, command.text().c_str())) return false;
    }
    if (!delete_all(bench, family, vrf)) return false;
  }
  return expect_empty(bench);
}

// Shrinks refused memory once or for good still delete, and a shrink never ends in no-memory
static bool test_shrink_refused(Bench& bench) {
  random_load(bench, 0.3);
  char text[48];
  for (int k = 0; k < 8; k++) {
    int vrf = 90 + k;
    for (int n = 0; n < 17; n++) {
      std::snprintf(text, sizeof text, "10.%d.1.0", n * 7);
      if (!expect(bench, v4(1, vrf, text, 24, 800 + n), kInserted)) return false;
    }
    for (int n = 0; n < 4; n++) {
      std::snprintf(text, sizeof text, "10.%d.1.0", n * 7);
      if (!expect(bench, v4(2, vrf, text, 24), kDeleted)) return false;
    }
    bench.knobs.refuse_command = int(bench.records.size());
    bench.knobs.refuse_at = 1 + k % 2;
    bench.knobs.refuse_persist = k / 4;
    std::snprintf(text, sizeof text, "10.%d.1.0", 4 * 7);
    if (!expect(bench, v4(2, vrf, text, 24), kDeleted)) return false;
    bench.knobs.refuse_command = -1;
    std::snprintf(text, sizeof text, "10.%d.1.9", 4 * 7);
    if (!expect_lookup(bench, 0, vrf, parse_v4(text), 0, 0, 0)) return false;
    std::snprintf(text, sizeof text, "10.%d.1.9", 5 * 7);
    if (!expect_lookup(bench, 0, vrf, parse_v4(text), 2, 24, 805)) return false;
    // A refusal that was not for good leaves the node a list, one for good leaves it a bitmap node
    if (k / 4 == 0 && !expect_shape(bench, 0, vrf, "after a shrink refused once")) return false;
  }
  for (int k = 0; k < 8; k++) {
    if (!delete_all(bench, 0, 90 + k)) return false;
  }
  return expect_empty(bench);
}

// Collapses refused memory fall back to the plain delete
static bool test_collapse_refused(Bench& bench) {
  random_load(bench, 0.3);
  for (int k = 0; k < 6; k++) {
    int vrf = 60 + k;
    if (!expect(bench, v4(1, vrf, "10.0.0.0", 8, 1), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "11.0.0.0", 8, 2), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "12.1.2.0", 24, 3), kInserted)) return false;
    if (!expect(bench, v4(1, vrf, "12.1.3.0", 24, 4), kInserted)) return false;
    bench.knobs.refuse_command = int(bench.records.size());
    bench.knobs.refuse_at = 1;
    bench.knobs.refuse_persist = k % 2;
    int status = -1;
    if (!bench.exec(v4(2, vrf, "12.1.3.0", 24), &status)) return false;
    bench.knobs.refuse_command = -1;
    if (!expect_lookup(bench, 0, vrf, parse_v4("12.1.2.9"), 2, 24, 3)) return false;
    if (!expect_lookup(bench, 0, vrf, parse_v4("12.1.3.9"), 0, 0, 0)) return false;
  }
  for (int k = 0; k < 6; k++) {
    if (!delete_all(bench, 0, 60 + k)) return false;
  }
  return expect_empty(bench);
}

// A clustered table churned by inserts and deletes against the same routes loaded fresh
static bool test_churn(Bench& bench, int routes, int operations) {
  bench.audit_each_command = false;
  bench.knobs.gap_max = 0;
  for (int family = 0; family < 2; family++) {
    int width = family ? 128 : 32;
    int churned_vrf = 100 + family;
    int fresh_vrf = 200 + family;
    std::vector<std::pair<RouteKey, uint32_t>> table;
    std::set<RouteKey> seen;
    std::vector<u128> regions;
    for (int k = 0; k < routes / 24 + 1; k++) regions.push_back(u128(bench.random64()) << 64 | bench.random64());
    while (int(table.size()) < routes) {
      static const int lengths4[] = {24, 24, 24, 24, 24, 24, 24, 24, 24, 24, 23, 22, 22, 21, 20, 19, 18, 17, 16, 16, 25, 26, 28, 32};
      static const int lengths6[] = {48, 48, 48, 48, 48, 48, 44, 40, 36, 32, 32, 29, 56, 56, 60, 64, 64, 64, 64, 64, 96, 112, 127, 128};
      int length = family ? lengths6[bench.range(0, 23)] : lengths4[bench.range(0, 23)];
      int depth = family ? 28 : 12;
      u128 region = regions[bench.range(0, int(regions.size()) - 1)];
      u128 noise = u128(bench.random64()) << 64 | bench.random64();
      u128 prefix = ((region & prefix_mask(depth)) | (noise & ~prefix_mask(depth))) & prefix_mask(length);
      if (!family) prefix &= prefix_mask(32);
      RouteKey key(length, prefix);
      if (length > width || seen.count(key)) continue;
      seen.insert(key);
      table.push_back({key, uint32_t(bench.random64() & 0xfffff)});
    }

    // Fresh copy first, measured and removed again so that both copies never share the memory
    for (const auto& entry : table) {
      if (!bench.exec(route(1, family, fresh_vrf, entry.first.second, entry.first.first, entry.second))) return false;
    }
    if (!bench.settle()) return false;
    Shape fresh = memory_shape(bench, family, fresh_vrf);
    Shape want = fresh_shape(bench.reference[family * 4096 + fresh_vrf], family);
    RouteSet fresh_routes = bench.reference[family * 4096 + fresh_vrf];
    std::printf("%s %d routes loaded fresh: %s\n", family ? "ipv6" : "ipv4", routes, shape_text(fresh).c_str());
    if (fresh.leaves != want.leaves || fresh.lists != want.lists || fresh.bitmaps != want.bitmaps || fresh.node_units != want.node_units ||
        fresh.result_pairs != want.result_pairs) {
      bench.fail("fresh %s load holds %s, the routes call for %s", family ? "ipv6" : "ipv4", shape_text(fresh).c_str(), shape_text(want).c_str());
    }
    if (!delete_all(bench, family, fresh_vrf)) return false;

    // Churned copy: the table, then random inserts of other routes and deletes, ending on the table
    for (const auto& entry : table) {
      if (!bench.exec(route(1, family, churned_vrf, entry.first.second, entry.first.first, entry.second))) return false;
    }
    std::vector<RouteKey> extra;
    std::vector<size_t> removed;
    for (int op = 0; op < operations; op++) {
      bool insert = bench.uniform() < 0.5;
      if (insert || (extra.empty() && removed.empty())) {
        if (!removed.empty() && bench.uniform() < 0.5) {
          size_t index = removed.back();
          removed.pop_back();
          if (!bench.exec(route(1, family, churned_vrf, table[index].first.second, table[index].first.first, table[index].second))) return false;
        } else {
          const RouteKey& near = table[bench.range(0, int(table.size()) - 1)].first;
          int length = std::min(width, near.first + bench.range(0, 8));
          u128 noise = u128(bench.random64()) << 64 | bench.random64();
          u128 prefix = ((near.second & prefix_mask(near.first)) | (noise & ~prefix_mask(near.first))) & prefix_mask(length);
          if (!family) prefix &= prefix_mask(32);
          RouteKey key(length, prefix);
          if (seen.count(key)) continue;
          seen.insert(key);
          extra.push_back(key);
          if (!bench.exec(route(1, family, churned_vrf, prefix, length, 7))) return false;
        }
      } else if (!extra.empty() && bench.uniform() < 0.5) {
        size_t index = size_t(bench.range(0, int(extra.size()) - 1));
        RouteKey key = extra[index];
        extra.erase(extra.begin() + index);
        seen.erase(key);
        if (!bench.exec(route(2, family, churned_vrf, key.second, key.first))) return false;
      } else {
        size_t index = size_t(bench.range(0, int(table.size()) - 1));
        if (std::find(removed.begin(), removed.end(), index) != removed.end()) continue;
        removed.push_back(index);
        if (!bench.exec(route(2, family, churned_vrf, table[index].first.second, table[index].first.first))) return false;
      }
    }
    for (const RouteKey& key : extra) {
      if (!bench.exec(route(2, family, churned_vrf, key.second, key.first))) return false;
    }
    for (size_t index : removed) {
      if (!bench.exec(route(1, family, churned_vrf, table[index].first.second, table[index].first.first, table[index].second))) return false;
    }
    if (!bench.settle()) return false;

    // Both copies must have seen every allocation granted, or the comparison means nothing
    for (const CommandRecord& record : bench.records) {
      if (record.refusals > 0) {
        bench.fail("command %d (%s) met a refused allocation, so the churned and fresh tables cannot be compared", record.index, record.command.text().c_str());
        return false;
      }
    }
    const RouteSet& churned_routes = bench.reference[family * 4096 + churned_vrf];
    if (churned_routes != fresh_routes) {
      bench.fail("churn did not end on the loaded table: %zu routes against %zu", churned_routes.size(), fresh_routes.size());
      return false;
    }
    Shape churned = memory_shape(bench, family, churned_vrf);
    std::printf("%s %d routes after %d inserts and deletes: %s\n", family ? "ipv6" : "ipv4", routes, operations, shape_text(churned).c_str());
    if (!expect_shape(bench, family, churned_vrf, "after churn")) return false;
    if (!delete_all(bench, family, churned_vrf)) return false;
  }
  bench.audit_each_command = true;
  return bench.settle();
}

// MOVING A COPIED ARRAY
// Takes every free unit of a bank that already holds live blocks
static void occupy(Bench& bench, int stage) {
  for (const auto& run : bench.alloc.runs[stage]) {
    for (uint32_t unit = run.first; unit < run.first + run.second; unit++) bench.alloc.owner[stage][unit] = AllocatorModel::kFilled;
    bench.alloc.free_units[stage] -= run.second;
  }
  bench.alloc.runs[stage].clear();
}

// Gives back the units that occupy took
static void vacate(Bench& bench, int stage) {
  for (uint32_t unit = 0; unit < AllocatorModel::capacity(stage); unit++) {
    if (bench.alloc.owner[stage][unit] == AllocatorModel::kFilled) bench.alloc.release(stage, unit, 1);
  }
}

// Leaves free only every other 16-unit run of a bank's free units, so the bank keeps plenty of room
// for early placement and no block above 16 units
static void fragment(Bench& bench, int stage) {
  AllocatorModel& alloc = bench.alloc;
  for (const auto& run : alloc.runs[stage]) {
    for (uint32_t unit = run.first; unit < run.first + run.second; unit++) {
      if ((unit / 16) % 2 == 0) continue;
      alloc.owner[stage][unit] = AllocatorModel::kFilled;
      alloc.free_units[stage]--;
    }
  }
  alloc.runs[stage].clear();
  uint32_t capacity = AllocatorModel::capacity(stage);
  for (uint32_t unit = 0; unit < capacity;) {
    if (alloc.owner[stage][unit] != 0) {
      unit++;
      continue;
    }
    uint32_t start = unit;
    while (unit < capacity && alloc.owner[stage][unit] == 0) unit++;
    alloc.runs[stage][start] = unit - start;
  }
}

// Stage of the first leaf or node array met in a table, which belongs to its top node
static int first_array_stage(Bench& bench, int family, int vrf, int code) {
  TrieDecoder decoder(bench.memory);
  decoder.decode(family, vrf);
  for (const Block& block : decoder.blocks) {
    if (block.memory == kMemResultIndex) continue;
    if (code == kCodeLeaf && block.what.find("leaf array") != std::string::npos) return block.memory;
    if (code == kCodeList && block.what.find("node array") != std::string::npos) return block.memory;
  }
  return -1;
}

static bool test_copy_move(Bench& bench) {
  random_load(bench, 0.3);
  // Banks 1 to 3 keep some room but too little for early placement, so the level-1 list array lands in bank 4
  for (int stage = 1; stage <= 3; stage++) bench.alloc.fill(stage, 1024);
  if (!expect(bench, v4(1, 70, "10.1.2.0", 24, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 70, "10.1.3.0", 24, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 70, "10.200.1.0", 24, 3), kInserted)) return false;
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 0, 70, kCodeList);
  int leaf = first_array_stage(bench, 0, 70, kCodeLeaf);
  std::printf("level-0 node arrays: list array in bank %d, leaf array in bank %d\n", internal, leaf);
  if (internal <= 1 || leaf < 0) {
    bench.fail("the set-up did not place the arrays as intended");
    return false;
  }

  // The internal group's bank fills, and a split needs a longer list array
  occupy(bench, internal);
  if (!expect(bench, v4(1, 70, "10.200.2.0", 24, 4), kInserted)) return false;
  if (!expect_lookup(bench, 0, 70, parse_v4("10.200.2.9"), 2, 24, 4)) return false;

  // The leaf group's bank fills, and a new leaf child needs a longer leaf array
  occupy(bench, leaf);
  if (!expect(bench, v4(1, 70, "10.128.0.0", 16, 5), kInserted)) return false;
  if (!expect_lookup(bench, 0, 70, parse_v4("10.128.7.7"), 2, 16, 5)) return false;
  return delete_all(bench, 0, 70);
}

// A level-0 bitmap node with leaves in four quarters and list children in three. Banks 1 to 5 keep
// too little room for early placement, so the node's groups start in bank 6 and the leaf arrays of
// its children land later. Each group then moves when its bank fills.
static bool test_bitmap_move(Bench& bench) {
  random_load(bench, 0.3);
  for (int stage = 1; stage <= 5; stage++) bench.alloc.fill(stage, 2048);
  char text[32];
  std::vector<int> octets;
  for (int octet = 20; octet <= 36; octet++) octets.push_back(octet);
  octets.push_back(40);
  octets.push_back(70);
  octets.push_back(100);
  for (int octet : octets) {
    std::snprintf(text, sizeof text, "%d.0.0.0", octet);
    if (!expect(bench, v4(1, 74, text, 16, uint32_t(octet)), kInserted)) return false;
  }
  for (int octet : {20, 40, 70}) {
    std::snprintf(text, sizeof text, "%d.1.0.0", octet);
    if (!expect(bench, v4(1, 74, text, 16, uint32_t(1000 + octet)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 0, 74, kCodeList);
  int leaf = first_array_stage(bench, 0, 74, kCodeLeaf);
  std::printf("level-0 bitmap node arrays: node arrays in bank %d, leaf arrays in bank %d\n", internal, leaf);
  if (internal <= 1 || leaf < 0) {
    bench.fail("the set-up did not place the arrays as intended");
    return false;
  }

  // The internal group's bank fills, and a split in quarter 3 needs a new list array there
  occupy(bench, internal);
  if (!expect(bench, v4(1, 74, "100.1.0.0", 16, 1100), kInserted)) return false;
  if (!expect_lookup(bench, 0, 74, parse_v4("100.1.2.3"), 2, 16, 1100)) return false;
  int moved = first_array_stage(bench, 0, 74, kCodeList);
  std::printf("node arrays moved from bank %d to bank %d\n", internal, moved);
  if (moved == internal) {
    bench.fail("the internal group stayed in its full bank %d", internal);
    return false;
  }

  // The leaf group's bank fills, and a new leaf child in quarter 1 needs a longer leaf array. The
  // bank is filled again because the move has just freed the old node arrays.
  occupy(bench, leaf);
  if (!expect(bench, v4(1, 74, "50.0.0.0", 16, 50), kInserted)) return false;
  if (!expect_lookup(bench, 0, 74, parse_v4("50.0.9.9"), 2, 16, 50)) return false;
  int leaf_moved = first_array_stage(bench, 0, 74, kCodeLeaf);
  std::printf("leaf arrays moved from bank %d to bank %d\n", leaf, leaf_moved);
  if (leaf_moved == leaf) {
    bench.fail("the leaf group stayed in its full bank %d", leaf);
    return false;
  }
  return delete_all(bench, 0, 74);
}

// A list node's leaf group moves to a fresh bank, and when every later bank is full the insert
// completes with no-memory and leaves the table as it was.
static bool test_move_refused(Bench& bench) {
  random_load(bench, 0.3);
  if (!expect(bench, v4(1, 75, "10.0.0.0", 16, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 75, "12.0.0.0", 16, 2), kInserted)) return false;
  if (!bench.settle()) return false;
  int leaf = first_array_stage(bench, 0, 75, kCodeLeaf);
  if (leaf < 0) {
    bench.fail("the set-up did not place the leaf array");
    return false;
  }
  occupy(bench, leaf);
  if (!expect(bench, v4(1, 75, "14.0.0.0", 16, 3), kInserted)) return false;
  int moved = first_array_stage(bench, 0, 75, kCodeLeaf);
  std::printf("leaf array moved from bank %d to bank %d\n", leaf, moved);
  if (moved == leaf) {
    bench.fail("the leaf group stayed in its full bank %d", leaf);
    return false;
  }
  for (int stage = 1; stage < kStages; stage++) occupy(bench, stage);
  if (!expect(bench, v4(1, 75, "16.0.0.0", 16, 4), kNoMemory)) return false;
  return expect_lookup(bench, 0, 75, parse_v4("12.0.1.1"), 2, 16, 2);
}

// A level-0 list with two list children, one of them full, in bank 1. Bank 1 fills, so the full
// list's conversion cannot place the bitmap node in its parent's bank and the parent's node arrays
// move. The parent's list array loses the converted list at its first rank, which would otherwise
// shrink in place. A level-0 bitmap node then does the same with list arrays in four quarters.
static bool test_convert_move(Bench& bench) {
  random_load(bench, 0.3);
  char text[32];
  if (!expect(bench, v4(1, 76, "10.1.0.0", 16, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 76, "10.2.0.0", 16, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 76, "11.1.0.0", 16, 101), kInserted)) return false;
  if (!expect(bench, v4(1, 76, "11.2.0.0", 16, 102), kInserted)) return false;
  for (int octet = 3; octet <= 16; octet++) {
    std::snprintf(text, sizeof text, "10.%d.0.0", octet);
    if (!expect(bench, v4(1, 76, text, 16, uint32_t(octet)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 0, 76, kCodeList);
  std::printf("level-0 node arrays in bank %d\n", internal);
  if (internal < 1) {
    bench.fail("the set-up did not place the node arrays as intended");
    return false;
  }

  // The 17th entry is a leaf child, so the bitmap node also takes its first leaf array, which must
  // lie after the node's new bank
  occupy(bench, internal);
  if (!expect(bench, v4(1, 76, "10.1.200.0", 24, 1200), kInserted)) return false;
  if (!expect_lookup(bench, 0, 76, parse_v4("10.1.200.9"), 2, 24, 1200)) return false;
  if (!expect_lookup(bench, 0, 76, parse_v4("10.1.3.4"), 2, 16, 1)) return false;
  if (!expect_lookup(bench, 0, 76, parse_v4("11.2.3.4"), 2, 16, 102)) return false;
  int moved = first_array_stage(bench, 0, 76, kCodeList);
  std::printf("node arrays moved from bank %d to bank %d\n", internal, moved);
  if (moved == internal) {
    bench.fail("the parent's internal group stayed in its full bank %d", internal);
    return false;
  }

  if (!expect(bench, v4(1, 76, "10.17.0.0", 16, 17), kInserted)) return false;
  if (!expect_lookup(bench, 0, 76, parse_v4("10.17.3.4"), 2, 16, 17)) return false;
  if (!delete_all(bench, 0, 76)) return false;

  // The same under a level-0 bitmap node, whose list arrays of three other quarters move unedited.
  // The first bank that early placement offers has room for the bitmap array only, because its
  // free units are cut into 16-unit runs and quarter 1 holds a list array of 20 units, so the group
  // goes on to a later bank.
  if (!expect(bench, v4(1, 78, "100.0.0.0", 16, 100), kInserted)) return false;
  for (int octet = 20; octet <= 36; octet++) {
    std::snprintf(text, sizeof text, "%d.0.0.0", octet);
    if (!expect(bench, v4(1, 78, text, 16, uint32_t(octet)), kInserted)) return false;
  }
  for (int octet : {20, 40, 70}) {
    std::snprintf(text, sizeof text, "%d.1.0.0", octet);
    if (octet != 20 && !expect(bench, v4(1, 78, text, 16, uint32_t(octet)), kInserted)) return false;
    std::snprintf(text, sizeof text, "%d.2.0.0", octet);
    if (!expect(bench, v4(1, 78, text, 16, uint32_t(2000 + octet)), kInserted)) return false;
  }
  for (int octet : {42, 44, 46, 48}) {
    std::snprintf(text, sizeof text, "%d.1.0.0", octet);
    if (!expect(bench, v4(1, 78, text, 16, uint32_t(octet)), kInserted)) return false;
    std::snprintf(text, sizeof text, "%d.2.0.0", octet);
    if (!expect(bench, v4(1, 78, text, 16, uint32_t(2000 + octet)), kInserted)) return false;
  }
  for (int octet = 1; octet <= 15; octet++) {
    std::snprintf(text, sizeof text, "100.%d.0.0", octet);
    if (!expect(bench, v4(1, 78, text, 16, uint32_t(1000 + octet)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  internal = first_array_stage(bench, 0, 78, kCodeList);
  std::printf("level-0 bitmap node arrays in bank %d\n", internal);
  if (internal < 1 || internal + 2 >= kStages) {
    bench.fail("the set-up did not place the bitmap node's arrays as intended");
    return false;
  }
  for (int stage = 1; stage <= internal; stage++) occupy(bench, stage);
  fragment(bench, internal + 1);
  if (!expect(bench, v4(1, 78, "100.16.0.0", 16, 1016), kInserted)) return false;
  if (!expect_lookup(bench, 0, 78, parse_v4("100.16.3.4"), 2, 16, 1016)) return false;
  if (!expect_lookup(bench, 0, 78, parse_v4("40.2.3.4"), 2, 16, 2040)) return false;
  if (!expect_lookup(bench, 0, 78, parse_v4("70.1.3.4"), 2, 16, 70)) return false;
  if (!expect_lookup(bench, 0, 78, parse_v4("20.2.3.4"), 2, 16, 2020)) return false;
  if (!expect_lookup(bench, 0, 78, parse_v4("44.2.3.4"), 2, 16, 2044)) return false;
  moved = first_array_stage(bench, 0, 78, kCodeList);
  std::printf("bitmap node arrays moved from bank %d to bank %d\n", internal, moved);
  if (moved <= internal + 1) {
    bench.fail("the bitmap parent's internal group is in bank %d, expected after the full bank %d and the cut bank %d", moved, internal,
               internal + 1);
    return false;
  }

  // The node's leaf arrays may share the filled banks, and deletes need room there to copy
  for (int stage = 1; stage <= internal + 1; stage++) vacate(bench, stage);
  return delete_all(bench, 0, 78);
}

// A level-0 list with three leaf children. The leaf bank fills, and a split of the middle leaf needs
// a shorter leaf array there, so the leaf group moves. When both of the node's banks are full, a
// second split moves both groups in one command. A level-0 bitmap node then moves a leaf group of
// four quarter arrays the same way.
static bool test_split_removal_move(Bench& bench) {
  random_load(bench, 0.3);
  if (!expect(bench, v4(1, 77, "10.1.0.0", 16, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 77, "10.2.0.0", 16, 2), kInserted)) return false;
  if (!expect(bench, v4(1, 77, "11.1.0.0", 16, 11), kInserted)) return false;
  if (!expect(bench, v4(1, 77, "12.1.0.0", 16, 12), kInserted)) return false;
  if (!expect(bench, v4(1, 77, "13.1.0.0", 16, 13), kInserted)) return false;
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 0, 77, kCodeList);
  int leaf = first_array_stage(bench, 0, 77, kCodeLeaf);
  std::printf("level-0 node arrays in bank %d, leaf array in bank %d\n", internal, leaf);
  if (internal < 1 || leaf < 0 || leaf == internal) {
    bench.fail("the set-up did not place the arrays as intended");
    return false;
  }

  occupy(bench, leaf);
  if (!expect(bench, v4(1, 77, "12.2.0.0", 16, 122), kInserted)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("12.2.3.4"), 2, 16, 122)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("12.1.3.4"), 2, 16, 12)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("13.1.3.4"), 2, 16, 13)) return false;
  int moved = first_array_stage(bench, 0, 77, kCodeLeaf);
  std::printf("leaf array moved from bank %d to bank %d\n", leaf, moved);
  if (moved == leaf) {
    bench.fail("the leaf group stayed in its full bank %d", leaf);
    return false;
  }

  // Both groups have to move
  if (!expect(bench, v4(1, 77, "14.1.0.0", 16, 14), kInserted)) return false;
  if (!expect(bench, v4(1, 77, "15.1.0.0", 16, 15), kInserted)) return false;
  if (!bench.settle()) return false;
  int full_leaf = first_array_stage(bench, 0, 77, kCodeLeaf);
  int full_internal = first_array_stage(bench, 0, 77, kCodeList);
  occupy(bench, full_leaf);
  occupy(bench, full_internal);
  if (!expect(bench, v4(1, 77, "14.2.0.0", 16, 142), kInserted)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("14.2.3.4"), 2, 16, 142)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("12.2.3.4"), 2, 16, 122)) return false;
  if (!expect_lookup(bench, 0, 77, parse_v4("14.1.3.4"), 2, 16, 14)) return false;
  if (first_array_stage(bench, 0, 77, kCodeLeaf) == full_leaf || first_array_stage(bench, 0, 77, kCodeList) == full_internal) {
    bench.fail("a group stayed in its full bank");
    return false;
  }
  vacate(bench, full_leaf);
  vacate(bench, full_internal);
  if (!delete_all(bench, 0, 77)) return false;

  // A level-0 bitmap node with leaves in four quarters. Splitting a leaf in the middle of quarter
  // 0 moves the whole leaf group, the other three quarter arrays unedited.
  char text[32];
  std::vector<int> octets;
  for (int octet = 20; octet <= 36; octet++) octets.push_back(octet);
  octets.push_back(40);
  octets.push_back(70);
  octets.push_back(100);
  for (int octet : octets) {
    std::snprintf(text, sizeof text, "%d.0.0.0", octet);
    if (!expect(bench, v4(1, 79, text, 16, uint32_t(octet)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  leaf = first_array_stage(bench, 0, 79, kCodeLeaf);
  if (leaf < 0) {
    bench.fail("the set-up did not place the bitmap node's leaf arrays");
    return false;
  }
  occupy(bench, leaf);
  if (!expect(bench, v4(1, 79, "25.1.0.0", 16, 251), kInserted)) return false;
  if (!expect_lookup(bench, 0, 79, parse_v4("25.1.3.4"), 2, 16, 251)) return false;
  if (!expect_lookup(bench, 0, 79, parse_v4("25.0.3.4"), 2, 16, 25)) return false;
  if (!expect_lookup(bench, 0, 79, parse_v4("70.0.3.4"), 2, 16, 70)) return false;
  if (!expect_lookup(bench, 0, 79, parse_v4("100.0.3.4"), 2, 16, 100)) return false;
  moved = first_array_stage(bench, 0, 79, kCodeLeaf);
  std::printf("bitmap node leaf arrays moved from bank %d to bank %d\n", leaf, moved);
  if (moved == leaf) {
    bench.fail("the bitmap node's leaf group stayed in its full bank %d", leaf);
    return false;
  }
  vacate(bench, leaf);
  return delete_all(bench, 0, 79);
}

// COST
static bool measure(Bench& bench, const char* label, double busy, double* average_out) {
  for (int target = 0; target < kTargets; target++) bench.knobs.busy[target] = 0.0;
  bench.knobs.busy[kTargetRoot] = busy;
  bench.knobs.busy[kTargetResult] = busy;
  bench.knobs.cpl_ready = 1.0;
  bench.knobs.alloc_ready = 1.0;
  bench.knobs.free_ready = 1.0;
  bench.knobs.copy_ready = 1.0;
  bench.knobs.copy_slow = 0.0;
  bench.knobs.foreign_rsp = 0.0;
  bench.knobs.perform_wait_max = 0;
  bench.knobs.gap_max = 0;
  bench.knobs.alloc_delay_min = 9;
  bench.knobs.alloc_delay_max = 9;
  bench.knobs.copy_cost = true;
  bench.knobs.idle_low_max = 0;
  int vrf = busy > 0 ? 61 : 60;
  uint64_t total = 0, worst = 0;
  int count = 0;
  uint64_t first = bench.cycle;
  for (int index = 0; index < 1000; index++) {
    u128 prefix = (parse_v4("10.0.0.0") & prefix_mask(8)) | (u128(bench.random64() & 0xffffff) << 96);
    Command command = route(1, 0, vrf, prefix, 24, index + 1);
    if (index >= 600) {
      const RouteSet& table = bench.reference[vrf];
      auto it = table.begin();
      std::advance(it, bench.range(0, int(table.size()) - 1));
      command = route(2, 0, vrf, it->first.second, it->first.first);
    }
    if (!bench.exec(command)) return false;
    const CommandRecord& record = bench.records.back();
    uint64_t cycles = record.completed_cycle - record.taken;
    total += cycles;
    worst = std::max(worst, cycles);
    count++;
  }
  double average = double(total) / count;
  std::printf("%s: %d commands, %.1f cycles per command on average, %llu at worst, %.1f cycles per command back to back\n", label, count, average,
              (unsigned long long)worst, double(bench.cycle - first) / count);
  *average_out = average;
  return true;
}

static bool test_cost(Bench& bench) {
  bench.audit_lookups = false;
  double idle_average, loaded_average;
  if (!measure(bench, "bus always ready", 0.0, &idle_average)) return false;
  if (!measure(bench, "root table and result memory busy 74.4 percent", 0.744, &loaded_average)) return false;
  if (loaded_average > 400.0) {
    bench.fail("%.1f cycles per command on average at 74.4 percent load, the budget is 400", loaded_average);
    return false;
  }
  return bench.settle();
}

#include "engine_error_tests.h"
#include "placement_tests.h"
#include "restore_test.h"
#include "restart_tests.h"

// MAIN
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test = "walkthrough";
  uint64_t seed = 1;
  int commands = 2000;
  for (int k = 1; k < argc; k++) {
    if (!std::strncmp(argv[k], "+test=", 6)) test = argv[k] + 6;
    if (!std::strncmp(argv[k], "+seed=", 6)) seed = std::strtoull(argv[k] + 6, nullptr, 0);
    if (!std::strncmp(argv[k], "+commands=", 10)) commands = std::atoi(argv[k] + 10);
  }
  g_tag = uint32_t(seed * 7919);
  if (test == "internal_errors") {
    const char* allow[] = {"+internal_error_allowed"};
    context->commandArgsAdd(1, allow);
  }

  std::map<std::string, std::function<bool(Bench&)>> tests = {
      {"walkthrough", test_walkthrough},
      {"default_route", test_default_route},
      {"host_routes", test_host_routes},
      {"stride_edges", test_stride_edges},
      {"replace_absent", test_replace_absent},
      {"malformed", test_malformed},
      {"node_kinds", test_node_kinds},
      {"alloc_refused", test_alloc_refused},
      {"big_node", test_big_node},
      {"reset", test_reset},
      {"late_placement", test_late_placement},
      {"bus_stall", test_bus_stall},
      {"random", [commands](Bench& bench) { return test_random(bench, commands); }},
      {"cost", test_cost},
      {"collapse", test_collapse},
      {"collapse_refused", test_collapse_refused},
      {"copy_move", test_copy_move},
      {"bitmap_move", test_bitmap_move},
      {"move_refused", test_move_refused},
      {"convert_move", test_convert_move},
      {"split_removal_move", test_split_removal_move},
      {"first_array_retry", test_first_array_retry},
      {"unadmitted_move", test_unadmitted_move},
      {"frees_resv", test_frees_resv},
      {"split_both_move", test_split_both_move},
      {"move_lead_restart", test_move_lead_restart},
      {"convert_removal_move", test_convert_removal_move},
      {"convert_leaf_move", test_convert_leaf_move},
      {"bitmap_shrink", test_bitmap_shrink},
      {"shrink_refused", test_shrink_refused},
      {"internal_errors", test_internal_errors},
      {"reserve_restore", test_reserve_restore},
      {"churn", [](Bench& bench) { return test_churn(bench, 16384, 10000); }},
      {"churn_small", [](Bench& bench) { return test_churn(bench, 300, 400); }},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::fprintf(stderr, "ERROR unknown test %s\n", test.c_str());
    return 1;
  }

  Bench bench(context.get(), seed, test);
  for (int k = 1; k < argc; k++) bench.trace |= !std::strcmp(argv[k], "+trace");
  bench.reset();
  bool ok = found->second(bench);
  if (ok) ok = bench.settle();
  ok = ok && bench.errors == 0;
  std::printf("%s %s seed %llu: %zu commands, %llu cycles, version %u\n", ok ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed,
              bench.records.size(), (unsigned long long)bench.cycle, bench.expected_version);
  return ok ? 0 : 1;
}
