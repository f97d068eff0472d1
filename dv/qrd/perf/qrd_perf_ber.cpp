#include <algorithm>
#include <bitset>
#include <cmath>
#include <stdexcept>

#include "qrd_perf.h"

namespace qrd_perf {

namespace {

constexpr double kLossLimit = 0.1;

enum Chain { kEngine, kDouble, kUnsorted, kChains };
const char* const kChainNames[kChains] = {"engine", "double", "unsorted"};

struct Config {
  Shape shape;
  std::vector<double> snrs;
};

struct Counts {
  long bits[kChains] = {};
  long errors[kChains] = {};
  long vectors[kChains] = {};
  long fallbacks[kChains] = {};
  long saturated[kChains] = {};
  long contexts = 0;
  long disagree = 0;
  long clipped = 0;

  void add(const Counts& other) {
    for (int chain = 0; chain < kChains; ++chain) {
      bits[chain] += other.bits[chain];
      errors[chain] += other.errors[chain];
      vectors[chain] += other.vectors[chain];
      fallbacks[chain] += other.fallbacks[chain];
      saturated[chain] += other.saturated[chain];
    }
    contexts += other.contexts;
    disagree += other.disagree;
    clipped += other.clipped;
  }
};

// bit errors in channel layer order
void count(const Shape& shape, const Channel& channel, const DetectorInput& input, Chain chain, Counts* counts) {
  const int bits = 2 * shape.mod;
  for (size_t v = 0; v < channel.draws.size(); ++v) {
    const Detection detection = detect(input, static_cast<int>(v));
    for (int l = 0; l < shape.layers; ++l) {
      counts->errors[chain] += static_cast<long>(std::bitset<8>(detection.hard[l] ^ channel.draws[v].bits[l]).count());
      counts->bits[chain] += bits;
    }
    counts->fallbacks[chain] += detection.fallback;
  }
  counts->vectors[chain] += static_cast<long>(channel.draws.size());
  counts->saturated[chain] += input.saturated_count();
}

}  // namespace

int run_ber(const Options& options) {
  const std::vector<Config> configs = {
      {{"4x4-16qam", 4, 4, 2}, {21, 21.5, 22, 22.5, 23, 23.5, 24}},
      {{"8x4-64qam", 8, 4, 3}, {20, 20.5, 21, 21.5, 22, 22.5, 23}},
  };
  const int block_contexts = options.quick ? 25 : 100;
  const int blocks = options.quick ? 16 : 400;

  Report report(options.out);
  if (!report.ok()) throw std::runtime_error("cannot write " + options.out);
  report.line("chain BER, engine model and double-precision MMSE-SQRD into the detector model, K = %d, pruning off, "
              "%d contexts of %d vectors a point\n",
              kSurvivors, block_contexts * blocks, kVectorsPerContext);

  const int tasks = static_cast<int>(configs.size()) * blocks;
  std::vector<std::vector<Counts>> results(tasks);
  parallel_for(tasks, options.jobs, [&](int task) {
    const int index = task / blocks;
    const Config& config = configs[index];
    const std::vector<double>& grid = config.snrs;
    std::vector<Counts>& counts = results[task];
    counts.resize(grid.size());
    std::mt19937_64 rng = block_rng(2, index, task % blocks);
    for (int c = 0; c < block_contexts; ++c) {
      const Channel channel = draw_channel(config.shape, kVectorsPerContext, rng);
      for (size_t s = 0; s < grid.size(); ++s) {
        const Received received = receive(config.shape, channel, grid[s]);
        const EngineRun engine = run_engine(config.shape, received, true, true);
        const DetectorInput reference = run_double(config.shape, received, true, true);
        const EngineRun unsorted = run_engine(config.shape, received, true, false);
        count(config.shape, channel, engine.input, kEngine, &counts[s]);
        count(config.shape, channel, reference, kDouble, &counts[s]);
        count(config.shape, channel, unsorted.input, kUnsorted, &counts[s]);
        counts[s].disagree += !std::equal(engine.input.order, engine.input.order + 4, reference.order);
        ++counts[s].contexts;
        counts[s].clipped += received.clipped;
      }
    }
  });

  for (size_t index = 0; index < configs.size(); ++index) {
    const Config& config = configs[index];
    const std::vector<double>& grid = config.snrs;
    std::vector<double> rates[kChains];
    for (size_t s = 0; s < grid.size(); ++s) {
      Counts counts;
      for (int block = 0; block < blocks; ++block) counts.add(results[index * blocks + block][s]);
      for (int chain = 0; chain < kChains; ++chain) {
        const double rate = static_cast<double>(counts.errors[chain]) / counts.bits[chain];
        rates[chain].push_back(rate);
        report.line("point: %s %s %s vectors %ld bit-errors %ld ber %.4e fallback %ld z-saturated %ld\n",
                    config.shape.name.c_str(), kChainNames[chain], snr_name(grid[s]).c_str(), counts.vectors[chain],
                    counts.errors[chain], rate, counts.fallbacks[chain], counts.saturated[chain]);
      }
      report.line("point: %s %s order-disagreement %.5f input-clipped %ld\n", config.shape.name.c_str(),
                  snr_name(grid[s]).c_str(), static_cast<double>(counts.disagree) / counts.contexts, counts.clipped);
    }

    double at_target[kChains];
    for (int chain = 0; chain < kChains; ++chain) {
      at_target[chain] = crossing(grid, rates[chain], kBerTarget);
      const std::string name = std::string("qrd-ber-snr-") + kChainNames[chain] + "-" + config.shape.name;
      report.figure(name, at_target[chain], "%.3f");
      if (std::isnan(at_target[chain])) report.miss(name + ", no pair of points brackets the BER target");
    }
    report.require("qrd-ber-loss-" + config.shape.name, at_target[kEngine] - at_target[kDouble], kLossLimit, "%.3f");
    report.figure("qrd-sort-gain-" + config.shape.name, at_target[kUnsorted] - at_target[kEngine], "%.3f");
  }
  return report.failed() ? 1 : 0;
}

}  // namespace qrd_perf
