#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrsqrt_harness.h"
#include "nks_qrd_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr uint64_t kInputLimit = uint64_t{1} << 40;

struct Input {
  bool valid;
  uint64_t x;
};

// every mantissa at both exponent parities, the small and power-of-two inputs, and a random set
std::vector<uint64_t> inputs(std::mt19937_64& rng) {
  std::vector<uint64_t> values;
  for (uint64_t mant = 1u << 16; mant < (1u << 18); ++mant) {
    values.push_back(mant);
    values.push_back((mant << 2) | (rng() & 3));
    values.push_back((mant << 22) | (rng() & ((1u << 22) - 1)));
  }
  for (uint64_t x = 0; x < 4; ++x) values.push_back(x);
  for (int power = 2; power < 40; ++power) {
    const uint64_t x = uint64_t{1} << power;
    values.push_back(x - 1);
    values.push_back(x);
    values.push_back(x + 1);
  }
  values.push_back(kInputLimit - 1);
  for (int i = 0; i < 100000; ++i) values.push_back(rng() >> (24 + rng() % 40));
  return values;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string coverage_file;
  unsigned seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+coverage=", 0) == 0) coverage_file = arg.substr(10);
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<unsigned>(std::stoul(arg.substr(6)));
  }
  auto top = std::make_unique<Vrsqrt_harness>(context.get());
  std::mt19937_64 rng(seed);

  long passed = 0;
  long failed = 0;
  long reported = 0;
  auto fail = [&](const char* what, uint64_t x, long cycle) {
    ++failed;
    if (++reported <= 20) std::printf("FAIL cycle %ld x %llu: %s\n", cycle, static_cast<unsigned long long>(x), what);
  };

  // the input applied in each cycle, oldest first
  std::deque<Input> history;
  int latency = 0;
  long cycle = 0;
  auto step = [&](bool reset, Input input) {
    if (reset) history.clear();
    top->rst_n = reset ? 0 : 1;
    top->valid_i = input.valid;
    top->x_i = input.x;
    top->clk = 0;
    top->eval();
    latency = top->latency_o;

    // outputs in this cycle belong to the input applied latency cycles ago
    const size_t age = static_cast<size_t>(latency);
    const Input due = history.size() >= age ? history[history.size() - age] : Input{false, 0};
    if (top->valid_o != due.valid) {
      fail(top->valid_o ? "valid_o without an input" : "valid_o missing", due.x, cycle);
    } else if (due.valid) {
      const nks_qrd::Rsqrt want = nks_qrd::rsqrt(due.x);
      if (top->mant_o != want.mant || top->exp_o != static_cast<unsigned>(want.exp) || top->y_o != want.y) {
        char detail[160];
        std::snprintf(detail, sizeof detail, "got mant %u exp %u y %u, expected %u %d %u", top->mant_o, top->exp_o,
                      top->y_o, want.mant, want.exp, want.y);
        fail(detail, due.x, cycle);
      } else {
        ++passed;
      }
    }

    top->clk = 1;
    top->eval();
    ++cycle;
    history.push_back(reset ? Input{false, 0} : input);
    if (history.size() > 64) history.pop_front();
  };
  auto flush = [&] {
    for (int i = 0; i <= latency + 2; ++i) step(false, Input{false, rng() & (kInputLimit - 1)});
  };

  // start with rst_n high, so that asserting it is an edge for the asynchronous reset
  top->rst_n = 1;
  top->clk = 0;
  top->eval();
  for (int i = 0; i < 4; ++i) step(true, Input{false, 0});
  if (latency < 1 || latency > 60) {
    std::printf("FAIL latency %d out of the testbench's range\n0 passed, 1 failed\n", latency);
    return 1;
  }

  // back to back
  const std::vector<uint64_t> values = inputs(rng);
  for (uint64_t x : values) step(false, Input{true, x});
  flush();

  // idle cycles carry random x
  std::bernoulli_distribution idle(0.3);
  for (int i = 0; i < 20000; ++i) {
    const uint64_t x = rng() & (kInputLimit - 1);
    step(false, Input{!idle(rng), x});
  }
  flush();

  // reset in traffic discards what is in flight
  for (int i = 0; i < latency / 2 + 1; ++i) step(false, Input{true, rng() & (kInputLimit - 1)});
  for (int i = 0; i < 3; ++i) step(true, Input{true, rng() & (kInputLimit - 1)});
  for (int i = 0; i < 200; ++i) step(false, Input{true, values[i]});
  flush();

  const long expected = static_cast<long>(values.size()) + 200;
  if (passed + failed < expected) {
    std::printf("FAIL only %ld results checked\n", passed + failed);
    ++failed;
  }
  top->final();
#if VM_COVERAGE
  if (!coverage_file.empty()) context->coveragep()->write(coverage_file.c_str());
#endif
  std::printf("latency %d cycles, %zu directed and random inputs\n", latency, values.size());
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
