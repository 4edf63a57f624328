#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpys_lpm_lookup_pipe.h"
#include "lpm_table.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 46;
constexpr int kRowBits = 1024;
constexpr int kRowAddrW = 11;

// BIT FIELDS OF WIDE PORTS
void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t m = uint32_t(1) << (bit % 32);
    if ((value >> b) & 1) words[bit / 32] |= m;
    else words[bit / 32] &= ~m;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

std::string hex128(u128 v) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)(v >> 64),
                (unsigned long long)v);
  return text;
}

u128 ipv4(int a, int b, int c, int d) {
  return u128((uint32_t(a) << 24) | (uint32_t(b) << 16) | (uint32_t(c) << 8) | uint32_t(d)) << 96;
}

u128 random128(std::mt19937_64& rng) { return (u128(rng()) << 64) | u128(rng()); }

// ROUTE SETS
struct RouteSet {
  std::map<std::pair<int, u128>, uint32_t> routes;  // (len, prefix) to next hop
  int family;
  int width() const { return family ? 128 : 32; }

  void add(u128 prefix, int len, uint32_t nh) {
    routes[{len, prefix & prefix_mask(len)}] = nh & 0xfffff;
  }

  std::vector<Route> list() const {
    std::vector<Route> out;
    for (auto& r : routes) out.push_back({r.first.second, r.first.first, r.second});
    return out;
  }
};

int interesting_length(std::mt19937_64& rng, int family) {
  static const int v4[] = {1, 7, 8, 9, 15, 16, 17, 23, 24, 25, 31, 32};
  static const int v6[] = {1, 7, 8, 9, 16, 31, 32, 33, 47, 48, 49, 56, 63, 64, 65, 120, 121, 127, 128};
  if (rng() % 3 == 0) return 1 + int(rng() % (family ? 128 : 32));
  if (family == 0) return v4[rng() % (sizeof v4 / sizeof v4[0])];
  return v6[rng() % (sizeof v6 / sizeof v6[0])];
}

u128 random_prefix(std::mt19937_64& rng, int family) {
  u128 v = random128(rng);
  return family ? v : (v & prefix_mask(32));
}

void add_random(RouteSet& set, std::mt19937_64& rng, int count) {
  for (int k = 0; k < count; k++) {
    int len = interesting_length(rng, set.family);
    set.add(random_prefix(rng, set.family), len, uint32_t(rng()));
  }
}

// Dense region under base/len: many routes one to eight bits longer, so the node is a bitmap
void add_dense(RouteSet& set, std::mt19937_64& rng, u128 base, int len, int count) {
  for (int k = 0; k < count; k++) {
    int extra = 1 + int(rng() % 8);
    int longer = std::min(len + extra, set.width());
    u128 bits = random_prefix(rng, set.family) & ~prefix_mask(len);
    set.add((base & prefix_mask(len)) | bits, longer, uint32_t(rng()));
  }
}

// Every index of one quarter of the level-L node below base/(8L+1), so child ranks reach 63.
// With per_child zero the children get mixed shapes and all three codes share the quarter.
void add_full_quarter(RouteSet& set, std::mt19937_64& rng, u128 base, int level, int per_child) {
  int node_len = 8 * level + 1;
  int quarter = int(rng() % 4);
  for (int j = 0; j < 64; j++) {
    int index = quarter * 64 + j;
    u128 child = (base & prefix_mask(node_len)) | (u128(index) << (128 - node_len - 8));
    int child_len = node_len + 8;
    int shape = int(rng() % 4);
    int routes = per_child ? per_child : shape == 0 ? 1 : shape == 1 ? 3 : shape == 2 ? 20 : 1;
    for (int k = 0; k < routes; k++) {
      int extra = 1 + int(rng() % 8);
      int len = std::min(child_len + extra, set.width());
      u128 bits = random_prefix(rng, set.family) & ~prefix_mask(child_len);
      set.add(child | bits, len, uint32_t(rng()));
    }
    if (rng() % 4 == 0) set.add(child, child_len - 1 - int(rng() % 8), uint32_t(rng()));
  }
}

// Every length of one address, so each node on its path holds all eight relative lengths
u128 add_ladder(RouteSet& set, std::mt19937_64& rng) {
  u128 host = random_prefix(rng, set.family);
  for (int len = 1; len <= set.width(); len++) set.add(host, len, uint32_t(rng()));
  return host;
}

// Host routes and routes one bit short of a stride boundary under random branches
void add_hosts(RouteSet& set, std::mt19937_64& rng, int count) {
  for (int k = 0; k < count; k++) {
    u128 host = random_prefix(rng, set.family);
    set.add(host, set.width(), uint32_t(rng()));
    int boundary = 8 * (1 + int(rng() % (set.width() / 8)));
    set.add(host, boundary - 1, uint32_t(rng()));
    set.add(host, boundary, uint32_t(rng()));
    if (boundary + 1 <= set.width()) set.add(host, boundary + 1, uint32_t(rng()));
  }
}

// HARNESS
struct Pending {
  uint64_t issue_cycle;
  uint16_t tag;
  int table;
  u128 key;
  Outcome expected;
};

struct Expect {
  bool root = false;
  int root_index = 0;
  uint32_t bank_mask = 0;
  int bank_row[kNumStages] = {};
  bool result = false;
  int result_index = 0;
};

// COVERAGE
// Every bin must be hit, so a table build that stops producing a shape fails the test.
struct Coverage {
  std::map<std::string, uint64_t> bins;

  void declare(const std::string& name) { bins.emplace(name, 0); }
  void hit(const std::string& name) { bins[name]++; }

  Coverage() {
    static const char* kinds[] = {"leaf4", "leaf6", "list4", "list6", "bitmap4", "bitmap6"};
    for (const char* k : kinds) declare(std::string("visit ") + k);
    for (const char* k : {"list", "bitmap"}) {
      for (int rel = 0; rel < 8; rel++) declare(std::string(k) + " match rel " + std::to_string(rel));
      for (const char* c : {"leaf", "list", "bitmap"}) declare(std::string(k) + " child " + c);
    }
    declare("bitmap child rank 63");
    declare("list child rank 3+");
    for (int s = 0; s < kNumStages; s++) declare("read stage " + std::to_string(s));
    declare("walk of 10+ nodes");
    for (int level = 0; level < 16; level++) {
      for (int rel = 0; rel < 8; rel++) {
        std::string suffix = " level " + std::to_string(level) + " rel " + std::to_string(rel);
        if (level < 4) declare("ipv4 match" + suffix);
        declare("ipv6 match" + suffix);
      }
    }
    declare("ipv4 /32 leaf under a root pointer");
    declare("ipv6 /128 leaf under a root pointer");
    for (const char* f : {"ipv4", "ipv6"}) {
      for (const char* o : {"miss", "default", "hit"}) declare(std::string(f) + " " + o);
      declare(std::string(f) + " leaf match");
      declare(std::string(f) + " leaf mismatch");
    }
  }

  void record(int family, const Walk& w, int leaf_len) {
    static const char* code_name[] = {"none", "leaf", "list", "bitmap"};
    static const char* outcome_name[] = {"miss", "default", "hit"};
    std::string fam = family ? "ipv6" : "ipv4";
    std::string digit = family ? "6" : "4";
    for (const Step& st : w.steps) {
      std::string kind = code_name[st.kind];
      hit("visit " + kind + digit);
      hit("read stage " + std::to_string(st.stage));
      if (st.kind == CODE_LEAF) {
        hit(fam + (st.match_rel >= 0 ? " leaf match" : " leaf mismatch"));
        if (w.steps.size() == 1 && st.match_rel >= 0 && leaf_len == (family ? 128 : 32)) {
          hit(fam + (family ? " /128" : " /32") + " leaf under a root pointer");
        }
        continue;
      }
      if (st.match_rel >= 0) {
        hit(kind + " match rel " + std::to_string(st.match_rel));
        hit(fam + " match level " + std::to_string(st.level) + " rel " + std::to_string(st.match_rel));
      }
      if (st.child != CODE_NONE) hit(kind + " child " + code_name[st.child]);
      if (st.kind == CODE_BITMAP && st.child_rank == 63) hit("bitmap child rank 63");
      if (st.kind == CODE_LIST && st.child_rank >= 3) hit("list child rank 3+");
    }
    if (w.steps.size() >= 10) hit("walk of 10+ nodes");
    hit(fam + " " + outcome_name[w.outcome.status]);
  }

  int report() const {
    int missing = 0;
    for (auto& b : bins) {
      if (b.second == 0) {
        std::printf("ERROR coverage bin not hit: %s\n", b.first.c_str());
        missing++;
      }
    }
    return missing;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpys_lpm_lookup_pipe> top;
  std::mt19937_64 rng;
  Memories mem;
  std::vector<std::unique_ptr<Table>> tables;
  std::deque<Pending> in_flight;
  std::map<uint64_t, Expect> expect;  // memory reads by cycle
  std::map<int, u128> ladder;         // host of the ladder in a table
  uint64_t cycle = 0;
  uint64_t checked = 0;
  uint64_t bank_reads = 0;
  uint64_t result_reads = 0;
  uint64_t outcome_count[3] = {};
  int errors = 0;
  Coverage coverage;

  Bench(int argc, char** argv, uint64_t seed)
      : context(new VerilatedContext), rng(seed), mem(rng) {
    context->commandArgs(argc, argv);
    top.reset(new Vpys_lpm_lookup_pipe(context.get()));
  }

  void fail(const char* what, const std::string& detail) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s %s\n", (unsigned long long)cycle, what, detail.c_str());
    errors++;
  }

  void drive_lookup(bool valid, int table, u128 key, uint16_t tag) {
    top->lkp_valid_i = valid;
    uint32_t* req = &top->lkp_req_i[0];
    for (int w = 0; w < 5; w++) req[w] = uint32_t(rng());  // idle fields hold noise
    if (!valid) return;
    const TableId& id = tables[table]->id;
    put_bits(req, 156, 1, uint64_t(id.family));
    put_bits(req, 144, 12, uint64_t(id.vrf));
    put_bits(req, 16, 64, uint64_t(key));
    put_bits(req, 80, 64, uint64_t(key >> 64));
    put_bits(req, 0, 16, tag);
  }

  // One clock: check this cycle's outputs, then answer its memory reads in the next cycle
  void step() {
    top->clk_i = 0;
    top->eval();
    check_outputs();

    bool root_rd = top->root_rd_valid_o;
    int root_index = top->root_rd_index_o;
    uint32_t bank_rd = top->bank_rd_valid_o;
    int bank_row[kNumStages];
    for (int s = 0; s < kNumStages; s++) {
      bank_row[s] = int(get_bits(&top->bank_rd_row_o[0], s * kRowAddrW, kRowAddrW));
    }
    bool result_rd = top->result_rd_valid_o;
    int result_index = top->result_rd_index_o;

    top->clk_i = 1;
    top->eval();
    cycle++;

    // Read data for this cycle, noise where nothing was read
    uint32_t* root = &top->root_rd_data_i[0];
    for (int w = 0; w < 3; w++) root[w] = uint32_t(rng());
    if (root_rd) {
      put_bits(root, 0, 64, mem.root_lo[root_index]);
      put_bits(root, 64, 1, mem.root_hi[root_index]);
    }
    uint32_t* banks = &top->bank_rd_data_i[0];
    for (int s = 0; s < kNumStages; s++) {
      uint32_t* row = banks + s * (kRowBits / 32);
      if (bank_rd >> s & 1) {
        const uint64_t* units = &mem.bank[s][size_t(bank_row[s]) * 16];
        for (int u = 0; u < 16; u++) {
          row[2 * u] = uint32_t(units[u]);
          row[2 * u + 1] = uint32_t(units[u] >> 32);
        }
      } else {
        for (int w = 0; w < kRowBits / 32; w++) row[w] = uint32_t(rng());
      }
    }
    top->result_rd_data_i = result_rd ? mem.result[result_index] : (uint32_t(rng()) & 0xfffff);
  }

  void check_outputs() {
    // Memory reads of this cycle
    Expect e;
    auto it = expect.find(cycle);
    if (it != expect.end()) {
      e = it->second;
      expect.erase(it);
    }
    if (bool(top->root_rd_valid_o) != e.root) fail("root read valid", e.root ? "missing" : "unexpected");
    if (e.root && int(top->root_rd_index_o) != e.root_index) fail("root read index", std::to_string(top->root_rd_index_o));
    uint32_t bank_rd = top->bank_rd_valid_o;
    if (bank_rd != e.bank_mask) {
      char text[64];
      std::snprintf(text, sizeof text, "got %05x expected %05x", bank_rd, e.bank_mask);
      fail("bank read valid", text);
    }
    for (int s = 0; s < kNumStages; s++) {
      if (!(e.bank_mask >> s & 1)) continue;
      bank_reads++;
      int row = int(get_bits(&top->bank_rd_row_o[0], s * kRowAddrW, kRowAddrW));
      if (row != e.bank_row[s]) fail("bank read row", "stage " + std::to_string(s));
    }
    if (bool(top->result_rd_valid_o) != e.result) fail("result read valid", e.result ? "missing" : "unexpected");
    if (e.result) {
      result_reads++;
      if (int(top->result_rd_index_o) != e.result_index) fail("result read index", std::to_string(top->result_rd_index_o));
    }

    // Results
    if (!top->res_valid_o) {
      if (top->res_o != 0) fail("result", "not zero while res_valid_o is low");
      return;
    }
    if (in_flight.empty()) {
      fail("result", "with no lookup in flight");
      return;
    }
    Pending p = in_flight.front();
    in_flight.pop_front();
    uint64_t rsp = top->res_o;
    Outcome got{int(rsp & 3), uint32_t(rsp >> 10) & 0xfffff, int(rsp >> 2) & 0xff};
    uint16_t tag = uint16_t(rsp >> 30);
    char text[256];
    std::snprintf(text, sizeof text,
                  "table %d key %s: status %d nh %05x len %d tag %04x, expected status %d nh %05x len %d "
                  "tag %04x after %llu cycles",
                  p.table, hex128(p.key).c_str(), got.status, got.nh, got.len, tag, p.expected.status,
                  p.expected.nh, p.expected.len, p.tag, (unsigned long long)(cycle - p.issue_cycle));
    if (cycle - p.issue_cycle != kLatency) fail("latency", text);
    if (!(got == p.expected) || tag != p.tag) fail("result", text);
    outcome_count[p.expected.status]++;
    checked++;
  }

  // Presents a lookup in the coming cycle and records what it must read and return
  void issue(int table, u128 key) {
    const Table& t = *tables[table];
    u128 masked = t.id.family ? key : (key & prefix_mask(32));
    uint16_t tag = uint16_t(rng());
    Outcome ref = reference_lpm(t.routes, masked);
    Walk w = plan_walk(t, masked);
    if (!(w.outcome == ref)) fail("table build", "plan walk disagrees with the reference LPM");
    coverage.record(t.id.family, w, w.outcome.len);

    Expect& root = expect[cycle + 1];
    root.root = true;
    root.root_index = t.id.index();
    for (int s = 0; s < kNumStages; s++) {
      if (w.bank_row[s] < 0) continue;
      Expect& b = expect[cycle + 3 + 2 * s];
      b.bank_mask |= 1u << s;
      b.bank_row[s] = w.bank_row[s];
    }
    if (w.result_read) {
      Expect& r = expect[cycle + kLatency - 2];
      r.result = true;
      r.result_index = w.result_index;
    }
    in_flight.push_back({cycle, tag, table, masked, ref});
    drive_lookup(true, table, key, tag);
    step();
  }

  void idle() {
    drive_lookup(false, 0, 0, 0);
    step();
  }

  void reset(int cycles) {
    top->rst_ni = 0;
    drive_lookup(false, 0, 0, 0);
    top->clk_i = 0;
    top->eval();
    in_flight.clear();
    expect.clear();
    for (int k = 0; k < cycles; k++) {
      step();
      if (top->res_valid_o || top->root_rd_valid_o || top->bank_rd_valid_o || top->result_rd_valid_o) {
        fail("reset", "valid output while in reset");
      }
    }
    top->rst_ni = 1;
  }

  // A key near a route of the table: its prefix with random host bits, sometimes one bit flipped
  u128 pick_key(int table) {
    const Table& t = *tables[table];
    u128 key = random128(rng);
    auto it = ladder.find(table);
    if (it != ladder.end() && rng() % 4 == 0) {
      // Flipping bit n of the ladder host makes its /n route the longest match
      int width = t.id.family ? 128 : 32;
      int bit = int(rng() % uint64_t(width));
      return (it->second & prefix_mask(bit + 1)) ^ (u128(1) << (127 - bit)) | (key & ~prefix_mask(bit + 1));
    }
    if (t.routes.empty() || rng() % 5 == 0) return key;
    const Route& r = t.routes[rng() % t.routes.size()];
    key = r.prefix | (key & ~prefix_mask(r.len));
    if (r.len > 0 && rng() % 4 == 0) key ^= u128(1) << (128 - 1 - int(rng() % r.len));
    return key;
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t lookups = 40000;
  for (int k = 1; k < argc; k++) {
    if (!std::strncmp(argv[k], "+seed=", 6)) seed = std::strtoull(argv[k] + 6, nullptr, 10);
    if (!std::strncmp(argv[k], "+lookups=", 9)) lookups = std::strtoull(argv[k] + 9, nullptr, 10);
  }
  Bench bench(argc, argv, seed);
  std::mt19937_64& rng = bench.rng;

  // TABLES
  struct Spec {
    int family, vrf;
  };
  const Spec specs[] = {{0, 100}, {0, 0}, {0, 4095}, {0, 7}, {0, 9}, {1, 0}, {1, 4095}, {1, 100}, {1, 5}, {1, 9},
                       {0, 4094}, {1, 4094}};
  std::vector<RouteSet> sets;
  for (const Spec& s : specs) sets.push_back(RouteSet{{}, s.family});

  // Step-by-Step Example of "Understanding Routing Table Lookup Algorithm: Network Algorithm"
  sets[0].add(0, 0, 0x00d0f);
  sets[0].add(ipv4(192, 168, 0, 0), 16, 0x0a016);
  sets[0].add(ipv4(192, 168, 1, 0), 24, 0x0a124);
  sets[0].add(ipv4(192, 168, 1, 128), 25, 0x0a125);

  sets[1].add(0, 0, uint32_t(rng()));
  add_random(sets[1], rng, 600);
  add_dense(sets[1], rng, ipv4(10, 1, 0, 0), 17, 120);
  add_hosts(sets[1], rng, 40);

  add_random(sets[2], rng, 200);
  add_full_quarter(sets[2], rng, ipv4(172, 16, 0, 0), 1, 0);
  add_full_quarter(sets[2], rng, ipv4(172, 200, 0, 0), 1, 30);
  add_dense(sets[2], rng, ipv4(172, 17, 3, 0), 25, 90);

  sets[3].add(0, 0, uint32_t(rng()));  // /0 only

  // sets[4] and sets[9] stay empty and never get a root entry

  sets[5].add(0, 0, uint32_t(rng()));
  add_random(sets[5], rng, 500);
  add_hosts(sets[5], rng, 60);

  {
    u128 site = random128(rng) & prefix_mask(48);
    add_dense(sets[6], rng, site, 49, 100);
    add_full_quarter(sets[6], rng, random128(rng), 7, 0);
    add_random(sets[6], rng, 100);
  }

  add_random(sets[7], rng, 50);
  add_hosts(sets[7], rng, 20);
  bench.ladder[7] = add_ladder(sets[7], rng);

  sets[8].add(0, 0, uint32_t(rng()));
  for (int k = 0; k < 30; k++) sets[8].add(random128(rng), 128, uint32_t(rng()));

  // A ladder in one half and a lone host, which becomes a leaf under the root pointer, in the other
  bench.ladder[10] = add_ladder(sets[10], rng);
  u128 other_half = (bench.ladder[10] & prefix_mask(1)) ^ prefix_mask(1);
  sets[10].add((random_prefix(rng, 0) & ~prefix_mask(1)) | other_half, 32, uint32_t(rng()));
  sets[11].add(random_prefix(rng, 1), 128, uint32_t(rng()));

  for (size_t k = 0; k < sets.size(); k++) {
    auto t = std::make_unique<Table>();
    t->id = {specs[k].family, specs[k].vrf};
    t->routes = sets[k].list();
    bench.tables.push_back(std::move(t));
  }
  const double leaf_chance[] = {0.75, 0.9, 0.5, 0.75, 0.75, 0.8, 0.6, 0.3, 0.9, 0.75, 1.0, 1.0};
  const double bitmap_chance[] = {0.3, 0.1, 0.2, 0.2, 0.2, 0.1, 0.2, 0.4, 0.1, 0.2, 0.2, 0.2};
  for (size_t k = 0; k < bench.tables.size(); k++) {
    if (bench.tables[k]->routes.empty()) continue;
    bench.tables[k]->build(rng, bench.mem, leaf_chance[k], bitmap_chance[k]);
  }

  // RESET
  bench.top->rst_ni = 1;
  bench.top->clk_i = 0;
  bench.top->eval();
  bench.reset(5);

  // WALK-THROUGH, presented in the first cycle after reset
  const Outcome walk_expected[] = {
      {LKP_HIT, 0x0a125, 25}, {LKP_HIT, 0x0a124, 24}, {LKP_DEFAULT, 0x00d0f, 0}};
  const u128 walk_keys[] = {ipv4(192, 168, 1, 200), ipv4(192, 168, 1, 10), ipv4(8, 8, 8, 8)};
  for (int k = 0; k < 3; k++) {
    if (!(reference_lpm(bench.tables[0]->routes, walk_keys[k]) == walk_expected[k])) {
      bench.fail("reference", "walk-through answer differs from the documents");
    }
    bench.issue(0, walk_keys[k]);
  }
  for (int k = 0; k < kLatency + 2; k++) bench.idle();

  // RANDOM TRAFFIC
  // Long back-to-back bursts with short gaps, and one reset in mid-traffic
  uint64_t issued = 3;
  uint64_t reset_at = lookups / 2;
  bool reset_done = false;
  while (issued < lookups) {
    if (!reset_done && issued >= reset_at) {
      reset_done = true;
      bench.reset(1 + int(rng() % 4));
      bench.issue(0, walk_keys[0]);  // first cycle after reset
      issued++;
      continue;
    }
    if (rng() % 64 == 0) {
      int gap = 1 + int(rng() % 5);
      for (int k = 0; k < gap; k++) bench.idle();
    }
    int table = int(rng() % bench.tables.size());
    bench.issue(table, bench.pick_key(table));
    issued++;
  }
  for (int k = 0; k < kLatency + 4; k++) bench.idle();
  if (!bench.in_flight.empty()) bench.fail("drain", std::to_string(bench.in_flight.size()) + " lookups without a result");

  std::printf("seed %llu: %llu lookups checked (hit %llu, default %llu, miss %llu), %llu bank reads, "
              "%llu result reads, %d errors\n",
              (unsigned long long)seed, (unsigned long long)bench.checked,
              (unsigned long long)bench.outcome_count[LKP_HIT], (unsigned long long)bench.outcome_count[LKP_DEFAULT],
              (unsigned long long)bench.outcome_count[LKP_MISS], (unsigned long long)bench.bank_reads,
              (unsigned long long)bench.result_reads, bench.errors);
  bench.top->final();
  bench.errors += bench.coverage.report();
  if (bench.errors) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
