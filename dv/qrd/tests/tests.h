#pragma once

#include <string>

#include "bench.h"

namespace nks_qrd_tb {

// false when no test has that name
bool run_test(const std::string& name, Bench* bench, const Options& options);

// directed tests, in tests_directed.cpp
void shape_test(Bench* bench, const Options& options);
void err_header_test(Bench* bench, const Options& options);
void err_framing_test(Bench* bench, const Options& options);
void bind_churn_test(Bench* bench, const Options& options);
void same_cycle_test(Bench* bench, const Options& options);
void order_hold_test(Bench* bench, const Options& options);
void nine_open_test(Bench* bench, const Options& options);

// channel cases from the case files, in tests_cases.cpp
void case_test(Bench* bench, const Options& options);

}  // namespace nks_qrd_tb
