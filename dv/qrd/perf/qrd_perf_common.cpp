#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdarg>
#include <exception>
#include <mutex>
#include <set>
#include <stdexcept>
#include <thread>

#include "qrd_perf.h"

namespace qrd_perf {

namespace {

// ALPHA_LO and ALPHA_HI after reset, unused with pruning off
const uint32_t kResetAlphas[2] = {0x535A6066, 0x4040464D};
constexpr uint8_t kTag = 1;
constexpr int64_t kOutMin = -32768;
constexpr int64_t kOutMax = 32767;

int16_t saturate(double value, long* clipped) {
  const long long rounded = std::llround(value);
  if (rounded < kOutMin || rounded > kOutMax) {
    ++*clipped;
    return static_cast<int16_t>(rounded < 0 ? kOutMin : kOutMax);
  }
  return static_cast<int16_t>(rounded);
}

// rnd() of the engine's specification applied to an exact value
double round_half_up(double value) { return std::floor(value + 0.5); }

int bit_length(uint64_t value) {
  int length = 0;
  for (; value != 0; value >>= 1) ++length;
  return length;
}

}  // namespace

// mapping

int nr_point(int mod, const int* bits) {
  int inner = 1;
  for (int i = mod - 1; i >= 1; --i) inner = (1 << (mod - i)) - (1 - 2 * bits[i]) * inner;
  return (1 - 2 * bits[0]) * inner;
}

uint32_t nr_label(int mod, int point) {
  for (uint32_t label = 0; label < (1u << mod); ++label) {
    int bits[4] = {0, 0, 0, 0};
    for (int i = 0; i < mod; ++i) bits[i] = (label >> (mod - 1 - i)) & 1;
    if (nr_point(mod, bits) == point) return label;
  }
  throw std::invalid_argument("point outside the constellation");
}

double unit_scale(int mod) { return 1.0 / std::sqrt(2.0 * ((1 << (2 * mod)) - 1) / 3.0); }

Complex map_symbol(int mod, uint32_t bits) {
  int real_bits[4] = {0, 0, 0, 0};
  int imag_bits[4] = {0, 0, 0, 0};
  for (int u = 0; u < mod; ++u) {
    real_bits[u] = (bits >> (2 * u)) & 1;
    imag_bits[u] = (bits >> (2 * u + 1)) & 1;
  }
  return unit_scale(mod) * Complex(nr_point(mod, real_bits), nr_point(mod, imag_bits));
}

bool check_mapping(std::string* error) {
  for (int mod = 1; mod <= 4; ++mod) {
    std::set<int> points;
    double power = 0.0;
    for (uint32_t bits = 0; bits < (1u << (2 * mod)); ++bits) power += std::norm(map_symbol(mod, bits));
    power /= 1 << (2 * mod);
    for (uint32_t label = 0; label < (1u << mod); ++label) {
      int bits[4] = {0, 0, 0, 0};
      for (int i = 0; i < mod; ++i) bits[i] = (label >> (mod - 1 - i)) & 1;
      const int point = nr_point(mod, bits);
      points.insert(point);
      if (nks::label(mod, point) != label) {
        *error = "NR label of point " + std::to_string(point) + " differs from the detector's";
        return false;
      }
    }
    if (static_cast<int>(points.size()) != (1 << mod) || *points.begin() != 1 - (1 << mod) ||
        *points.rbegin() != (1 << mod) - 1) {
      *error = "NR points are not the odd integers";
      return false;
    }
    if (std::fabs(power - 1.0) > 1e-12) {
      *error = "symbols do not have unit average power";
      return false;
    }
    if (std::fabs(nks_qrd::symbol_scale(mod) / 65536.0 - unit_scale(mod)) > 1e-4) {
      *error = "C(mod) of the engine differs from the unit-power scale";
      return false;
    }
  }
  return true;
}

// stimulus

std::mt19937_64 block_rng(uint64_t target, uint64_t config, uint64_t block) {
  std::seed_seq seeds{0x6e6b7371u,
                      static_cast<uint32_t>(target),
                      static_cast<uint32_t>(config),
                      static_cast<uint32_t>(block),
                      static_cast<uint32_t>(block >> 32)};
  return std::mt19937_64(seeds);
}

Channel draw_channel(const Shape& shape, int vectors, std::mt19937_64& rng) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Channel channel = {};
  for (int a = 0; a < shape.antennas; ++a) {
    for (int l = 0; l < shape.layers; ++l) {
      const double re = gauss(rng);
      channel.h[a][l] = Complex(re, gauss(rng));
    }
  }
  const uint32_t mask = (1u << (2 * shape.mod)) - 1;
  channel.draws.resize(vectors);
  for (Draw& draw : channel.draws) {
    draw = Draw{};
    for (int l = 0; l < shape.layers; ++l) {
      draw.bits[l] = static_cast<uint32_t>(rng()) & mask;
      draw.symbol[l] = map_symbol(shape.mod, draw.bits[l]);
    }
    for (int a = 0; a < shape.antennas; ++a) {
      const double re = gauss(rng);
      draw.noise[a] = Complex(re, gauss(rng));
    }
  }
  return channel;
}

double noise_variance(const Shape& shape, double snr_db) { return shape.layers * std::pow(10.0, -snr_db / 10.0); }

Received receive(const Shape& shape, const Channel& channel, double snr_db) {
  Received received = {};
  const double n0 = noise_variance(shape, snr_db);
  const double deviation = std::sqrt(n0);
  for (int a = 0; a < 8; ++a) {
    for (int l = 0; l < 4; ++l) {
      const bool used = a < shape.antennas && l < shape.layers;
      received.h[a][l][0] = used ? saturate(kInputScale * channel.h[a][l].real(), &received.clipped) : 0;
      received.h[a][l][1] = used ? saturate(kInputScale * channel.h[a][l].imag(), &received.clipped) : 0;
    }
  }
  const double code = std::llround(16.0 * n0 * kInputScale * kInputScale);
  if (code < 1 || code > 4294967295.0) throw std::out_of_range("N0 code outside 32 bits");
  received.n0_code = static_cast<uint32_t>(code);
  received.n0 = received.n0_code / 16.0;

  received.y.resize(channel.draws.size());
  for (size_t v = 0; v < channel.draws.size(); ++v) {
    const Draw& draw = channel.draws[v];
    Antennas& y = received.y[v];
    for (int a = 0; a < 8; ++a) y[a] = Entry{0, 0};
    for (int a = 0; a < shape.antennas; ++a) {
      Complex value = deviation * draw.noise[a];
      for (int l = 0; l < shape.layers; ++l) value += channel.h[a][l] * draw.symbol[l];
      y[a][0] = saturate(kInputScale * value.real(), &received.clipped);
      y[a][1] = saturate(kInputScale * value.imag(), &received.clipped);
    }
  }
  return received;
}

std::vector<Complex> channel_matrix(const Shape& shape, const Received& received) {
  std::vector<Complex> h(shape.antennas * shape.layers);
  for (int a = 0; a < shape.antennas; ++a) {
    for (int l = 0; l < shape.layers; ++l) h[a * shape.layers + l] = Complex(received.h[a][l][0], received.h[a][l][1]);
  }
  return h;
}

// the two preprocessing chains

EngineRun run_engine(const Shape& shape, const Received& received, bool mmse, bool sort) {
  const nks_qrd::Build build = nks_qrd::build_large();
  nks_qrd::ContextInput context = {};
  context.tag = kTag;
  context.layers = shape.layers;
  context.antennas = shape.antennas;
  context.k = kSurvivors;
  context.prune = 0;
  context.clip = kClip;
  for (int l = 0; l < 4; ++l) context.mods[l] = l < shape.layers ? shape.mod : 0;
  context.mmse = mmse;
  context.sort = sort;
  context.n0_code = received.n0_code;
  context.alphas = 0;
  for (int a = 0; a < 8; ++a) {
    for (int l = 0; l < 4; ++l) {
      context.h[a][l][0] = received.h[a][l][0];
      context.h[a][l][1] = received.h[a][l][1];
    }
  }

  EngineRun run;
  run.trace = nks_qrd::compute_context(build, context, kLlrFrac);
  if (run.trace.fault) throw std::runtime_error("the engine flagged a fault on a valid context");

  // context port
  std::vector<uint64_t> beats;
  for (const nks_qrd::CtxBeat& beat : run.trace.packet) beats.push_back(beat.data);
  const nks::Build detector = nks::Build::large();
  if (static_cast<int>(beats.size()) != detector.context_beats() || !run.trace.packet.back().last) {
    throw std::runtime_error("engine packet does not have the detector's length");
  }
  DetectorInput& input = run.input;
  input.fields = nks::decode_context(detector, beats);
  if (nks::header_fault(detector, input.fields)) throw std::runtime_error("engine packet has a detector header fault");

  // order port
  const uint16_t order = run.trace.order.data;
  if ((order & 0xFF) != kTag) throw std::runtime_error("order beat carries another tag");
  for (int p = 0; p < 4; ++p) input.order[p] = p < shape.layers ? (order >> (8 + 2 * p)) & 3 : 0;

  // vector port
  for (size_t v = 0; v < received.y.size(); ++v) {
    uint64_t data[4] = {0, 0, 0, 0};
    for (int a = 0; a < 8; ++a) {
      const uint64_t entry = static_cast<uint16_t>(received.y[v][a][0]) |
                             (static_cast<uint64_t>(static_cast<uint16_t>(received.y[v][a][1])) << 16);
      data[a / 2] |= entry << (32 * (a % 2));
    }
    bool saturated = false;
    const bool last = v + 1 == received.y.size();
    const nks_qrd::VecBeat beat = nks_qrd::compute_vector(build, run.trace, data, kTag, last, &saturated);
    input.saturated.push_back(saturated);
    std::array<int16_t, 8> z;
    for (int j = 0; j < 8; ++j) z[j] = nks_qrd::vector_entry(beat, j);
    input.z.push_back(z);
  }
  return run;
}

DetectorInput run_double(const Shape& shape, const Received& received, bool mmse, bool sort) {
  const int m = shape.antennas;
  const int n = shape.layers;
  const std::vector<Complex> h = channel_matrix(shape, received);
  const nks_qrd::DoubleResult exact = nks_qrd::double_qrd(m, n, h.data(), received.n0, mmse, sort);

  DetectorInput input = {};
  for (int p = 0; p < 4; ++p) input.order[p] = p < n ? exact.order[p] : 0;

  // R in symbol units and the row bound
  const double scale = unit_scale(shape.mod);
  const int levels = (1 << shape.mod) - 1;
  double bound = 0.0;
  for (int k = 0; k < n; ++k) {
    double row = 0.0;
    for (int l = k; l < n; ++l) {
      const Complex entry = exact.r[k][l] * scale;
      row += (std::fabs(entry.real()) + std::fabs(entry.imag())) * levels;
    }
    bound = std::max(bound, row);
  }

  // LSB exponent, the smallest that keeps the bound and its margin below 2^15 LSBs
  int lsb = -64;
  if (bound > 0) {
    lsb = static_cast<int>(std::floor(std::log2(1.125 * bound))) - 16;
    while (!(1.125 * bound < std::ldexp(1.0, 15 + lsb))) ++lsb;
  }
  const double step = std::ldexp(1.0, -lsb);

  nks::ContextFields& fields = input.fields;
  fields.tag = kTag;
  fields.layers = n;
  fields.k = kSurvivors;
  fields.prune = 0;
  for (int p = 0; p < 4; ++p) fields.mod[p] = p < n ? shape.mod : 0;
  fields.clip = kClip;
  for (int k = 0; k < n; ++k) {
    for (int l = k; l < n; ++l) {
      const Complex entry = exact.r[k][l] * scale;
      const double re = round_half_up(entry.real() * step);
      const double im = l == k ? 0.0 : round_half_up(entry.imag() * step);
      fields.r[2 * k][2 * l] = static_cast<int16_t>(re);
      fields.r[2 * k][2 * l + 1] = static_cast<int16_t>(-im);
      if (l > k) fields.r[2 * k + 1][2 * l] = static_cast<int16_t>(im);
      fields.r[2 * k + 1][2 * l + 1] = static_cast<int16_t>(re);
    }
  }

  // LLR scale from the exact reciprocal of N0, with the engine's exponent of the code
  const int noise_exp = (bit_length(received.n0_code) + 1) / 2;
  const double nvr = round_half_up(std::ldexp(1.0, 13 + 2 * noise_exp) / received.n0_code);
  fields.nvr = static_cast<uint16_t>(std::min(65535.0, nvr));
  fields.shift = std::min(63, std::max(0, 3 + 2 * noise_exp - 2 * lsb - kLlrFrac));
  if (nks::header_fault(nks::Build::large(), fields)) throw std::runtime_error("double packet has a header fault");

  for (const Antennas& y : received.y) {
    std::array<int16_t, 8> z = {};
    long saturated = 0;
    for (int k = 0; k < n; ++k) {
      Complex value(0, 0);
      for (int a = 0; a < m; ++a) value += std::conj(exact.q[k][a]) * Complex(y[a][0], y[a][1]);
      z[2 * k] = saturate(round_half_up(value.real() * step), &saturated);
      z[2 * k + 1] = saturate(round_half_up(value.imag() * step), &saturated);
    }
    input.saturated.push_back(saturated > 0);
    input.z.push_back(z);
  }
  return input;
}

long DetectorInput::saturated_count() const { return static_cast<long>(std::count(saturated.begin(), saturated.end(), true)); }

Detection detect(const DetectorInput& input, int vector) {
  const nks::ContextFields& fields = input.fields;
  const bool last = vector + 1 == static_cast<int>(input.z.size());
  const nks::OutBeat beat =
      nks::detect(nks::Build::large(), fields, input.z[vector].data(), fields.tag, last, kResetAlphas);
  if (beat.user & nks::tuser::kError) throw std::runtime_error("the detector returned an error beat");

  Detection detection = {};
  detection.fallback = (beat.user & nks::tuser::kFallback) != 0;
  for (int p = 0; p < fields.layers; ++p) {
    const int layer = input.order[p];
    const int bits = 2 * fields.mod[p];
    detection.hard[layer] = static_cast<uint32_t>(beat.user >> (8 * p)) & ((1u << bits) - 1);
    for (int t = 0; t < bits; ++t) detection.llr[layer][t] = beat.data.byte(8 * p + t);
  }
  return detection;
}

// running

void parallel_for(int count, int jobs, const std::function<void(int)>& task) {
  std::atomic<int> next(0);
  std::exception_ptr failure;
  std::mutex guard;
  auto worker = [&] {
    for (int index = next++; index < count; index = next++) {
      try {
        task(index);
      } catch (...) {
        std::lock_guard<std::mutex> lock(guard);
        if (!failure) failure = std::current_exception();
        next = count;
      }
    }
  };
  std::vector<std::thread> threads;
  const int workers = std::max(1, std::min(jobs, count));
  for (int w = 0; w < workers; ++w) threads.emplace_back(worker);
  for (std::thread& thread : threads) thread.join();
  if (failure) std::rethrow_exception(failure);
}

Report::Report(const std::string& path) : file_(std::fopen(path.c_str(), "w")) {}

Report::~Report() {
  if (file_) std::fclose(file_);
}

void Report::line(const char* format, ...) {
  va_list arguments;
  va_start(arguments, format);
  va_list copy;
  va_copy(copy, arguments);
  std::vprintf(format, arguments);
  std::fflush(stdout);
  if (file_) {
    std::vfprintf(file_, format, copy);
    std::fflush(file_);
  }
  va_end(copy);
  va_end(arguments);
}

void Report::figure(const std::string& name, double value, const char* format) {
  char text[64];
  std::snprintf(text, sizeof text, format, value);
  line("figure: %s %s\n", name.c_str(), text);
}

void Report::require(const std::string& name, double value, double limit, const char* format) {
  figure(name, value, format);
  if (!(value <= limit)) {
    char text[160];
    std::snprintf(text, sizeof text, "%s is %.3f against at most %.3f", name.c_str(), value, limit);
    miss(text);
  }
}

void Report::miss(const std::string& text) {
  line("missed: %s\n", text.c_str());
  failed_ = true;
}

std::string snr_name(double snr_db) {
  char text[32];
  std::snprintf(text, sizeof text, "%gdb", snr_db);
  return text;
}

double decibels(double error, double power) {
  if (!(power > 0)) return NAN;
  return error > 0 ? 10.0 * std::log10(error / power) : -INFINITY;
}

double crossing(const std::vector<double>& snr, const std::vector<double>& ber, double target) {
  for (size_t i = 0; i + 1 < snr.size(); ++i) {
    if (ber[i] >= target && ber[i + 1] < target) {
      if (!(ber[i + 1] > 0)) return NAN;
      const double low = std::log10(ber[i]);
      const double high = std::log10(ber[i + 1]);
      return snr[i] + (std::log10(target) - low) * (snr[i + 1] - snr[i]) / (high - low);
    }
  }
  return NAN;
}

}  // namespace qrd_perf
