#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "lpm_model.h"
#include "trie_shape.h"

namespace pys {

constexpr uint32_t kStages = 20;
constexpr uint32_t kColumns = 16;
constexpr uint32_t kBankUnits = 32768;
constexpr uint32_t kResultEntries = 393216;
constexpr uint32_t kResultLanes = 8;
constexpr uint32_t kRootEntries = 8192;
constexpr uint32_t kResultMemory = 20;  // allocator memory number of the result memory

// What the audit reads, in the units of the specification
class MemoryView {
 public:
  virtual ~MemoryView() = default;
  virtual uint64_t bank_unit(uint32_t stage, uint32_t unit) const = 0;
  virtual uint32_t result_entry(uint32_t index) const = 0;
  virtual u128 root_entry(uint32_t index) const = 0;
  virtual bool root_valid(uint32_t index) const = 0;
  virtual uint32_t free_units(uint32_t memory) const = 0;
  virtual uint32_t held_units(uint32_t memory) const = 0;
  virtual bool has_free_lists() const { return true; }
  // Head of the free list of one order, a unit address in a bank or a pair index in the result memory
  virtual bool free_head(uint32_t memory, uint32_t order, uint32_t& addr) const = 0;
};

// Scopes of the memories, filled by the RAM models at time zero
class Backdoor : public MemoryView {
 public:
  static Backdoor& instance();

  void add(const std::string& path, const std::string& kind, uint32_t depth, uint32_t width, void* scope);

  // Missing scopes or exports, empty when the backdoor is complete
  std::string missing(bool need_alloc) const;

  uint64_t bank_unit(uint32_t stage, uint32_t unit) const override;
  uint32_t result_entry(uint32_t index) const override;
  u128 root_entry(uint32_t index) const override;
  bool root_valid(uint32_t index) const override;
  uint32_t free_units(uint32_t memory) const override;
  uint32_t held_units(uint32_t memory) const override;
  bool free_head(uint32_t memory, uint32_t order, uint32_t& addr) const override;
  uint32_t ready_units(uint32_t memory) const;
  bool head_bit(uint32_t memory, uint32_t addr) const;
  // Ready block in slot 0 to 2, in units or in pairs
  bool ready_block(uint32_t memory, uint32_t slot, uint32_t& addr, uint32_t& order) const;

 private:
  void* bank_[kStages][kColumns] = {};
  void* result_[kResultLanes] = {};
  void* root_ram_ = nullptr;
  void* root_valid_ = nullptr;
  void* alloc_ = nullptr;
  void* head_bits_[kStages + 1] = {};  // free-head bit RAM of each allocator sequencer
  std::vector<std::string> errors_;
};

// A run of units in one bank, or of entries in the result memory
struct Block {
  uint32_t memory = 0;
  uint32_t first = 0;
  uint32_t count = 0;
};

// Walks the tables held in memory and checks them against the model
struct AuditReport {
  std::vector<std::string> errors;
  std::vector<Route> routes;
  uint32_t nodes = 0;
  uint32_t kinds[4] = {};  // nodes by child code: leaf, list, bitmap
  uint32_t bank_units[kStages] = {};
  uint32_t result_entries = 0;
  uint32_t free_blocks = 0;
  std::vector<Block> reachable;
  std::vector<ShapeNode> shape;  // every node and leaf found, in walk order
};

AuditReport audit_tables(const RouteModel& model, uint32_t design_version, bool check_accounting);
// Blocks that a lookup can reach from the root table, and blocks on the free lists. The free list walk stops
// at the first bad link and reports it in problem.
std::vector<Block> reachable_blocks(const MemoryView& memory);
std::vector<Block> free_blocks(const MemoryView& memory, std::string& problem);
std::vector<Block> reachable_blocks_of_table(const MemoryView& memory, uint32_t root_index);
// Free units and the largest free block of every bank that is more than half full
std::string full_bank_summary(const MemoryView& memory);

// First free block that overlaps a block of any of the live sets, described in text
bool reclaim_conflict(const std::vector<Block>& free, const std::vector<const std::vector<Block>*>& live,
                      std::string& text);

AuditReport audit_memory(const MemoryView& memory, const RouteModel& model, uint32_t design_version,
                         bool check_accounting);

}  // namespace pys
