#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "nks_dmrs_model.h"
#include "qrd_perf.h"
#include "stimulus.h"

namespace dmrs_perf {

using Complex = std::complex<double>;
using qrd_perf::Options;
using qrd_perf::Report;
using qrd_perf::Shape;

// rms of a real part of a data element that carries every layer at unit power
constexpr double kLevel = 2048.0;
constexpr double kSpacing = 30e3;
constexpr int kCarriers = 12;

// DMRS configuration of a job
struct Layout {
  std::string name;
  bool type2;
  bool double_symbol;
  int cdm;
  std::vector<int> ports;  // by layer
};

// ports and CDM groups without data used for each type and duration, for 2 or 4 layers
Layout layout_for(bool type2, bool double_symbol, int layers);

enum class Fading { kBlock, kSelective };

struct Propagation {
  std::string name;
  Fading fading;
  double offset_ns;  // timing offset, selective channel only
};

// unit-power draws of one job, shared by every SNR point
struct JobDraw {
  int start = 0;
  int count = 0;
  int slot = 0;
  int symbol = 0;
  std::array<uint16_t, 3> nid{};
  std::array<int, 3> scid{};
  std::vector<std::vector<Complex>> response;  // [l * 8 + a][block * 12 + k]
  std::vector<Complex> dmrs_noise;             // [beat * 8 + a]
  std::vector<Complex> data_noise;             // [(block * 12 + k) * 8 + a]
  std::vector<std::array<uint32_t, 4>> bits;   // [block * 12 + k][l]
};

// what one job delivers at one SNR
struct JobSamples {
  nks_dmrs::JobSpec spec;
  std::vector<nks_dmrs::SampleBeat> samples;
  std::vector<qrd_perf::Antennas> data;  // [block * 12 + k]
  std::vector<std::array<Complex, 32>> mean_channel;  // per block, [l * 8 + a], sample units
  double n0 = 0.0;  // sample units squared
  long clipped = 0;  // sample and data parts held at the 16-bit limits
};

// SNR is E|h|^2 of one layer at one antenna over N0
double layer_power(int layers, double snr_db);

JobDraw draw_job(const Shape& shape, const Layout& layout, const Propagation& propagation, int count,
                 std::mt19937_64& rng);
JobSamples realize(const Shape& shape, const Layout& layout, const JobDraw& draw, double snr_db, bool smooth,
                   int n0_mode);

// estimator output of one job, one entry per block
struct Estimates {
  std::vector<nks_dmrs::Model::Estimate> blocks;
  std::vector<std::vector<uint64_t>> packets;  // channel beats per block
  uint64_t saturated = 0;
};
Estimates estimate(const nks_dmrs::Build& build, bool exact, const JobSamples& job);

// engine inputs of one block from a channel packet, from rounded estimates, or from perfect knowledge
qrd_perf::Received from_packet(const Shape& shape, const std::vector<uint64_t>& packet, const JobSamples& job,
                               int block);
qrd_perf::Received from_values(const Shape& shape, const std::vector<Complex>& h, double n0, const JobSamples& job,
                               int block);
qrd_perf::Received from_truth(const Shape& shape, const JobSamples& job, int block);

// exponential profile on a 10 ns grid with 100 ns rms delay spread
const std::vector<double>& delay_profile();
double profile_rms_ns();

int run_nmse(const Options& options);
int run_ber(const Options& options);

}  // namespace dmrs_perf
