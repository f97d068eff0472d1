#pragma once

#include <string>

#include "bench.h"

namespace nks_dmrs_chain {

// false for an unknown test name
bool run_test(const std::string& name, Bench* bench, const Options& options);

}  // namespace nks_dmrs_chain
