#include <cstdio>
#include <exception>

#include "bench.h"
#include "tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  nks_qrd_tb::Options options(argc, argv);

#ifdef NKS_BUILD_SMALL
  const nks_qrd::Build build = nks_qrd::build_small();
#else
  const nks_qrd::Build build = nks_qrd::build_large();
#endif

  std::string test = options.text("test", "");
  long seed = options.number("seed", 1);
  nks_qrd_tb::Bench bench(build, &context, static_cast<uint64_t>(seed));
  bench.verbose = options.has("verbose");
  if (options.has("trace") && !bench.open_trace(options.text("trace", "nks_qrd_top.vcd"))) {
    std::printf("+trace needs a model built with tracing\n");
  }
  bool known = false;
  try {
    known = nks_qrd_tb::run_test(test, &bench, options);
  } catch (const std::exception& error) {
    known = true;
    bench.check(false, std::string("test stopped: ") + error.what());
  }
  if (!known) {
    std::printf("unknown test '%s'\n", test.c_str());
    std::printf("%s seed %ld: 0 passed, 1 failed\n0 passed, 1 failed\n", test.c_str(), seed);
    return 2;
  }
#if VM_COVERAGE
  if (options.has("coverage")) context.coveragep()->write(options.text("coverage", "coverage.dat"));
#endif
  // the first line is the one the list runner reads, the second stands alone
  std::printf("%s seed %ld: %ld passed, %ld failed\n", test.c_str(), seed, bench.passed(), bench.failed());
  std::printf("%ld passed, %ld failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
