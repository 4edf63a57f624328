#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpys_lpm_copy_tb.h"
#include "Vpys_lpm_copy_tb__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

// GEOMETRY
static const int kStages = 20;
static const int kBankUnits = 32768;
static const int kRowUnits = 16;
static const int kBankRows = 2048;
static const int kResultEntries = 393216;
static const int kResultLanes = 8;
static const int kRootEntries = 8192;
static const int kRootW = 65;
static const int kMemBank = 0;
static const int kMemRoot = 1;
static const int kMemResult = 2;
static const int kEditNone = 0;
static const int kEditInsert = 1;
static const int kEditRemove = 2;
static const int kSrcEngine = 0;
static const int kSrcCopy = 1;
static const int kSrcAlloc = 2;
static const int kMems = kStages + 2;  // banks, root table, result memory
static const int kRootId = kStages;
static const int kResultId = kStages + 1;

// BACKDOOR SCOPES
static std::map<std::string, svScope> g_scopes;

extern "C" void pys_lpm_scope_register(const char* path, const char* kind, unsigned depth,
                                       unsigned width) {
  (void)kind;
  (void)depth;
  (void)width;
  g_scopes[path] = svGetScopeFromName(path);
}

static svScope scope_of(const std::string& suffix) {
  for (auto& entry : g_scopes) {
    const std::string& name = entry.first;
    if (name.size() >= suffix.size() &&
        name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0) {
      if (!entry.second) {
        fprintf(stderr, "FATAL: no scope handle for %s\n", name.c_str());
        exit(2);
      }
      return entry.second;
    }
  }
  fprintf(stderr, "FATAL: scope %s not registered\n", suffix.c_str());
  exit(2);
}

// WIDE SIGNAL ACCESS
template <class W>
static uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    if ((wide[bit / 32] >> (bit % 32)) & 1u) value |= (uint64_t)1 << b;
  }
  return value;
}

template <class W>
static uint64_t get_unit(const W& wide, int word_base, int unit) {
  return (uint64_t)wide[word_base + 2 * unit] | ((uint64_t)wide[word_base + 2 * unit + 1] << 32);
}

template <class W>
static void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

// REFERENCE STATE
struct RootEntry {
  uint64_t low;
  uint64_t high;  // bit 0 only
};

struct Model {
  std::vector<uint64_t> bank[kStages];
  std::vector<uint32_t> result;
  std::vector<RootEntry> root;
  std::vector<bool> root_valid;
};

struct Row {
  uint64_t unit[kRowUnits];
};

struct CopyJob {
  int mem = kMemBank;
  int stage = 0;
  int src_stage = 0;  // the same bank unless the copy moves an array
  uint32_t src = 0;
  uint32_t dst = 0;
  int count = 0;
  int elem = 1;
  int edit = kEditNone;
  int edit_index = 0;
  uint64_t insert[kRowUnits] = {};
  std::vector<uint64_t> expect;  // destination contents, one value per unit or entry
  std::vector<int> written;
};

struct BusReq {
  bool valid = false;
  int mem = 0;
  int stage = 0;
  bool write = false;
  uint32_t row = 0;
  uint32_t mask = 0;
  uint64_t wdata[kRowUnits] = {};
  int wait = 0;
};

struct Pending {
  bool valid = false;
  int src = 0;
  bool write = false;
  Row rdata{};
};

// The request a memory has taken and not yet performed.
struct Held {
  bool valid = false;
  int src = 0;
  BusReq req;
  bool copier_write = false;
};

static int mem_id(int mem, int stage) {
  if (mem == kMemBank) return stage;
  return mem == kMemRoot ? kRootId : kResultId;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : ctx(context), rng(seed) {
    top = std::make_unique<Vpys_lpm_copy_tb>(ctx, "TOP");
  }

  std::unique_ptr<Vpys_lpm_copy_tb> top;
  VerilatedContext* ctx;
  std::mt19937_64 rng;
  Model model;
  long errors = 0;
  long cycle = 0;

  // stimulus knobs
  int lookup_percent = 0;
  int master_percent = 0;
  int cross_percent = 0;  // bank copies whose source is in another bank
  bool in_reset = false;
  bool first_after_reset = false;

  // bus state
  BusReq master[2];
  Held held[kMems];
  Pending expect_rsp[3];  // answers due in this cycle
  Pending next_rsp[3];
  int pend_count[3] = {};
  int pend_mem[3] = {};
  bool mem_ready[kMems] = {};
  long stall_cycles[kMems] = {};  // held requests refused for a lookup
  Pending pending_lk_bank[kStages];
  uint32_t lk_bank_row = 0;
  bool lk_bank_valid[kStages] = {};
  bool lk_root_valid = false;
  uint32_t lk_root_index = 0;
  bool lk_result_valid = false;
  uint32_t lk_result_index = 0;
  bool pend_lk_root = false;
  RootEntry pend_root_value{};
  bool pend_lk_result = false;
  uint32_t pend_result_value = 0;
  int rr_wait[3] = {};
  int row_owner = kSrcEngine;  // reference of the bus row owner
  int owner_wait = 0;
  int turns[2] = {};

  // copy state
  bool copy_presented = false;
  bool copy_active = false;
  CopyJob job;
  long copy_start = 0;
  long copy_reads = 0;
  long copy_writes = 0;
  long copy_done_cycle = 0;
  long copy_writes_done = 0;
  bool copy_finished = false;
  bool drop_copy_valid = false;

  uint64_t rand64() { return rng(); }
  uint32_t rand_below(uint32_t bound) { return (uint32_t)(rng() % bound); }
  bool chance(int percent) { return (int)rand_below(100) < percent; }

  void fail(const char* what) {
    errors++;
    if (errors <= 20) fprintf(stderr, "ERROR cycle %ld: %s\n", cycle, what);
  }

  // BACKDOOR
  void poke_unit(int stage, uint32_t unit, uint64_t value) {
    svSetScope(bank_scope[stage][unit % kRowUnits]);
    svBitVecVal data[4] = {(uint32_t)value, (uint32_t)(value >> 32), 0, 0};
    pys_lpm_ram_poke(unit / kRowUnits, data);
  }
  uint64_t peek_unit(int stage, uint32_t unit) {
    svSetScope(bank_scope[stage][unit % kRowUnits]);
    svBitVecVal data[4];
    pys_lpm_ram_peek(unit / kRowUnits, data);
    return (uint64_t)data[0] | ((uint64_t)data[1] << 32);
  }
  void poke_result(uint32_t index, uint32_t value) {
    svSetScope(result_scope[index % kResultLanes]);
    svBitVecVal data[4] = {value, 0, 0, 0};
    pys_lpm_ram_poke(index / kResultLanes, data);
  }
  uint32_t peek_result(uint32_t index) {
    svSetScope(result_scope[index % kResultLanes]);
    svBitVecVal data[4];
    pys_lpm_ram_peek(index / kResultLanes, data);
    return data[0];
  }

  svScope bank_scope[kStages][kRowUnits];
  svScope result_scope[kResultLanes];
  svScope root_ram_scope;
  svScope root_scope;

  void bind_scopes() {
    char name[128];
    for (int s = 0; s < kStages; s++)
      for (int c = 0; c < kRowUnits; c++) {
        snprintf(name, sizeof(name), "g_bank[%d].u_bank.g_col[%d].u_ram", s, c);
        bank_scope[s][c] = scope_of(name);
      }
    for (int k = 0; k < kResultLanes; k++) {
      snprintf(name, sizeof(name), "u_result.g_lane[%d].u_ram", k);
      result_scope[k] = scope_of(name);
    }
    root_ram_scope = scope_of("u_root.u_ram");
    root_scope = scope_of("u_root");
  }

  void load_memories() {
    for (int s = 0; s < kStages; s++) {
      model.bank[s].resize(kBankUnits);
      for (int u = 0; u < kBankUnits; u++) {
        model.bank[s][u] = rand64();
        poke_unit(s, u, model.bank[s][u]);
      }
    }
    model.result.resize(kResultEntries);
    for (int i = 0; i < kResultEntries; i++) {
      model.result[i] = (uint32_t)rand64() & 0xfffff;
      poke_result(i, model.result[i]);
    }
    model.root.resize(kRootEntries);
    model.root_valid.assign(kRootEntries, false);
    svSetScope(root_ram_scope);
    for (int i = 0; i < kRootEntries; i++) {
      model.root[i].low = rand64();
      model.root[i].high = rand64() & 1;
      svBitVecVal data[4] = {(uint32_t)model.root[i].low, (uint32_t)(model.root[i].low >> 32),
                             (uint32_t)model.root[i].high, 0};
      pys_lpm_ram_poke(i, data);
    }
  }

  void full_compare(const char* when) {
    long mismatches = 0;
    for (int s = 0; s < kStages; s++)
      for (int u = 0; u < kBankUnits; u++)
        if (peek_unit(s, u) != model.bank[s][u]) mismatches++;
    for (int i = 0; i < kResultEntries; i++)
      if (peek_result(i) != model.result[i]) mismatches++;
    svSetScope(root_scope);
    for (int i = 0; i < kRootEntries; i++) {
      svBit valid = 0;
      pys_lpm_root_valid_peek(i, &valid);
      if ((bool)valid != model.root_valid[i]) mismatches++;
    }
    svSetScope(root_ram_scope);
    for (int i = 0; i < kRootEntries; i++) {
      svBitVecVal data[4];
      pys_lpm_ram_peek(i, data);
      uint64_t low = (uint64_t)data[0] | ((uint64_t)data[1] << 32);
      if (low != model.root[i].low || (data[2] & 1) != model.root[i].high) mismatches++;
    }
    if (mismatches) {
      char text[160];
      snprintf(text, sizeof(text), "full compare %s: %ld words differ", when, mismatches);
      fail(text);
    }
  }

  // ROW VIEWS OF THE MODEL
  Row model_row(int mem, int stage, uint32_t row) {
    Row value{};
    if (mem == kMemBank) {
      for (int c = 0; c < kRowUnits; c++) value.unit[c] = model.bank[stage][row * kRowUnits + c];
    } else if (mem == kMemResult) {
      // eight 20-bit lanes packed from bit 0, zero above bit 159
      for (int k = 0; k < kResultLanes; k++) {
        uint64_t lane = model.result[row * kResultLanes + k];
        int lsb = 20 * k;
        value.unit[lsb / 64] |= lane << (lsb % 64);
        if (lsb % 64 > 44) value.unit[lsb / 64 + 1] |= lane >> (64 - lsb % 64);
      }
    } else {
      if (model.root_valid[row]) {
        value.unit[0] = model.root[row].low;
        value.unit[1] = model.root[row].high;
      }
    }
    return value;
  }

  bool lookup_busy(int id) {
    if (id < kStages) return lk_bank_valid[id];
    return id == kRootId ? lk_root_valid : lk_result_valid;
  }

  bool target_ready(int mem, int stage) { return mem_ready[mem_id(mem, stage)]; }

  // A master may add requests only in the memory that holds its earlier
  // ones, or anywhere once its last answer arrives.
  bool one_memory_ok(int src, int mem, int stage) {
    if (pend_count[src] == 0 || pend_mem[src] == mem_id(mem, stage)) return true;
    return pend_count[src] == 1 && expect_rsp[src].valid;
  }

  // COPY JOBS
  std::vector<uint64_t> source_values(const CopyJob& c) {
    std::vector<uint64_t> values;
    int units = c.count * c.elem;
    for (int u = 0; u < units; u++)
      values.push_back(c.mem == kMemBank ? model.bank[c.src_stage][c.src + u] : model.result[c.src + u]);
    return values;
  }

  // Element-wise reference edit of the source array.
  void build_expect(CopyJob& c) {
    std::vector<uint64_t> src = source_values(c);
    std::vector<std::vector<uint64_t>> elements;
    for (int e = 0; e < c.count; e++)
      elements.emplace_back(src.begin() + e * c.elem, src.begin() + (e + 1) * c.elem);
    if (c.edit == kEditInsert) {
      std::vector<uint64_t> fresh;
      for (int u = 0; u < c.elem; u++)
        fresh.push_back(c.mem == kMemBank ? c.insert[u] : (c.insert[0] & 0xfffff));
      elements.insert(elements.begin() + c.edit_index, fresh);
    } else if (c.edit == kEditRemove) {
      elements.erase(elements.begin() + c.edit_index);
    }
    c.expect.clear();
    for (auto& element : elements)
      for (uint64_t v : element) c.expect.push_back(v);
    c.written.assign(c.expect.size(), 0);
  }

  int out_units(const CopyJob& c) {
    int n = c.count + (c.edit == kEditInsert ? 1 : 0) - (c.edit == kEditRemove ? 1 : 0);
    return n * c.elem;
  }

  void present_copy(const CopyJob& c) {
    top->copy_mem_i = c.mem;
    top->copy_stage_i = c.stage;
    top->copy_src_stage_i = c.mem == kMemBank ? c.src_stage : 0;
    top->copy_src_i = c.src;
    top->copy_dst_i = c.dst;
    top->copy_count_i = c.count;
    top->copy_elem_i = c.mem == kMemBank ? c.elem : 1;
    top->copy_edit_i = c.edit;
    top->copy_edit_index_i = c.edit_index;
    for (int w = 0; w < 32; w++) top->copy_insert_i[w] = 0;
    for (int u = 0; u < kRowUnits; u++) set_bits(top->copy_insert_i, 64 * u, 64, c.insert[u]);
    top->copy_valid_i = 1;
  }

  // Random copy, with the destination placed near the source or at random.
  CopyJob random_copy() {
    CopyJob c;
    c.mem = chance(30) ? kMemResult : kMemBank;
    c.stage = rand_below(kStages);
    c.src_stage = c.stage;
    if (c.mem == kMemBank && chance(cross_percent))
      c.src_stage = (c.stage + 1 + rand_below(kStages - 1)) % kStages;
    if (c.mem == kMemBank) {
      static const int sizes[3] = {1, 4, 16};
      c.elem = sizes[rand_below(3)];
    } else {
      c.elem = 1;
    }
    int edit_pick = rand_below(3);
    c.edit = edit_pick;
    int max_count = c.mem == kMemResult ? 255 : 64;
    if (chance(5)) max_count = c.mem == kMemResult ? 511 : (c.elem == 1 ? 511 : 64);
    int pick = rand_below(10);
    if (pick == 0)
      c.count = 0;
    else if (pick < 4)
      c.count = 1 + rand_below(4);
    else
      c.count = rand_below(max_count + 1);
    if (c.count >= 511) c.count = 510;
    if (c.edit == kEditRemove && c.count == 0) c.edit = kEditInsert;
    if (c.count == 0 && c.edit == kEditNone && chance(70)) c.edit = kEditInsert;
    int slots = c.edit == kEditInsert ? c.count + 1 : c.count;
    int where = rand_below(4);
    if (c.edit != kEditNone) {
      if (where == 0)
        c.edit_index = 0;
      else if (where == 1)
        c.edit_index = slots - 1;
      else
        c.edit_index = rand_below(slots);
    }
    for (int u = 0; u < kRowUnits; u++) c.insert[u] = rand64();
    int space = c.mem == kMemBank ? kBankUnits : kResultEntries;
    int in_units = c.count * c.elem;
    int out = out_units(c);
    for (int attempt = 0;; attempt++) {
      uint32_t src = rand_below((space - in_units) / c.elem + 1) * c.elem;
      uint32_t dst;
      int layout = rand_below(4);
      if (layout == 0) {
        // destination right after the source, sharing its last row
        dst = (src + in_units + c.elem - 1) / c.elem * c.elem;
      } else if (layout == 1) {
        // destination right before the source
        int room = (int)src - out;
        dst = room < 0 ? 0 : (uint32_t)room / c.elem * c.elem;
      } else {
        dst = rand_below((space - out) / c.elem + 1) * c.elem;
      }
      bool fits = (int)dst + out <= space;
      bool apart = (src + in_units <= dst) || (dst + out <= src) || in_units == 0 || out == 0 ||
                   c.src_stage != c.stage;
      if (fits && apart) {
        c.src = src;
        c.dst = dst;
        break;
      }
      if (attempt > 1000) {
        fprintf(stderr, "FATAL: no placement\n");
        exit(2);
      }
    }
    return c;
  }

  bool unit_in_copy(int mem, int stage, uint32_t unit) {
    if (!copy_active && !copy_presented) return false;
    if (job.mem != mem) return false;
    uint32_t in_units = job.count * job.elem;
    uint32_t out = out_units(job);
    bool in_source = (mem != kMemBank || job.src_stage == stage) && unit >= job.src && unit < job.src + in_units;
    bool in_destination = (mem != kMemBank || job.stage == stage) && unit >= job.dst && unit < job.dst + out;
    return in_source || in_destination;
  }

  // DIRECT MASTERS
  // The allocator slot never reaches the root table, as the allocator does not
  void new_master_request(BusReq& r, bool alloc_slot) {
    r = BusReq();
    r.valid = true;
    int pick = rand_below(10);
    r.mem = pick < 6 ? kMemBank : (pick < 8 && !alloc_slot ? kMemRoot : kMemResult);
    r.stage = rand_below(kStages);
    r.write = chance(50);
    bool near_copy = (copy_active || copy_presented) && chance(60);
    if (r.mem == kMemBank) {
      if (near_copy && job.mem == kMemBank) {
        bool near_source = chance(50);
        r.stage = near_source ? job.src_stage : job.stage;
        uint32_t base = near_source ? job.src : job.dst;
        r.row = base / kRowUnits + rand_below(2);
        if (r.row >= (uint32_t)kBankRows) r.row = kBankRows - 1;
      } else {
        r.row = rand_below(kBankRows);
      }
      r.mask = rand_below(0x10000);
      for (int c = 0; c < kRowUnits; c++)
        if (unit_in_copy(kMemBank, r.stage, r.row * kRowUnits + c)) r.mask &= ~(1u << c);
    } else if (r.mem == kMemResult) {
      if (near_copy && job.mem == kMemResult) {
        uint32_t base = chance(50) ? job.dst : job.src;
        r.row = base / kResultLanes + rand_below(2);
        if (r.row >= (uint32_t)(kResultEntries / kResultLanes)) r.row = kResultEntries / kResultLanes - 1;
      } else {
        r.row = rand_below(kResultEntries / kResultLanes);
      }
      r.mask = rand_below(0x100);
      for (int k = 0; k < kResultLanes; k++)
        if (unit_in_copy(kMemResult, 0, r.row * kResultLanes + k)) r.mask &= ~(1u << k);
      if (chance(20)) r.mask |= 0xff00;  // lane enables above 7 are ignored
    } else {
      r.row = rand_below(kRootEntries);
      r.mask = rand_below(0x10000);
    }
    if (r.write && r.mem != kMemRoot && (r.mask & (r.mem == kMemResult ? 0xff : 0xffff)) == 0)
      r.write = false;
    for (int u = 0; u < kRowUnits; u++) r.wdata[u] = rand64();
    // An allocator write repeats its link word across the row, because the
    // link path carries only the first unit or lane pair.
    if (alloc_slot && r.mem == kMemBank) {
      for (int u = 1; u < kRowUnits; u++) r.wdata[u] = r.wdata[0];
    } else if (alloc_slot) {
      uint64_t pair = r.wdata[0] & ((1ull << 40) - 1);
      for (int u = 0; u < kRowUnits; u++) r.wdata[u] = 0;
      for (int k = 0; k < kResultLanes; k++) {
        uint64_t lane = (pair >> (20 * (k % 2))) & 0xfffff;
        int lsb = 20 * k;
        r.wdata[lsb / 64] |= lane << (lsb % 64);
        if (lsb % 64 > 44) r.wdata[lsb / 64 + 1] |= lane >> (64 - lsb % 64);
      }
    }
  }

  void drive_masters() {
    for (int m = 0; m < 2; m++) {
      // Each allocator port serves one memory, so the slot keeps to one memory at a time
      bool slot_free = m == 0 || pend_count[kSrcAlloc] == 0;
      if (!master[m].valid && !in_reset && slot_free && chance(master_percent))
        new_master_request(master[m], m == 1);
      if (in_reset) master[m].valid = false;
    }
    top->m_valid_i = (master[0].valid ? 1 : 0) | (master[1].valid ? 2 : 0);
    top->m_mem_i = master[0].mem | (master[1].mem << 2);
    top->m_stage_i = master[0].stage | (master[1].stage << 5);
    top->m_write_i = (master[0].write ? 1 : 0) | (master[1].write ? 2 : 0);
    top->m_row_i = master[0].row | (master[1].row << 16);
    top->m_mask_i = master[0].mask | (master[1].mask << 16);
    for (int m = 0; m < 2; m++)
      for (int u = 0; u < kRowUnits; u++)
        set_bits(top->m_wdata_i, 1024 * m + 64 * u, 64, master[m].wdata[u]);
  }

  // Apply a write taken on the bus to the model.
  void apply_master_write(const BusReq& r) {
    if (r.mem == kMemBank) {
      for (int c = 0; c < kRowUnits; c++)
        if ((r.mask >> c) & 1) model.bank[r.stage][r.row * kRowUnits + c] = r.wdata[c];
    } else if (r.mem == kMemResult) {
      for (int k = 0; k < kResultLanes; k++)
        if ((r.mask >> k) & 1) {
          int lsb = 20 * k;
          uint64_t lane = r.wdata[lsb / 64] >> (lsb % 64);
          if (lsb % 64 > 44) lane |= r.wdata[lsb / 64 + 1] << (64 - lsb % 64);
          model.result[r.row * kResultLanes + k] = (uint32_t)(lane & 0xfffff);
        }
    } else {
      model.root[r.row].low = r.wdata[0];
      model.root[r.row].high = r.wdata[1] & 1;
      model.root_valid[r.row] = true;
    }
  }

  // LOOKUP SIDE
  void drive_lookups() {
    lk_bank_row = rand_below(kBankRows);
    uint32_t valid = 0;
    for (int s = 0; s < kStages; s++) {
      lk_bank_valid[s] = !in_reset && chance(lookup_percent);
      if (lk_bank_valid[s]) valid |= 1u << s;
    }
    lk_root_valid = !in_reset && chance(lookup_percent);
    lk_root_index = rand_below(kRootEntries);
    lk_result_valid = !in_reset && chance(lookup_percent);
    lk_result_index = rand_below(kResultEntries);
    top->bank_lk_valid_i = valid;
    top->bank_lk_row_i = lk_bank_row;
    top->root_lk_valid_i = lk_root_valid;
    top->root_lk_index_i = lk_root_index;
    top->result_lk_valid_i = lk_result_valid;
    top->result_lk_index_i = lk_result_index;
  }

  void check_lookups() {
    char text[200];
    for (int s = 0; s < kStages; s++) {
      if (!pending_lk_bank[s].valid) continue;
      for (int c = 0; c < kRowUnits; c++) {
        uint64_t got = get_unit(top->bank_rdata_o, s * 32, c);
        if (got != pending_lk_bank[s].rdata.unit[c]) {
          snprintf(text, sizeof(text), "lookup bank %d column %d: expected %016llx got %016llx", s, c,
                   (unsigned long long)pending_lk_bank[s].rdata.unit[c], (unsigned long long)got);
          fail(text);
        }
      }
    }
    if (pend_lk_root) {
      uint64_t low = get_bits(top->root_rdata_o, 0, 64);
      uint64_t high = get_bits(top->root_rdata_o, 64, 1);
      if (low != pend_root_value.low || high != pend_root_value.high) fail("lookup root data");
    }
    if (pend_lk_result && top->result_lk_rdata_o != pend_result_value) {
      snprintf(text, sizeof(text), "lookup result: expected %05x got %05x", pend_result_value,
               top->result_lk_rdata_o);
      fail(text);
    }
  }

  void record_lookups() {
    for (int s = 0; s < kStages; s++) {
      pending_lk_bank[s].valid = lk_bank_valid[s];
      if (lk_bank_valid[s]) pending_lk_bank[s].rdata = model_row(kMemBank, s, lk_bank_row);
    }
    pend_lk_root = lk_root_valid;
    if (lk_root_valid) {
      pend_root_value = model.root_valid[lk_root_index] ? model.root[lk_root_index] : RootEntry{0, 0};
    }
    pend_lk_result = lk_result_valid;
    if (lk_result_valid) pend_result_value = model.result[lk_result_index];
  }

  // BUS CHECKS
  void check_response() {
    char text[200];
    uint32_t valid = top->rsp_valid_o;
    for (int k = 0; k < 3; k++) {
      bool got = (valid >> k) & 1;
      const Pending& due = expect_rsp[k];
      if (got != due.valid) {
        snprintf(text, sizeof(text), "answer to source %d: valid %d, expected %d", k, (int)got,
                 (int)due.valid);
        fail(text);
        continue;
      }
      if (!got) continue;
      if ((int)((top->rsp_src_o >> (2 * k)) & 3) != k) fail("answer source");
      if ((bool)((top->rsp_write_o >> k) & 1) != due.write) fail("answer write flag");
      if (!due.write) {
        for (int u = 0; u < kRowUnits; u++) {
          uint64_t word = get_unit(top->rsp_rdata_o, 32 * k, u);
          if (word != due.rdata.unit[u]) {
            snprintf(text, sizeof(text), "read answer to source %d unit %d: expected %016llx got %016llx",
                     k, u, (unsigned long long)due.rdata.unit[u], (unsigned long long)word);
            fail(text);
            break;
          }
        }
      }
    }
  }

  // Ready and stall of every update port from the held requests and this cycle's lookups.
  void check_ready() {
    for (int id = 0; id < kMems; id++) {
      mem_ready[id] = !held[id].valid || !lookup_busy(id);
      bool stall = held[id].valid && lookup_busy(id);
      bool got;
      bool got_stall;
      if (id < kStages) {
        got = (top->bank_up_ready_o >> id) & 1;
        got_stall = (top->bank_up_stall_o >> id) & 1;
      } else {
        got = id == kRootId ? top->root_up_ready_o : top->result_up_ready_o;
        got_stall = id == kRootId ? top->root_up_stall_o : top->result_up_stall_o;
      }
      char text[120];
      if (got != mem_ready[id]) {
        snprintf(text, sizeof(text), "update ready of memory %d is %d, expected %d", id, (int)got,
                 (int)mem_ready[id]);
        fail(text);
      }
      if (got_stall != stall) {
        snprintf(text, sizeof(text), "update stall of memory %d is %d, expected %d", id,
                 (int)got_stall, (int)stall);
        fail(text);
      }
      if (stall) stall_cycles[id]++;
    }
  }

  // Check a copier write against the reference copy when the bus takes it.
  void copier_write(uint32_t row, uint32_t mask) {
    char text[200];
    if (!copy_active) {
      fail("copier write with no copy in flight");
      return;
    }
    int lanes = job.mem == kMemBank ? kRowUnits : kResultLanes;
    uint32_t out = out_units(job);
    if ((int)top->cp_mem_o != job.mem || (job.mem == kMemBank && (int)top->cp_stage_o != job.stage))
      fail("copier write to the wrong memory");
    if (mask == 0) fail("copier write with an empty mask");
    if (mask >> lanes) fail("copier write enables lanes beyond the row");
    for (int c = 0; c < lanes; c++) {
      if (!((mask >> c) & 1)) continue;
      uint32_t unit = row * lanes + c;
      if (unit < job.dst || unit >= job.dst + out) {
        snprintf(text, sizeof(text), "copier write outside the destination: unit %u, range %u+%u", unit,
                 job.dst, out);
        fail(text);
        continue;
      }
      uint32_t offset = unit - job.dst;
      if (job.written[offset]++) fail("copier wrote a destination unit twice");
      uint64_t expect = job.expect[offset];
      uint64_t got = job.mem == kMemBank ? get_unit(top->cp_wdata_o, 0, c)
                                         : get_bits(top->cp_wdata_o, 20 * c, 20);
      if (got != expect) {
        snprintf(text, sizeof(text), "copy %s unit %u (offset %u): expected %016llx got %016llx",
                 job.mem == kMemBank ? "bank" : "result", unit, offset, (unsigned long long)expect,
                 (unsigned long long)got);
        fail(text);
      }
    }
  }

  // Every held request whose memory has no lookup in this cycle is performed
  // now and answered in the next cycle.
  void perform_held() {
    char text[160];
    for (int k = 0; k < 3; k++) next_rsp[k] = Pending();
    for (int id = 0; id < kMems; id++) {
      Held& h = held[id];
      if (!h.valid || lookup_busy(id)) continue;
      Pending& answer = next_rsp[h.src];
      if (answer.valid) {
        snprintf(text, sizeof(text), "two answers due to source %d in one cycle", h.src);
        fail(text);
      }
      answer.valid = true;
      answer.src = h.src;
      answer.write = h.req.write;
      if (h.req.write) {
        apply_master_write(h.req);
        if (h.copier_write) copy_writes_done++;
      } else {
        answer.rdata = model_row(h.req.mem, h.req.stage, h.req.row);
      }
      h.valid = false;
    }
  }

  void take(int id, int src, const BusReq& r, bool copier_write_taken) {
    Held& h = held[id];
    if (h.valid) fail("request taken while the memory still holds one");
    h.valid = true;
    h.src = src;
    h.req = r;
    h.copier_write = copier_write_taken;
  }

  void observe_bus() {
    uint32_t ready = top->m_ready_o;
    bool cp_take = top->cp_valid_o && top->cp_ready_o;
    if (getenv("COPY_TB_TRACE") && (top->cp_valid_o || top->done_o))
      fprintf(stderr, "cycle %ld copier %s row %u mask %04x taken %d done %d\n", cycle,
              top->cp_write_o ? "write" : "read", top->cp_row_o, top->cp_mask_o, (int)cp_take,
              (int)top->done_o);
    bool valid[3] = {master[0].valid, (bool)top->cp_valid_o, master[1].valid};
    bool granted[3] = {(bool)(ready & 1), (bool)top->cp_ready_o, (bool)(ready & 2)};
    int mems[3] = {master[0].mem, (int)top->cp_mem_o, master[1].mem};
    int stages[3] = {master[0].stage, (int)top->cp_stage_o, master[1].stage};
    // Every memory has its own arbiter, so grants in different memories may meet
    std::map<int, int> grants;
    for (int k = 0; k < 3; k++) {
      bool eligible = valid[k] && target_ready(mems[k], stages[k]) &&
                      one_memory_ok(k, mems[k], stages[k]);
      if (granted[k]) {
        grants[mem_id(mems[k], stages[k])]++;
        if (!valid[k] || !target_ready(mems[k], stages[k]))
          fail("ready given to a source that is not valid or whose target is busy");
        else if (!eligible)
          fail("ready given to a source with requests waiting in another memory");
      }
      if (first_after_reset || in_reset) {
        if (granted[k]) fail("request taken in reset or in the first cycle after it");
        rr_wait[k] = 0;
        continue;
      }
      rr_wait[k] = (eligible && !granted[k]) ? rr_wait[k] + 1 : 0;
    }
    for (auto& memory : grants)
      if (memory.second > 1) fail("more than one source taken in one memory in a cycle");

    // The engine and the copier share the bus row, which its owner holds until taken
    if (granted[kSrcEngine] && granted[kSrcCopy]) fail("engine and copier taken in one cycle");
    int other = kSrcEngine + kSrcCopy - row_owner;
    if (granted[other]) fail("bus master taken while the other one owns the row");
    if (rr_wait[kSrcAlloc] > 2) fail("allocator slot waited more than three ready cycles");
    if (in_reset || first_after_reset || !valid[row_owner] || granted[row_owner])
      owner_wait = 0;
    else if (rr_wait[row_owner] > 0)
      owner_wait++;
    if (owner_wait > 1) fail("row owner waited more than two ready cycles in which it could go");
    for (int k = 0; k < 2; k++) {
      int peer = kSrcEngine + kSrcCopy - k;
      turns[k] = (in_reset || !valid[k] || granted[k]) ? 0 : turns[k] + (granted[peer] ? 1 : 0);
      if (turns[k] > 1) fail("bus master waited through two takes of the other one");
    }
    if (in_reset)
      row_owner = kSrcEngine;
    else if (valid[other] && (granted[row_owner] || !valid[row_owner]))
      row_owner = other;

    for (int k = 0; k < 3; k++)
      if (expect_rsp[k].valid) pend_count[k]--;

    for (int m = 0; m < 2; m++) {
      if (!master[m].valid || !((ready >> m) & 1)) continue;
      BusReq& r = master[m];
      int src = m == 0 ? kSrcEngine : kSrcAlloc;
      take(mem_id(r.mem, r.stage), src, r, false);
      pend_count[src]++;
      pend_mem[src] = mem_id(r.mem, r.stage);
      r.valid = false;
    }
    if (cp_take) {
      BusReq r;
      r.valid = true;
      r.mem = top->cp_mem_o;
      r.stage = top->cp_stage_o;
      r.write = top->cp_write_o;
      r.row = top->cp_row_o;
      r.mask = top->cp_mask_o;
      for (int u = 0; u < kRowUnits; u++) r.wdata[u] = get_unit(top->cp_wdata_o, 0, u);
      if (r.write) {
        copy_writes++;
        copier_write(r.row, r.mask);
      } else {
        copy_reads++;
        if (r.mem == kMemRoot) fail("copier read of the root table");
        if (copy_active && (r.mem != job.mem || (r.mem == kMemBank && r.stage != job.src_stage)))
          fail("copier read outside the source memory");
        uint32_t rows = r.mem == kMemBank ? kBankRows : kResultEntries / kResultLanes;
        if (r.row >= rows) fail("copier read row out of range");
      }
      if (r.mem != kMemRoot && r.row < (uint32_t)(r.mem == kMemBank ? kBankRows : kResultEntries / kResultLanes)) {
        take(mem_id(r.mem, r.stage), kSrcCopy, r, r.write);
        pend_count[kSrcCopy]++;
        pend_mem[kSrcCopy] = mem_id(r.mem, r.stage);
      }
    }
    for (int k = 0; k < 3; k++)
      if (pend_count[k] < 0 || pend_count[k] > 2) fail("requests of one source in flight out of range");
  }

  // ONE CLOCK CYCLE
  void step() {
    if (drop_copy_valid) top->copy_valid_i = 0;
    drop_copy_valid = false;
    drive_lookups();
    drive_masters();
    top->rst_ni = in_reset ? 0 : 1;
    top->clk_i = 0;
    top->eval();

    check_response();
    check_ready();
    check_lookups();
    if (in_reset) {
      for (int id = 0; id < kMems; id++) held[id] = Held();
      for (int k = 0; k < 3; k++) next_rsp[k] = Pending();
    } else {
      perform_held();
    }
    observe_bus();

    if (top->copy_valid_i && top->copy_ready_o) {
      if (in_reset || first_after_reset) fail("copy request taken in reset or the cycle after");
      copy_presented = false;
      copy_active = true;
      copy_start = cycle;
      copy_reads = 0;
      copy_writes = 0;
      copy_writes_done = 0;
      drop_copy_valid = true;
    }
    if (top->done_o) {
      if (!copy_active) {
        fail("done with no copy in flight");
      } else {
        if (copy_start == cycle) fail("done in the accept cycle");
        bool copier_held = false;
        for (int id = 0; id < kMems; id++)
          if (held[id].valid && held[id].src == kSrcCopy) copier_held = true;
        if (copy_writes > 0 &&
            (copier_held || copy_writes_done != copy_writes || !expect_rsp[kSrcCopy].valid ||
             !expect_rsp[kSrcCopy].write))
          fail("done before the answer to the last write");
        copy_active = false;
        copy_finished = true;
        copy_done_cycle = cycle;
      }
    }
    record_lookups();

    top->clk_i = 1;
    top->eval();
    for (int k = 0; k < 3; k++) expect_rsp[k] = next_rsp[k];
    cycle++;
    first_after_reset = false;
  }

  void reset(int cycles) {
    in_reset = true;
    top->copy_valid_i = 0;
    copy_presented = false;
    copy_active = false;
    for (int id = 0; id < kMems; id++) held[id] = Held();
    for (int k = 0; k < 3; k++) {
      expect_rsp[k] = Pending();
      next_rsp[k] = Pending();
      pend_count[k] = 0;
    }
    for (int s = 0; s < kStages; s++) pending_lk_bank[s].valid = false;
    pend_lk_root = false;
    pend_lk_result = false;
    for (int i = 0; i < cycles; i++) step();
    model.root_valid.assign(kRootEntries, false);
    in_reset = false;
    first_after_reset = true;
  }

  // Run one copy to completion and check its destination rows by backdoor.
  bool run_copy(CopyJob c, long timeout, long* cycles_out = nullptr) {
    build_expect(c);
    job = c;
    copy_presented = true;
    copy_finished = false;
    present_copy(job);
    long start = cycle;
    while (!copy_finished) {
      step();
      if (cycle - start > timeout) {
        char text[200];
        snprintf(text, sizeof(text),
                 "copy did not finish: mem %d stage %d src %u dst %u count %d elem %d edit %d at %d",
                 job.mem, job.stage, job.src, job.dst, job.count, job.elem, job.edit, job.edit_index);
        fail(text);
        return false;
      }
    }
    for (size_t u = 0; u < job.written.size(); u++)
      if (job.written[u] != 1) {
        char text[160];
        snprintf(text, sizeof(text), "destination offset %zu written %d times", u, job.written[u]);
        fail(text);
        break;
      }
    check_rows_around(job);
    if (cycles_out) *cycles_out = copy_done_cycle - copy_start;
    return true;
  }

  void check_rows_around(const CopyJob& c) {
    int lanes = c.mem == kMemBank ? kRowUnits : kResultLanes;
    int space = c.mem == kMemBank ? kBankUnits : kResultEntries;
    uint32_t first = c.dst / lanes * lanes;
    uint32_t last = (c.dst + out_units(c) + lanes - 1) / lanes * lanes;
    if (first >= (uint32_t)lanes) first -= lanes;
    if (last + lanes <= (uint32_t)space) last += lanes;
    for (uint32_t u = first; u < last; u++) {
      uint64_t got = c.mem == kMemBank ? peek_unit(c.stage, u) : peek_result(u);
      uint64_t expect = c.mem == kMemBank ? model.bank[c.stage][u] : model.result[u];
      if (got != expect) {
        char text[200];
        snprintf(text, sizeof(text), "after copy: %s unit %u holds %016llx, expected %016llx",
                 c.mem == kMemBank ? "bank" : "result", u, (unsigned long long)got,
                 (unsigned long long)expect);
        fail(text);
        return;
      }
    }
  }
};

static CopyJob make_copy(int mem, int stage, uint32_t src, uint32_t dst, int count, int elem, int edit,
                         int edit_index, std::mt19937_64& rng) {
  CopyJob c;
  c.mem = mem;
  c.stage = stage;
  c.src_stage = stage;
  c.src = src;
  c.dst = dst;
  c.count = count;
  c.elem = elem;
  c.edit = edit;
  c.edit_index = edit_index;
  for (int u = 0; u < kRowUnits; u++) c.insert[u] = rng();
  return c;
}

static CopyJob make_move(int src_stage, int stage, uint32_t src, uint32_t dst, int count, int elem,
                         int edit, int edit_index, std::mt19937_64& rng) {
  CopyJob c = make_copy(kMemBank, stage, src, dst, count, elem, edit, edit_index, rng);
  c.src_stage = src_stage;
  return c;
}

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  long copies = 400;
  const char* arg = ctx->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = strtoull(arg + 6, nullptr, 10);
  arg = ctx->commandArgsPlusMatch("copies=");
  if (arg && *arg) copies = strtol(arg + 8, nullptr, 10);

  Bench bench(ctx.get(), seed);
  // Reset is entered with a falling edge so the asynchronous branches run.
  bench.top->clk_i = 0;
  bench.top->rst_ni = 1;
  bench.top->copy_valid_i = 0;
  bench.top->m_valid_i = 0;
  bench.top->bank_lk_valid_i = 0;
  bench.top->root_lk_valid_i = 0;
  bench.top->result_lk_valid_i = 0;
  bench.top->eval();
  bench.bind_scopes();
  bench.load_memories();
  bench.reset(4);

  // COST OF TYPICAL COPIES, NO LOAD
  std::mt19937_64& rng = bench.rng;
  struct Named {
    const char* name;
    CopyJob job;
  };
  std::vector<Named> costed = {
      {"IPv4 leaf array, 64 elements, aligned, no edit",
       make_copy(kMemBank, 3, 1024, 4096, 64, 1, kEditNone, 0, rng)},
      {"IPv4 leaf array, 63+1 elements, insert in the middle, offsets 5 and 9",
       make_copy(kMemBank, 3, 2053, 6153, 63, 1, kEditInsert, 30, rng)},
      {"IPv4 leaf array, 64-1 elements, remove in the middle, aligned",
       make_copy(kMemBank, 3, 8192, 12288, 64, 1, kEditRemove, 31, rng)},
      {"result array, 255 entries, no edit, aligned",
       make_copy(kMemResult, 0, 1024, 4096, 255, 1, kEditNone, 0, rng)},
      {"result array, 254+1 entries, insert in the middle, offsets 3 and 6",
       make_copy(kMemResult, 0, 8195, 16390, 254, 1, kEditInsert, 100, rng)},
      {"bitmap array, 64 elements, no edit",
       make_copy(kMemBank, 7, 0, 2048, 64, 16, kEditNone, 0, rng)},
      {"bitmap array, 63+1 elements, insert at 20",
       make_copy(kMemBank, 7, 4096, 8192, 63, 16, kEditInsert, 20, rng)},
      {"bitmap array, 64-1 elements, remove at 20",
       make_copy(kMemBank, 7, 12288, 16384, 64, 16, kEditRemove, 20, rng)},
      {"IPv4 leaf array, 63+1 elements, insert in the middle, bank 3 to bank 9",
       make_move(3, 9, 2053, 6153, 63, 1, kEditInsert, 30, rng)},
      {"bitmap array, 63+1 elements, insert at 20, bank 7 to bank 12",
       make_move(7, 12, 4096, 4096, 63, 16, kEditInsert, 20, rng)},
      {"list array, 16 elements, no edit, same addresses, bank 12 to bank 2",
       make_move(12, 2, 512, 512, 16, 4, kEditNone, 0, rng)},
  };
  printf("seed %llu\n", (unsigned long long)seed);
  bench.lookup_percent = 0;
  bench.master_percent = 0;
  for (auto& item : costed) {
    long cycles = 0;
    bench.run_copy(item.job, 100000, &cycles);
    printf("cost: %-70s reads %3ld writes %3ld cycles %4ld\n", item.name, bench.copy_reads,
           bench.copy_writes, cycles);
  }

  // Same copies with lookups in three of four cycles on every memory.
  bench.lookup_percent = 75;
  for (int i : {0, 3, 5, 8, 9}) {
    long total = 0;
    const int repeats = 20;
    for (int r = 0; r < repeats; r++) {
      long cycles = 0;
      CopyJob c = costed[i].job;
      c.dst += (r % 2) ? 16384 : 0;
      if (c.mem == kMemResult) c.dst = costed[i].job.dst + (r % 2) * 65536;
      bench.run_copy(c, 100000, &cycles);
      total += cycles;
    }
    printf("cost at 75%% lookup load: %-54s mean cycles %6.1f\n", costed[i].name,
           (double)total / repeats);
  }
  bench.lookup_percent = 0;

  // CORNER CASES
  std::vector<CopyJob> corners = {
      make_copy(kMemBank, 0, 100, 200, 0, 1, kEditInsert, 0, rng),
      make_copy(kMemBank, 1, 100, 204, 0, 4, kEditInsert, 0, rng),
      make_copy(kMemBank, 2, 160, 320, 0, 16, kEditInsert, 0, rng),
      make_copy(kMemResult, 0, 100, 203, 0, 1, kEditInsert, 0, rng),
      make_copy(kMemBank, 4, 96, 17, 1, 1, kEditRemove, 0, rng),
      make_copy(kMemBank, 4, 96, 200, 0, 1, kEditNone, 0, rng),
      make_copy(kMemBank, 5, 0, 32768 - 65, 64, 1, kEditInsert, 64, rng),
      make_copy(kMemBank, 6, 32768 - 64 * 16, 0, 64, 16, kEditRemove, 63, rng),
      make_copy(kMemResult, 0, 393216 - 256, 3, 256, 1, kEditRemove, 0, rng),
      make_copy(kMemBank, 8, 36, 44, 2, 4, kEditNone, 0, rng),
      make_copy(kMemBank, 8, 3, 9, 3, 1, kEditInsert, 3, rng),
      make_copy(kMemBank, 9, 7, 0, 5, 1, kEditInsert, 2, rng),
      make_copy(kMemBank, 19, 500, 2000, 510, 1, kEditInsert, 255, rng),
  };
  for (auto& c : corners) bench.run_copy(c, 100000);

  // MOVES UNDER LOAD
  // Copies between two banks, with lookups and direct masters on both.
  long moves = copies / 4;
  bench.cross_percent = 100;
  for (long n = 0; n < moves && bench.errors == 0; n++) {
    bench.lookup_percent = 50 + bench.rand_below(46);
    bench.master_percent = bench.chance(30) ? 0 : 10 + bench.rand_below(60);
    CopyJob c = bench.random_copy();
    bench.run_copy(c, 400000);
  }
  printf("moves between banks under load: %ld\n", moves);

  // RANDOM COPIES UNDER LOAD
  // Every 250th copy is cut short by a reset, and a copy and direct
  // accesses are offered in the first cycle after it.
  static const int loads[5] = {0, 25, 50, 75, 95};
  long resets = 0;
  long resets_mid_copy = 0;
  bench.cross_percent = 20;
  for (long n = 0; n < copies && bench.errors == 0; n++) {
    bench.lookup_percent = loads[bench.rand_below(5)];
    bench.master_percent = bench.chance(50) ? 0 : 10 + bench.rand_below(60);
    CopyJob c = bench.random_copy();
    if (n % 250 == 125) {
      bench.build_expect(c);
      bench.job = c;
      bench.copy_presented = true;
      bench.copy_finished = false;
      bench.present_copy(c);
      int run = 3 + bench.rand_below(40);
      for (int i = 0; i < run && !bench.copy_finished; i++) bench.step();
      resets++;
      if (bench.copy_active) resets_mid_copy++;
      bench.reset(1 + bench.rand_below(3));
      bench.master_percent = 100;
      c = bench.random_copy();
    }
    bench.run_copy(c, 400000);
  }
  printf("resets %ld, %ld of them in the middle of a copy\n", resets, resets_mid_copy);

  bench.lookup_percent = 0;
  bench.master_percent = 0;
  for (int i = 0; i < 8; i++) bench.step();
  bench.full_compare("at the end");

  // Every memory must have refused a held request at least once, or the stall check saw nothing
  for (int id = 0; id < kMems; id++) {
    if (!bench.stall_cycles[id]) {
      char text[80];
      snprintf(text, sizeof(text), "memory %d never stalled a held update request", id);
      bench.fail(text);
    }
  }

#if VM_COVERAGE
  ctx->coveragep()->write("coverage.dat");
#endif
  if (bench.errors) {
    printf("FAIL seed %llu: %ld errors in %ld cycles\n", (unsigned long long)seed, bench.errors,
           bench.cycle);
    bench.top->final();
    return 1;
  }
  printf("PASS seed %llu: %ld copies in %ld cycles\n", (unsigned long long)seed,
         copies + moves + (long)corners.size() + (long)costed.size(), bench.cycle);
  bench.top->final();
  return 0;
}
