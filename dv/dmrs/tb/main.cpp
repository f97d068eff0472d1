#include <cstdio>
#include <exception>

#include "bench.h"
#include "tests.h"
#ifndef NKS_DMRS_LOOPBACK_ONLY
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#endif

int main(int argc, char** argv) {
  nks_dmrs_tb::Options options(argc, argv);
#ifdef NKS_BUILD_SMALL
  const nks_dmrs::Build build = nks_dmrs::build_small();
#else
  const nks_dmrs::Build build = nks_dmrs::build_large();
#endif
  std::string test = options.text("test", "");
  long seed = options.number("seed", 1);

  // +loopback runs the bench against a second model instead of the design
  std::unique_ptr<nks_dmrs_tb::Device> device;
#ifndef NKS_DMRS_LOOPBACK_ONLY
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  if (!options.has("loopback")) device = nks_dmrs_tb::make_rtl(&context);
#endif
  if (!device) {
    device = nks_dmrs_tb::make_loopback(build, static_cast<uint64_t>(seed), options.number("loopback_fault", -1));
  }

  nks_dmrs_tb::Bench bench(build, std::move(device), static_cast<uint64_t>(seed), options.has("power_up"));
  bench.verbose = options.has("verbose");
#ifndef NKS_DMRS_LOOPBACK_ONLY
  bench.timed = !options.has("loopback");
#else
  bench.timed = false;
#endif
  if (options.has("trace") && !bench.open_trace(options.text("trace", "nks_dmrs_top.vcd"))) {
    std::printf("+trace needs a model built with tracing\n");
  }
  bool known = false;
  try {
    known = nks_dmrs_tb::run_test(test, &bench, options);
  } catch (const std::exception& error) {
    known = true;
    bench.check(false, std::string("test stopped: ") + error.what());
  }
  if (!known) {
    std::printf("unknown test '%s'\n", test.c_str());
    std::printf("%s seed %ld: 0 passed, 1 failed\n", test.c_str(), seed);
    return 2;
  }
#if !defined(NKS_DMRS_LOOPBACK_ONLY) && VM_COVERAGE
  if (options.has("coverage")) context.coveragep()->write(options.text("coverage", "coverage.dat"));
#endif
  std::printf("%s seed %ld: %ld passed, %ld failed\n", test.c_str(), seed, bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
