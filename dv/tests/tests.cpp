#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <set>
#include <sstream>

#include "audit_selftest.h"
#include "model_selftest.h"
#include "test_util.h"

namespace pys {

namespace {

// TESTS
void test_walkthrough(Harness& harness, TestContext& context) {
  start(harness);
  run_case(harness, context, "walkthrough.txt");
  cover_results(harness, {kHit, kDefault});
  settle(harness, "after the walk-through table");
}

void test_default_route(Harness& harness, TestContext&) {
  start(harness);
  const uint32_t vrfs[] = {0, 17, 4095};
  for (uint32_t family = 0; family < 2; ++family) {
    for (uint32_t vrf : vrfs) {
      u128 other = family == kIpv4 ? address(harness, kIpv4, "203.0.113.9") : address(harness, kIpv6, "2001:db8::9");
      harness.lookup(family, vrf, other);
      harness.insert(family, vrf, 0, 0, 0x100 + vrf);
      drain(harness);
      probe(harness, family, vrf, other, 0);
      harness.lookup(family, vrf ^ 1, other);
      flush_lookups(harness);

      // A more specific route beside the default, then the default goes
      harness.insert(family, vrf, other, family_width(family) / 2, 0x200 + vrf);
      harness.insert(family, vrf, 0, 0, 0x300 + vrf);
      drain(harness);
      probe(harness, family, vrf, other, family_width(family) / 2);
      harness.lookup(family, vrf, ~other & prefix_mask(family_width(family)));
      harness.remove(family, vrf, 0, 0);
      drain(harness);
      harness.lookup(family, vrf, ~other & prefix_mask(family_width(family)));
      probe(harness, family, vrf, other, family_width(family) / 2);
      harness.remove(family, vrf, 0, 0);
      harness.remove(family, vrf, other, family_width(family) / 2);
      harness.insert(family, vrf, 0, 0, 0x400 + vrf);
      drain(harness);
      harness.lookup(family, vrf, other);
      flush_lookups(harness);
    }
  }
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound});
  cover_results(harness, {kHit, kDefault, kMiss});
  settle(harness, "after default route changes");
}

void test_host_routes(Harness& harness, TestContext&) {
  start(harness);
  const char* v4[] = {"0.0.0.0", "255.255.255.255", "10.1.2.3", "10.1.2.4", "192.0.2.1"};
  const char* v6[] = {"::", "ffff:ffff:ffff:ffff:ffff:ffff:ffff:ffff", "2001:db8::1", "2001:db8::2",
                      "2001:db8:1:2:3:4:5:6"};
  uint32_t next_hop = 1000;
  for (uint32_t vrf : {3u, 4094u}) {
    for (const char* text : v4) harness.insert(kIpv4, vrf, address(harness, kIpv4, text), 32, next_hop++);
    for (const char* text : v6) harness.insert(kIpv6, vrf, address(harness, kIpv6, text), 128, next_hop++);
    drain(harness);
    for (const char* text : v4) probe(harness, kIpv4, vrf, address(harness, kIpv4, text), 32);
    for (const char* text : v6) probe(harness, kIpv6, vrf, address(harness, kIpv6, text), 128);
    flush_lookups(harness);
  }
  harness.remove(kIpv4, 3, address(harness, kIpv4, "10.1.2.3"), 32);
  harness.remove(kIpv6, 3, address(harness, kIpv6, "2001:db8::1"), 128);
  drain(harness);
  for (uint32_t vrf : {3u, 4094u}) {
    for (const char* text : v4) probe(harness, kIpv4, vrf, address(harness, kIpv4, text), 32);
    for (const char* text : v6) probe(harness, kIpv6, vrf, address(harness, kIpv6, text), 128);
  }
  flush_lookups(harness);
  cover_results(harness, {kHit, kMiss});
  settle(harness, "after host routes");
}

void test_stride_edges(Harness& harness, TestContext&) {
  start(harness);
  const uint32_t v4_lengths[] = {1, 7, 8, 9, 15, 16, 17, 23, 24, 25, 31, 32};
  const uint32_t v6_lengths[] = {1, 7, 9, 15, 17, 23, 25, 31, 63, 64, 65, 119, 120, 121, 127, 128};
  u128 v4_base = address(harness, kIpv4, "172.31.255.255");
  u128 v6_base = address(harness, kIpv6, "2001:db8:aaaa:5555:ffff:0:1234:ffff");
  uint32_t next_hop = 2000;
  for (uint32_t vrf : {5u, 6u}) {
    // One table nests every length on one path, the other holds each length apart
    for (uint32_t length : v4_lengths) {
      u128 prefix = vrf == 5 ? v4_base : v4_base ^ (static_cast<u128>(1) << (128 - length));
      harness.insert(kIpv4, vrf, prefix & prefix_mask(length), length, next_hop++);
    }
    for (uint32_t length : v6_lengths) {
      u128 prefix = vrf == 5 ? v6_base : v6_base ^ (static_cast<u128>(1) << (128 - length));
      harness.insert(kIpv6, vrf, prefix & prefix_mask(length), length, next_hop++);
    }
    drain(harness);
    for (uint32_t length : v4_lengths) {
      u128 prefix = vrf == 5 ? v4_base : v4_base ^ (static_cast<u128>(1) << (128 - length));
      probe(harness, kIpv4, vrf, prefix & prefix_mask(length), length);
    }
    for (uint32_t length : v6_lengths) {
      u128 prefix = vrf == 5 ? v6_base : v6_base ^ (static_cast<u128>(1) << (128 - length));
      probe(harness, kIpv6, vrf, prefix & prefix_mask(length), length);
    }
    flush_lookups(harness);
  }

  // Remove every other length from the nested path
  for (size_t i = 0; i < sizeof v4_lengths / sizeof v4_lengths[0]; i += 2)
    harness.remove(kIpv4, 5, v4_base & prefix_mask(v4_lengths[i]), v4_lengths[i]);
  for (size_t i = 0; i < sizeof v6_lengths / sizeof v6_lengths[0]; i += 2)
    harness.remove(kIpv6, 5, v6_base & prefix_mask(v6_lengths[i]), v6_lengths[i]);
  drain(harness);
  for (uint32_t length : v4_lengths) probe(harness, kIpv4, 5, v4_base & prefix_mask(length), length);
  for (uint32_t length : v6_lengths) probe(harness, kIpv6, 5, v6_base & prefix_mask(length), length);
  flush_lookups(harness);
  settle(harness, "after stride edge routes");
}

void test_replace_absent(Harness& harness, TestContext&) {
  start(harness);
  u128 v4 = address(harness, kIpv4, "198.51.100.0");
  u128 v6 = address(harness, kIpv6, "2001:db8:77::");
  harness.remove(kIpv4, 8, v4, 24);
  harness.remove(kIpv6, 8, v6, 48);
  harness.insert(kIpv4, 8, v4, 24, 11);
  harness.insert(kIpv6, 8, v6, 48, 12);
  harness.insert(kIpv4, 8, v4 | 0x55, 24, 13);
  harness.insert(kIpv6, 8, v6 | 0x77, 48, 14);
  harness.insert(kIpv6, 8, v6, 48, 14);
  drain(harness);
  probe(harness, kIpv4, 8, v4, 24);
  probe(harness, kIpv6, 8, v6, 48);
  flush_lookups(harness);

  // Absent prefixes close to present ones
  harness.remove(kIpv4, 8, v4, 23);
  harness.remove(kIpv4, 8, v4, 25);
  harness.remove(kIpv4, 9, v4, 24);
  harness.remove(kIpv6, 8, v6, 47);
  harness.remove(kIpv6, 8, v6, 128);
  harness.remove(kIpv4, 8, v4, 24);
  harness.remove(kIpv4, 8, v4, 24);
  harness.remove(kIpv6, 8, v6, 48);
  harness.remove(kIpv6, 8, v6, 48);
  harness.remove(kIpv4, 8, 0, 0);
  drain(harness);
  probe(harness, kIpv4, 8, v4, 24);
  probe(harness, kIpv6, 8, v6, 48);
  flush_lookups(harness);
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound});
  settle(harness, "after replaces and absent deletes");
}

void test_malformed(Harness& harness, TestContext&) {
  start(harness);
  u128 v4 = address(harness, kIpv4, "100.64.0.0");
  u128 v6 = address(harness, kIpv6, "fd00:1::");
  harness.insert(kIpv4, 1, v4, 10, 41);
  drain(harness);

  std::vector<std::vector<Beat>> bad;
  for (uint32_t opcode : {0u, 3u, 8u, 15u}) {
    bad.push_back(encode_command(opcode, kIpv4, 1, v4, 16, 42, harness.next_tag()));
    bad.push_back(encode_command(opcode, kIpv6, 1, v6, 32, 42, harness.next_tag()));
  }
  bad.push_back(encode_command(kOpInsert, kIpv4, 1, v4, 33, 43, harness.next_tag()));
  bad.push_back(encode_command(kOpDelete, kIpv4, 1, v4, 200, 43, harness.next_tag()));
  bad.push_back(encode_command(kOpInsert, kIpv6, 1, v6, 129, 43, harness.next_tag()));
  bad.push_back(encode_command(kOpInsert, kIpv6, 1, v6, 255, 43, harness.next_tag()));

  // Early TLAST and one-beat commands
  bad.push_back({{command_header(kOpInsert, kIpv4, 16, 1, harness.next_tag(), 44), true}});
  bad.push_back({{command_header(kOpInsert, kIpv6, 16, 1, harness.next_tag(), 44), true}});
  bad.push_back({{command_header(kOpDelete, kIpv4, 10, 1, harness.next_tag(), 0), true}});
  std::vector<Beat> short_v6 = encode_command(kOpInsert, kIpv6, 1, v6, 32, 44, harness.next_tag());
  short_v6.pop_back();
  short_v6.back().last = true;
  bad.push_back(short_v6);

  // Missing TLAST, followed by beats that the block discards
  std::vector<Beat> long_v4 = encode_command(kOpInsert, kIpv4, 1, v4, 16, 45, harness.next_tag());
  long_v4.back().last = false;
  long_v4.push_back({encode_command(kOpInsert, kIpv4, 1, v4, 12, 46, 0)[0].data, true});
  bad.push_back(long_v4);
  std::vector<Beat> long_v6 = encode_command(kOpInsert, kIpv6, 1, v6, 32, 45, harness.next_tag());
  long_v6.back().last = false;
  for (int i = 0; i < 3; ++i) long_v6.push_back({harness.rng(), i == 2});
  bad.push_back(long_v6);

  for (const auto& beats : bad) {
    harness.send(beats);
    harness.insert(kIpv4, 1, v4 | (static_cast<u128>(harness.rng() & 0xffff) << 96), 24, 47);
  }
  drain(harness);
  probe(harness, kIpv4, 1, v4, 10);
  probe(harness, kIpv4, 1, v4, 16);
  probe(harness, kIpv6, 1, v6, 32);
  flush_lookups(harness);

  // Back to back malformed commands with no gaps
  harness.set_command_gaps(0, 0);
  for (const auto& beats : bad) harness.send(beats);
  harness.insert(kIpv6, 1, v6, 32, 48);
  drain(harness);
  probe(harness, kIpv6, 1, v6, 32);
  flush_lookups(harness);
  cover(harness, harness.stats.status_count[kMalformed] == 2 * bad.size(), "a malformed completion for every malformed command");
  settle(harness, "after malformed commands");
}

void test_completion_backpressure(Harness& harness, TestContext&) {
  start(harness);
  KeyPool pool;
  PrefixMaker maker(harness.rng);
  harness.set_load(0.5, LoadShape::kRandom, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });

  for (int round = 0; round < 3; ++round) {
    harness.hold_completions(3000 + 2000 * round);
    uint64_t ready_low_cycles = 0;
    for (int i = 0; i < 48; ++i) {
      uint32_t family = harness.rng() & 1;
      uint32_t length = maker.length(harness.rng, family);
      u128 prefix = maker.prefix(harness.rng, family, length);
      pool.add(family, 30 + round, prefix, length);
      if (i % 7 == 6)
        harness.remove(family, 30 + round, prefix, length);
      else
        harness.insert(family, 30 + round, prefix, length, harness.rng() & 0xfffff);
    }
    harness.run_until(
        [&] {
          if (!harness.command_ready()) ++ready_low_cycles;
          return harness.beats_queued() == 0 && harness.commands_outstanding() == 0;
        },
        200000, "commands behind held completions");
    printf("INFO round %d: command port low for %llu cycles behind held completions\n", round,
           static_cast<unsigned long long>(ready_low_cycles));
  }

  // Sparse ready
  harness.set_completion_ready(0.05);
  for (int i = 0; i < 40; ++i) harness.insert(kIpv4, 33, static_cast<u128>(harness.rng()) << 96, 32, i);
  drain(harness);
  harness.set_completion_ready(0.8);
  harness.stop_load();
  settle(harness, "after completion backpressure");
}

void test_first_cycle(Harness& harness, TestContext&) {
  for (int round = 0; round < 3; ++round) {
    harness.set_reset(true);
    harness.run(3 + round);
    harness.set_reset(false);

    // Presented in the first cycle after reset
    for (int i = 0; i < 4; ++i) harness.lookup(i & 1, i, random_bits(harness.rng) & (i & 1 ? ~u128(0) : prefix_mask(32)));
    harness.insert(kIpv4, 2, address(harness, kIpv4, "10.0.0.0"), 8, 7 + round);
    harness.insert(kIpv6, 2, address(harness, kIpv6, "2001:db8::"), 32, 17 + round);
    harness.apb_access(false, 0, 0);
    drain(harness);
    printf("INFO round %d: command port ready %llu cycles after reset\n", round,
           static_cast<unsigned long long>(harness.stats.ready_after_reset));
    probe(harness, kIpv4, 2, address(harness, kIpv4, "10.0.0.0"), 8);
    probe(harness, kIpv6, 2, address(harness, kIpv6, "2001:db8::"), 32);
    flush_lookups(harness);
  }
  settle(harness, "after commands in the first cycles");
}

void test_root_replacement(Harness& harness, TestContext&) {
  start(harness);
  const uint32_t vrf = 77;
  KeyPool pool;
  for (uint32_t family = 0; family < 2; ++family) {
    u128 first = family == kIpv4 ? address(harness, kIpv4, "10.1.0.0") : address(harness, kIpv6, "2001:db8::");
    u128 second = family == kIpv4 ? address(harness, kIpv4, "10.200.0.0") : address(harness, kIpv6, "2001:db9::");
    u128 other_half = family == kIpv4 ? address(harness, kIpv4, "200.0.0.0") : address(harness, kIpv6, "fe80::");
    uint32_t length = family == kIpv4 ? 16 : 32;
    pool.add(family, vrf, first, length);
    pool.add(family, vrf, second, length);
    pool.add(family, vrf, other_half, 8);
    pool.add(family, vrf, 0, 0);
  }

  // Every lookup goes to the table whose root entry changes
  harness.set_load(0.9, LoadShape::kRandom, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  for (int round = 0; round < 3; ++round) {
    for (const Route& route : pool.prefixes) {
      harness.insert(route.family, route.vrf, route.prefix, route.length, 900 + round);
      drain(harness);
      harness.run(200);
    }
    for (const Route& route : pool.prefixes) {
      harness.remove(route.family, route.vrf, route.prefix, route.length);
      drain(harness);
      harness.run(200);
    }
  }
  harness.stop_load();
  printf("INFO %llu lookups reflected the commit made during their flight\n",
         static_cast<unsigned long long>(harness.stats.newer_version_results));
  settle(harness, "after root replacements");
}

void test_review_stage_order(Harness& harness, TestContext& context) {
  start(harness);
  prefill_early_banks(harness, 60);
  run_case(harness, context, "review_stage_order.txt");
  settle(harness, "after the /8 /24 /24 load order");
}

void test_review_doc_order(Harness& harness, TestContext& context) {
  start(harness);
  prefill_early_banks(harness, 61);
  run_case(harness, context, "review_doc_order.txt");
  settle(harness, "after the /16 /24 /25 load order");
}

void test_review_shared_row(Harness& harness, TestContext&) {
  start(harness);
  const uint32_t vrf = 40;
  KeyPool pool;
  for (uint32_t region = 0; region < 8; ++region) {
    for (uint32_t second : {1u, 2u}) {
      u128 prefix = static_cast<u128>(((20 + region) << 24) | (second << 16)) << 96;
      harness.insert(kIpv4, vrf, prefix, 16, 100 * region + second);
      pool.add(kIpv4, vrf, prefix, 16);
    }
  }
  drain(harness);
  harness.audit(false, "with eight small result arrays");

  // Region 0 grows and shrinks while every region is looked up
  harness.set_load(0.744, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  u128 region0 = static_cast<u128>(20u << 24) << 96;
  for (int round = 0; round < 2; ++round) {
    for (uint32_t second = 3; second < 12; ++second) {
      harness.insert(kIpv4, vrf, region0 | (static_cast<u128>(second) << 112), 16, 7000 + second + round);
      drain(harness);
    }
    harness.insert(kIpv4, vrf, static_cast<u128>((21u << 24) | (1u << 16)) << 96, 16, 8000 + round);
    for (uint32_t second = 3; second < 12; ++second) {
      harness.remove(kIpv4, vrf, region0 | (static_cast<u128>(second) << 112), 16);
      drain(harness);
    }
  }
  harness.stop_load();
  cover(harness, harness.stats.results_checked > 1000, "lookups across the updates");
  settle(harness, "after shared row updates");
}

void test_review_deep_host(Harness& harness, TestContext& context) {
  start(harness);
  run_case(harness, context, "deep_host.txt");
  settle(harness, "after a /128 below a level-0 node");
}

struct RandomPlan {
  uint32_t families;  // bit 0 IPv4, bit 1 IPv6
  uint32_t commands;
  uint32_t depth;
};

void test_random(Harness& harness, TestContext&, const RandomPlan& plan) {
  start(harness);
  harness.audit_each_commit = true;
  harness.reclaim_check = true;
  ShapeTracker tracker;
  track_shape(harness, tracker);
  std::mt19937_64& rng = harness.rng;
  PrefixMaker maker(rng);
  KeyPool pool;
  std::vector<uint32_t> vrfs = {0, 4095, static_cast<uint32_t>(rng() & 0xfff), static_cast<uint32_t>(rng() & 0xfff),
                                static_cast<uint32_t>(rng() & 0xfff), static_cast<uint32_t>(rng() & 0xfff)};
  harness.set_load(0.744, LoadShape::kEven, [&pool](std::mt19937_64& generator) { return pool.pick(generator); });

  uint32_t sent = 0;
  uint64_t phase_end = harness.cycle() + 3000;
  int phase = 0;
  while (sent < plan.commands) {
    if (harness.cycle() >= phase_end) {
      phase = (phase + 1) % 4;
      static const double rates[] = {0.744, 0.5, 0.744, 1.0};
      static const LoadShape shapes[] = {LoadShape::kEven, LoadShape::kRandom, LoadShape::kBursts, LoadShape::kEven};
      harness.set_load(rates[phase], shapes[phase], [&pool](std::mt19937_64& generator) { return pool.pick(generator); });
      harness.set_completion_ready(phase == 1 ? 0.3 : 0.9);
      phase_end = harness.cycle() + (phase == 3 ? 800 : 3000);
    }
    if (harness.commands_outstanding() + harness.beats_queued() / 2 < plan.depth) {
      uint32_t family = plan.families == 3 ? rng() & 1 : plan.families == 2 ? kIpv6 : kIpv4;
      uint32_t vrf = vrfs[rng() % vrfs.size()];
      uint32_t choice = rng() % 100;
      std::vector<Route> live;
      if (choice < 45) {
        if (harness.model.route_count() > 0) live = harness.model.routes();
      }
      if (choice < 20 && !live.empty()) {
        const Route& route = live[rng() % live.size()];
        harness.insert(route.family, route.vrf, route.prefix, route.length, rng() & 0xfffff);
      } else if (choice < 45 && !live.empty()) {
        const Route& route = live[rng() % live.size()];
        harness.remove(route.family, route.vrf, route.prefix, route.length);
      } else if (choice < 50) {
        uint32_t length = maker.length(rng, family);
        harness.remove(family, vrf, maker.prefix(rng, family, length), length);
      } else if (choice < 53) {
        harness.insert(family, vrf, 0, 0, rng() & 0xfffff);
      } else {
        uint32_t length = maker.length(rng, family);
        u128 prefix = maker.prefix(rng, family, length);
        if (rng() % 3 == 0) {
          maker.dense(rng, family, prefix, length);
          vrf = vrfs[0];
        }
        pool.add(family, vrf, prefix, length);
        harness.insert(family, vrf, prefix, length, rng() & 0xfffff);
      }
      ++sent;
    }
    harness.tick();
  }
  harness.set_load(0.744, LoadShape::kEven, [&pool](std::mt19937_64& generator) { return pool.pick(generator); });
  harness.set_completion_ready(0.9);
  drain(harness);
  harness.stop_load();
  cover_statuses(harness, {kInserted, kReplaced, kDeleted, kNotFound});
  cover_results(harness, {kHit, kDefault, kMiss});
  cover(harness, harness.stats.most_nodes[1] > 0, "a leaf in memory");
  cover(harness, harness.stats.most_nodes[2] > 0, "a list node in memory");
  cover(harness, harness.stats.most_nodes[3] > 0, "a bitmap node in memory");

  // Each commit is followed by its own audit, and the settle adds one more
  const Stats& stats = harness.stats;
  uint64_t commits = stats.status_count[kInserted] + stats.status_count[kReplaced] + stats.status_count[kDeleted];
  uint64_t audits = stats.audits;
  settle(harness, "at the end of random traffic");
  if (audits < commits)
    harness.error(std::to_string(audits) + " audits for " + std::to_string(commits) + " commits");
  printf("INFO %zu routes at the end, %llu commits, %llu audits, %llu lookups saw the commit landing during their flight\n",
         harness.model.route_count(), static_cast<unsigned long long>(commits), static_cast<unsigned long long>(audits),
         static_cast<unsigned long long>(stats.newer_version_results));
  printf("INFO most nodes in one audit: %u leaves, %u lists, %u bitmaps\n", stats.most_nodes[1], stats.most_nodes[2],
         stats.most_nodes[3]);
  for (uint32_t family = 0; family < 2; ++family) {
    std::string counts;
    for (uint32_t event = 0; event < kEventCount; ++event)
      counts += std::string(event ? ", " : "") + shape_event_name(event) + " " + std::to_string(tracker.events(family, event));
    printf("INFO %s node kind changes by the shape model: %s\n", family ? "ipv6" : "ipv4", counts.c_str());
  }
  harness.on_completion = nullptr;
}

void test_random_ipv4(Harness& harness, TestContext& context) { test_random(harness, context, {1, 1500, 4}); }
void test_random_ipv6(Harness& harness, TestContext& context) { test_random(harness, context, {2, 1200, 4}); }
void test_random_mixed(Harness& harness, TestContext& context) {
  test_random(harness, context, {3, context.commands ? context.commands : 2000, 8});
}

void test_measure_latency(Harness& harness, TestContext& context) {
  start(harness);
  run_case(harness, context, "walkthrough.txt");
  KeyPool pool;
  PrefixMaker maker(harness.rng);
  for (int i = 0; i < 150; ++i) {
    uint32_t family = i & 1;
    uint32_t vrf = 1 + (i % 3);
    uint32_t length = maker.length(harness.rng, family);
    u128 prefix = maker.prefix(harness.rng, family, length);
    harness.insert(family, vrf, prefix, length, i + 1);
    pool.add(family, vrf, prefix, length);
  }
  add_chain(harness, 2, 77, 900);
  pool.add(kIpv6, 2, chain_base(77), 126);
  pool.add(kIpv4, 0, address(harness, kIpv4, "192.168.1.0"), 24);
  pool.add(kIpv6, 4000, 0, 0);
  drain(harness);

  // One lookup in every cycle, every result checked for its latency and value
  const uint64_t cycles = 20000;
  harness.set_load(1.0, LoadShape::kEven, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
  uint64_t first = harness.stats.lookups_sent;
  harness.run(cycles);
  harness.stop_load();
  flush_lookups(harness);
  uint64_t accepted = harness.stats.lookups_sent - first;
  if (accepted != cycles) harness.error("only " + std::to_string(accepted) + " lookups in " + std::to_string(cycles) + " cycles");
  printf("MEASURE lookups %llu in %llu cycles, latency min %u max %u cycles\n",
         static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(cycles), harness.stats.min_latency,
         harness.stats.max_latency);
  for (uint32_t family = 0; family < 2; ++family)
    printf("MEASURE %s: %llu results, latency min %u max %u cycles\n", family ? "IPv6" : "IPv4",
           static_cast<unsigned long long>(harness.stats.family_results[family]), harness.stats.family_min_latency[family],
           harness.stats.family_max_latency[family]);
  if (harness.stats.min_latency != kLatency || harness.stats.max_latency != kLatency)
    harness.error("latency is not exactly " + std::to_string(kLatency) + " for every lookup");
}

void test_reset_under_traffic(Harness& harness, TestContext&) {
  start(harness);
  KeyPool pool;
  PrefixMaker maker(harness.rng);
  for (int round = 0; round < 3; ++round) {
    harness.set_load(0.7, LoadShape::kRandom, [&pool](std::mt19937_64& rng) { return pool.pick(rng); });
    for (int i = 0; i < 30; ++i) {
      uint32_t family = harness.rng() & 1;
      uint32_t length = maker.length(harness.rng, family);
      u128 prefix = maker.prefix(harness.rng, family, length);
      pool.add(family, 90, prefix, length);
      harness.insert(family, 90, prefix, length, i);
    }
    harness.run(800 + harness.rng() % 3000);

    // Reset lands with lookups, command beats and completions in flight
    harness.set_reset(true);
    for (int i = 0; i < 4; ++i) harness.insert(kIpv4, 90, static_cast<u128>(harness.rng()) << 96, 24, i);
    harness.run(2 + round * 5);
    harness.set_reset(false);

    // First cycle after reset: lookups, a command and an APB access
    harness.stop_load();
    for (int i = 0; i < 8; ++i) harness.lookup(pool.pick(harness.rng));
    harness.insert(kIpv4, 90, address(harness, kIpv4, "10.9.0.0"), 16, 99);
    harness.apb_access(false, 4, 0);
    drain(harness);
    for (const Route& route : pool.prefixes) probe(harness, route.family, route.vrf, route.prefix, route.length);
    flush_lookups(harness);
    settle(harness, "after reset in mid-traffic");
    pool.prefixes.clear();
    pool.add(kIpv4, 90, address(harness, kIpv4, "10.9.0.0"), 16);
  }
}

// PUBLICATION CASES
// A lookup in every cycle through the root table would hold every command off, so these loads leave one
// cycle in four idle for the update ports
constexpr double kNearFull = 0.75;

u128 v4(uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  return static_cast<u128>((a << 24) | (b << 16) | (c << 8) | d) << 96;
}

void start_publication(Harness& harness) {
  start(harness);
  harness.max_window_commits = 1;
  harness.set_completion_ready(1.0);
}

void cycle_keys(Harness& harness, double rate, const std::vector<LookupKey>& keys) {
  size_t next = 0;
  harness.set_load(rate, LoadShape::kEven, [keys, next](std::mt19937_64&) mutable { return keys[next++ % keys.size()]; });
}

void cover_publication(Harness& harness) {
  cover(harness, harness.stats.newer_version_results > 0, "a lookup that reflects a commit made during its flight");
  cover(harness, harness.stats.reclaim_checks > 0, "a reclamation check");
}

// Pointer under a root entry, from the backdoor. Used only to steer placement.
uint32_t root_pointer(Harness& harness, uint32_t family, uint32_t vrf, uint32_t bit) {
  const Backdoor& backdoor = Backdoor::instance();
  if (!backdoor.missing(false).empty()) harness.fatal("backdoor incomplete: " + backdoor.missing(false));
  u128 entry = backdoor.root_entry((family << 12) | vrf);
  return static_cast<uint32_t>(entry >> (bit ? 43 : 21)) & 0x3fffff;
}

uint32_t pointer_code(uint32_t pointer) { return pointer >> 20; }
uint32_t pointer_stage(uint32_t pointer) { return (pointer >> 15) & 31; }

// Lone IPv4 leaves go to the emptiest bank, so one leaf per VRF is added until one lands in the stage
uint32_t leaf_in_stage(Harness& harness, uint32_t stage, uint32_t first_vrf, u128 prefix) {
  for (uint32_t vrf = first_vrf; vrf < first_vrf + 640; vrf += 8) {
    for (uint32_t i = 0; i < 8; ++i) harness.insert(kIpv4, vrf + i, prefix, 16, vrf + i);
    drain(harness);
    for (uint32_t i = 0; i < 8; ++i) {
      uint32_t pointer = root_pointer(harness, kIpv4, vrf + i, key_bit(prefix, 0));
      if (pointer_code(pointer) == 1 && pointer_stage(pointer) == stage) {
        printf("INFO leaf of vrf %u placed in stage %u\n", vrf + i, stage);
        return vrf + i;
      }
    }
  }
  harness.fatal("no lone leaf was placed in stage " + std::to_string(stage));
}

void test_publication_torn_anchor(Harness& harness, TestContext&) {
  start_publication(harness);

  // Level-0 bitmap node of VRF 1
  for (uint32_t i = 0; i < 17; ++i) harness.insert(kIpv4, 1, v4(10 + i, 0, 0, 0), 8, 100 + i);
  drain(harness);
  uint32_t anchor = root_pointer(harness, kIpv4, 1, 0);
  if (pointer_code(anchor) != 3) harness.fatal("level-0 node of vrf 1 is not a bitmap node");
  uint32_t stage = pointer_stage(anchor);

  // Other nodes of the same stage: a level-0 list of VRF 2 when it shares the stage, and a lone leaf
  harness.insert(kIpv4, 2, v4(30, 1, 0, 0), 16, 31);
  harness.insert(kIpv4, 2, v4(30, 2, 0, 0), 16, 32);
  drain(harness);
  std::vector<LookupKey> others;
  uint32_t list = root_pointer(harness, kIpv4, 2, 0);
  if (pointer_stage(list) == stage) others.push_back({kIpv4, 2, v4(30, 2, 7, 7)});
  uint32_t leaf_vrf = leaf_in_stage(harness, stage, 3, v4(40, 0, 0, 0));
  others.push_back({kIpv4, leaf_vrf, v4(40, 0, 9, 9)});
  printf("INFO bitmap node in stage %u, level-0 list of vrf 2 in stage %u\n", stage, pointer_stage(list));

  // Other-node lookup, then the VRF 1 lookup, around each change of the bitmap node
  std::vector<LookupKey> keys;
  for (const LookupKey& other : others) {
    keys.push_back(other);
    keys.push_back({kIpv4, 1, v4(10, 1, 2, 3)});
  }
  cycle_keys(harness, kNearFull, keys);
  harness.run(200);
  uint64_t newer = harness.stats.newer_version_results;
  harness.insert(kIpv4, 1, v4(10, 1, 0, 0), 16, 201);
  harness.remove(kIpv4, 1, v4(10, 1, 0, 0), 16);
  harness.insert(kIpv4, 1, v4(10, 1, 0, 0), 16, 202);
  harness.insert(kIpv4, 1, v4(10, 2, 0, 0), 16, 203);
  harness.remove(kIpv4, 1, v4(10, 1, 0, 0), 16);
  drain(harness);
  harness.run(200);
  harness.stop_load();
  flush_lookups(harness);
  cover(harness, harness.stats.newer_version_results > newer, "a VRF 1 lookup that spans a bitmap node commit");
  cover_publication(harness);
  settle(harness, "after bitmap anchor commits");
}

void test_publication_shallow_deep(Harness& harness, TestContext&) {
  start_publication(harness);
  harness.insert(kIpv4, 3, v4(10, 0, 0, 0), 8, 1);
  harness.insert(kIpv4, 3, v4(10, 1, 2, 0), 24, 2);
  harness.insert(kIpv4, 3, v4(10, 1, 3, 0), 24, 3);
  harness.insert(kIpv4, 3, v4(10, 1, 4, 0), 24, 4);
  drain(harness);

  // Results may only go from the /24 to a miss
  std::vector<LookupResult> seen;
  harness.on_result = [&](const LookupKey&, const LookupResult& got, uint64_t) {
    if (seen.empty() || !(seen.back() == got)) seen.push_back(got);
  };
  cycle_keys(harness, kNearFull, {{kIpv4, 3, v4(10, 1, 2, 5)}});
  harness.run(100);
  harness.set_command_gaps(0, 0);
  harness.remove(kIpv4, 3, v4(10, 0, 0, 0), 8);
  harness.remove(kIpv4, 3, v4(10, 1, 2, 0), 24);
  drain(harness);
  harness.run(100);
  harness.stop_load();
  flush_lookups(harness);
  harness.on_result = nullptr;

  std::string sequence;
  for (const LookupResult& result : seen) sequence += " " + result.str();
  printf("INFO results of 10.1.2.5:%s\n", sequence.c_str());
  bool expected = seen.size() == 2 && seen[0].status == kHit && seen[0].length == 24 && seen[0].next_hop == 2 &&
                  seen[1].status == kMiss;
  if (!expected) harness.error("10.1.2.5 should go from the /24 with next hop 2 to a miss, observed" + sequence);
  cover_publication(harness);
  settle(harness, "after shallow then deep deletes");
}

void test_publication_next_hops(Harness& harness, TestContext&) {
  start_publication(harness);

  // VRF 4 holds the /24 as a lone leaf, VRF 5 as a prefix of a level-2 list
  harness.insert(kIpv4, 5, v4(10, 1, 3, 0), 24, 9);
  drain(harness);
  uint32_t last[2] = {0, 0};
  uint32_t changes[2] = {0, 0};
  harness.on_result = [&](const LookupKey& key, const LookupResult& got, uint64_t) {
    uint32_t table = key.vrf - 4;
    if (got.next_hop < last[table])
      harness.error("vrf " + std::to_string(key.vrf) + " next hop stepped back from " + std::to_string(last[table]) +
                    " to " + std::to_string(got.next_hop));
    if (got.next_hop != last[table]) ++changes[table];
    last[table] = got.next_hop;
  };
  cycle_keys(harness, kNearFull, {{kIpv4, 4, v4(10, 1, 2, 5)}, {kIpv4, 5, v4(10, 1, 2, 5)}});
  harness.run(100);
  harness.set_command_gaps(0, 0);
  for (uint32_t next_hop = 1; next_hop <= 3; ++next_hop) {
    harness.insert(kIpv4, 4, v4(10, 1, 2, 0), 24, next_hop);
    harness.insert(kIpv4, 5, v4(10, 1, 2, 0), 24, next_hop);
  }
  drain(harness);
  harness.run(100);
  harness.stop_load();
  flush_lookups(harness);
  harness.on_result = nullptr;
  for (uint32_t table = 0; table < 2; ++table)
    cover(harness, changes[table] == 3 && last[table] == 3,
          "vrf " + std::to_string(4 + table) + " next hops 1, 2 and 3 each seen in turn");
  cover_statuses(harness, {kInserted, kReplaced});
  cover_publication(harness);
  settle(harness, "after back-to-back next-hop changes");
}

void test_publication_freed_block(Harness& harness, TestContext&) {
  start_publication(harness);

  // Eight level-1 nodes with three prefixes each, so every result array takes two pairs
  std::vector<LookupKey> keys;
  for (uint32_t region = 0; region < 8; ++region) {
    for (uint32_t second : {1u, 2u, 4u}) {
      harness.insert(kIpv4, 6, v4(30 + region, second, 0, 0), 16, 10 * region + second);
      keys.push_back({kIpv4, 6, v4(30 + region, second, 5, 5)});
    }
    keys.push_back({kIpv4, 6, v4(30 + region, 3, 5, 5)});
  }
  drain(harness);

  // Inserting and then deleting the middle prefix copies a two-pair array each time and frees the old one,
  // which a later command of the same size can take
  cycle_keys(harness, kNearFull, keys);
  harness.set_command_gaps(0, 0);
  for (uint32_t round = 0; round < 3; ++round) {
    for (uint32_t region = 0; region < 8; ++region) {
      harness.insert(kIpv4, 6, v4(30 + region, 3, 0, 0), 16, 500 + 10 * round + region);
      harness.remove(kIpv4, 6, v4(30 + region, 3, 0, 0), 16);
    }
    drain(harness);
  }
  harness.run(200);
  harness.stop_load();
  flush_lookups(harness);
  printf("INFO %llu commits unlinked blocks, %llu blocks built over unlinked units, %llu reclamation checks\n",
         static_cast<unsigned long long>(harness.stats.unlinked_blocks),
         static_cast<unsigned long long>(harness.stats.reused_blocks),
         static_cast<unsigned long long>(harness.stats.reclaim_checks));
  cover(harness, harness.stats.reused_blocks > 0, "a freed block taken again by a later command");
  cover_publication(harness);
  settle(harness, "after result arrays were freed and reused");
}

void test_publication_busy_stage(Harness& harness, TestContext&) {
  start_publication(harness);

  // Level-0 node of VRF 7 with a leaf array, and a lone leaf of another VRF in the leaf array's stage
  harness.insert(kIpv4, 7, v4(10, 1, 0, 0), 16, 71);
  harness.insert(kIpv4, 7, v4(12, 1, 0, 0), 16, 72);
  drain(harness);
  uint32_t node = root_pointer(harness, kIpv4, 7, 0);
  if (pointer_code(node) != 2) harness.fatal("level-0 node of vrf 7 is not a list node");
  const Backdoor& backdoor = Backdoor::instance();
  uint32_t node_addr = node & 0x7fff;
  uint64_t low = backdoor.bank_unit(pointer_stage(node), node_addr);
  uint32_t leaf_stage = static_cast<uint32_t>(low >> 24) & 31;
  uint32_t anchor_stage = pointer_stage(node);
  printf("INFO anchor in stage %u, leaf array in stage %u\n", anchor_stage, leaf_stage);
  if (leaf_stage <= anchor_stage) harness.fatal("leaf array stage is not after the node");
  uint32_t busy_vrf = leaf_in_stage(harness, leaf_stage, 300, v4(40, 0, 0, 0));
  LookupKey busy{kIpv4, busy_vrf, v4(40, 0, 1, 1)};

  // The command goes in with no lookups, then lookups in every cycle hold the leaf stage (and the root table)
  // for a while. The start of that load moves through the walk, build and commit of the command.
  uint32_t held = 0;
  for (uint32_t delay = 0; delay < 64; delay += 3) {
    harness.stop_load();
    flush_lookups(harness);
    bool insert = delay % 2 == 0;
    if (insert)
      harness.insert(kIpv4, 7, v4(11, 1, 0, 0), 16, 700 + delay);
    else
      harness.remove(kIpv4, 7, v4(11, 1, 0, 0), 16);
    harness.run_until([&harness] { return harness.beats_queued() == 0; }, 1000, "command beats");
    harness.run(delay);
    uint32_t before = harness.design_version();
    bool done_before = harness.commands_outstanding() == 0;
    cycle_keys(harness, 1.0, {busy});
    harness.run(400);
    if (!done_before && harness.design_version() == before) ++held;
    cycle_keys(harness, 0.5, {busy, {kIpv4, 7, v4(11, 1, 2, 3)}, {kIpv4, 7, v4(10, 1, 2, 3)}});
    drain(harness);
    harness.run(150);
  }
  harness.stop_load();
  flush_lookups(harness);
  printf("INFO %u of 22 commands were held through 400 cycles of lookups\n", held);
  cover(harness, held > 0, "a command held while lookups kept its stages busy");
  cover_publication(harness);
  settle(harness, "after commits with a busy child stage");
}

void test_publication_lookup_order(Harness& harness, TestContext&) {
  start_publication(harness);
  harness.insert(kIpv4, 8, v4(10, 1, 2, 0), 24, 5);
  harness.insert(kIpv4, 8, v4(10, 1, 3, 0), 24, 6);
  harness.insert(kIpv4, 9, v4(10, 1, 2, 0), 24, 5);
  drain(harness);

  uint32_t last[2] = {5, 5};
  uint32_t changes[2] = {0, 0};
  harness.on_result = [&](const LookupKey& key, const LookupResult& got, uint64_t) {
    uint32_t table = key.vrf - 8;
    if (got.next_hop != last[table]) ++changes[table];
    last[table] = got.next_hop;
  };
  cycle_keys(harness, kNearFull, {{kIpv4, 8, v4(10, 1, 2, 5)}, {kIpv4, 9, v4(10, 1, 2, 5)}});
  harness.run(100);
  harness.insert(kIpv4, 8, v4(10, 1, 2, 0), 24, 7);
  harness.insert(kIpv4, 9, v4(10, 1, 2, 0), 24, 7);
  drain(harness);
  harness.run(100);
  harness.stop_load();
  flush_lookups(harness);
  harness.on_result = nullptr;
  for (uint32_t table = 0; table < 2; ++table)
    if (changes[table] != 1 || last[table] != 7)
      harness.error("vrf " + std::to_string(8 + table) + " next hop changed " + std::to_string(changes[table]) +
                    " times and ended at " + std::to_string(last[table]) + ", expected one change from 5 to 7");
  cover_publication(harness);
  settle(harness, "after next-hop changes under lookups");
}

uint64_t run_model_selftest(TestContext& context) { return model_selftest(context.seed); }
uint64_t run_audit_selftest(TestContext&) { return audit_selftest(); }

const TestEntry kTests[] = {
    {"model_selftest", false, nullptr, run_model_selftest},
    {"audit_selftest", false, nullptr, run_audit_selftest},
    {"walkthrough", true, test_walkthrough, nullptr},
    {"default_route", true, test_default_route, nullptr},
    {"host_routes", true, test_host_routes, nullptr},
    {"stride_edges", true, test_stride_edges, nullptr},
    {"replace_absent", true, test_replace_absent, nullptr},
    {"malformed", true, test_malformed, nullptr},
    {"completion_backpressure", true, test_completion_backpressure, nullptr},
    {"first_cycle", true, test_first_cycle, nullptr},
    {"root_replacement", true, test_root_replacement, nullptr},
    {"review_stage_order", true, test_review_stage_order, nullptr},
    {"review_doc_order", true, test_review_doc_order, nullptr},
    {"review_shared_row", true, test_review_shared_row, nullptr},
    {"review_deep_host", true, test_review_deep_host, nullptr},
    {"random_ipv4", true, test_random_ipv4, nullptr},
    {"random_ipv6", true, test_random_ipv6, nullptr},
    {"random_mixed", true, test_random_mixed, nullptr},
    {"measure_latency", true, test_measure_latency, nullptr},
    {"reset_under_traffic", true, test_reset_under_traffic, nullptr},
    {"publication_torn_anchor", true, test_publication_torn_anchor, nullptr},
    {"publication_shallow_deep", true, test_publication_shallow_deep, nullptr},
    {"publication_next_hops", true, test_publication_next_hops, nullptr},
    {"publication_freed_block", true, test_publication_freed_block, nullptr},
    {"publication_busy_stage", true, test_publication_busy_stage, nullptr},
    {"publication_lookup_order", true, test_publication_lookup_order, nullptr},
};

std::vector<const TestEntry*>& registry() {
  static std::vector<const TestEntry*> entries;
  return entries;
}

}  // namespace

void register_tests(const TestEntry* entries, size_t count) {
  for (size_t index = 0; index < count; ++index) registry().push_back(&entries[index]);
}

const TestEntry* find_test(const std::string& name) {
  for (const TestEntry& test : kTests)
    if (name == test.name) return &test;
  for (const TestEntry* test : registry())
    if (name == test->name) return test;
  return nullptr;
}

}  // namespace pys
