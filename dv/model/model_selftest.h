#pragma once

#include <cstdint>

#include "lpm_model.h"

namespace pys {

// Checks the model against known answers and against a linear scan, returns the error count
uint64_t model_selftest(uint64_t seed);

}  // namespace pys
