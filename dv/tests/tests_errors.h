#pragma once

#include "bench.h"

namespace nks_tb {

void err_header(Bench* bench, const Options& options);
void err_framing(Bench* bench, const Options& options);
void bind_lost_context(Bench* bench, const Options& options);
void bind_lost_tlast(Bench* bench, const Options& options);
void bind_mismatch(Bench* bench, const Options& options);
void bind_early(Bench* bench, const Options& options);
void bind_late_context(Bench* bench, const Options& options);
void stale_ring(Bench* bench, const Options& options);
void stale_slow_context(Bench* bench, const Options& options);
void regs_err(Bench* bench, const Options& options);
void regs_status(Bench* bench, const Options& options);
void status_discard(Bench* bench, const Options& options);
void regs_set_wins(Bench* bench, const Options& options);
void reset_busy(Bench* bench, const Options& options);
void reset_discard(Bench* bench, const Options& options);
void reset_stopped_clock(Bench* bench, const Options& options);

}  // namespace nks_tb
