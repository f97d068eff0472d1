#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"
#include "nks_qrd_model.h"

namespace qrd_perf {

using Complex = std::complex<double>;

// H and y are written in input units, kInputScale of them per unit amplitude
constexpr double kInputScale = 2048.0;
constexpr int kVectorsPerContext = 12;
constexpr int kSurvivors = 16;
constexpr int kClip = 127;
constexpr int kLlrFrac = 2;
constexpr double kBerTarget = 1e-3;

struct Shape {
  std::string name;
  int antennas;
  int layers;
  int mod;  // bits per real dimension
};

// one symbol vector and its unit noise, drawn once and reused at every SNR
struct Draw {
  uint32_t bits[4];  // bit t of channel layer l at position t
  Complex symbol[4];
  Complex noise[8];  // CN(0, 1)
};

struct Channel {
  Complex h[8][4];  // CN(0, 1)
  std::vector<Draw> draws;
};

using Entry = std::array<int16_t, 2>;  // {re, im}
using Antennas = std::array<Entry, 8>;

// one context at one SNR, as the engine's inputs carry it
struct Received {
  int16_t h[8][4][2];
  uint32_t n0_code;
  double n0;  // code / 16, input units squared
  std::vector<Antennas> y;
  long clipped;  // H and y parts held at the 16-bit limits
};

// what the detector's ports carry for one context and its vectors
struct DetectorInput {
  nks::ContextFields fields;
  int order[4];  // channel layer at each detector position
  std::vector<std::array<int16_t, 8>> z;
  std::vector<bool> saturated;  // by vector, an entry of z saturated
  long saturated_count() const;
};

struct EngineRun {
  nks_qrd::ContextTrace trace;
  DetectorInput input;
};

// hard bits and LLRs by channel layer
struct Detection {
  uint32_t hard[4];
  int8_t llr[4][8];
  bool fallback;
};

struct Options {
  int jobs = 1;
  bool quick = false;
  std::string out;
};

// NR mapping of one real dimension, bits c0 (first) to c(m-1), to its odd integer point
int nr_point(int mod, const int* bits);
// NR label of an odd integer point, first bit most significant
uint32_t nr_label(int mod, int point);
// unit-power scale of a modulation, 1 / sqrt(2 (4^mod - 1) / 3)
double unit_scale(int mod);
Complex map_symbol(int mod, uint32_t bits);
// checks the mapping against the detector's labels and the engine's C(mod)
bool check_mapping(std::string* error);

std::mt19937_64 block_rng(uint64_t target, uint64_t config, uint64_t block);
Channel draw_channel(const Shape& shape, int vectors, std::mt19937_64& rng);
double noise_variance(const Shape& shape, double snr_db);
Received receive(const Shape& shape, const Channel& channel, double snr_db);

EngineRun run_engine(const Shape& shape, const Received& received, bool mmse, bool sort);
DetectorInput run_double(const Shape& shape, const Received& received, bool mmse, bool sort);
Detection detect(const DetectorInput& input, int vector);

// integer H as the double-precision QR takes it, entry a * n + l
std::vector<Complex> channel_matrix(const Shape& shape, const Received& received);

void parallel_for(int count, int jobs, const std::function<void(int)>& task);

// writes to stdout and to the output file
class Report {
 public:
  explicit Report(const std::string& path);
  ~Report();
  bool ok() const { return file_ != nullptr; }
  void line(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void figure(const std::string& name, double value, const char* format = "%.2f");
  // a missed requirement is reported and makes the run fail
  void require(const std::string& name, double value, double limit, const char* format = "%.2f");
  void miss(const std::string& text);
  bool failed() const { return failed_; }

 private:
  FILE* file_;
  bool failed_ = false;
};

std::string snr_name(double snr_db);
double decibels(double error, double power);
// SNR at the BER target by linear interpolation of log BER between the two
// points that bracket it, NaN when no pair brackets it
double crossing(const std::vector<double>& snr, const std::vector<double>& ber, double target);

int run_nmse(const Options& options);
int run_ber(const Options& options);
int run_llr(const Options& options);

}  // namespace qrd_perf
