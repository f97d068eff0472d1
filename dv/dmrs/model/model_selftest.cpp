#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "gold_serial.h"
#include "nks_dmrs_model.h"

using namespace nks_dmrs;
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

std::string text(const char* format, double a = 0, double b = 0, double c = 0, double d = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, format, a, b, c, d);
  return buffer;
}

// job description and its five beats

struct Spec {
  uint8_t tag = 0x10;
  int layers = 1, antennas = 1;
  std::array<int, 4> ports{0, 1, 2, 3};
  bool type2 = false, double_symbol = false;
  int cdm = 1;
  bool smooth = false;
  int n0_mode = 0;
  int start = 0, count = 1, slot = 3, symbol = 2;
  std::array<int, 3> nid{100, 100, 100};
  std::array<int, 3> scid{0, 0, 0};
  std::array<int, 3> lambda{0, 0, 0};
  uint32_t own_n0 = 0;
  int k = 8, prune = 1, mods = 0x492;
  bool mmse = true, sort = false;
  int clip = 0x55;
  uint64_t alphas = 0x1122334455667788ull;
};

std::array<uint64_t, 5> words(const Spec& spec) {
  std::array<uint64_t, 5> w{};
  w[0] = uint64_t(spec.tag) | uint64_t(spec.layers & 7) << 8 | uint64_t(spec.k & 31) << 12 |
         uint64_t(spec.prune & 3) << 17 | uint64_t(spec.mods & 0xFFF) << 20 | uint64_t(spec.antennas & 15) << 32 |
         uint64_t(spec.mmse) << 36 | uint64_t(spec.sort) << 37 | uint64_t(spec.type2) << 40 |
         uint64_t(spec.double_symbol) << 41 | uint64_t(spec.cdm & 3) << 42 | uint64_t(spec.smooth) << 44 |
         uint64_t(spec.n0_mode & 3) << 45 | uint64_t(spec.clip & 0xFF) << 48;
  for (int l = 0; l < 4; ++l) w[1] |= uint64_t(spec.ports[l] & 15) << (4 * l);
  w[1] |= uint64_t(spec.start & 0xFFF) << 16 | uint64_t(spec.count & 0x1FF) << 32 | uint64_t(spec.slot & 0xFF) << 48 |
          uint64_t(spec.symbol & 15) << 56;
  for (int g = 0; g < 3; ++g) {
    w[2] |= uint64_t(spec.nid[g] & 0xFFFF) << (16 * g) | uint64_t(spec.scid[g] & 1) << (48 + g) |
            uint64_t(spec.lambda[g] & 1) << (52 + g);
  }
  w[3] = spec.own_n0;
  w[4] = spec.alphas;
  return w;
}

void send_job(Model& model, const Spec& spec) {
  const auto w = words(spec);
  for (int i = 0; i < 5; ++i) model.job_beat(Beat{w[i], i == 4});
}

// DMRS definitions, restated for the stimulus

int group_of(const Spec& spec, int port) { return spec.type2 ? (port % 6) / 2 : (port / 2) % 2; }
int wf(int port, int k_prime) { return k_prime == 1 && port % 2 == 1 ? -1 : 1; }
int wt(const Spec& spec, int port, int l_prime) { return l_prime == 1 && port >= (spec.type2 ? 6 : 4) ? -1 : 1; }
int elements(const Spec& spec) { return (spec.type2 ? 4 : 6) * (spec.double_symbol ? 2 : 1); }

bool group_used(const Spec& spec, int g) {
  for (int l = 0; l < spec.layers; ++l) {
    if (group_of(spec, spec.ports[l]) == g) return true;
  }
  return false;
}

// element j and group g of carrier t within a block, or g = -1
void element_of(const Spec& spec, int t, int& g, int& j) {
  if (spec.type2) {
    const int pair = t / 6;
    const int rem = t % 6;
    g = rem / 2;
    j = 2 * pair + rem % 2;
  } else {
    g = t % 2;
    j = t / 2;
  }
}

struct Sequences {
  // [g][symbol] bits c(2 * i0) onwards, i0 the first element of the allocation
  std::vector<uint8_t> bits[3][2];
};

Sequences sequences_of(const Spec& spec) {
  Sequences seq;
  const int per = spec.type2 ? 8 : 12;
  for (int g = 0; g < 3; ++g) {
    for (int s = 0; s < (spec.double_symbol ? 2 : 1); ++s) {
      const uint32_t init = c_init(spec.slot, spec.symbol + s, spec.nid[g], spec.scid[g], spec.lambda[g]);
      seq.bits[g][s] = gold_serial(init, uint64_t(per) * spec.start, size_t(per) * spec.count);
    }
  }
  return seq;
}

// r * sqrt(2) of element j, block b
Complex scaled_r(const Spec& spec, const Sequences& seq, int g, int s, int b, int j) {
  const int per = spec.type2 ? 8 : 12;
  const int i = per * b + 2 * j;
  return Complex(1 - 2 * seq.bits[g][s][i], 1 - 2 * seq.bits[g][s][i + 1]);
}

int16_t to_sample(double value) {
  const double rounded = std::nearbyint(value);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, rounded)));
}

using ChannelFn = std::function<Complex(int block, int layer, int antenna)>;

// y = beta * w_f * w_t * r * h + w, rounded to 16 bits; unused carriers and
// antennas at or above m get random values, which the block must ignore
std::vector<SampleBeat> samples(const Spec& spec, const ChannelFn& h, double noise, std::mt19937_64& rng) {
  const Sequences seq = sequences_of(spec);
  const double beta = std::sqrt(double(spec.cdm));
  std::normal_distribution<double> gauss(0.0, std::sqrt(noise / 2));
  std::uniform_int_distribution<int> junk(-32768, 32767);
  std::vector<SampleBeat> beats;
  for (int b = 0; b < spec.count; ++b) {
    for (int s = 0; s < (spec.double_symbol ? 2 : 1); ++s) {
      for (int t = 0; t < 12; ++t) {
        SampleBeat beat{};
        beat.tag = spec.tag;
        int g = 0;
        int j = 0;
        element_of(spec, t, g, j);
        for (int a = 0; a < 8; ++a) {
          if (a >= spec.antennas || !group_used(spec, g)) {
            beat.part[2 * a] = static_cast<int16_t>(junk(rng));
            beat.part[2 * a + 1] = static_cast<int16_t>(junk(rng));
            continue;
          }
          Complex y = 0;
          for (int l = 0; l < spec.layers; ++l) {
            const int p = spec.ports[l];
            if (group_of(spec, p) != g) continue;
            y += beta * double(wf(p, j % 2) * wt(spec, p, s)) * scaled_r(spec, seq, g, s, b, j) / std::sqrt(2.0) *
                 h(b, l, a);
          }
          if (noise > 0) y += Complex(gauss(rng), gauss(rng));
          beat.part[2 * a] = to_sample(y.real());
          beat.part[2 * a + 1] = to_sample(y.imag());
        }
        beats.push_back(beat);
      }
    }
  }
  beats.back().last = true;
  return beats;
}

void send(Model& model, const std::vector<SampleBeat>& beats) {
  for (const SampleBeat& beat : beats) model.sample_beat(beat);
}

// packet readers

std::vector<Beat> take(std::deque<Beat>& queue, int beats) {
  std::vector<Beat> packet;
  for (int i = 0; i < beats && !queue.empty(); ++i) {
    packet.push_back(queue.front());
    queue.pop_front();
  }
  return packet;
}

bool framed(const std::vector<Beat>& packet, int beats) {
  if (static_cast<int>(packet.size()) != beats) return false;
  for (int i = 0; i < beats; ++i) {
    if (packet[i].last != (i == beats - 1)) return false;
  }
  return true;
}

bool poisoned_packet(const std::vector<Beat>& packet, int beats, uint8_t tag) {
  if (!framed(packet, beats) || packet[0].data != tag) return false;
  for (int i = 1; i < beats; ++i) {
    if (packet[i].data != 0) return false;
  }
  return true;
}

struct Entry {
  int re, im;
};

Entry entry_of(const Build& build, const std::vector<Beat>& packet, int l, int a) {
  const int slot = l * build.antennas + a;
  const uint32_t word = static_cast<uint32_t>(packet[3 + slot / 2].data >> (32 * (slot % 2)));
  return Entry{static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16)};
}

struct Report {
  bool ok = false;
  uint8_t tag = 0;
  int layers = 0, blocks = 0, saturated = 0;
  bool header = false, framing = false, tag_fault = false;
  uint64_t other_bits = 0;
  uint64_t n0_sum = 0;
  std::vector<uint64_t> power;
};

Report read_report(Model& model) {
  const int beats = report_beats(model.build());
  const std::vector<Beat> packet = take(model.report, beats);
  Report report;
  report.ok = framed(packet, beats);
  if (!report.ok) return report;
  const uint64_t head = packet[0].data;
  report.tag = head & 0xFF;
  report.layers = (head >> 8) & 7;
  report.blocks = (head >> 16) & 0x1FF;
  report.saturated = (head >> 32) & 0xFFFF;
  report.header = (head >> 48) & 1;
  report.framing = (head >> 49) & 1;
  report.tag_fault = (head >> 50) & 1;
  report.other_bits = head & ~(0xFFull | 0x7ull << 8 | 0x1FFull << 16 | 0xFFFFull << 32 | 0x7ull << 48);
  report.n0_sum = packet[1].data;
  for (int l = 0; l < model.build().layers; ++l) report.power.push_back(packet[2 + l].data);
  return report;
}

// arithmetic of the specification, restated

int64_t rnd(__int128 value, int shift) {
  const __int128 sum = value + (static_cast<__int128>(1) << (shift - 1));
  const __int128 divisor = static_cast<__int128>(1) << shift;
  __int128 quotient = sum / divisor;
  if (sum % divisor != 0 && sum < 0) --quotient;
  return static_cast<int64_t>(quotient);
}

int64_t sat16(int64_t value) { return std::max<int64_t>(-32768, std::min<int64_t>(32767, value)); }

// the K table of the specification, [type][double][cdm - 1]
const uint32_t kTable[2][2][3] = {{{494303, 349525, 0}, {247152, 174763, 0}}, {{741455, 524288, 428079}, {370728, 262144, 214040}}};

uint32_t expected_code(uint64_t residual, int x, int nm) {
  const int64_t q = std::llround(4194304.0L / x);
  const int64_t u = std::llround(8388608.0L / nm);
  const int64_t scaled = rnd(static_cast<__int128>(residual) * q, 22);
  const int64_t code = rnd(static_cast<__int128>(scaled) * u, 20);
  return static_cast<uint32_t>(std::min<int64_t>(code, 0xFFFFFFFFll));
}

// Gold sequence

void test_gold() {
  std::mt19937_64 rng(11);
  int mismatches = 0;
  int runs = 0;
  auto compare = [&](uint32_t init, uint64_t first, size_t length) {
    ++runs;
    if (gold_sequence(init, first, length) != gold_serial(init, first, length)) {
      ++mismatches;
      if (mismatches <= 5) check(false, "gold sequence", text("c_init %.0f first %.0f", init, double(first)));
    }
  };

  const std::vector<int> starts = {0, 1, 2, 274, 1000, 2199, 2464, 2465, 2466, 2467, 2468, 2469, 2470, 2471, 2472, 2473};
  for (int start : starts) {
    for (int trial = 0; trial < 4; ++trial) {
      const uint32_t init = static_cast<uint32_t>(rng()) & 0x7FFFFFFF;
      compare(init, 12ull * start, 12 * std::min(275, 2474 - start));
      compare(init, 8ull * start, 8 * std::min(275, 2474 - start));
    }
  }
  compare(0, 0, 200);
  compare(1, 0, 200);
  compare(0x7FFFFFFF, 0, 200);
  for (int trial = 0; trial < 300; ++trial) {
    const uint32_t init = static_cast<uint32_t>(rng()) & 0x7FFFFFFF;
    compare(init, rng() % 30000, 1 + rng() % 64);
  }
  check(mismatches == 0, "gold sequence against the serial generator", text("%.0f of %.0f runs differ", mismatches, runs));

  int init_mismatches = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int slot = rng() % 160;
    const int symbol = rng() % 14;
    const int nid = rng() % 65536;
    const int scid = rng() % 2;
    const int lambda = rng() % 2;
    if (scrambling_init(slot, symbol, nid, scid, lambda) != c_init(slot, symbol, nid, scid, lambda)) ++init_mismatches;
  }
  check(init_mismatches == 0, "c_init against its formula", text("%.0f differ", init_mismatches));
  // 2^17 * 1 * 1 + 0 for slot 0, symbol 0, N_ID 0, n_SCID 0
  check(c_init(0, 0, 0, 0, 0) == 131072, "c_init of zero fields");
  check(c_init(0, 0, 0, 1, 1) == 262145, "c_init lambda and n_SCID terms");
}

// constants

void test_constants() {
  for (int type = 0; type < 2; ++type) {
    for (int dbl = 0; dbl < 2; ++dbl) {
      for (int cdm = 1; cdm <= (type ? 3 : 2); ++cdm) {
        const uint32_t k = h_scale(type == 1, dbl == 1, cdm);
        check(k == kTable[type][dbl][cdm - 1], "K against the table",
              text("type %.0f double %.0f cdm %.0f gives %.0f", type + 1, dbl, cdm, k));
      }
    }
  }
  int bad = 0;
  for (int x = 1; x <= 69; ++x) bad += inverse_dof(x) != uint32_t(std::llround(4194304.0L / x));
  for (int v = 4; v <= 96; ++v) bad += inverse_elements(v) != uint32_t(std::llround(8388608.0L / v));
  check(bad == 0, "Q and U against their formulas", text("%.0f differ", bad));
  check(inverse_dof(5) == 838861 && inverse_elements(6) == 1398101, "Q(5) and U(6)");
  check(round_shift(3, 1) == 2 && round_shift(-3, 1) == -1 && round_shift(-5, 2) == -1 && round_shift(-6, 2) == -1 &&
            round_shift(-7, 2) == -2,
        "rnd rounds halves up");
  check(channel_beats(build_large()) == 19 && channel_beats(build_small()) == 7 && report_beats(build_large()) == 6 &&
            report_beats(build_small()) == 4,
        "packet lengths per build");
  SampleBeat beat{};
  beat.part[0] = -2;
  beat.part[1] = 3;
  beat.part[15] = -1;
  const auto packed = pack(beat);
  check(packed[0] == 0x0003FFFE && packed[7] == 0xFFFF0000, "sample beat packing");
}

// one block, type 1, single symbol, one layer and one antenna. Samples are
// y_j = (s0 + j s1) v_j, so d_j = 2 v_j whatever the sequence. With
// v = 1010, 990, 1000, 1000, 1000, 1000: S = 12000, T = 48000,
// h = rnd(48000 * 494303, 24) = 1414, R = 24 * 6000200 - 12000^2 = 4800,
// D = 5, X = rnd(4800 * 838861, 22) = 960, code = rnd(960 * 1398101, 20) = 1280.
void test_worked_example() {
  Spec spec;
  spec.tag = 0x21;
  spec.start = 17;
  spec.nid = {517, 517, 517};
  const Sequences seq = sequences_of(spec);
  const int v[6] = {1010, 990, 1000, 1000, 1000, 1000};
  std::vector<SampleBeat> beats;
  for (int t = 0; t < 12; ++t) {
    SampleBeat beat{};
    beat.tag = spec.tag;
    if (t % 2 == 0) {
      const Complex r = scaled_r(spec, seq, 0, 0, 0, t / 2);
      beat.part[0] = static_cast<int16_t>(r.real() * v[t / 2]);
      beat.part[1] = static_cast<int16_t>(r.imag() * v[t / 2]);
    } else {
      beat.part[0] = 77;
      beat.part[1] = -99;
    }
    beat.part[2] = 1234;
    beats.push_back(beat);
  }
  beats.back().last = true;

  // reserved bits set, to be ignored
  auto w = words(spec);
  w[0] |= 1ull << 11 | 1ull << 19 | 3ull << 38 | 1ull << 47 | 0xFFull << 56;
  w[1] |= 0xFull << 28 | 0x7Full << 41 | 0xFull << 60;
  w[2] |= 1ull << 51 | 0x1FFull << 55;
  w[3] |= 0xFFFFFFFFull << 32;

  for (bool exact : {true, false}) {
    Model model(build_large(), exact);
    for (int i = 0; i < 5; ++i) model.job_beat(Beat{w[i], i == 4});
    send(model, beats);
    const std::vector<Beat> packet = take(model.channel, 19);
    check(framed(packet, 19), "worked example packet framing");
    if (packet.size() != 19) return;
    check(packet[0].data == ((w[0] & 0x00FF003FFFF7F700ull) | 0x21), "worked example beat 0",
          text("%.0f", double(packet[0].data)));
    check(packet[1].data == 1280, "worked example N0 code 1280", text("got %.0f", double(packet[1].data)));
    check(packet[2].data == spec.alphas, "worked example alphas carried");
    check(packet[3].data == 1414, "worked example h = 1414", text("got %.0f", double(packet[3].data)));
    bool rest_zero = true;
    for (int i = 4; i < 19; ++i) rest_zero = rest_zero && packet[i].data == 0;
    check(rest_zero, "worked example unused entries zero");

    const Report report = read_report(model);
    check(report.ok && report.tag == 0x21 && report.layers == 1 && report.blocks == 1 && report.saturated == 0 &&
              !report.header && !report.framing && !report.tag_fault && report.other_bits == 0,
          "worked example report beat 0");
    check(report.ok && report.n0_sum == 1280 && report.power[0] == 1414ull * 1414 && report.power[1] == 0,
          "worked example report sums");
    check(model.job_count == 1 && model.block_count == 1 && model.sat_count == 0 && model.err == 0,
          "worked example counters");
    check(model.estimates.size() == 1, "worked example one estimate");
    if (model.estimates.empty()) return;
    const auto& estimate = model.estimates.front();
    if (exact) {
      check(estimate.h.size() == 1 && estimate.h[0] == Complex(1414, 0) && estimate.n0 == 80.0,
            "worked example exact estimate");
    } else {
      const double h = 48000.0 / (4 * std::sqrt(2.0) * 6);
      check(estimate.h.size() == 1 && std::abs(estimate.h[0] - Complex(h, 0)) < 1e-9 &&
                std::abs(estimate.n0 - 4800.0 / 60.0) < 1e-12,
            "worked example double estimate", text("h %.6f n0 %.6f", estimate.h[0].real(), estimate.n0));
    }
  }
}

// noiseless jobs whose samples are exact integers: h(b, l, a) = sqrt(2) / beta * q
// with q integer gives S = 2N q, so the residual is zero and T follows from q.
struct Grid {
  std::vector<std::complex<int64_t>> q;  // [b][l][a]
  int layers, antennas;
  std::complex<int64_t> at(int b, int l, int a) const { return q[(size_t(b) * layers + l) * antennas + a]; }
};

Grid random_grid(const Spec& spec, std::mt19937_64& rng, int limit) {
  Grid grid{{}, spec.layers, spec.antennas};
  std::uniform_int_distribution<int> value(-limit, limit);
  for (int i = 0; i < spec.count * spec.layers * spec.antennas; ++i) grid.q.emplace_back(value(rng), value(rng));
  return grid;
}

std::vector<SampleBeat> grid_samples(const Spec& spec, const Grid& grid, std::mt19937_64& rng) {
  const double factor = std::sqrt(2.0) / std::sqrt(double(spec.cdm));
  return samples(
      spec,
      [&](int b, int l, int a) {
        const auto q = grid.at(b, l, a);
        return Complex(double(q.real()), double(q.imag())) * factor;
      },
      0.0, rng);
}

// expected T of block b when blocks 0 .. complete - 1 are the complete ones
std::complex<int64_t> expected_t(const Spec& spec, const Grid& grid, int complete, int b, int l, int a) {
  const int64_t two_n = 2 * elements(spec);
  auto s = [&](int block) { return grid.at(block, l, a) * two_n; };
  if (!spec.smooth || complete == 1) return s(b) * int64_t{4};
  if (b == 0) return s(b) * int64_t{3} + s(b + 1);
  if (b == complete - 1) return s(b) * int64_t{3} + s(b - 1);
  return s(b - 1) + s(b) * int64_t{2} + s(b + 1);
}

// checks the good packets of a noiseless job against the grid, then the
// poisoned ones and the report
void check_grid_job(const std::string& name, Model& model, const Spec& spec, const Grid& grid, int complete,
                    bool framing, bool tag_fault) {
  const Build build = model.build();
  const int beats = channel_beats(build);
  const uint32_t k = kTable[spec.type2][spec.double_symbol][spec.cdm - 1];
  int bad_h = 0;
  int bad_frame = 0;
  int bad_n0 = 0;
  int saturated = 0;
  std::vector<uint64_t> power(build.layers, 0);
  uint64_t n0_sum = 0;
  for (int b = 0; b < spec.count; ++b) {
    const std::vector<Beat> packet = take(model.channel, beats);
    const uint8_t tag = static_cast<uint8_t>(spec.tag + b);
    if (b >= complete) {
      if (!poisoned_packet(packet, beats, tag)) ++bad_frame;
      continue;
    }
    if (!framed(packet, beats) || (packet[0].data & 0xFF) != tag) {
      ++bad_frame;
      continue;
    }
    const uint32_t code = spec.n0_mode == 2 ? spec.own_n0 : 0;
    if (packet[1].data != code) ++bad_n0;
    n0_sum += code;
    for (int l = 0; l < build.layers; ++l) {
      for (int a = 0; a < build.antennas; ++a) {
        const Entry entry = entry_of(build, packet, l, a);
        if (l >= spec.layers || a >= spec.antennas) {
          if (entry.re != 0 || entry.im != 0) ++bad_h;
          continue;
        }
        const auto t = expected_t(spec, grid, complete, b, l, a);
        const int64_t re = rnd(static_cast<__int128>(t.real()) * k, 24);
        const int64_t im = rnd(static_cast<__int128>(t.imag()) * k, 24);
        if (sat16(re) != re || sat16(im) != im) ++saturated;
        if (entry.re != sat16(re) || entry.im != sat16(im)) ++bad_h;
        power[l] += uint64_t(int64_t(entry.re) * entry.re + int64_t(entry.im) * entry.im);
      }
    }
  }
  check(bad_frame == 0, name + ": packet framing and poisoned packets", text("%.0f bad", bad_frame));
  check(bad_h == 0, name + ": h entries", text("%.0f bad", bad_h));
  check(bad_n0 == 0, name + ": N0 codes", text("%.0f bad", bad_n0));

  const Report report = read_report(model);
  bool sums = report.ok && report.n0_sum == n0_sum;
  for (int l = 0; report.ok && l < build.layers; ++l) sums = sums && report.power[l] == power[l];
  check(report.ok && report.tag == spec.tag && report.layers == spec.layers && report.blocks == complete &&
            report.saturated == saturated && !report.header && report.framing == framing &&
            report.tag_fault == tag_fault && report.other_bits == 0,
        name + ": report beat 0",
        text("blocks %.0f framing %.0f tag %.0f saturated %.0f", report.blocks, report.framing, report.tag_fault,
             report.saturated));
  check(sums, name + ": report sums");
}

Spec random_spec(std::mt19937_64& rng, const Build& build) {
  Spec spec;
  spec.type2 = rng() % 2;
  spec.double_symbol = rng() % 2;
  spec.cdm = 1 + rng() % (spec.type2 ? 3 : 2);
  const int port_limit = spec.type2 ? 12 : 8;
  std::vector<int> legal;
  for (int p = 0; p < port_limit; ++p) {
    if (group_of(spec, p) >= spec.cdm) continue;
    if (!spec.double_symbol && wt(spec, p, 1) < 0) continue;
    legal.push_back(p);
  }
  std::shuffle(legal.begin(), legal.end(), rng);
  spec.layers = 1 + rng() % std::min<int>(build.layers, legal.size());
  for (int l = 0; l < 4; ++l) spec.ports[l] = l < spec.layers ? legal[l] : int(rng() % 16);
  spec.antennas = 1 + rng() % build.antennas;
  spec.tag = rng() % 256;
  spec.count = 1 + rng() % 6;
  spec.start = rng() % (2474 - spec.count + 1);
  spec.slot = rng() % 160;
  spec.symbol = rng() % (spec.double_symbol ? 13 : 14);
  for (int g = 0; g < 3; ++g) {
    spec.nid[g] = rng() % 65536;
    spec.scid[g] = rng() % 2;
    spec.lambda[g] = rng() % 2;
  }
  spec.smooth = rng() % 2;
  spec.n0_mode = rng() % 3;
  spec.own_n0 = static_cast<uint32_t>(rng());
  spec.k = rng() % 32;
  spec.prune = rng() % 4;
  spec.mods = rng() % 4096;
  spec.mmse = rng() % 2;
  spec.sort = rng() % 2;
  spec.clip = rng() % 256;
  spec.alphas = rng();
  return spec;
}

void test_orthogonality() {
  std::mt19937_64 rng(23);
  for (const Build& build : {build_large(), build_small()}) {
    for (int trial = 0; trial < 60; ++trial) {
      Spec spec = random_spec(rng, build);
      const Grid grid = random_grid(spec, rng, 4000);
      Model model(build);
      send_job(model, spec);
      send(model, grid_samples(spec, grid, rng));
      const std::string name = text("noiseless job %.0f (type %.0f, double %.0f, layers %.0f)", trial,
                                    spec.type2 + 1, spec.double_symbol, spec.layers);
      check(model.channel.size() == size_t(channel_beats(build)) * spec.count, name + ": packet count");
      // residual zero gives code zero in modes 0 and 1
      check_grid_job(name, model, spec, grid, spec.count, false, false);
      check(model.err == 0 && model.channel.empty() && model.report.empty(), name + ": nothing else");

      // the rounded h is the channel rounded, and in double precision the
      // residual is exactly zero and h is the channel
      if (!spec.smooth) {
        Model exact(build, true);
        Model plain(build, false);
        send_job(exact, spec);
        send_job(plain, spec);
        std::mt19937_64 copy(trial);
        const std::vector<SampleBeat> beats = grid_samples(spec, grid, copy);
        send(exact, beats);
        send(plain, beats);
        const double factor = std::sqrt(2.0) / std::sqrt(double(spec.cdm));
        int far = 0;
        int inexact = 0;
        for (int b = 0; b < spec.count; ++b) {
          for (int l = 0; l < spec.layers; ++l) {
            for (int a = 0; a < spec.antennas; ++a) {
              const auto q = grid.at(b, l, a);
              const Complex truth = Complex(double(q.real()), double(q.imag())) * factor;
              const size_t index = size_t(l) * spec.antennas + a;
              const Complex rounded = exact.estimates[b].h[index];
              if (std::abs(rounded.real() - truth.real()) > 0.55 || std::abs(rounded.imag() - truth.imag()) > 0.55) ++far;
              if (std::abs(plain.estimates[b].h[index] - truth) > 1e-9 * (1 + std::abs(truth))) ++inexact;
            }
          }
          if (spec.n0_mode != 2 && (exact.estimates[b].n0 != 0.0 || plain.estimates[b].n0 != 0.0)) ++inexact;
        }
        check(far == 0, name + ": h is the channel rounded", text("%.0f entries off", far));
        check(inexact == 0, name + ": zero residual and exact h in double precision", text("%.0f off", inexact));
      }
    }
  }
}

// filter edges, with the complete blocks limited by faults
void test_filter_edges() {
  std::mt19937_64 rng(31);
  for (int count : {1, 2, 3, 5}) {
    Spec spec;
    spec.tag = 0x40;
    spec.layers = 2;
    spec.antennas = 3;
    spec.ports = {0, 3, 1, 2};
    spec.cdm = 2;
    spec.smooth = true;
    spec.count = count;
    spec.start = 2474 - count;
    const Grid grid = random_grid(spec, rng, 3000);
    Model model(build_large());
    send_job(model, spec);
    send(model, grid_samples(spec, grid, rng));
    check_grid_job(text("filter over %.0f blocks", count), model, spec, grid, count, false, false);
  }

  // early TLAST inside block 3 of 5: block 2 is the last
  for (int complete : {0, 1, 2, 3}) {
    Spec spec;
    spec.tag = 0x50;
    spec.layers = 1;
    spec.antennas = 2;
    spec.smooth = true;
    spec.count = 5;
    spec.type2 = true;
    spec.cdm = 3;
    spec.ports = {4, 0, 0, 0};
    const Grid grid = random_grid(spec, rng, 3000);
    std::vector<SampleBeat> beats = grid_samples(spec, grid, rng);
    beats.resize(size_t(complete) * 12 + 5);
    beats.back().last = true;
    Model model(build_large());
    send_job(model, spec);
    send(model, beats);
    check_grid_job(text("filter with early TLAST after %.0f blocks", complete), model, spec, grid, complete, true,
                   false);
    check(model.err == kErrFraming, text("early TLAST after %.0f blocks sets framing", complete));
  }

  // a block leaves once its successor is known
  for (int mode = 0; mode < 3; ++mode) {
    for (bool smooth : {false, true}) {
      Spec spec;
      spec.tag = 0x48;
      spec.count = 4;
      spec.smooth = smooth;
      spec.n0_mode = mode;
      const Grid grid = random_grid(spec, rng, 3000);
      const std::vector<SampleBeat> beats = grid_samples(spec, grid, rng);
      Model model(build_large());
      send_job(model, spec);
      const size_t waits = smooth || mode == 1 ? 1 : 0;
      std::string counts;
      bool ok = true;
      for (int b = 0; b < 4; ++b) {
        for (int t = 0; t < 12; ++t) model.sample_beat(beats[size_t(b) * 12 + t]);
        const size_t expected = b == 3 ? 4 : b + 1 - std::min<size_t>(waits, b + 1);
        ok = ok && model.estimates.size() == expected && model.report.size() == (b == 3 ? 6u : 0u);
        counts += std::to_string(model.estimates.size()) + " ";
      }
      check(ok, text("packets leave when determined, N0 mode %.0f, filter %.0f", mode, smooth), counts);
    }
  }

  // early TLAST on the last beat of block 1
  {
    Spec spec;
    spec.tag = 0x58;
    spec.smooth = true;
    spec.count = 4;
    spec.double_symbol = true;
    spec.ports = {5, 0, 0, 0};
    const Grid grid = random_grid(spec, rng, 3000);
    std::vector<SampleBeat> beats = grid_samples(spec, grid, rng);
    beats.resize(48);
    beats.back().last = true;
    Model model(build_small());
    send_job(model, spec);
    send(model, beats);
    check_grid_job("early TLAST on a block's last beat", model, spec, grid, 2, true, false);
  }
}

// one layer, one antenna, type 1 single: blocks with d_j = 2 v_j and known residuals
std::vector<SampleBeat> residual_samples(const Spec& spec, const std::vector<std::array<int, 6>>& v) {
  const Sequences seq = sequences_of(spec);
  std::vector<SampleBeat> beats;
  for (int b = 0; b < spec.count; ++b) {
    for (int t = 0; t < 12; ++t) {
      SampleBeat beat{};
      beat.tag = spec.tag;
      if (t % 2 == 0) {
        const Complex r = scaled_r(spec, seq, 0, 0, b, t / 2);
        beat.part[0] = static_cast<int16_t>(r.real() * v[b][t / 2]);
        beat.part[1] = static_cast<int16_t>(r.imag() * v[b][t / 2]);
      }
      beats.push_back(beat);
    }
  }
  beats.back().last = true;
  return beats;
}

uint64_t residual_of(const std::array<int, 6>& v) {
  int64_t sum = 0;
  int64_t squares = 0;
  for (int x : v) {
    sum += x;
    squares += int64_t(x) * x;
  }
  return uint64_t(4 * (6 * squares - sum * sum));
}

void test_noise_modes() {
  std::mt19937_64 rng(41);
  const int count = 4;
  std::vector<std::array<int, 6>> v(count);
  for (auto& block : v) {
    for (int& x : block) x = 2000 + int(rng() % 401) - 200;
  }
  std::vector<uint64_t> residual;
  for (const auto& block : v) residual.push_back(residual_of(block));

  for (int mode = 0; mode < 3; ++mode) {
    for (int complete : {4, 3, 1}) {
      for (bool exact : {true, false}) {
        Spec spec;
        spec.tag = 0x60;
        spec.count = count;
        spec.n0_mode = mode;
        spec.own_n0 = 0x12345;
        spec.start = 600;
        Model model(build_large(), exact);
        send_job(model, spec);
        std::vector<SampleBeat> beats = residual_samples(spec, v);
        if (complete < count) {
          beats.resize(size_t(complete) * 12 + 3);
          beats.back().last = true;
        }
        send(model, beats);

        int bad = 0;
        uint64_t sum = 0;
        for (int b = 0; b < count; ++b) {
          const std::vector<Beat> packet = take(model.channel, 19);
          if (b >= complete) {
            if (!poisoned_packet(packet, 19, uint8_t(spec.tag + b))) ++bad;
            continue;
          }
          uint64_t window = residual[b];
          int blocks = 1;
          if (mode == 1) {
            if (b > 0) window += residual[b - 1], ++blocks;
            if (b + 1 < complete) window += residual[b + 1], ++blocks;
          }
          const uint32_t code = mode == 2 ? spec.own_n0 : expected_code(window, 5 * blocks, 6);
          if (packet.size() != 19 || packet[1].data != code) ++bad;
          sum += code;
          const double n0 = exact ? code / 16.0 : mode == 2 ? spec.own_n0 / 16.0 : double(window) / (2.0 * 6 * 5 * blocks);
          if (std::abs(model.estimates[b].n0 - n0) > 1e-9 * (1 + n0)) ++bad;
        }
        const Report report = read_report(model);
        const std::string name = text("N0 mode %.0f, %.0f complete blocks, exact %.0f", mode, complete, exact);
        check(bad == 0, name, text("%.0f bad blocks", bad));
        check(report.ok && report.n0_sum == sum && report.blocks == complete, name + ": report N0 sum");
      }
    }
  }

  // clamp at 2^32 - 1
  check(noise_code(uint64_t{1} << 46, 2, 4) == 0xFFFFFFFFu, "N0 code clamps at 2^32 - 1");
  check(noise_code(uint64_t{1} << 46, 2, 4) == expected_code(uint64_t{1} << 46, 2, 4), "clamped code restated");
}

void test_saturation() {
  Spec spec;
  spec.tag = 0x70;
  spec.antennas = 3;
  const Sequences seq = sequences_of(spec);
  // antenna 0 at +full scale, antenna 1 at -full scale, antenna 2 at half scale
  const int scale[3] = {32767, -32767, 16000};
  std::vector<SampleBeat> beats;
  for (int t = 0; t < 12; ++t) {
    SampleBeat beat{};
    beat.tag = spec.tag;
    if (t % 2 == 0) {
      const Complex r = scaled_r(spec, seq, 0, 0, 0, t / 2);
      for (int a = 0; a < 3; ++a) {
        beat.part[2 * a] = static_cast<int16_t>(r.real() * scale[a]);
        beat.part[2 * a + 1] = static_cast<int16_t>(r.imag() * scale[a]);
      }
    }
    beats.push_back(beat);
  }
  beats.back().last = true;
  Model model(build_large());
  send_job(model, spec);
  send(model, beats);
  const std::vector<Beat> packet = take(model.channel, 19);
  const Build build = build_large();
  // S = 12 * 32767, T = 48 * 32767, h = 46340 before the limit
  const Entry positive = entry_of(build, packet, 0, 0);
  const Entry negative = entry_of(build, packet, 0, 1);
  const Entry half = entry_of(build, packet, 0, 2);
  check(positive.re == 32767 && positive.im == 0, "positive full scale saturates", text("%.0f", positive.re));
  check(negative.re == -32768 && negative.im == 0, "negative full scale saturates", text("%.0f", negative.re));
  check(half.re == rnd(int64_t(48) * 16000 * 494303, 24) && half.im == 0, "half scale does not saturate");
  const Report report = read_report(model);
  check(report.ok && report.saturated == 2, "report counts two saturated entries", text("%.0f", report.saturated));
  check(model.sat_count == 2 && model.err == 0, "SAT_COUNT counts two entries and sets no error");
}

// header checks

void check_header_fault(const std::string& name, const Build& build, const std::function<void(Spec&)>& change,
                        bool early = false, bool missing = false) {
  Spec spec;
  spec.tag = 0x80;
  change(spec);
  Model model(build);
  const auto w = words(spec);
  if (early) {
    for (int i = 0; i < 3; ++i) model.job_beat(Beat{w[i], i == 2});
  } else {
    for (int i = 0; i < 5; ++i) model.job_beat(Beat{w[i], missing ? false : i == 4});
  }
  if (missing) {
    // the next job's beats are discarded up to its TLAST
    Spec lost;
    lost.tag = 0x81;
    send_job(model, lost);
  }
  check(model.err == kErrHeader, name + ": ERR header at the end of the job packet");
  check(model.waiting_jobs() == 1, name + ": one job waiting", text("%.0f", model.waiting_jobs()));

  Spec good;
  good.tag = 0x90;
  good.count = 2;
  send_job(model, good);
  std::mt19937_64 rng(5);
  std::vector<SampleBeat> beats;
  // a packet with the faulty job's tag, of an arbitrary length, is discarded
  for (int i = 0; i < 7; ++i) {
    SampleBeat beat{};
    beat.tag = spec.tag;
    beat.part[0] = static_cast<int16_t>(i * 100);
    beat.last = i == 6;
    beats.push_back(beat);
  }
  send(model, beats);
  check(model.channel.empty(), name + ": no channel packet");
  const Report report = read_report(model);
  check(report.ok && report.tag == spec.tag && report.header && report.layers == 0 && report.blocks == 0 &&
            report.saturated == 0 && !report.framing && !report.tag_fault && report.n0_sum == 0 &&
            report.power[0] == 0,
        name + ": header fault report");

  const Grid grid = random_grid(good, rng, 1000);
  send(model, grid_samples(good, grid, rng));
  check_grid_job(name + ": following job", model, good, grid, 2, false, false);
  check(model.job_count == 2 && model.block_count == 2, name + ": counters");
}

void test_header_checks() {
  const Build large = build_large();
  const Build small = build_small();
  check_header_fault("layers 0", large, [](Spec& s) { s.layers = 0; });
  check_header_fault("layers 5 in the large build", large, [](Spec& s) { s.layers = 5; });
  check_header_fault("layers 3 in the small build", small, [](Spec& s) { s.layers = 3; });
  check_header_fault("antennas 0", large, [](Spec& s) { s.antennas = 0; });
  check_header_fault("antennas 9 in the large build", large, [](Spec& s) { s.antennas = 9; });
  check_header_fault("antennas 5 in the small build", small, [](Spec& s) { s.antennas = 5; });
  check_header_fault("cdm 0", large, [](Spec& s) { s.cdm = 0; });
  check_header_fault("cdm 3 with type 1", large, [](Spec& s) { s.cdm = 3; });
  check_header_fault("n0_mode 3", large, [](Spec& s) { s.n0_mode = 3; });
  check_header_fault("start 2474", large, [](Spec& s) { s.start = 2474; });
  check_header_fault("count 0", large, [](Spec& s) { s.count = 0; });
  check_header_fault("count 276", large, [](Spec& s) { s.count = 276; });
  check_header_fault("start + count 2475", large, [](Spec& s) { s.start = 2400; s.count = 75; });
  check_header_fault("slot 160", large, [](Spec& s) { s.slot = 160; });
  check_header_fault("symbol 14", large, [](Spec& s) { s.symbol = 14; });
  check_header_fault("symbol 13 with double", large, [](Spec& s) { s.symbol = 13; s.double_symbol = true; });
  check_header_fault("port 8 with type 1", large, [](Spec& s) { s.layers = 2; s.ports = {0, 8, 0, 0}; });
  check_header_fault("port 12 with type 2", large, [](Spec& s) { s.type2 = true; s.ports = {12, 0, 0, 0}; });
  check_header_fault("port 4 single symbol, type 1", large, [](Spec& s) { s.ports = {4, 0, 0, 0}; });
  check_header_fault("port 6 single symbol, type 2", large, [](Spec& s) { s.type2 = true; s.ports = {6, 0, 0, 0}; });
  check_header_fault("two layers on one port", large, [](Spec& s) { s.layers = 3; s.ports = {0, 1, 1, 0}; });
  check_header_fault("group 1 with cdm 1", large, [](Spec& s) { s.layers = 2; s.ports = {0, 2, 0, 0}; });
  check_header_fault("group 2 with cdm 2, type 2", large,
                     [](Spec& s) { s.type2 = true; s.cdm = 2; s.ports = {4, 0, 0, 0}; });
  check_header_fault("TLAST on beat 2", large, [](Spec&) {}, true, false);
  check_header_fault("TLAST missing on beat 4", large, [](Spec&) {}, false, true);

  // boundaries that are legal
  std::mt19937_64 rng(7);
  int bad = 0;
  const std::vector<std::function<void(Spec&)>> legal = {
      [](Spec& s) { s.start = 2473; s.count = 1; },
      [](Spec& s) { s.start = 2199; s.count = 275; },
      [](Spec& s) { s.slot = 159; s.symbol = 13; },
      [](Spec& s) { s.double_symbol = true; s.symbol = 12; s.ports = {7, 0, 0, 0}; s.cdm = 2; },
      [](Spec& s) { s.type2 = true; s.cdm = 3; s.double_symbol = true; s.ports = {11, 0, 0, 0}; },
      [](Spec& s) { s.layers = 4; s.antennas = 8; s.cdm = 2; s.ports = {0, 1, 2, 3}; },
      // ports of layers at or above n are ignored
      [](Spec& s) { s.layers = 1; s.ports = {0, 15, 15, 15}; },
  };
  for (size_t i = 0; i < legal.size(); ++i) {
    Spec spec;
    legal[i](spec);
    Model model(build_large());
    send_job(model, spec);
    const Grid grid = random_grid(spec, rng, 1000);
    send(model, grid_samples(spec, grid, rng));
    if (model.err != 0 || model.channel.size() != size_t(19) * spec.count) {
      ++bad;
      std::printf("legal header case %zu faulted\n", i);
    }
  }
  check(bad == 0, "boundary headers are legal");
}

// pairing

struct Job {
  Spec spec;
  Grid grid;
  std::vector<SampleBeat> beats;
};

Job make_job(uint8_t tag, int count, std::mt19937_64& rng, bool smooth = false) {
  Job job;
  job.spec.tag = tag;
  job.spec.count = count;
  job.spec.layers = 2;
  job.spec.antennas = 2;
  job.spec.ports = {0, 1, 0, 0};
  job.spec.smooth = smooth;
  job.spec.start = 100 + tag;
  job.grid = random_grid(job.spec, rng, 2000);
  job.beats = grid_samples(job.spec, job.grid, rng);
  return job;
}

void check_poisoned_job(const std::string& name, Model& model, const Spec& spec) {
  int bad = 0;
  for (int b = 0; b < spec.count; ++b) {
    if (!poisoned_packet(take(model.channel, 19), 19, uint8_t(spec.tag + b))) ++bad;
  }
  check(bad == 0, name + ": poisoned packets", text("%.0f bad", bad));
  const Report report = read_report(model);
  check(report.ok && report.tag == spec.tag && report.blocks == 0 && report.framing && !report.header &&
            !report.tag_fault && report.layers == spec.layers && report.n0_sum == 0,
        name + ": report of the closed job");
}

void test_pairing() {
  std::mt19937_64 rng(53);

  // missing TLAST, then beats with the same tag, then the next job
  {
    Model model(build_large());
    Job a = make_job(0x11, 2, rng, true);
    Job b = make_job(0x12, 1, rng);
    send_job(model, a.spec);
    send_job(model, b.spec);
    a.beats.back().last = false;
    send(model, a.beats);
    check(model.err == kErrFraming, "missing TLAST sets framing at the last expected beat");
    check_grid_job("missing TLAST", model, a.spec, a.grid, 2, true, false);
    for (int i = 0; i < 5; ++i) {
      SampleBeat extra = a.beats[i];
      extra.last = i == 4;
      model.sample_beat(extra);
    }
    check(model.channel.empty() && model.report.empty() && model.waiting_jobs() == 1,
          "beats after a missing TLAST are discarded");
    send(model, b.beats);
    check_grid_job("job after a missing TLAST", model, b.spec, b.grid, 1, false, false);
  }

  // missing TLAST whose discard run is cut by another tag
  {
    Model model(build_large());
    Job a = make_job(0x13, 1, rng);
    Job b = make_job(0x14, 1, rng);
    send_job(model, a.spec);
    send_job(model, b.spec);
    a.beats.back().last = false;
    send(model, a.beats);
    SampleBeat extra = a.beats[0];
    model.sample_beat(extra);
    send(model, b.beats);
    check_grid_job("discard run, job A", model, a.spec, a.grid, 1, true, false);
    check_grid_job("discard run cut by the next tag", model, b.spec, b.grid, 1, false, false);
    check(model.err == kErrFraming, "a discard run cut by a new tag is no tag fault");
  }

  // a skipped sample packet closes the older job
  {
    Model model(build_large());
    Job a = make_job(0x20, 3, rng);
    Job b = make_job(0x21, 2, rng, true);
    Job c = make_job(0x22, 1, rng);
    send_job(model, a.spec);
    send_job(model, b.spec);
    send_job(model, c.spec);
    send(model, b.beats);
    check_poisoned_job("skipped job", model, a.spec);
    check_grid_job("job after a skipped one", model, b.spec, b.grid, 2, false, false);
    send(model, c.beats);
    check_grid_job("second job after a skipped one", model, c.spec, c.grid, 1, false, false);
    check(model.err == kErrFraming && model.job_count == 3 && model.block_count == 3, "skipped job errors and counters");
  }

  // two older jobs closed at once, one with a header fault
  {
    Model model(build_large());
    Job a = make_job(0x30, 1, rng);
    Spec faulty;
    faulty.tag = 0x31;
    faulty.layers = 0;
    Job c = make_job(0x32, 1, rng);
    send_job(model, a.spec);
    send_job(model, faulty);
    send_job(model, c.spec);
    send(model, c.beats);
    check_poisoned_job("first closed job", model, a.spec);
    const Report report = read_report(model);
    check(report.ok && report.tag == 0x31 && report.header && report.framing && report.layers == 0 &&
              report.blocks == 0,
          "closed job with a header fault reports both faults");
    check_grid_job("job after two closed", model, c.spec, c.grid, 1, false, false);
    check(model.err == (kErrHeader | kErrFraming), "closing sets framing");
  }

  // orphan packet
  {
    Model model(build_large());
    Job a = make_job(0x40, 1, rng);
    send_job(model, a.spec);
    std::vector<SampleBeat> orphan = make_job(0x41, 1, rng).beats;
    send(model, orphan);
    check(model.err == kErrOrphan && model.channel.empty() && model.report.empty(), "orphan packet is discarded");
    send(model, a.beats);
    check_grid_job("job after an orphan", model, a.spec, a.grid, 1, false, false);
    check(model.err == kErrOrphan, "orphan sets no framing");
  }

  // orphan cut short by the waiting job's tag
  {
    Model model(build_large());
    Job a = make_job(0x42, 1, rng);
    send_job(model, a.spec);
    std::vector<SampleBeat> orphan = make_job(0x43, 1, rng).beats;
    orphan.resize(4);
    send(model, orphan);
    send(model, a.beats);
    check_grid_job("job right after an orphan's beats", model, a.spec, a.grid, 1, false, false);
    check(model.err == kErrOrphan, "orphan cut by a tag sets only orphan");
  }

  // tag change inside a job's packet starts the next packet
  for (int at : {1, 12, 17, 23}) {
    Model model(build_large());
    Job a = make_job(0x50, 2, rng, true);
    Job b = make_job(0x51, 2, rng, true);
    send_job(model, a.spec);
    send_job(model, b.spec);
    std::vector<SampleBeat> beats(a.beats.begin(), a.beats.begin() + at);
    beats.insert(beats.end(), b.beats.begin(), b.beats.end());
    send(model, beats);
    check_grid_job(text("tag change at beat %.0f", at), model, a.spec, a.grid, at / 12, false, true);
    check_grid_job(text("packet started by a tag change at beat %.0f", at), model, b.spec, b.grid, 2, false, false);
    check(model.err == kErrTag, text("tag change at beat %.0f sets only tag", at));
  }

  // tag change to a younger job closes the one between
  {
    Model model(build_large());
    Job a = make_job(0x60, 2, rng);
    Job b = make_job(0x61, 1, rng);
    Job c = make_job(0x62, 1, rng);
    send_job(model, a.spec);
    send_job(model, b.spec);
    send_job(model, c.spec);
    std::vector<SampleBeat> beats(a.beats.begin(), a.beats.begin() + 12);
    beats.insert(beats.end(), c.beats.begin(), c.beats.end());
    send(model, beats);
    check_grid_job("tag change to a younger job", model, a.spec, a.grid, 1, false, true);
    check_poisoned_job("job closed by a tag change", model, b.spec);
    check_grid_job("younger job after a tag change", model, c.spec, c.grid, 1, false, false);
    check(model.err == (kErrTag | kErrFraming), "tag change and closing");
  }

  // a job packet that ends at the edge of a first sample beat is not seen
  {
    Model model(build_large());
    Job a = make_job(0x70, 1, rng);
    bool thrown = false;
    try {
      model.sample_beat(a.beats[0]);
    } catch (const ProtocolError&) {
      thrown = true;
    }
    check(thrown, "a first sample beat with no job waiting is refused");
    Model other(build_large());
    Job b = make_job(0x71, 1, rng);
    send_job(other, b.spec);
    other.sample_beat(a.beats[0]);
    send_job(other, a.spec);
    check(other.err == kErrOrphan && other.waiting_jobs() == 2, "job ending at the same edge is not matched");
  }

  // the header fault job's packet cut by another tag
  {
    Model model(build_large());
    Spec faulty;
    faulty.tag = 0x80;
    faulty.n0_mode = 3;
    Job b = make_job(0x81, 1, rng);
    send_job(model, faulty);
    send_job(model, b.spec);
    std::vector<SampleBeat> beats = make_job(0x80, 1, rng).beats;
    beats.resize(3);
    beats.insert(beats.end(), b.beats.begin(), b.beats.end());
    send(model, beats);
    const Report report = read_report(model);
    check(report.ok && report.header && report.tag_fault && !report.framing, "header fault job cut by a tag");
    check_grid_job("job after a header fault job cut by a tag", model, b.spec, b.grid, 1, false, false);
  }

  // tags wrap per block and counters saturate
  {
    Model model(build_small());
    Spec spec;
    spec.tag = 0xFE;
    spec.count = 4;
    const Grid grid = random_grid(spec, rng, 1000);
    send_job(model, spec);
    model.block_count = 0xFFFFFFFEull;
    send(model, grid_samples(spec, grid, rng));
    check_grid_job("tags wrapping at 256", model, spec, grid, 4, false, false);
    check(model.block_count == 0xFFFFFFFFull, "BLOCK_COUNT stops at 2^32 - 1");
  }
}

bool same(const std::deque<Beat>& a, const std::deque<Beat>& b) {
  if (a.size() != b.size()) return false;
  for (size_t i = 0; i < a.size(); ++i) {
    if (a[i].data != b[i].data || a[i].last != b[i].last) return false;
  }
  return true;
}

// noisy jobs: both modes agree, and the estimates are unbiased
void test_statistics() {
  std::mt19937_64 rng(67);
  int disagree = 0;
  double n0_ratio_sum = 0;
  int n0_count = 0;
  double h_error = 0;
  double h_power = 0;
  for (int trial = 0; trial < 120; ++trial) {
    const Build build = trial % 2 ? build_small() : build_large();
    Spec spec = random_spec(rng, build);
    spec.count = 3 + rng() % 6;
    spec.start = rng() % (2474 - spec.count);
    if (spec.n0_mode == 2) spec.n0_mode = 0;
    const double noise = 4000.0 + rng() % 8000;
    std::vector<Complex> taps(size_t(spec.layers) * spec.antennas);
    std::normal_distribution<double> gauss(0.0, 1200.0 / std::sqrt(spec.layers));
    for (auto& tap : taps) tap = Complex(gauss(rng), gauss(rng));
    const auto channel = [&](int, int l, int a) { return taps[size_t(l) * spec.antennas + a]; };
    std::mt19937_64 noise_rng(trial);
    const std::vector<SampleBeat> beats = samples(spec, channel, noise, noise_rng);

    Model exact(build, true);
    Model plain(build, false);
    send_job(exact, spec);
    send_job(plain, spec);
    send(exact, beats);
    send(plain, beats);
    if (exact.estimates.size() != plain.estimates.size() || !same(exact.channel, plain.channel) ||
        !same(exact.report, plain.report)) {
      ++disagree;
      continue;
    }
    for (size_t p = 0; p < exact.estimates.size(); ++p) {
      const auto& e = exact.estimates[p];
      const auto& d = plain.estimates[p];
      for (size_t i = 0; i < e.h.size(); ++i) {
        if (std::abs(e.h[i] - d.h[i]) > 0.75) ++disagree;
        h_error += std::norm(d.h[i] - taps[i]);
        h_power += std::norm(taps[i]);
      }
      if (std::abs(e.n0 - d.n0) > 0.1 + 1e-4 * d.n0) ++disagree;
      n0_ratio_sum += d.n0 / noise;
      ++n0_count;
    }
  }
  check(disagree == 0, "bit-exact and double estimates agree", text("%.0f differ", disagree));
  const double ratio = n0_ratio_sum / std::max(1, n0_count);
  check(std::abs(ratio - 1.0) < 0.05, "N0 estimate is unbiased", text("mean ratio %.4f", ratio));
  check(h_error / h_power < 0.05, "h estimate error is small", text("NMSE %.4f", h_error / h_power));
}

}  // namespace

int main() {
  try {
    test_gold();
    test_constants();
    test_worked_example();
    test_orthogonality();
    test_filter_edges();
    test_noise_modes();
    test_saturation();
    test_header_checks();
    test_pairing();
    test_statistics();
  } catch (const std::exception& error) {
    check(false, "selftest ran to the end", error.what());
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
