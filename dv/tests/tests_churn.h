#pragma once

#include "bench.h"

namespace nks_tb {

void context_churn(Bench* bench, const Options& options);
void churn_throughput(Bench* bench, const Options& options);

}  // namespace nks_tb
