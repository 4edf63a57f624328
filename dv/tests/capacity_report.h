#pragma once

#include <string>
#include <vector>

#include "backdoor.h"

namespace pys {

// Prints the free blocks of every memory and the nodes, arrays and bank requests on the path of a refused insert
void report_refusal(const Backdoor& memory, const Command& command, const std::string& name);

// The two groups of one list or bitmap node as its own fields give them
struct GroupPlace {
  uint32_t level = 0;
  u128 path = 0;
  uint32_t stage = 0;
  uint32_t leaves = 0;               // leaf children
  uint32_t internals = 0;            // list and bitmap children
  uint32_t leaf_stage = 0;
  uint32_t internal_stage = 0;
  uint32_t lowest_child_stage = 20;  // over the internal group's nodes, 20 when none has children
};

// Nodes of levels 0 to levels - 1 of one table, in walk order
std::vector<GroupPlace> group_places(const Backdoor& memory, uint32_t family, uint32_t vrf, uint32_t levels);

// Free units, held units and free blocks by order of one memory
std::string memory_blocks(const Backdoor& memory, uint32_t target);

}  // namespace pys
