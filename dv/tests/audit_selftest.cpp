#include "audit_selftest.h"

#include <cstdio>
#include <map>

#include "backdoor.h"

namespace pys {

namespace {

struct NodeImage {
  uint64_t unit[16] = {};
  void set(uint32_t low, uint32_t width, uint64_t value) {
    for (uint32_t i = 0; i < width; ++i) {
      uint64_t bit = (value >> i) & 1;
      unit[(low + i) / 64] = (unit[(low + i) / 64] & ~(1ull << ((low + i) % 64))) | (bit << ((low + i) % 64));
    }
  }
};

class ImageMemory : public MemoryView {
 public:
  std::map<std::pair<uint32_t, uint32_t>, uint64_t> bank;
  std::map<uint32_t, uint32_t> results;
  std::map<uint32_t, u128> roots;
  uint32_t free[21] = {};

  void place(uint32_t stage, uint32_t addr, const NodeImage& node, uint32_t units) {
    for (uint32_t k = 0; k < units; ++k) bank[{stage, addr + k}] = node.unit[k];
  }
  uint64_t bank_unit(uint32_t stage, uint32_t unit) const override {
    auto found = bank.find({stage, unit});
    return found == bank.end() ? 0 : found->second;
  }
  uint32_t result_entry(uint32_t index) const override {
    auto found = results.find(index);
    return found == results.end() ? 0 : found->second;
  }
  u128 root_entry(uint32_t index) const override {
    auto found = roots.find(index);
    return found == roots.end() ? 0 : found->second;
  }
  bool root_valid(uint32_t index) const override { return roots.count(index) != 0; }
  uint32_t free_units(uint32_t memory) const override { return free[memory]; }
  uint32_t held_units(uint32_t) const override { return 0; }
  bool has_free_lists() const override { return false; }
  bool free_head(uint32_t memory, uint32_t order, uint32_t& addr) const override {
    addr = head;
    return memory == 6 && order == 0 && head != kNoHead;
  }
  static constexpr uint32_t kNoHead = ~0u;
  uint32_t head = kNoHead;  // one free list, bank 6 order 0
};

u128 pointer(uint32_t code, uint32_t stage, uint32_t addr) { return (u128(code) << 20) | (u128(stage) << 15) | addr; }

NodeImage leaf4(uint32_t prefix, uint32_t length, uint32_t next_hop) {
  NodeImage node;
  node.set(32, 32, prefix);
  node.set(26, 6, length);
  node.set(0, 20, next_hop);
  return node;
}

uint32_t list_entry(bool is_child, uint32_t code, uint32_t value) { return (is_child << 10) | (code << 8) | value; }

// Two tables laid out by hand from the node formats of the specification
void build(ImageMemory& memory, uint32_t second_leaf_base) {
  memory.roots[5] = (pointer(2, 0, 8) << 43) | (pointer(1, 3, 5) << 21) | (u128(77) << 1) | 1;
  memory.place(3, 5, leaf4(0x0a000000, 8, 10), 1);

  // Level 0: 192.0.0.0/2, leaf 172.16.0.0/12 at index 88, list at index 129
  NodeImage level0;
  level0.set(68, 11, list_entry(true, 2, 129));
  level0.set(68 + 11 * 3, 11, list_entry(false, 0, 3));
  level0.set(68 + 11 * 7, 11, list_entry(true, 1, 88));
  level0.set(53, 15, 40);
  level0.set(40, 13, 3);
  level0.set(24, 5, 2);
  level0.set(19, 5, 1);
  level0.set(0, 19, 100);
  memory.place(0, 8, level0, 4);
  memory.place(2, 40, leaf4(0xac100000, 12, 12), 1);
  memory.results[100] = 2;

  // Level 1: 192.168.0.0/13 and 192.168.0.0/16, bitmap child at index 80
  NodeImage level1;
  level1.set(68 + 11 * 5, 11, list_entry(false, 0, 168));
  level1.set(68 + 11 * 9, 11, list_entry(false, 0, 21));
  level1.set(68 + 11 * 15, 11, list_entry(true, 3, 80));
  level1.set(29, 11, 2);
  level1.set(19, 5, 4);
  level1.set(0, 19, 102);
  memory.place(1, 12, level1, 4);
  memory.results[102] = 13;
  memory.results[103] = 16;

  // Level 2 bitmap: /17 and /24, leaves at index 3 and 130
  NodeImage level2;
  level2.set(697 + 1, 1, 1);
  level2.set(697 + 129, 1, 1);
  level2.set(185 + 2 * 3, 2, 1);
  level2.set(185 + 2 * 130, 2, 1);
  level2.set(125, 15, 64);
  level2.set(125 + 30, 15, second_leaf_base);
  level2.set(24, 5, 6);
  level2.set(0, 19, 200);
  memory.place(4, 32, level2, 16);
  memory.results[200] = 17;
  memory.results[201] = 24;
  memory.place(6, 64, leaf4(0xc0a80180, 25, 25), 1);
  memory.place(6, second_leaf_base, leaf4(0xc0a84100, 25, 26), 1);

  // IPv6 table with one leaf
  memory.roots[4096 + 9] = pointer(1, 7, 100) << 21;
  NodeImage leaf6;
  leaf6.set(192, 64, 0x20010db800000000ull);
  leaf6.set(128, 64, 1);
  leaf6.set(120, 8, 128);
  leaf6.set(0, 20, 61);
  memory.place(7, 100, leaf6, 4);

  const uint32_t used[kStages] = {4, 4, 1, 1, 16, 0, 2, 4};
  for (uint32_t stage = 0; stage < kStages; ++stage) memory.free[stage] = kBankUnits - used[stage];
  memory.free[kResultMemory] = kResultEntries - 6;
}

void load(RouteModel& model, bool complete) {
  struct Entry {
    uint32_t family, vrf;
    const char* text;
    uint32_t length, next_hop;
  };
  const Entry entries[] = {{0, 5, "0.0.0.0", 0, 77},        {0, 5, "10.0.0.0", 8, 10},
                           {0, 5, "192.0.0.0", 2, 2},       {0, 5, "172.16.0.0", 12, 12},
                           {0, 5, "192.168.0.0", 13, 13},   {0, 5, "192.168.0.0", 16, 16},
                           {0, 5, "192.168.0.0", 17, 17},   {0, 5, "192.168.1.0", 24, 24},
                           {0, 5, "192.168.1.128", 25, 25}, {0, 5, "192.168.65.0", 25, 26},
                           {1, 9, "2001:db8::1", 128, 61}};
  for (const Entry& entry : entries) {
    if (!complete && entry.length == 13) continue;
    Command command;
    command.family = entry.family;
    command.vrf = entry.vrf;
    parse_key(entry.text, entry.family, command.prefix);
    command.length = entry.length;
    command.next_hop = entry.next_hop;
    model.apply(command);
  }
}

uint64_t expect(const AuditReport& report, bool clean, const std::string& words, const std::string& what) {
  bool found = words.empty();
  for (const std::string& error : report.errors) found = found || error.find(words) != std::string::npos;
  bool ok = clean ? report.errors.empty() : (!report.errors.empty() && found);
  if (!ok) {
    printf("ERROR audit self-check %s: %zu errors\n", what.c_str(), report.errors.size());
    for (const std::string& error : report.errors) printf("  %s\n", error.c_str());
  }
  return ok ? 0 : 1;
}

}  // namespace

uint64_t audit_selftest() {
  uint64_t errors = 0;
  RouteModel model;
  load(model, true);

  ImageMemory good;
  build(good, 70);
  errors += expect(audit_memory(good, model, model.version(), true), true, "", "clean image");

  ImageMemory overlap;
  build(overlap, 64);
  errors += expect(audit_memory(overlap, model, model.version(), false), false, "already used", "overlapping leaves");

  RouteModel short_model;
  load(short_model, false);
  errors += expect(audit_memory(good, short_model, short_model.version(), false), false, "which the model does not have",
                   "extra route");

  ImageMemory leak;
  build(leak, 70);
  leak.free[6] -= 1;
  errors += expect(audit_memory(leak, model, model.version(), true), false, "bank 6", "lost unit");

  ImageMemory late;
  build(late, 70);
  late.roots[5] = (pointer(2, 17, 8) << 43) | (pointer(1, 3, 5) << 21) | (u128(77) << 1) | 1;
  late.place(17, 8, NodeImage(), 4);
  errors += expect(audit_memory(late, model, model.version(), false), false, "placed later", "late level-0 node");

  // A free block over a leaf that is still reachable, and one over unused units
  std::vector<Block> live = reachable_blocks(good);
  ImageMemory lists;
  lists.bank[{6, 70}] = 0;
  lists.bank[{6, 200}] = 0;
  std::string conflict, problem;
  std::vector<const std::vector<Block>*> versions = {&live};
  for (uint32_t unit : {200u, 70u}) {
    lists.head = unit;
    std::vector<Block> free = free_blocks(lists, problem);
    bool expected = unit == 70;
    if (free.size() != 1 || !problem.empty() || reclaim_conflict(free, versions, conflict) != expected) {
      printf("ERROR audit self-check: free block at bank 6 unit %u, %zu blocks, conflict '%s' %s\n", unit, free.size(),
             conflict.c_str(), problem.c_str());
      ++errors;
    }
  }

  printf("audit self-check: %llu errors\n", static_cast<unsigned long long>(errors));
  return errors;
}

}  // namespace pys
