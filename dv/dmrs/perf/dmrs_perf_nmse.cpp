#include <cmath>
#include <stdexcept>

#include "dmrs_perf.h"

namespace dmrs_perf {

namespace {

constexpr double kHLimit = -40.0;
constexpr double kN0Limit = -30.0;
constexpr double kBiasLimit = 0.2;

struct Size {
  Shape shape;
  nks_dmrs::Build build;
};

struct Condition {
  Size size;
  Layout layout;
};

struct Sums {
  double h_error = 0;
  double h_power = 0;
  double true_error = 0;  // exact H against the block's channel
  double true_power = 0;
  double n0_error = 0;
  double n0_power = 0;
  double n0_ratio = 0;  // exact N0 over the true one
  double level = 0;     // in dB, for the spread
  double level_square = 0;
  long blocks = 0;
  long zero_codes = 0;
  long saturated = 0;
  long clipped = 0;

  void add(const Sums& other) {
    h_error += other.h_error;
    h_power += other.h_power;
    true_error += other.true_error;
    true_power += other.true_power;
    n0_error += other.n0_error;
    n0_power += other.n0_power;
    n0_ratio += other.n0_ratio;
    level += other.level;
    level_square += other.level_square;
    blocks += other.blocks;
    zero_codes += other.zero_codes;
    saturated += other.saturated;
    clipped += other.clipped;
  }
};

void compare(const Condition& condition, const JobSamples& job, Sums* sums) {
  const Estimates exact = estimate(condition.size.build, true, job);
  const Estimates reference = estimate(condition.size.build, false, job);
  for (int b = 0; b < job.spec.count; ++b) {
    const nks_dmrs::Model::Estimate& fixed = exact.blocks[b];
    const nks_dmrs::Model::Estimate& ideal = reference.blocks[b];
    for (size_t i = 0; i < ideal.h.size(); ++i) {
      sums->h_error += std::norm(fixed.h[i] - ideal.h[i]);
      sums->h_power += std::norm(ideal.h[i]);
    }
    const int antennas = job.spec.antennas;
    for (int l = 0; l < job.spec.layers; ++l) {
      for (int a = 0; a < antennas; ++a) {
        const Complex truth = job.mean_channel[b][l * 8 + a];
        sums->true_error += std::norm(fixed.h[static_cast<size_t>(l) * antennas + a] - truth);
        sums->true_power += std::norm(truth);
      }
    }
    sums->n0_error += (fixed.n0 - ideal.n0) * (fixed.n0 - ideal.n0);
    sums->n0_power += ideal.n0 * ideal.n0;
    sums->n0_ratio += fixed.n0 / job.n0;
    if (fixed.n0 > 0) {
      const double level = 10.0 * std::log10(fixed.n0 / job.n0);
      sums->level += level;
      sums->level_square += level * level;
    } else {
      ++sums->zero_codes;
    }
    ++sums->blocks;
  }
  sums->saturated += static_cast<long>(exact.saturated);
  sums->clipped += job.clipped;
}

std::string describe(const Condition& condition, bool smooth, double snr) {
  char text[96];
  std::snprintf(text, sizeof text, "%dx%d %s %s %gdB", condition.size.shape.layers, condition.size.shape.antennas,
                condition.layout.name.c_str(), smooth ? "smooth-on" : "smooth-off", snr);
  return text;
}

}  // namespace

int run_nmse(const Options& options) {
  const std::vector<double> snrs = {0, 5, 10, 15, 20, 25, 30};
  const std::vector<Size> sizes = {{{"4x8", 8, 4, 2}, nks_dmrs::build_large()}, {{"2x4", 4, 2, 2}, nks_dmrs::build_small()}};
  std::vector<Condition> conditions;
  for (const Size& size : sizes) {
    for (int type2 = 0; type2 < 2; ++type2) {
      for (int double_symbol = 0; double_symbol < 2; ++double_symbol) {
        conditions.push_back({size, layout_for(type2, double_symbol, size.shape.layers)});
      }
    }
  }
  const Propagation flat = {"block", Fading::kBlock, 0.0};
  const int job_blocks = 100;
  const int task_jobs = options.quick ? 1 : 5;
  const int tasks_per_condition = options.quick ? 4 : 20;

  Report report(options.out);
  if (!report.ok()) throw std::runtime_error("cannot write " + options.out);
  report.line("estimator bit-exact model against its double-precision mode, channel constant over each block, "
              "%d blocks a point in jobs of %d\n",
              job_blocks * task_jobs * tasks_per_condition, job_blocks);

  // smoothing off uses the per-block N0, smoothing on the three-block window
  const int modes = 2;
  const int points = modes * static_cast<int>(snrs.size());
  const int tasks = static_cast<int>(conditions.size()) * tasks_per_condition;
  std::vector<std::vector<Sums>> results(tasks, std::vector<Sums>(points));
  qrd_perf::parallel_for(tasks, options.jobs, [&](int task) {
    const int index = task / tasks_per_condition;
    const Condition& condition = conditions[index];
    std::mt19937_64 rng = qrd_perf::block_rng(11, index, task % tasks_per_condition);
    for (int j = 0; j < task_jobs; ++j) {
      const JobDraw draw = draw_job(condition.size.shape, condition.layout, flat, job_blocks, rng);
      for (int mode = 0; mode < modes; ++mode) {
        for (size_t s = 0; s < snrs.size(); ++s) {
          const JobSamples job = realize(condition.size.shape, condition.layout, draw, snrs[s], mode == 1, mode);
          compare(condition, job, &results[task][mode * snrs.size() + s]);
        }
      }
    }
  });

  report.line("%-40s %7s %9s %9s %9s %10s %9s %6s %6s\n", "condition", "blocks", "h-nmse", "n0-nmse", "n0-mean",
              "n0-spread", "h-true", "h-sat", "clip");
  double worst_h = -INFINITY;
  double worst_n0 = -INFINITY;
  double worst_bias = 0.0;
  double spread_low = INFINITY;
  double spread_high = -INFINITY;
  std::string where_h;
  std::string where_n0;
  std::string where_bias;
  long saturated = 0;
  for (size_t c = 0; c < conditions.size(); ++c) {
    for (int mode = 0; mode < modes; ++mode) {
      for (size_t s = 0; s < snrs.size(); ++s) {
        Sums sums;
        for (int t = 0; t < tasks_per_condition; ++t) sums.add(results[c * tasks_per_condition + t][mode * snrs.size() + s]);
        const std::string name = describe(conditions[c], mode == 1, snrs[s]);
        const double h_db = qrd_perf::decibels(sums.h_error, sums.h_power);
        const double n0_db = qrd_perf::decibels(sums.n0_error, sums.n0_power);
        const double bias = 10.0 * std::log10(sums.n0_ratio / sums.blocks);
        const long measured = sums.blocks - sums.zero_codes;
        const double mean = sums.level / measured;
        const double spread = std::sqrt(std::max(0.0, sums.level_square / measured - mean * mean));
        report.line("%-40s %7ld %9.1f %9.1f %+9.3f %10.2f %9.2f %6ld %6ld\n", name.c_str(), sums.blocks, h_db, n0_db,
                    bias, spread, qrd_perf::decibels(sums.true_error, sums.true_power), sums.saturated, sums.clipped);
        if (sums.zero_codes > 0) report.line("note: %s has %ld blocks with a zero N0 code\n", name.c_str(), sums.zero_codes);
        if (!(h_db <= worst_h)) {
          worst_h = h_db;
          where_h = name;
        }
        if (!(n0_db <= worst_n0)) {
          worst_n0 = n0_db;
          where_n0 = name;
        }
        if (!(std::fabs(bias) <= std::fabs(worst_bias))) {
          worst_bias = bias;
          where_bias = name;
        }
        spread_low = std::min(spread_low, spread);
        spread_high = std::max(spread_high, spread);
        saturated += sums.saturated;
      }
    }
  }

  report.figure("dmrs-h-nmse-worst", worst_h, "%.1f");
  report.figure("dmrs-n0-nmse-worst", worst_n0, "%.1f");
  report.figure("dmrs-n0-mean-worst", worst_bias, "%+.3f");
  report.figure("dmrs-n0-spread-low", spread_low, "%.2f");
  report.figure("dmrs-n0-spread-high", spread_high, "%.2f");
  if (saturated > 0) report.line("note: %ld saturated H entries over the run\n", saturated);

  const bool h_pass = worst_h <= kHLimit;
  const bool n0_pass = worst_n0 <= kN0Limit;
  const bool bias_pass = std::fabs(worst_bias) <= kBiasLimit;
  report.line("%s H NMSE: worst %.1f dB at %s, target at most %.0f dB\n", h_pass ? "PASS" : "FAIL", worst_h,
              where_h.c_str(), kHLimit);
  report.line("%s N0 NMSE: worst %.1f dB at %s, target at most %.0f dB\n", n0_pass ? "PASS" : "FAIL", worst_n0,
              where_n0.c_str(), kN0Limit);
  report.line("%s mean N0: worst %+.3f dB at %s, target within %.1f dB\n", bias_pass ? "PASS" : "FAIL", worst_bias,
              where_bias.c_str(), kBiasLimit);
  report.line("REPORTED per-block N0 spread: %.2f to %.2f dB\n", spread_low, spread_high);
  if (!h_pass) report.miss("H NMSE");
  if (!n0_pass) report.miss("N0 NMSE");
  if (!bias_pass) report.miss("mean N0");
  return report.failed() ? 1 : 0;
}

}  // namespace dmrs_perf
