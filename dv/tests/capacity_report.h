#pragma once

#include <string>

#include "backdoor.h"

namespace pys {

// Prints the free blocks of every memory and the nodes, arrays and bank requests on the path of a refused insert
void report_refusal(const Backdoor& memory, const Command& command, const std::string& name);

}  // namespace pys
