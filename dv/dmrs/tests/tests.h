#pragma once

#include <string>

#include "bench.h"

namespace nks_dmrs_tb {

// false when no test has that name
bool run_test(const std::string& name, Bench* bench, const Options& options);

}  // namespace nks_dmrs_tb
