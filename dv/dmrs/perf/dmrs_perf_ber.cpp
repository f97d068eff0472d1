#include <bitset>
#include <cmath>
#include <stdexcept>

#include "dmrs_perf.h"

namespace dmrs_perf {

namespace {

constexpr double kLossLimit = 0.1;

enum Chain { kExact, kDouble, kPerfect, kChains };
const char* const kChainNames[kChains] = {"exact", "double", "perfect"};

struct Curve {
  std::string name;
  Shape shape;
  Layout layout;
  Propagation propagation;
  bool smooth;
  std::vector<double> snrs;
  bool target;  // the double-precision chain runs and its loss is a target
};

struct Counts {
  long bits[kChains] = {};
  long errors[kChains] = {};
  long fallbacks[kChains] = {};
  long vectors = 0;
  long saturated = 0;
  long clipped = 0;

  void add(const Counts& other) {
    for (int chain = 0; chain < kChains; ++chain) {
      bits[chain] += other.bits[chain];
      errors[chain] += other.errors[chain];
      fallbacks[chain] += other.fallbacks[chain];
    }
    vectors += other.vectors;
    saturated += other.saturated;
    clipped += other.clipped;
  }
};

void count(const Shape& shape, const qrd_perf::Received& received, const JobDraw& draw, int block, Chain chain,
           Counts* counts) {
  const qrd_perf::EngineRun run = qrd_perf::run_engine(shape, received, true, true);
  for (int k = 0; k < kCarriers; ++k) {
    const qrd_perf::Detection detection = qrd_perf::detect(run.input, k);
    const std::array<uint32_t, 4>& sent = draw.bits[block * kCarriers + k];
    for (int l = 0; l < shape.layers; ++l) {
      counts->errors[chain] += static_cast<long>(std::bitset<8>(detection.hard[l] ^ sent[l]).count());
      counts->bits[chain] += 2 * shape.mod;
    }
    counts->fallbacks[chain] += detection.fallback;
  }
}

std::vector<double> grid(double low, double high, double step) {
  std::vector<double> points;
  for (double snr = low; snr <= high + 1e-9; snr += step) points.push_back(snr);
  return points;
}

}  // namespace

int run_ber(const Options& options) {
  const Shape small = {"4x4-16qam", 4, 4, 2};
  const Shape large = {"8x4-64qam", 8, 4, 3};
  const Shape reported = {"8x4-qpsk", 8, 4, 1};
  const Propagation block = {"block", Fading::kBlock, 0.0};
  const Propagation spread = {"100ns", Fading::kSelective, 0.0};
  const Propagation offset = {"100ns-130ns", Fading::kSelective, 130.0};

  // targets on channels constant over each block, smoothing off and N0 per block
  std::vector<Curve> curves = {
      {"4x4-16qam-type1-single-block", small, layout_for(false, false, 4), block, false, grid(15, 21, 0.5), true},
      {"8x4-64qam-type2-double-block", large, layout_for(true, true, 4), block, false, grid(13.5, 19, 0.5), true},
  };

  // 16-QAM does not reach 1e-3 with the 130 ns offset even with the block's mean channel, so QPSK is used here
  for (const Propagation& propagation : {spread, offset}) {
    for (int type2 = 0; type2 < 2; ++type2) {
      for (int double_symbol = 0; double_symbol < 2; ++double_symbol) {
        for (int smooth = 0; smooth < 2; ++smooth) {
          const Layout layout = layout_for(type2, double_symbol, reported.layers);
          const std::string name = reported.name + "-" + layout.name + (smooth ? "-smooth" : "") + "-" + propagation.name;
          curves.push_back({name, reported, layout, propagation, smooth == 1, grid(-2, 14, 1), false});
        }
      }
    }
  }

  const int job_blocks = 50;
  const int task_jobs = options.quick ? 1 : 2;
  const int target_tasks = options.quick ? 3 : 150;
  const int reported_tasks = options.quick ? 3 : 200;

  Report report(options.out);
  if (!report.ok()) throw std::runtime_error("cannot write " + options.out);
  report.line("chain BER, estimator model into the engine and detector models, MMSE and sort on, K = 16, pruning off, "
              "%d vectors a point for the targets and %d for the reported curves\n",
              target_tasks * task_jobs * job_blocks * kCarriers, reported_tasks * task_jobs * job_blocks * kCarriers);

  std::vector<int> first_task;
  int tasks = 0;
  for (const Curve& curve : curves) {
    first_task.push_back(tasks);
    tasks += curve.target ? target_tasks : reported_tasks;
  }
  std::vector<std::vector<Counts>> results(tasks);
  const nks_dmrs::Build build = nks_dmrs::build_large();
  qrd_perf::parallel_for(tasks, options.jobs, [&](int task) {
    size_t index = 0;
    while (index + 1 < curves.size() && first_task[index + 1] <= task) ++index;
    const Curve& curve = curves[index];
    std::vector<Counts>& counts = results[task];
    counts.resize(curve.snrs.size());
    std::mt19937_64 rng = qrd_perf::block_rng(12, index, task - first_task[index]);
    for (int j = 0; j < task_jobs; ++j) {
      const JobDraw draw = draw_job(curve.shape, curve.layout, curve.propagation, job_blocks, rng);
      for (size_t s = 0; s < curve.snrs.size(); ++s) {
        const JobSamples job = realize(curve.shape, curve.layout, draw, curve.snrs[s], curve.smooth, curve.smooth ? 1 : 0);
        const Estimates exact = estimate(build, true, job);
        Estimates reference;
        if (curve.target) reference = estimate(build, false, job);
        for (int b = 0; b < job_blocks; ++b) {
          count(curve.shape, from_packet(curve.shape, exact.packets[b], job, b), draw, b, kExact, &counts[s]);
          if (curve.target) {
            const nks_dmrs::Model::Estimate& ideal = reference.blocks[b];
            count(curve.shape, from_values(curve.shape, ideal.h, ideal.n0, job, b), draw, b, kDouble, &counts[s]);
          }
          count(curve.shape, from_truth(curve.shape, job, b), draw, b, kPerfect, &counts[s]);
          counts[s].vectors += kCarriers;
        }
        counts[s].saturated += static_cast<long>(exact.saturated);
        counts[s].clipped += job.clipped;
      }
    }
  });

  report.line("%-46s %6s %9s %11s %11s %11s %5s %5s\n", "curve", "snr", "vectors", "ber-exact", "ber-double",
              "ber-perfect", "h-sat", "clip");
  std::vector<std::string> summary;
  for (size_t index = 0; index < curves.size(); ++index) {
    const Curve& curve = curves[index];
    const int curve_tasks = curve.target ? target_tasks : reported_tasks;
    std::vector<double> rates[kChains];
    for (size_t s = 0; s < curve.snrs.size(); ++s) {
      Counts counts;
      for (int t = 0; t < curve_tasks; ++t) counts.add(results[first_task[index] + t][s]);
      for (int chain = 0; chain < kChains; ++chain) {
        rates[chain].push_back(counts.bits[chain] > 0 ? static_cast<double>(counts.errors[chain]) / counts.bits[chain] : NAN);
      }
      report.line("%-46s %6.1f %9ld %11.3e %11.3e %11.3e %5ld %5ld\n", curve.name.c_str(), curve.snrs[s], counts.vectors,
                  rates[kExact][s], rates[kDouble][s], rates[kPerfect][s], counts.saturated, counts.clipped);
    }

    double at_target[kChains];
    for (int chain = 0; chain < kChains; ++chain) at_target[chain] = qrd_perf::crossing(curve.snrs, rates[chain], qrd_perf::kBerTarget);
    char text[200];
    if (curve.target) {
      const double loss = at_target[kExact] - at_target[kDouble];
      const bool pass = loss <= kLossLimit;
      std::snprintf(text, sizeof text, "%s BER loss against the double-precision estimator, %s: %.3f dB (%.3f against %.3f dB), "
                    "target at most %.1f dB", pass ? "PASS" : "FAIL", curve.name.c_str(), loss, at_target[kExact],
                    at_target[kDouble], kLossLimit);
      summary.push_back(text);
      report.figure("dmrs-ber-loss-" + curve.name, loss, "%.3f");
      if (!pass) report.miss(std::string("BER loss of ") + curve.name + (std::isnan(loss) ? ", no pair of points brackets 1e-3" : ""));
    }
    const double loss = at_target[kExact] - at_target[kPerfect];
    std::snprintf(text, sizeof text, "REPORTED BER loss against perfect knowledge, %s: %.2f dB (%.2f against %.2f dB)",
                  curve.name.c_str(), loss, at_target[kExact], at_target[kPerfect]);
    summary.push_back(text);
    report.figure("dmrs-ber-perfect-loss-" + curve.name, loss, "%.2f");
  }
  for (const std::string& line : summary) report.line("%s\n", line.c_str());
  return report.failed() ? 1 : 0;
}

}  // namespace dmrs_perf
