#include <cmath>
#include <stdexcept>

#include "qrd_perf.h"

namespace qrd_perf {

namespace {

constexpr double kNmseLimit = -40.0;

struct Config {
  Shape shape;
  int draw;  // configurations with the same draw share channels, symbols and noise
  bool mmse;
  const char* mode;
  bool required;
};

struct Sums {
  double r_error = 0;
  double r_power = 0;
  double z_error = 0;
  double z_power = 0;
  double clean_error = 0;  // z over vectors without a saturated entry
  double clean_power = 0;
  long contexts = 0;
  long vectors = 0;
  long disagree = 0;
  long saturated = 0;
  long deficient = 0;
  long clamped = 0;
  long clipped = 0;

  void add(const Sums& other) {
    r_error += other.r_error;
    r_power += other.r_power;
    z_error += other.z_error;
    z_power += other.z_power;
    clean_error += other.clean_error;
    clean_power += other.clean_power;
    contexts += other.contexts;
    vectors += other.vectors;
    disagree += other.disagree;
    saturated += other.saturated;
    deficient += other.deficient;
    clamped += other.clamped;
    clipped += other.clipped;
  }
};

// engine R' and z in input units against the double-precision QR with the engine's order
void compare(const Shape& shape, const Received& received, bool mmse, Sums* sums) {
  const int m = shape.antennas;
  const int n = shape.layers;
  const EngineRun run = run_engine(shape, received, mmse, true);
  const nks::ContextFields& fields = run.input.fields;
  const std::vector<int> order(run.input.order, run.input.order + n);
  const std::vector<Complex> h = channel_matrix(shape, received);
  const nks_qrd::DoubleResult exact = nks_qrd::double_qrd_ordered(m, n, h.data(), received.n0, mmse, order);
  const nks_qrd::DoubleResult sorted = nks_qrd::double_qrd(m, n, h.data(), received.n0, mmse, true);

  // one R LSB is 2^(e - bs) input units
  const double lsb = std::ldexp(1.0, run.trace.exponent - run.trace.block_shift);
  const double scale = unit_scale(shape.mod);
  for (int k = 0; k < n; ++k) {
    for (int l = k; l < n; ++l) {
      const int16_t re = fields.r[2 * k][2 * l];
      const int16_t im = static_cast<int16_t>(-fields.r[2 * k][2 * l + 1]);
      const bool mirrored = fields.r[2 * k + 1][2 * l + 1] == re && (l == k ? im == 0 : fields.r[2 * k + 1][2 * l] == im);
      if (!mirrored) throw std::runtime_error("engine packet R is not a complex expansion");
      const Complex engine = lsb * Complex(re, im);
      const Complex reference = exact.r[k][l] * scale;
      sums->r_error += std::norm(engine - reference);
      sums->r_power += std::norm(reference);
    }
  }

  for (size_t v = 0; v < received.y.size(); ++v) {
    const std::array<int16_t, 8>& z = run.input.z[v];
    for (int k = 0; k < n; ++k) {
      Complex reference(0, 0);
      for (int a = 0; a < m; ++a) {
        reference += std::conj(exact.q[k][a]) * Complex(received.y[v][a][0], received.y[v][a][1]);
      }
      const Complex engine = lsb * Complex(z[2 * k], z[2 * k + 1]);
      sums->z_error += std::norm(engine - reference);
      sums->z_power += std::norm(reference);
      if (!run.input.saturated[v]) {
        sums->clean_error += std::norm(engine - reference);
        sums->clean_power += std::norm(reference);
      }
    }
  }

  ++sums->contexts;
  sums->vectors += static_cast<long>(received.y.size());
  sums->disagree += sorted.order != order;
  sums->saturated += run.input.saturated_count();
  sums->deficient += run.trace.deficient_count;
  sums->clamped += run.trace.clamped;
  sums->clipped += received.clipped;
}

}  // namespace

int run_nmse(const Options& options) {
  const Shape small = {"4x4-16qam", 4, 4, 2};
  const Shape large = {"8x4-64qam", 8, 4, 3};
  const std::vector<Config> configs = {
      {small, 0, true, "mmse", true},
      {large, 1, true, "mmse", true},
      {large, 1, false, "zf", false},
  };
  const std::vector<double> snrs = {0, 10, 20, 30};
  const int block_contexts = options.quick ? 50 : 250;
  const int blocks = options.quick ? 10 : 80;

  Report report(options.out);
  if (!report.ok()) throw std::runtime_error("cannot write " + options.out);
  report.line("engine R' and z against double-precision MMSE-SQRD in the engine's order, sort on, "
              "%d contexts a point, %d vectors a context\n",
              block_contexts * blocks, kVectorsPerContext);

  const int tasks = static_cast<int>(configs.size()) * blocks;
  std::vector<std::vector<Sums>> results(tasks, std::vector<Sums>(snrs.size()));
  parallel_for(tasks, options.jobs, [&](int task) {
    const Config& config = configs[task / blocks];
    std::mt19937_64 rng = block_rng(1, config.draw, task % blocks);
    for (int c = 0; c < block_contexts; ++c) {
      const Channel channel = draw_channel(config.shape, kVectorsPerContext, rng);
      for (size_t s = 0; s < snrs.size(); ++s) {
        compare(config.shape, receive(config.shape, channel, snrs[s]), config.mmse, &results[task][s]);
      }
    }
  });

  for (size_t c = 0; c < configs.size(); ++c) {
    const Config& config = configs[c];
    for (size_t s = 0; s < snrs.size(); ++s) {
      Sums sums;
      for (int block = 0; block < blocks; ++block) sums.add(results[c * blocks + block][s]);
      const std::string point = config.shape.name + "-" + config.mode + "-" + snr_name(snrs[s]);
      report.line("point: %s contexts %ld vectors %ld z-saturated %ld rank-deficient %ld shift-clamped %ld "
                  "input-clipped %ld z-nmse-unsaturated %.2f\n",
                  point.c_str(), sums.contexts, sums.vectors, sums.saturated, sums.deficient, sums.clamped,
                  sums.clipped, decibels(sums.clean_error, sums.clean_power));
      const double r_db = decibels(sums.r_error, sums.r_power);
      const double z_db = decibels(sums.z_error, sums.z_power);
      if (config.required) {
        report.require("qrd-nmse-r-" + point, r_db, kNmseLimit);
        report.require("qrd-nmse-z-" + point, z_db, kNmseLimit);
      } else {
        report.figure("qrd-nmse-r-" + point, r_db);
        report.figure("qrd-nmse-z-" + point, z_db);
      }
      report.figure("qrd-order-disagreement-" + point, static_cast<double>(sums.disagree) / sums.contexts, "%.5f");
    }
  }
  return report.failed() ? 1 : 0;
}

}  // namespace qrd_perf
