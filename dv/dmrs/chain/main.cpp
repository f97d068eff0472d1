#include <cstdio>

#include "bench.h"
#include "tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  nks_dmrs_chain::Options options(argc, argv);

  std::string test = options.text("test", "");
  long seed = options.number("seed", 1);
  nks_dmrs_chain::Bench bench(&context, static_cast<uint64_t>(seed));
  bench.verbose = options.has("verbose");
  bench.set_watchdog(options.number("watchdog", 5000));
  if (!nks_dmrs_chain::run_test(test, &bench, options)) {
    std::printf("unknown test '%s'\n", test.c_str());
    std::printf("%s seed %ld: 0 passed, 1 failed\n", test.c_str(), seed);
    return 2;
  }
  std::printf("%s seed %ld: %ld passed, %ld failed\n", test.c_str(), seed, bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
