#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <exception>
#include <string>

#include "dmrs_perf.h"

namespace {

int usage() {
  std::fprintf(stderr, "usage: dmrs_perf nmse|ber --out FILE [--jobs N] [--quick]\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) return usage();
  const std::string mode = argv[1];
  dmrs_perf::Options options;
  options.jobs = 3;
  for (int i = 2; i < argc; ++i) {
    const std::string argument = argv[i];
    if (argument == "--quick") {
      options.quick = true;
    } else if (argument == "--jobs" && i + 1 < argc) {
      options.jobs = std::atoi(argv[++i]);
      if (options.jobs < 1) return usage();
    } else if (argument == "--out" && i + 1 < argc) {
      options.out = argv[++i];
    } else {
      return usage();
    }
  }
  if (options.out.empty()) return usage();

  std::string error;
  if (!qrd_perf::check_mapping(&error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }

  const auto start = std::chrono::steady_clock::now();
  const std::clock_t cpu_start = std::clock();
  int status = 2;
  try {
    if (mode == "nmse") {
      status = dmrs_perf::run_nmse(options);
    } else if (mode == "ber") {
      status = dmrs_perf::run_ber(options);
    } else {
      return usage();
    }
  } catch (const std::exception& failure) {
    std::fprintf(stderr, "error: %s\n", failure.what());
    std::printf("FAIL the run did not complete\n");
    return 2;
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  const double cpu_seconds = static_cast<double>(std::clock() - cpu_start) / CLOCKS_PER_SEC;
  char timing[128];
  std::snprintf(timing, sizeof timing, "run time: %.0f s, processor time %.0f s, %d threads%s\n", seconds, cpu_seconds,
                options.jobs, options.quick ? ", quick size" : "");
  std::fputs(timing, stdout);
  if (FILE* file = std::fopen(options.out.c_str(), "a")) {
    std::fputs(timing, file);
    std::fclose(file);
  }
  return status;
}
