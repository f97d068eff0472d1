#pragma once

#include "bench.h"

namespace nks_tb {

void ties(Bench* bench, const Options& options);
void qpsk_full_k(Bench* bench, const Options& options);
void saturated_order(Bench* bench, const Options& options);
void near_zero_diagonal(Bench* bench, const Options& options);
void full_scale_diagonal(Bench* bench, const Options& options);
void raised_diagonal(Bench* bench, const Options& options);
void large_diagonal(Bench* bench, const Options& options);
void side_residual(Bench* bench, const Options& options);
void extreme_s(Bench* bench, const Options& options);
void outer_points(Bench* bench, const Options& options);
void metric_crossing(Bench* bench, const Options& options);
void deep_fallback(Bench* bench, const Options& options);

}  // namespace nks_tb
