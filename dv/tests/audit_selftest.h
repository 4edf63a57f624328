#pragma once

#include <cstdint>

namespace pys {

// Runs the table audit on hand-built memory images, returns the error count
uint64_t audit_selftest();

}  // namespace pys
