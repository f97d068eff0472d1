#pragma once

#include "bench.h"

namespace nks_tb {

void ties(Bench* bench, const Options& options);
void qpsk_full_k(Bench* bench, const Options& options);
void saturated_order(Bench* bench, const Options& options);
void near_zero_diagonal(Bench* bench, const Options& options);
void full_scale_diagonal(Bench* bench, const Options& options);

}  // namespace nks_tb
