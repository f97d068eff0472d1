#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "nks_qrd_model.h"
#include "qrd_cases.h"

using namespace nks_qrd;
using Complex = std::complex<double>;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  }
}

std::string text(const char* format, double a = 0, double b = 0, double c = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, format, a, b, c);
  return buffer;
}

// detector packet, decoded from the detector's interface specification
struct Packet {
  int beats = 0;
  bool last_ok = false;
  uint8_t tag = 0;
  int layers = 0;
  int k = 0;
  int prune = 0;
  int mods[4] = {0, 0, 0, 0};
  uint32_t nvr = 0;
  int clip = 0;
  int shift = 0;
  uint64_t reserved = 0;
  uint64_t alphas = 0;
  int16_t r[8][8] = {};
};

Packet decode(const Build& build, const std::vector<CtxBeat>& beats) {
  Packet packet;
  packet.beats = static_cast<int>(beats.size());
  packet.last_ok = !beats.empty();
  for (size_t i = 0; i < beats.size(); ++i) packet.last_ok = packet.last_ok && beats[i].last == (i + 1 == beats.size());
  if (beats.size() < 2) return packet;
  const uint64_t head = beats[0].data;
  packet.tag = head & 0xFF;
  packet.layers = (head >> 8) & 0x7;
  packet.k = (head >> 12) & 0x1F;
  packet.prune = (head >> 17) & 0x3;
  for (int l = 0; l < 4; ++l) packet.mods[l] = (head >> (20 + 3 * l)) & 0x7;
  packet.nvr = (head >> 32) & 0xFFFF;
  packet.clip = (head >> 48) & 0xFF;
  packet.shift = (head >> 56) & 0x3F;
  packet.reserved = head & ((1ull << 11) | (1ull << 19) | (3ull << 62));
  packet.alphas = beats[1].data;
  const int levels = 2 * build.layers;
  int index = 0;
  for (int row = 0; row < levels; ++row) {
    for (int column = row; column < levels; ++column, ++index) {
      const size_t beat = 2 + index / 4;
      if (beat < beats.size()) packet.r[row][column] = static_cast<int16_t>(beats[beat].data >> (16 * (index % 4)));
    }
  }
  return packet;
}

std::vector<int> decode_order(uint16_t beat, int layers) {
  std::vector<int> order;
  for (int p = 0; p < layers; ++p) order.push_back((beat >> (8 + 2 * p)) & 3);
  return order;
}

void pack_y(const int16_t y[8][2], uint64_t data[4]) {
  for (int word = 0; word < 4; ++word) data[word] = 0;
  for (int a = 0; a < 8; ++a) {
    const uint64_t entry = static_cast<uint16_t>(y[a][0]) | (static_cast<uint64_t>(static_cast<uint16_t>(y[a][1])) << 16);
    data[a / 2] |= entry << (32 * (a % 2));
  }
}

void feed(Model& model, const std::vector<uint64_t>& beats) {
  for (size_t i = 0; i < beats.size(); ++i) model.channel_beat(beats[i], i + 1 == beats.size());
}

ContextInput blank_input(int tag, int layers, int antennas) {
  ContextInput input{};
  input.tag = tag;
  input.layers = layers;
  input.antennas = antennas;
  input.k = 4;
  input.prune = 0;
  input.clip = 100;
  for (int l = 0; l < 4; ++l) input.mods[l] = l < layers ? 2 : 0;
  input.mmse = true;
  input.sort = true;
  input.n0_code = 1600;
  input.alphas = 0x0102030405060708ull;
  return input;
}

// well-conditioned channel, distinct per tag
ContextInput plain_input(int tag, int layers, int antennas) {
  ContextInput input = blank_input(tag, layers, antennas);
  for (int a = 0; a < antennas; ++a) {
    for (int l = 0; l < layers; ++l) {
      input.h[a][l][0] = static_cast<int16_t>(a == l ? 6000 + 500 * l + 37 * tag : 300 * (a - l));
      input.h[a][l][1] = static_cast<int16_t>(a == l ? -200 : 100 * (a + l) - tag);
    }
  }
  return input;
}

std::vector<Complex> channel_of(const ContextInput& input) {
  std::vector<Complex> h(input.antennas * input.layers);
  for (int a = 0; a < input.antennas; ++a) {
    for (int l = 0; l < input.layers; ++l) h[a * input.layers + l] = Complex(input.h[a][l][0], input.h[a][l][1]);
  }
  return h;
}

struct Generated {
  ContextInput input;
  std::vector<std::vector<int16_t>> y;  // [vector][2a + part]
};

// Rayleigh context with symbols of unit average power and noise at the SNR
Generated rayleigh(std::mt19937_64& rng, int layers, int antennas, bool mmse, bool sort, double snr_db, double fill,
                   int vectors) {
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  std::uniform_int_distribution<int> mod_pick(1, 4);
  Generated generated;
  ContextInput& input = generated.input;
  input = blank_input(static_cast<int>(rng() & 0xFF), layers, antennas);
  input.mmse = mmse;
  input.sort = sort;
  for (int l = 0; l < layers; ++l) input.mods[l] = mod_pick(rng);

  std::vector<Complex> h(antennas * layers);
  for (Complex& entry : h) entry = Complex(normal(rng), normal(rng));
  const double n0 = std::pow(10.0, -snr_db / 10);
  std::vector<std::vector<Complex>> y(vectors, std::vector<Complex>(antennas));
  for (auto& row : y) {
    std::vector<Complex> x(layers);
    for (int l = 0; l < layers; ++l) {
      const int points = 1 << input.mods[l];
      std::uniform_int_distribution<int> index(0, points - 1);
      const double scale = 1.0 / std::sqrt(2.0 * (points * points - 1) / 3.0);
      x[l] = Complex(2 * index(rng) - points + 1, 2 * index(rng) - points + 1) * scale;
    }
    for (int a = 0; a < antennas; ++a) {
      Complex sum = Complex(normal(rng), normal(rng)) * std::sqrt(n0);
      for (int l = 0; l < layers; ++l) sum += h[a * layers + l] * x[l];
      row[a] = sum;
    }
  }
  double peak = 0;
  for (const Complex& entry : h) peak = std::max({peak, std::fabs(entry.real()), std::fabs(entry.imag())});
  for (const auto& row : y) {
    for (const Complex& entry : row) peak = std::max({peak, std::fabs(entry.real()), std::fabs(entry.imag())});
  }
  const double scale = fill * 32767 / peak;
  auto quantize = [](double value) { return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, std::nearbyint(value)))); };
  for (int a = 0; a < antennas; ++a) {
    for (int l = 0; l < layers; ++l) {
      input.h[a][l][0] = quantize(h[a * layers + l].real() * scale);
      input.h[a][l][1] = quantize(h[a * layers + l].imag() * scale);
    }
  }
  input.n0_code = static_cast<uint32_t>(std::min(4294967295.0, std::nearbyint(n0 * scale * scale * 16)));
  for (const auto& row : y) {
    std::vector<int16_t> parts;
    for (int a = 0; a < antennas; ++a) {
      parts.push_back(quantize(row[a].real() * scale));
      parts.push_back(quantize(row[a].imag() * scale));
    }
    generated.y.push_back(parts);
  }
  return generated;
}

int bit_length(uint64_t value) {
  int length = 0;
  for (; value != 0; value >>= 1) ++length;
  return length;
}

struct Widths {
  int64_t component = 0, q = 0, r = 0, diag = 0;
};

void widen(Widths& widths, const ContextTrace& trace) {
  auto columns = [&](const std::vector<Column>& cols) {
    for (const Column& column : cols) {
      for (const Cplx& entry : column) widths.component = std::max({widths.component, std::abs(entry[0]), std::abs(entry[1])});
    }
  };
  columns(trace.cols);
  for (const StepTrace& step : trace.steps) {
    columns(step.cols_after);
    for (const Cplx& entry : step.q) widths.q = std::max({widths.q, std::abs(entry[0]), std::abs(entry[1])});
    for (const Cplx& entry : step.r) widths.r = std::max({widths.r, std::abs(entry[0]), std::abs(entry[1])});
    widths.diag = std::max(widths.diag, step.diag);
  }
}

// inverse square root

void test_rsqrt() {
  check(rsqrt_seed(16) == 129071 && rsqrt_seed(63) == 65794, "rsqrt seed end points");

  std::mt19937_64 rng(11);
  long bad_mant = 0;
  long bad_y = 0;
  long bad_range = 0;
  double worst = 0;
  auto probe = [&](uint64_t x) {
    const Rsqrt result = rsqrt(x);
    const uint64_t operand = std::max<uint64_t>(x, 1);
    const int exponent = (bit_length(operand) + 1) / 2;
    const int shift = 18 - 2 * exponent;
    const uint64_t mant = shift >= 0 ? operand << shift : operand >> -shift;
    if (result.exp != exponent || result.mant != mant || mant < (1u << 16) || mant >= (1u << 18)) ++bad_mant;
    if (result.y < (1u << 16) || result.y > (1u << 17)) ++bad_range;
    const double ideal = 65536.0 * std::ldexp(1.0, exponent) / std::sqrt(static_cast<double>(operand));
    const double error = std::fabs(result.y - ideal);
    worst = std::max(worst, error);
    if (error > 2.0) ++bad_y;
  };
  for (uint64_t mant = 1u << 16; mant < (1u << 18); ++mant) {
    probe(mant);
    probe((mant << 2) | (rng() & 3));
    probe((mant << 22) | (rng() & ((1u << 22) - 1)));
  }
  for (uint64_t x = 0; x < 4; ++x) probe(x);
  for (int power = 0; power < 40; ++power) {
    const uint64_t x = uint64_t{1} << power;
    probe(x);
    probe(x + 1);
    if (x > 1) probe(x - 1);
  }
  probe((uint64_t{1} << 40) - 1);
  for (int i = 0; i < 100000; ++i) probe(rng() >> (24 + rng() % 40));
  check(bad_mant == 0, "rsqrt mantissa and exponent", text("%.0f inputs wrong", bad_mant));
  check(bad_range == 0, "rsqrt result from 2^16 to 2^17", text("%.0f inputs outside", bad_range));
  check(bad_y == 0, "rsqrt within 2 LSB of 2^16 2^E / sqrt(x)", text("%.0f inputs off, worst %.3f LSB", bad_y, worst));
  std::printf("rsqrt worst error %.3f LSB\n", worst);

  bool threw = false;
  try {
    rsqrt(uint64_t{1} << 40);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  check(threw, "rsqrt refuses 2^40");
}

// constants and rounding

void test_constants() {
  check(symbol_scale(1) == 46341 && symbol_scale(2) == 20724 && symbol_scale(3) == 10112 && symbol_scale(4) == 5026,
        "symbol scale constants");
  check(channel_beats(build_large()) == 19 && channel_beats(build_small()) == 7, "channel beats");
  check(context_beats(build_large()) == 11 && context_beats(build_small()) == 5, "context beats");
  check(round_shift(3, 1) == 2 && round_shift(-3, 1) == -1 && round_shift(-1, 1) == 0 && round_shift(1, 1) == 1 &&
            round_shift(-2, 2) == 0 && round_shift(-3, 2) == -1 && round_shift(-6, 2) == -1 && round_shift(5, 0) == 5 &&
            round_shift(-(int64_t{1} << 40) - 1, 20) == -(int64_t{1} << 20),
        "rnd halves towards plus infinity");
}

// channel packet layout

void test_channel_packet() {
  for (const Build& build : {build_large(), build_small()}) {
    ContextInput input = blank_input(0xA5, build.layers, build.antennas);
    input.k = 0x1B;
    input.prune = 2;
    input.clip = 0x7E;
    input.mods[0] = 1;
    input.mods[1] = 4;
    input.n0_code = 0xDEADBEEF;
    input.alphas = 0x1122334455667788ull;
    input.h[build.antennas - 1][build.layers - 1][0] = -2;
    input.h[build.antennas - 1][build.layers - 1][1] = 3;
    input.h[2][1][0] = 0x1234;
    input.h[2][1][1] = -0x1234;
    const std::vector<uint64_t> beats = channel_packet(build, input);
    const uint64_t head = beats[0];
    bool ok = beats.size() == static_cast<size_t>(channel_beats(build));
    ok = ok && (head & 0xFF) == 0xA5 && ((head >> 8) & 7) == static_cast<uint64_t>(build.layers);
    ok = ok && ((head >> 12) & 0x1F) == 0x1B && ((head >> 17) & 3) == 2 && ((head >> 20) & 7) == 1 &&
         ((head >> 23) & 7) == 4 && ((head >> 32) & 0xF) == static_cast<uint64_t>(build.antennas) &&
         ((head >> 36) & 1) == 1 && ((head >> 37) & 1) == 1 && ((head >> 48) & 0xFF) == 0x7E;
    ok = ok && beats[1] == 0xDEADBEEF && beats[2] == 0x1122334455667788ull;
    ok = ok && (beats.back() >> 32) == 0x0003FFFE;
    const int beat = 3 + (1 * build.antennas + 2) / 2;
    ok = ok && (beats[beat] & 0xFFFFFFFF) == 0xEDCC1234u;
    check(ok, "channel packet layout", build.layers == 4 ? "large" : "small");
  }
}

// packet properties of random well-formed contexts

void test_packet_properties() {
  std::mt19937_64 rng(21);
  int bad_format = 0;
  int bad_header = 0;
  int bad_triangle = 0;
  int bad_order = 0;
  int bad_bound = 0;
  int bad_scale = 0;
  int contexts = 0;
  Widths widths;
  for (const Build& build : {build_large(), build_small()}) {
    for (int trial = 0; trial < 1500; ++trial) {
      const int layers = 1 + static_cast<int>(rng() % build.layers);
      const bool mmse = rng() % 4 != 0;
      const int antennas = mmse ? 1 + static_cast<int>(rng() % build.antennas)
                                : layers + static_cast<int>(rng() % (build.antennas - layers + 1));
      const double snr = static_cast<double>(rng() % 41) - 5;
      const double fill = std::ldexp(1.0, -static_cast<int>(rng() % 12));
      Generated generated = rayleigh(rng, layers, antennas, mmse, rng() % 3 != 0, snr, fill, 1);
      ContextInput& input = generated.input;
      input.k = static_cast<int>(rng() % 32);
      input.prune = static_cast<int>(rng() % 4);
      input.clip = static_cast<int>(rng() % 256);
      input.alphas = rng();
      if (rng() % 8 == 0) input.n0_code = 0;
      const unsigned frac = static_cast<unsigned>(rng() % 16);
      const ContextTrace trace = compute_context(build, input, frac);
      const Packet packet = decode(build, trace.packet);
      ++contexts;
      widen(widths, trace);

      if (trace.fault || packet.beats != context_beats(build) || !packet.last_ok) {
        ++bad_format;
        continue;
      }
      const std::vector<int> order = decode_order(trace.order.data, layers);
      std::vector<int> sorted = order;
      std::sort(sorted.begin(), sorted.end());
      bool order_ok = (trace.order.data & 0xFF) == input.tag && (trace.order.data >> (8 + 2 * layers)) == 0;
      for (int p = 0; p < layers; ++p) order_ok = order_ok && sorted[p] == p && (input.sort || order[p] == p);
      if (!order_ok) ++bad_order;

      bool header_ok = packet.tag == input.tag && packet.layers == layers && packet.k == input.k &&
                       packet.prune == input.prune && packet.clip == input.clip && packet.reserved == 0 &&
                       packet.alphas == input.alphas;
      for (int p = 0; p < 4; ++p) header_ok = header_ok && packet.mods[p] == (p < layers ? input.mods[order[p]] : 0);
      if (input.n0_code == 0) header_ok = header_ok && packet.nvr == 65535 && packet.shift == 0;
      if (!header_ok) ++bad_header;

      // real R: 2x2 blocks, non-negative diagonal, nothing beyond the active layers
      bool triangle_ok = true;
      for (int k = 0; k < build.layers; ++k) {
        for (int l = k; l < build.layers; ++l) {
          const int16_t a = packet.r[2 * k][2 * l];
          const bool active = k < layers && l < layers;
          if (!active) {
            triangle_ok = triangle_ok && a == 0 && packet.r[2 * k][2 * l + 1] == 0 && packet.r[2 * k + 1][2 * l + 1] == 0 &&
                          (l == k || packet.r[2 * k + 1][2 * l] == 0);
          } else if (l == k) {
            triangle_ok = triangle_ok && a >= 0 && packet.r[2 * k][2 * k + 1] == 0 && packet.r[2 * k + 1][2 * k + 1] == a;
          } else {
            triangle_ok = triangle_ok && packet.r[2 * k + 1][2 * l + 1] == a &&
                          packet.r[2 * k][2 * l + 1] == -packet.r[2 * k + 1][2 * l];
          }
        }
      }
      if (!triangle_ok) ++bad_triangle;

      // the exponent is the smallest that keeps the row bounds in 16 bits with the margin
      double bound = 0;
      for (int k = 0; k < layers; ++k) {
        double row = 0;
        for (int l = k; l < layers; ++l) {
          row += (std::abs(packet.r[2 * k][2 * l]) + std::abs(packet.r[2 * k + 1][2 * l])) *
                 ((1 << packet.mods[l]) - 1);
        }
        bound = std::max(bound, row);
      }
      const double slack = 2 * layers * 15;
      if (bound * 9 / 8 >= 32768 + slack || (trace.exponent > 0 && bound * 9 / 8 < 16384 - slack)) ++bad_bound;

      // nvr / 2^shift is 64 squared R LSBs over N0, times 2^F
      if (input.n0_code > 0 && !trace.clamped) {
        const double want = std::ldexp(64.0, 2 * (trace.exponent - trace.block_shift) + static_cast<int>(frac)) /
                            (input.n0_code / 16.0);
        const double got = std::ldexp(static_cast<double>(packet.nvr), -packet.shift);
        if (std::fabs(got / want - 1) > 3e-4) ++bad_scale;
      }
    }
  }
  const double count = contexts;
  check(bad_format == 0, "packet length and TLAST", text("%.0f of %.0f", bad_format, count));
  check(bad_header == 0, "packet header fields", text("%.0f of %.0f", bad_header, count));
  check(bad_order == 0, "order beat", text("%.0f of %.0f", bad_order, count));
  check(bad_triangle == 0, "real R block structure", text("%.0f of %.0f", bad_triangle, count));
  check(bad_bound == 0, "output exponent is the smallest that fits", text("%.0f of %.0f", bad_bound, count));
  check(bad_scale == 0, "LLR scale gives nats times 2^F", text("%.0f of %.0f", bad_scale, count));
  std::printf("largest magnitudes: component %lld, q %lld, r %lld, diagonal %lld\n",
              static_cast<long long>(widths.component), static_cast<long long>(widths.q),
              static_cast<long long>(widths.r), static_cast<long long>(widths.diag));
  check(widths.component < (1 << 18), "working components stay below 2^18");
}

// double precision against its own definition

void test_double_qrd() {
  std::mt19937_64 rng(31);
  std::normal_distribution<double> normal(0.0, 1.0);
  double worst = 0;
  int bad_sort = 0;
  for (int trial = 0; trial < 200; ++trial) {
    const int n = 1 + trial % 4;
    const int m = n + static_cast<int>(rng() % (9 - n));
    const bool mmse = trial % 2 == 0;
    const double n0 = 0.1;
    std::vector<Complex> h(m * n);
    for (Complex& entry : h) entry = Complex(normal(rng), normal(rng));
    const DoubleResult result = double_qrd(m, n, h.data(), n0, mmse, true);
    // Q1 R equals H, and with mmse Q2 R equals sqrt(N0) I, column by position
    for (int l = 0; l < n; ++l) {
      const int layer = result.order[l];
      for (int a = 0; a < m; ++a) {
        Complex sum = 0;
        for (int k = 0; k <= l; ++k) sum += result.q[k][a] * result.r[k][l];
        worst = std::max(worst, std::abs(sum - h[a * n + layer]));
      }
    }
    // pivots are in ascending order of their remaining norm at each step
    const std::vector<int>& order = result.order;
    std::vector<bool> seen(n, false);
    for (int k = 0; k < n; ++k) {
      if (seen[order[k]]) ++bad_sort;
      seen[order[k]] = true;
    }
    for (int k = 0; k + 1 < n; ++k) {
      // the diagonal of the next position cannot have been smaller when it was a candidate
      double candidate = std::norm(result.r[k][k + 1]) + std::norm(result.r[k + 1][k + 1]);
      if (std::norm(result.r[k][k]) > candidate * (1 + 1e-9)) ++bad_sort;
    }
  }
  check(worst < 1e-9, "double QR reproduces H", text("worst %.3g", worst));
  check(bad_sort == 0, "double QR pivots by smallest norm", text("%.0f faults", bad_sort));
}

// bit-exact arithmetic against double precision with the same order

struct Nmse {
  double r_error = 0, r_power = 0, z_error = 0, z_power = 0;
  int contexts = 0, order_differs = 0, vectors = 0, saturated = 0;
  double r_db() const { return 10 * std::log10(r_error / r_power); }
  double z_db() const { return 10 * std::log10(z_error / z_power); }
};

void measure(std::mt19937_64& rng, const Build& build, int layers, int antennas, bool mmse, double snr, Nmse& figure) {
  Generated generated = rayleigh(rng, layers, antennas, mmse, true, snr, 0.5, 12);
  const ContextInput& input = generated.input;
  const ContextTrace trace = compute_context(build, input, 2);
  const Packet packet = decode(build, trace.packet);
  const std::vector<int> order = decode_order(trace.order.data, layers);
  const std::vector<Complex> h = channel_of(input);
  const double n0 = input.n0_code / 16.0;
  const DoubleResult sorted = double_qrd(antennas, layers, h.data(), n0, mmse, true);
  if (sorted.order != order) ++figure.order_differs;
  const DoubleResult exact = double_qrd_ordered(antennas, layers, h.data(), n0, mmse, order);
  ++figure.contexts;

  const double unit = std::ldexp(1.0, trace.exponent - trace.block_shift);
  for (int k = 0; k < layers; ++k) {
    for (int l = k; l < layers; ++l) {
      const double scale = symbol_scale(input.mods[order[l]]) / 65536.0;
      const Complex fixed(packet.r[2 * k][2 * l], packet.r[2 * k + 1][2 * l]);
      const Complex value = fixed * unit / scale;
      figure.r_error += std::norm(value - exact.r[k][l]);
      figure.r_power += std::norm(exact.r[k][l]);
    }
  }
  for (size_t v = 0; v < generated.y.size(); ++v) {
    int16_t y[8][2] = {};
    for (int a = 0; a < antennas; ++a) {
      y[a][0] = generated.y[v][2 * a];
      y[a][1] = generated.y[v][2 * a + 1];
    }
    uint64_t data[4];
    pack_y(y, data);
    bool saturated = false;
    const VecBeat beat = compute_vector(build, trace, data, 0, false, &saturated);
    ++figure.vectors;
    figure.saturated += saturated ? 1 : 0;
    for (int k = 0; k < layers; ++k) {
      Complex ideal = 0;
      for (int a = 0; a < antennas; ++a) ideal += std::conj(exact.q[k][a]) * Complex(y[a][0], y[a][1]);
      const Complex fixed(vector_entry(beat, 2 * k), vector_entry(beat, 2 * k + 1));
      figure.z_error += std::norm(fixed * unit - ideal);
      figure.z_power += std::norm(ideal);
    }
  }
}

void test_nmse() {
  std::mt19937_64 rng(41);
  struct Shape {
    Build build;
    int layers, antennas;
    const char* name;
  };
  const Shape shapes[] = {{build_large(), 4, 4, "4x4"}, {build_large(), 4, 8, "8x4"}, {build_small(), 2, 2, "2x2"},
                          {build_small(), 2, 4, "4x2"}};
  double worst_r = -1000;
  double worst_z = -1000;
  for (const Shape& shape : shapes) {
    for (int mode = 0; mode < 2; ++mode) {
      const bool mmse = mode == 0;
      for (double snr : {0.0, 10.0, 20.0, 30.0}) {
        Nmse figure;
        for (int trial = 0; trial < 200; ++trial) measure(rng, shape.build, shape.layers, shape.antennas, mmse, snr, figure);
        std::printf("nmse %s %s %2.0f dB: R %6.1f dB, z %6.1f dB, %4d of %d vectors saturated, order differs in %d of %d\n",
                    shape.name, mmse ? "mmse" : "zf  ", snr, figure.r_db(), figure.z_db(), figure.saturated, figure.vectors,
                    figure.order_differs, figure.contexts);
        const std::string where = std::string(shape.name) + (mmse ? " mmse " : " zf ") + text("%.0f dB", snr);
        worst_r = std::max(worst_r, figure.r_db());
        check(figure.r_db() <= -40, "R within -40 dB of double precision", where + text(": %.1f dB", figure.r_db()));
        // the target names z for the large build's shapes only
        if (shape.build.layers == 4) {
          worst_z = std::max(worst_z, figure.z_db());
          check(figure.z_db() <= -40, "z within -40 dB of double precision", where + text(": %.1f dB", figure.z_db()));
        }
      }
    }
  }
  std::printf("nmse worst: R %.1f dB, z %.1f dB (4x4 and 8x4)\n", worst_r, worst_z);
}

// hand-worked context

void test_worked_example() {
  const Build build = build_large();
  ContextInput input = blank_input(0x3C, 1, 1);
  input.mods[0] = 1;
  input.mmse = false;
  input.n0_code = 16;
  input.k = 5;
  input.prune = 1;
  input.clip = 90;
  input.h[0][0][0] = 8192;
  const ContextTrace trace = compute_context(build, input, 2);
  // bs 2, norm 2^30, r = 2^15, q = 2^16, R = rnd(2^15 46341, 16) = 23171, e 0
  // nvr = rnd(2^34, 19) = 32768, shift = 3 + 6 + 4 - 0 - 2 = 11
  const uint64_t head = 0x3C | (1ull << 8) | (5ull << 12) | (1ull << 17) | (1ull << 20) | (32768ull << 32) |
                        (90ull << 48) | (11ull << 56);
  std::vector<CtxBeat> want(11, CtxBeat{0, false});
  want[0].data = head;
  want[1].data = input.alphas;
  want[2].data = 23171;
  want[4].data = 23171;
  want[10].last = true;
  check(trace.packet.size() == want.size() && std::equal(want.begin(), want.end(), trace.packet.begin()),
        "worked example packet", trace.packet.empty() ? "" : to_string(trace.packet[0]));
  check(trace.order.data == 0x3C, "worked example order beat");
  int16_t y[8][2] = {{1000, -500}, {7, 7}};
  const VecBeat beat = compute_vector(build, trace, y, 9, true);
  check(vector_entry(beat, 0) == 4000 && vector_entry(beat, 1) == -2000 && beat.data[1] == 0 &&
            (beat.data[0] >> 32) == 0 && beat.tag == 9 && beat.last,
        "worked example vector", to_string(beat));
}

// directed arithmetic cases

void test_directed() {
  const Build build = build_large();

  // sorting puts the weakest layer first, and ties go to the lower layer
  ContextInput diagonal = blank_input(1, 4, 4);
  diagonal.mmse = false;
  const int16_t gains[4] = {1000, 3000, 500, 2000};
  for (int l = 0; l < 4; ++l) diagonal.h[l][l][0] = gains[l];
  ContextTrace trace = compute_context(build, diagonal, 2);
  check(decode_order(trace.order.data, 4) == std::vector<int>({2, 0, 3, 1}), "sort puts the weakest layer first");
  diagonal.sort = false;
  trace = compute_context(build, diagonal, 2);
  check(decode_order(trace.order.data, 4) == std::vector<int>({0, 1, 2, 3}), "sort off keeps channel order");
  for (int l = 0; l < 4; ++l) diagonal.h[l][l][0] = 1000;
  diagonal.h[3][3][0] = 0;
  diagonal.h[3][3][1] = -1000;
  diagonal.sort = true;
  trace = compute_context(build, diagonal, 2);
  check(decode_order(trace.order.data, 4) == std::vector<int>({0, 1, 2, 3}), "equal norms go to the lower layer");

  // repeated column with zero forcing is rank-deficient
  ContextInput twin = blank_input(2, 2, 2);
  twin.mmse = false;
  twin.h[0][0][0] = twin.h[0][1][0] = 5000;
  twin.h[1][0][1] = twin.h[1][1][1] = -3000;
  trace = compute_context(build, twin, 2);
  Packet packet = decode(build, trace.packet);
  int16_t y[8][2] = {{4000, 100}, {-300, 2000}};
  VecBeat beat = compute_vector(build, trace, y, 2, false);
  check(!trace.fault && trace.deficient_count == 1 && packet.r[2][2] == 0 && packet.r[2][3] == 0 && packet.r[0][0] > 0 &&
            vector_entry(beat, 2) == 0 && vector_entry(beat, 3) == 0,
        "repeated column gives one rank-deficient position");

  // a zero column with N0 = 0 is pivoted first and deficient
  ContextInput hole = plain_input(3, 3, 4);
  for (int a = 0; a < 4; ++a) hole.h[a][1][0] = hole.h[a][1][1] = 0;
  hole.n0_code = 0;
  trace = compute_context(build, hole, 2);
  packet = decode(build, trace.packet);
  check(decode_order(trace.order.data, 3)[0] == 1 && trace.deficient_count == 1 && packet.r[0][0] == 0 &&
            packet.r[0][2] == 0 && packet.r[1][4] == 0 && packet.nvr == 65535 && packet.shift == 0,
        "zero column with N0 = 0");

  // with MMSE and N0 > 0 nothing is deficient, even with H zero
  ContextInput empty = blank_input(4, 4, 2);
  empty.n0_code = 5;
  trace = compute_context(build, empty, 2);
  packet = decode(build, trace.packet);
  bool equal_diagonal = true;
  for (int k = 0; k < 4; ++k) equal_diagonal = equal_diagonal && packet.r[2 * k][2 * k] == packet.r[0][0] && packet.r[0][0] > 0;
  check(!trace.fault && trace.deficient_count == 0 && equal_diagonal, "zero H with MMSE gives sqrt(N0) diagonals");

  // with MMSE, an N0 too small for the block shift rounds d0 to zero
  ContextInput faint = blank_input(12, 2, 2);
  faint.n0_code = 1;
  faint.h[0][0][0] = -32768;
  trace = compute_context(build, faint, 2);
  check(trace.block_shift == 0 && trace.d0 == 0 && trace.deficient_count == 1 && !trace.fault,
        "MMSE with N0 > 0 can still be rank-deficient");

  // m < n with MMSE is allowed, without it a header fault
  ContextInput wide = plain_input(5, 4, 2);
  trace = compute_context(build, wide, 2);
  check(!trace.fault, "m < n with MMSE is well-formed");
  wide.mmse = false;
  trace = compute_context(build, wide, 2);
  check(trace.fault && trace.header_fault, "m < n without MMSE is a header fault");

  // extreme codes and very large N0 stay within 16 bits
  ContextInput extreme = plain_input(6, 4, 8);
  for (int a = 0; a < 8; ++a) {
    for (int l = 0; l < 4; ++l) {
      extreme.h[a][l][0] = (a + l) % 2 ? -32768 : 32767;
      extreme.h[a][l][1] = (a * l) % 3 ? -32768 : 32767;
    }
  }
  extreme.n0_code = 0xFFFFFFFFu;
  for (int l = 0; l < 4; ++l) extreme.mods[l] = 1 + l;
  trace = compute_context(build, extreme, 2);
  bool fits = !trace.fault;
  for (int j = 0; j < 8; ++j) {
    for (int c = j; c < 8; ++c) fits = fits && trace.real_r[j][c] >= -32768 && trace.real_r[j][c] <= 32767;
  }
  check(fits && trace.block_shift == 0, "extreme codes fit", text("bs %.0f", trace.block_shift));
  Widths widths;
  for (int variant = 0; variant < 64; ++variant) {
    ContextInput input = extreme;
    input.mmse = variant % 2 == 0;
    input.n0_code = variant % 4 < 2 ? 0xFFFFFFFFu : static_cast<uint32_t>(variant);
    for (int a = 0; a < 8; ++a) {
      for (int l = 0; l < 4; ++l) {
        const bool flip = ((variant >> 2) * 7 + a * 3 + l) % 5 < 2;
        input.h[a][l][0] = flip ? -32768 : 32767;
        input.h[a][l][1] = (variant >> 3) % 2 ? -32768 : (flip ? 32767 : -32768);
      }
    }
    widen(widths, compute_context(build, input, 2));
  }
  std::printf("largest magnitudes at the extreme codes: component %lld, q %lld, r %lld, diagonal %lld\n",
              static_cast<long long>(widths.component), static_cast<long long>(widths.q),
              static_cast<long long>(widths.r), static_cast<long long>(widths.diag));
  check(widths.component < (1 << 18), "working components stay below 2^18 at the extreme codes");
  ContextInput tiny = plain_input(7, 2, 2);
  tiny.n0_code = 0xFFFFFFFFu;
  for (int a = 0; a < 2; ++a) {
    for (int l = 0; l < 2; ++l) tiny.h[a][l][0] = tiny.h[a][l][1] = 3;
  }
  trace = compute_context(build, tiny, 2);
  check(trace.block_shift == 1 && trace.d0 > (1 << 14) && trace.d0 < (1 << 18), "very large N0 limits the block shift",
        text("bs %.0f d0 %.0f", trace.block_shift, static_cast<double>(trace.d0)));

  // LLR shift clamps at both ends
  ContextInput low = plain_input(8, 1, 1);
  low.mmse = false;
  low.h[0][0][0] = 1;
  low.h[0][0][1] = 0;
  low.mods[0] = 1;
  low.n0_code = 0xFFFFFFFFu;
  trace = compute_context(build, low, 0);
  packet = decode(build, trace.packet);
  check(trace.clamped && packet.shift == 63, "LLR shift above 63 is clamped", text("shift %.0f", packet.shift));
  ContextInput high = plain_input(9, 4, 8);
  for (int l = 0; l < 4; ++l) high.mods[l] = 4;
  high.h[0][0][0] = -32768;
  high.n0_code = 1;
  trace = compute_context(build, high, 15);
  packet = decode(build, trace.packet);
  check(trace.clamped && packet.shift == 0, "negative LLR shift is clamped", text("shift %.0f", packet.shift));
  high.n0_code = 1u << 20;
  trace = compute_context(build, high, 2);
  check(!trace.clamped, "ordinary LLR shift is not clamped");

  // every modulation on every position, z beyond range saturates
  ContextInput strong = plain_input(10, 1, 1);
  strong.mmse = false;
  strong.h[0][0][0] = 1000;
  strong.h[0][0][1] = 0;
  strong.mods[0] = 4;
  trace = compute_context(build, strong, 2);
  int16_t big[8][2] = {{32767, -32768}};
  bool saturated = false;
  uint64_t data[4];
  pack_y(big, data);
  beat = compute_vector(build, trace, data, 1, false, &saturated);
  check(saturated && vector_entry(beat, 0) == 32767 && vector_entry(beat, 1) == -32768, "z saturates");

  // the small build fills entries 0 to 3 only
  const Build small = build_small();
  trace = compute_context(small, plain_input(11, 2, 4), 2);
  int16_t full[8][2];
  for (int a = 0; a < 8; ++a) full[a][0] = full[a][1] = static_cast<int16_t>(3000 - 700 * a);
  beat = compute_vector(small, trace, full, 11, false);
  int16_t masked[8][2] = {};
  for (int a = 0; a < 4; ++a) masked[a][0] = masked[a][1] = full[a][0];
  const VecBeat reference = compute_vector(small, trace, masked, 11, false);
  check(beat.data[1] == 0 && beat == reference && trace.packet.size() == 5, "small build fills four entries and ignores a >= m");
}

// header faults

void test_faults() {
  const Build build = build_large();
  struct Fault {
    const char* name;
    void (*apply)(ContextInput&);
  };
  const Fault faults[] = {
      {"layers 0", [](ContextInput& input) { input.layers = 0; }},
      {"layers 5", [](ContextInput& input) { input.layers = 5; }},
      {"antennas 0", [](ContextInput& input) { input.antennas = 0; }},
      {"antennas 9", [](ContextInput& input) { input.antennas = 9; }},
      {"modulation 0", [](ContextInput& input) { input.mods[1] = 0; }},
      {"modulation 5", [](ContextInput& input) { input.mods[2] = 5; }},
      {"zero forcing with m < n", [](ContextInput& input) {
         input.mmse = false;
         input.antennas = 2;
       }},
  };
  for (const Fault& fault : faults) {
    ContextInput input = plain_input(0x77, 3, 4);
    fault.apply(input);
    const ContextTrace trace = compute_context(build, input, 2);
    bool zero = trace.packet.size() == 11 && trace.packet[0].data == 0x77 && trace.packet.back().last;
    for (size_t i = 1; i < trace.packet.size(); ++i) zero = zero && trace.packet[i].data == 0;
    int16_t y[8][2] = {{100, 100}};
    const VecBeat beat = compute_vector(build, trace, y, 0x77, true);
    check(trace.fault && trace.header_fault && zero && trace.order.data == 0x77 && beat.data[0] == 0 && beat.last,
          std::string("header fault: ") + fault.name);
  }
  ContextInput input = plain_input(0x78, 3, 4);
  input.mods[3] = 7;
  check(!compute_context(build, input, 2).fault, "inactive layer's modulation is ignored");
}

// ring, binding and counters

uint64_t zero_data[4] = {0, 0, 0, 0};

template <typename F>
bool throws_protocol(F action) {
  try {
    action();
  } catch (const ProtocolError&) {
    return true;
  }
  return false;
}

void test_binding() {
  const Build build = build_large();

  {
    Model model(build);
    feed(model, channel_packet(build, plain_input(1, 2, 2)));
    Binding first = model.rx_beat(zero_data, 1, false);
    model.rx_beat(zero_data, 1, false);
    Binding third = model.rx_beat(zero_data, 1, true);
    check(!first.unmatched && first.context == 0 && !third.unmatched && third.context == 0 && model.ctx.size() == 11 &&
              model.vec.size() == 3 && model.ord.size() == 1 && model.vec.back().last && model.err() == 0,
          "vectors bind to the open context");
    check(throws_protocol([&] { model.rx_beat(zero_data, 1, false); }), "no open slot refuses a vector");
  }

  {
    Model model(build);
    const std::vector<uint64_t> beats = channel_packet(build, plain_input(4, 2, 2));
    for (int i = 0; i < 2; ++i) model.channel_beat(beats[i], false);
    Binding early = model.rx_beat(zero_data, 4, true);
    const bool waiting = model.vec.empty() && model.ctx.empty();
    for (size_t i = 2; i < beats.size(); ++i) model.channel_beat(beats[i], i + 1 == beats.size());
    check(!early.unmatched && early.context == 0 && waiting && model.vec.size() == 1 && model.ctx.size() == 11,
          "a vector waits for its loading context");
  }

  {
    Model model(build);
    feed(model, channel_packet(build, plain_input(1, 2, 2)));
    feed(model, channel_packet(build, plain_input(2, 2, 2)));
    Binding younger = model.rx_beat(zero_data, 2, false);
    const uint32_t after_stale = model.err();
    uint64_t data[4] = {1, 2, 3, 4};
    Binding orphan = model.rx_beat(data, 1, true);
    const VecBeat& beat = model.vec.back();
    check(younger.context == 1 && younger.stale_closed && after_stale == kErrStale, "younger match closes stale slots");
    check(orphan.unmatched && model.err() == (kErrStale | kErrUnmatched) && beat.data[0] == 0 && beat.data[1] == 0 &&
              beat.tag == 1 && beat.last && beat.unmatched && model.zsat_count() == 0,
          "unmatched vector leaves as zero with its own tag and TLAST");
  }

  {
    Model model(build);
    feed(model, channel_packet(build, plain_input(1, 2, 2)));
    Binding same_cycle = model.rx_beat(zero_data, 2, false);
    const std::vector<uint64_t> beats = channel_packet(build, plain_input(2, 2, 2));
    model.channel_beat(beats[0], false);
    const bool kept = same_cycle.unmatched && model.vec.back().seen == 1;
    for (size_t i = 1; i < beats.size(); ++i) model.channel_beat(beats[i], i + 1 == beats.size());
    Binding next = model.rx_beat(zero_data, 2, false);
    check(kept && next.context == 1 && next.stale_closed && !next.unmatched,
          "a context accepted with an unmatched vector does not bind it");
  }

  {
    Model model(build);
    feed(model, channel_packet(build, plain_input(5, 2, 2)));
    feed(model, channel_packet(build, plain_input(5, 2, 2)));
    Binding closing = model.rx_beat(zero_data, 5, true);
    Binding next = model.rx_beat(zero_data, 5, false);
    check(closing.context == 0 && next.context == 1 && !next.stale_closed, "TLAST closes, and the next vector takes the next context");
  }

  {
    Model model(build);
    for (int tag = 0; tag < 8; ++tag) feed(model, channel_packet(build, plain_input(tag, 1, 1)));
    const std::vector<uint64_t> ninth = channel_packet(build, plain_input(8, 1, 1));
    const bool refused = throws_protocol([&] { model.channel_beat(ninth[0], false); });
    model.rx_beat(zero_data, 0, true);
    const bool accepted = !throws_protocol([&] { feed(model, ninth); });
    check(refused && accepted && model.contexts_seen() == 9, "eight open slots hold the next context");
  }

  {
    Model model(build);
    feed(model, channel_packet(build, plain_input(1, 2, 2)));
    feed(model, channel_packet(build, plain_input(1, 2, 2)));
    const std::vector<uint64_t> beats = channel_packet(build, plain_input(2, 2, 2));
    for (int i = 0; i < 5; ++i) model.channel_beat(beats[i], false);
    model.rx_beat(zero_data, 1, true);
    Binding pending = model.rx_beat(zero_data, 2, false);
    Binding orphan = model.rx_beat(zero_data, 9, false);
    const size_t before = model.vec.size();
    for (size_t i = 5; i < beats.size(); ++i) model.channel_beat(beats[i], i + 1 == beats.size());
    check(pending.context == 2 && pending.stale_closed && orphan.unmatched && before == 1 && model.vec.size() == 3 &&
              model.vec[1].tag == 2 && model.vec[2].tag == 9,
          "vector beats keep handshake order");
  }

  {
    Model model(build);
    std::vector<uint64_t> beats = channel_packet(build, plain_input(0x21, 2, 2));
    for (int i = 0; i < 5; ++i) model.channel_beat(beats[i], i == 4);
    const ContextTrace early = model.traces.back();
    uint64_t data[4] = {~0ull, ~0ull, ~0ull, ~0ull};
    model.rx_beat(data, 0x21, true);
    beats = channel_packet(build, plain_input(0x22, 2, 2));
    for (uint64_t beat : beats) model.channel_beat(beat, false);
    const bool complete = model.ctx.size() == 22 && model.traces.back().framing_fault;
    model.channel_beat(beats[0], false);
    model.channel_beat(beats[1], false);
    model.channel_beat(beats[2], true);
    const bool discarded = !model.discarding() && model.contexts_seen() == 2;
    feed(model, channel_packet(build, plain_input(0x23, 2, 2)));
    check(early.fault && early.framing_fault && model.vec.front().data[0] == 0 && model.vec.front().tag == 0x21 &&
              model.zsat_count() == 0,
          "early TLAST gives a faulty context");
    check(complete && discarded && model.contexts_seen() == 3 && model.traces.back().sequence == 2 &&
              !model.traces.back().fault && model.err() == kErrFraming,
          "missing TLAST discards up to the next TLAST");
    model.clear_err(kErrHeader);
    const bool kept = model.err() == kErrFraming;
    model.clear_err(kErrFraming);
    check(kept && model.err() == 0, "ERR is write-one-to-clear");
  }

  {
    Model model(build);
    ContextInput input = plain_input(3, 2, 2);
    input.layers = 0;
    const std::vector<uint64_t> beats = channel_packet(build, input);
    model.channel_beat(beats[0], false);
    const bool early = model.err() == kErrHeader;
    model.clear_err(kErrHeader);
    for (size_t i = 1; i < beats.size(); ++i) model.channel_beat(beats[i], i + 1 == beats.size());
    check(early && model.err() == 0 && model.ord.back().data == 3 && model.ctx.front().data == 3,
          "header fault sets ERR at beat 0 and leaves a zero packet");
  }

  {
    Model model(build);
    const std::vector<uint64_t> beats = channel_packet(build, plain_input(6, 2, 2));
    for (size_t i = 0; i + 1 < beats.size(); ++i) model.channel_beat(beats[i], false);
    model.set_llr_frac(5);
    model.channel_beat(beats.back(), true);
    model.set_llr_frac(9);
    const int first = model.traces.back().llr_frac;
    feed(model, beats);
    check(first == 5 && model.traces.back().llr_frac == 9, "LLR_FRAC is taken at the last channel beat");
    model.reset();
    check(model.ctx.empty() && model.vec.empty() && model.ord.empty() && model.err() == 0 && model.llr_frac() == 2 &&
              model.contexts_seen() == 0 && throws_protocol([&] { model.rx_beat(zero_data, 6, false); }),
          "reset discards everything");
  }

  {
    Model model(build);
    ContextInput input = blank_input(1, 4, 4);
    input.mmse = false;
    const std::vector<uint64_t> beats = channel_packet(build, input);
    for (int i = 0; i < 16400; ++i) {
      feed(model, beats);
      model.rx_beat(zero_data, 1, true);
      model.ctx.clear();
      model.vec.clear();
      model.ord.clear();
      model.traces.clear();
    }
    const bool saturated = model.rank_count() == 0xFFFF;
    model.clear_counters();
    check(saturated && model.rank_count() == 0, "RANK_COUNT saturates and clears");
  }

  {
    Model model(build);
    ContextInput input = plain_input(2, 1, 1);
    input.mmse = false;
    input.h[0][0][0] = 1000;
    input.h[0][0][1] = 0;
    feed(model, channel_packet(build, input));
    int16_t big[8][2] = {{32767, 0}};
    uint64_t data[4];
    pack_y(big, data);
    model.rx_beat(data, 2, false);
    model.rx_beat(zero_data, 2, true);
    check(model.zsat_count() == 1, "ZSAT_COUNT counts saturated vectors");
  }
}

// generated channel cases: detector metric units

void test_cases(const std::vector<std::string>& paths) {
  int total_vectors = 0;
  double total_ratio = 0;
  double total_samples = 0;
  for (const std::string& path : paths) {
    std::vector<Case> cases;
    try {
      cases = read_cases(path);
    } catch (const std::exception& error) {
      check(false, "case file reads", error.what());
      continue;
    }
    double sum = 0;
    double samples = 0;
    int skipped = 0;
    bool ok = !cases.empty();
    for (const Case& entry : cases) {
      const Build build = entry.build == "large" ? build_large() : build_small();
      const unsigned frac = 2;
      const ContextTrace trace = compute_context(build, entry.input, frac);
      ok = ok && !trace.fault && trace.deficient_count == 0 && entry.vectors.size() == 12 && entry.vectors.back().last;
      if (trace.fault || trace.clamped || entry.input.n0_code == 0) continue;
      const Packet packet = decode(build, trace.packet);
      const std::vector<int> order = decode_order(trace.order.data, entry.input.layers);
      const int levels = 2 * entry.input.layers;
      for (const CaseVector& vector : entry.vectors) {
        ++total_vectors;
        bool saturated = false;
        uint64_t data[4];
        pack_y(vector.y, data);
        const VecBeat beat = compute_vector(build, trace, data, 0, false, &saturated);
        if (saturated) {
          ++skipped;
          continue;
        }
        double metric = 0;
        for (int j = 0; j < levels; ++j) {
          double b = vector_entry(beat, j);
          for (int c = j; c < levels; ++c) b -= packet.r[j][c] * vector.symbols[order[c / 2]][c % 2];
          metric += b * b;
        }
        sum += metric / 64 * packet.nvr / std::ldexp(1.0, packet.shift) / std::ldexp(1.0, frac);
        samples += entry.input.layers;
      }
    }
    const double ratio = sum / samples;
    std::printf("cases %s: %zu contexts, metric per layer %.3f nat, %d saturated vectors skipped\n", path.c_str(),
                cases.size(), ratio, skipped);
    check(ok, "case file contexts are well-formed", path);
    check(ratio > 0.7 && ratio < 1.4, "detector metric of the noise is one nat a layer", path + text(" %.3f", ratio));
    total_ratio += sum;
    total_samples += samples;
  }
  if (!paths.empty()) {
    const double ratio = total_ratio / total_samples;
    std::printf("cases: %d vectors, metric per layer %.3f nat\n", total_vectors, ratio);
    check(ratio > 0.9 && ratio < 1.1, "detector metric of the noise over all cases", text("%.3f", ratio));
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> case_files;
  for (int i = 1; i < argc; ++i) {
    const std::string argument = argv[i];
    if (argument == "--cases" && i + 1 < argc) {
      case_files.push_back(argv[++i]);
    } else {
      std::printf("usage: %s [--cases FILE]...\n", argv[0]);
      return 2;
    }
  }
  try {
    test_rsqrt();
    test_constants();
    test_channel_packet();
    test_worked_example();
    test_packet_properties();
    test_double_qrd();
    test_nmse();
    test_directed();
    test_faults();
    test_binding();
    test_cases(case_files);
  } catch (const std::exception& error) {
    check(false, "selftest ran to the end", error.what());
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
