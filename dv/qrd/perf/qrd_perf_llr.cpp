#include <algorithm>
#include <cmath>
#include <limits>
#include <stdexcept>

#include "qrd_perf.h"

namespace qrd_perf {

namespace {

enum Comparison { kMmse, kZf, kMmseRegularized, kRegularized, kMmseDouble, kZfDouble, kComparisons };
const char* const kComparisonNames[kComparisons] = {"mmse",           "zf",         "mmse-regularized",
                                                    "exact-regularized", "mmse-double", "zf-double"};

struct Sums {
  double error[kComparisons] = {};
  double power[kComparisons] = {};
  long kept = 0;
  long total = 0;
  long vectors = 0;
  long clipped = 0;

  void add(const Sums& other) {
    for (int c = 0; c < kComparisons; ++c) {
      error[c] += other.error[c];
      power[c] += other.power[c];
    }
    kept += other.kept;
    total += other.total;
    vectors += other.vectors;
    clipped += other.clipped;
  }
};

// max-log LLRs of |y - Hx|^2 and of |y - Hx|^2 + N0 |x|^2 over every hypothesis, four layers
// taken as two pairs, in nats, positive for bit 0
class Exhaustive {
 public:
  Exhaustive(const Shape& shape, const Received& received) : shape_(shape), n0_(received.n0) {
    if (shape.layers != 4) throw std::invalid_argument("the exhaustive search takes four layers");
    const int side = 1 << shape.mod;
    points_ = side * side;
    pairs_ = points_ * points_;
    for (int s = 0; s < points_; ++s) {
      const int real_point = 2 * (s % side) - side + 1;
      const int imag_point = 2 * (s / side) - side + 1;
      const uint32_t real_label = nr_label(shape.mod, real_point);
      const uint32_t imag_label = nr_label(shape.mod, imag_point);
      uint32_t bits = 0;
      for (int u = 0; u < shape.mod; ++u) {
        bits |= ((real_label >> (shape.mod - 1 - u)) & 1) << (2 * u);
        bits |= ((imag_label >> (shape.mod - 1 - u)) & 1) << (2 * u + 1);
      }
      const Complex symbol = unit_scale(shape.mod) * Complex(real_point, imag_point);
      if (std::abs(symbol - map_symbol(shape.mod, bits)) > 1e-12) throw std::logic_error("label table");
      labels_.push_back(bits);
      symbols_.push_back(symbol);
    }

    const int m = shape.antennas;
    for (int half = 0; half < 2; ++half) {
      re_[half].assign(pairs_ * m, 0.0);
      im_[half].assign(pairs_ * m, 0.0);
      energy_[half].assign(pairs_, 0.0);
      for (int pair = 0; pair < pairs_; ++pair) {
        const Complex first = symbols_[pair % points_];
        const Complex second = symbols_[pair / points_];
        energy_[half][pair] = std::norm(first) + std::norm(second);
        for (int a = 0; a < m; ++a) {
          const Complex value = Complex(received.h[a][2 * half][0], received.h[a][2 * half][1]) * first +
                                Complex(received.h[a][2 * half + 1][0], received.h[a][2 * half + 1][1]) * second;
          re_[half][pair * m + a] = value.real();
          im_[half][pair * m + a] = value.imag();
        }
      }
    }
  }

  void llrs(const Antennas& y, double channel[4][8], double regularized[4][8]) const {
    const int m = shape_.antennas;
    const double inf = std::numeric_limits<double>::infinity();
    std::vector<double> row_channel(pairs_, inf), column_channel(pairs_, inf);
    std::vector<double> row_regularized(pairs_, inf), column_regularized(pairs_, inf);
    std::vector<double> left_re(m), left_im(m);
    for (int i = 0; i < pairs_; ++i) {
      for (int a = 0; a < m; ++a) {
        left_re[a] = y[a][0] - re_[0][i * m + a];
        left_im[a] = y[a][1] - im_[0][i * m + a];
      }
      double best_channel = inf;
      double best_regularized = inf;
      for (int j = 0; j < pairs_; ++j) {
        const double* right_re = &re_[1][j * m];
        const double* right_im = &im_[1][j * m];
        double distance = 0.0;
        for (int a = 0; a < m; ++a) {
          const double dr = left_re[a] - right_re[a];
          const double di = left_im[a] - right_im[a];
          distance += dr * dr + di * di;
        }
        const double penalized = distance + n0_ * (energy_[0][i] + energy_[1][j]);
        best_channel = std::min(best_channel, distance);
        best_regularized = std::min(best_regularized, penalized);
        column_channel[j] = std::min(column_channel[j], distance);
        column_regularized[j] = std::min(column_regularized[j], penalized);
      }
      row_channel[i] = best_channel;
      row_regularized[i] = best_regularized;
    }
    bit_llrs(row_channel, column_channel, channel);
    bit_llrs(row_regularized, column_regularized, regularized);
  }

 private:
  void bit_llrs(const std::vector<double>& rows, const std::vector<double>& columns, double llr[4][8]) const {
    const double inf = std::numeric_limits<double>::infinity();
    std::vector<double> best(4 * points_, inf);
    for (int pair = 0; pair < pairs_; ++pair) {
      const int first = pair % points_;
      const int second = pair / points_;
      best[0 * points_ + first] = std::min(best[0 * points_ + first], rows[pair]);
      best[1 * points_ + second] = std::min(best[1 * points_ + second], rows[pair]);
      best[2 * points_ + first] = std::min(best[2 * points_ + first], columns[pair]);
      best[3 * points_ + second] = std::min(best[3 * points_ + second], columns[pair]);
    }
    for (int l = 0; l < 4; ++l) {
      for (int t = 0; t < 2 * shape_.mod; ++t) {
        double zero = inf;
        double one = inf;
        for (int s = 0; s < points_; ++s) {
          double& side = (labels_[s] >> t) & 1 ? one : zero;
          side = std::min(side, best[l * points_ + s]);
        }
        llr[l][t] = (one - zero) / n0_;
      }
    }
  }

  Shape shape_;
  double n0_;
  int points_;
  int pairs_;
  std::vector<uint32_t> labels_;
  std::vector<Complex> symbols_;
  std::vector<double> re_[2];
  std::vector<double> im_[2];
  std::vector<double> energy_[2];
};

void accumulate(Sums* sums, Comparison comparison, double value, double reference) {
  sums->error[comparison] += (value - reference) * (value - reference);
  sums->power[comparison] += reference * reference;
}

}  // namespace

int run_llr(const Options& options) {
  const Shape shape = {"4x4-16qam", 4, 4, 2};
  const std::vector<double> snrs = {10, 15, 20, 25};
  const int block_contexts = options.quick ? 5 : 25;
  const int blocks = options.quick ? 8 : 80;
  const double unit = std::ldexp(1.0, kLlrFrac);

  Report report(options.out);
  if (!report.ok()) throw std::runtime_error("cannot write " + options.out);
  report.line("chain LLRs against exact max-log LLRs, %s, K = %d, pruning off, sort on, LLR_FRAC %d, clip %d, "
              "%d contexts of %d vectors a point\n",
              shape.name.c_str(), kSurvivors, kLlrFrac, kClip, block_contexts * blocks, kVectorsPerContext);

  const int tasks = static_cast<int>(snrs.size()) * blocks;
  std::vector<Sums> results(tasks);
  parallel_for(tasks, options.jobs, [&](int task) {
    const double snr = snrs[task / blocks];
    std::mt19937_64 rng = block_rng(3, 0, task % blocks);
    Sums& sums = results[task];
    for (int c = 0; c < block_contexts; ++c) {
      const Channel channel = draw_channel(shape, kVectorsPerContext, rng);
      const Received received = receive(shape, channel, snr);
      sums.clipped += received.clipped;
      const EngineRun mmse = run_engine(shape, received, true, true);
      const EngineRun zf = run_engine(shape, received, false, true);
      const DetectorInput mmse_double = run_double(shape, received, true, true);
      const DetectorInput zf_double = run_double(shape, received, false, true);
      const Exhaustive exhaustive(shape, received);
      for (int v = 0; v < kVectorsPerContext; ++v) {
        double channel_llr[4][8];
        double regularized_llr[4][8];
        exhaustive.llrs(received.y[v], channel_llr, regularized_llr);
        const Detection with_mmse = detect(mmse.input, v);
        const Detection with_zf = detect(zf.input, v);
        const Detection with_mmse_double = detect(mmse_double, v);
        const Detection with_zf_double = detect(zf_double, v);
        for (int l = 0; l < shape.layers; ++l) {
          for (int t = 0; t < 2 * shape.mod; ++t) {
            const double exact = channel_llr[l][t];
            const double penalized = regularized_llr[l][t];
            const int mmse_code = with_mmse.llr[l][t];
            const int zf_code = with_zf.llr[l][t];
            const int mmse_double_code = with_mmse_double.llr[l][t];
            const int zf_double_code = with_zf_double.llr[l][t];
            // every comparison takes the same LLRs, so that the figures of a point add up
            const bool unclipped = std::abs(mmse_code) < kClip && std::abs(zf_code) < kClip &&
                                   std::abs(mmse_double_code) < kClip && std::abs(zf_double_code) < kClip &&
                                   std::fabs(exact) * unit < kClip && std::fabs(penalized) * unit < kClip;
            ++sums.total;
            if (!unclipped) continue;
            ++sums.kept;
            accumulate(&sums, kMmse, mmse_code / unit, exact);
            accumulate(&sums, kZf, zf_code / unit, exact);
            accumulate(&sums, kMmseRegularized, mmse_code / unit, penalized);
            accumulate(&sums, kRegularized, penalized, exact);
            accumulate(&sums, kMmseDouble, mmse_code / unit, mmse_double_code / unit);
            accumulate(&sums, kZfDouble, zf_code / unit, zf_double_code / unit);
          }
        }
        ++sums.vectors;
      }
    }
  });

  for (size_t s = 0; s < snrs.size(); ++s) {
    Sums sums;
    for (int block = 0; block < blocks; ++block) sums.add(results[s * blocks + block]);
    report.line("point: %s vectors %ld llrs %ld kept %ld input-clipped %ld\n", snr_name(snrs[s]).c_str(), sums.vectors,
                sums.total, sums.kept, sums.clipped);
    if (sums.kept == 0) report.miss("no unclipped LLR at " + snr_name(snrs[s]));
    for (int c = 0; c < kComparisons; ++c) {
      report.figure(std::string("qrd-llr-nmse-") + kComparisonNames[c] + "-" + snr_name(snrs[s]),
                    decibels(sums.error[c], sums.power[c]));
    }
  }
  return report.failed() ? 1 : 0;
}

}  // namespace qrd_perf
