#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace nks_chain {

namespace {

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

double unit(std::mt19937_64* rng) { return std::uniform_real_distribution<double>(0.0, 1.0)(*rng); }

int16_t saturate(double value) {
  double rounded = std::nearbyint(value);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, rounded)));
}

uint64_t complex_bits(int re, int im) {
  return static_cast<uint64_t>(static_cast<uint16_t>(re)) | static_cast<uint64_t>(static_cast<uint16_t>(im)) << 16;
}

void place(uint64_t* word, int shift, int width, uint64_t value) {
  uint64_t mask = (width == 64 ? ~0ull : (1ull << width) - 1) << shift;
  *word = (*word & ~mask) | ((value << shift) & mask);
}

uint32_t noise_code(const HeaderSpec& spec, const nks_qrd::ContextInput& input, std::mt19937_64* rng) {
  double pick = unit(rng);
  if (pick < spec.zero_noise) return 0;
  pick -= spec.zero_noise;
  if (pick < spec.max_noise) return 0xFFFFFFFFu;
  pick -= spec.max_noise;
  if (pick < spec.random_noise) {
    double code = std::exp2(std::uniform_real_distribution<double>(0.0, 32.0)(*rng));
    return static_cast<uint32_t>(std::max(1.0, std::min(4294967295.0, std::floor(code))));
  }

  // average received power per antenna over the used entries
  double power = 0.0;
  for (int antenna = 0; antenna < input.antennas; ++antenna) {
    for (int layer = 0; layer < input.layers; ++layer) {
      double re = input.h[antenna][layer][0];
      double im = input.h[antenna][layer][1];
      power += re * re + im * im;
    }
  }
  power /= std::max(1, input.antennas) * std::max(1, input.layers);
  double snr = std::pow(10.0, std::uniform_real_distribution<double>(spec.snr_low, spec.snr_high)(*rng) / 10.0);
  double code = std::nearbyint(16.0 * power / snr);
  return static_cast<uint32_t>(std::max(1.0, std::min(4294967295.0, code)));
}

int random_symbol(int bits, std::mt19937_64* rng) {
  int points = 1 << bits;
  return 2 * draw(rng, 0, points - 1) - (points - 1);
}

}  // namespace

HeaderSpec spec_for(const nks_qrd::Build& engine, const nks::Build& detector) {
  HeaderSpec spec;
  spec.layers_high = engine.layers;
  spec.antennas_high = engine.antennas;
  spec.k_high = detector.k_max;
  return spec;
}

nks_qrd::ContextInput random_context(const nks_qrd::Build& build, const HeaderSpec& spec, int tag,
                                     std::mt19937_64* rng) {
  nks_qrd::ContextInput input = {};
  input.tag = tag & 0xFF;
  input.layers = draw(rng, spec.layers_low, std::min(spec.layers_high, build.layers));
  input.antennas = draw(rng, spec.antennas_low, std::min(spec.antennas_high, build.antennas));
  input.mmse = spec.mmse < 0 ? unit(rng) < 0.7 : spec.mmse != 0;
  input.sort = spec.sort < 0 ? unit(rng) < 0.8 : spec.sort != 0;

  // zero forcing needs at least as many antennas as layers
  if (!input.mmse && input.antennas < input.layers) {
    int low = std::max(input.layers, spec.antennas_low);
    int high = std::min(spec.antennas_high, build.antennas);
    if (low <= high) {
      input.antennas = draw(rng, low, high);
    } else {
      input.mmse = true;
    }
  }

  input.k = draw(rng, spec.k_low, spec.k_high);
  input.prune = spec.prunes[draw(rng, 0, static_cast<int>(spec.prunes.size()) - 1)];
  input.clip = draw(rng, spec.clip_low, spec.clip_high);
  for (int layer = 0; layer < input.layers; ++layer) {
    input.mods[layer] = spec.mods[draw(rng, 0, static_cast<int>(spec.mods.size()) - 1)];
  }
  input.alphas = (*rng)();

  double scale = std::exp2(std::uniform_real_distribution<double>(spec.scale_low, spec.scale_high)(*rng));
  std::normal_distribution<double> gauss(0.0, scale);
  for (int layer = 0; layer < input.layers; ++layer) {
    for (int antenna = 0; antenna < input.antennas; ++antenna) {
      input.h[antenna][layer][0] = saturate(gauss(*rng));
      input.h[antenna][layer][1] = saturate(gauss(*rng));
    }
  }
  input.n0_code = noise_code(spec, input, rng);
  return input;
}

Packet make_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::mt19937_64* rng) {
  Packet packet;
  packet.input = input;
  packet.beats.assign(3 + build.layers * build.antennas / 2, 0);
  for (uint64_t& beat : packet.beats) beat = (*rng)();

  // header beat 0, with the reserved bits left random
  uint64_t& head = packet.beats[0];
  place(&head, 0, 8, static_cast<uint64_t>(input.tag));
  place(&head, 8, 3, static_cast<uint64_t>(input.layers));
  place(&head, 12, 5, static_cast<uint64_t>(input.k));
  place(&head, 17, 2, static_cast<uint64_t>(input.prune));
  for (int layer = 0; layer < std::min(std::max(input.layers, 0), 4); ++layer) {
    place(&head, 20 + 3 * layer, 3, static_cast<uint64_t>(input.mods[layer]));
  }
  place(&head, 32, 4, static_cast<uint64_t>(input.antennas));
  place(&head, 36, 1, input.mmse ? 1 : 0);
  place(&head, 37, 1, input.sort ? 1 : 0);
  place(&head, 48, 8, static_cast<uint64_t>(input.clip));

  // N0 and the carried alphas
  place(&packet.beats[1], 0, 32, input.n0_code);
  packet.beats[2] = input.alphas;

  // used entries of H, column by column
  for (int layer = 0; layer < std::min(std::max(input.layers, 0), build.layers); ++layer) {
    for (int antenna = 0; antenna < std::min(std::max(input.antennas, 0), build.antennas); ++antenna) {
      int beat = 3 + (layer * build.antennas + antenna) / 2;
      place(&packet.beats[beat], 32 * (antenna % 2), 32,
            complex_bits(input.h[antenna][layer][0], input.h[antenna][layer][1]));
    }
  }
  packet.last.assign(packet.beats.size(), 0);
  packet.last.back() = 1;
  return packet;
}

Packet junk_packet(int beats, std::mt19937_64* rng) {
  Packet packet;
  packet.discarded = true;
  for (int beat = 0; beat < beats; ++beat) packet.beats.push_back((*rng)());
  packet.last.assign(packet.beats.size(), 0);
  packet.last.back() = 1;
  return packet;
}

Vector random_vector(uint8_t tag, bool last, std::mt19937_64* rng) {
  Vector vector;
  for (uint64_t& word : vector.data) word = (*rng)();
  vector.tag = tag;
  vector.last = last;
  return vector;
}

Vector make_vector(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, VectorStyle style,
                   std::mt19937_64* rng) {
  Vector vector = random_vector(static_cast<uint8_t>(input.tag), false, rng);
  if (style == VectorStyle::kMixed) {
    double pick = unit(rng);
    style = pick < 0.85 ? VectorStyle::kChannel : pick < 0.95 ? VectorStyle::kRandom : VectorStyle::kFullScale;
  }
  if (style == VectorStyle::kRandom) return vector;

  int antennas = std::min(std::max(input.antennas, 0), build.antennas);
  if (style == VectorStyle::kFullScale) {
    for (int antenna = 0; antenna < antennas; ++antenna) {
      int re = ((*rng)() & 1) ? 32767 : -32768;
      int im = ((*rng)() & 1) ? 32767 : -32768;
      place(&vector.data[antenna / 2], 32 * (antenna % 2), 32, complex_bits(re, im));
    }
    return vector;
  }

  // unit average power per layer, as the NR mapper normalizes it
  int layers = std::min(std::max(input.layers, 0), build.layers);
  double x[4][2] = {};
  for (int layer = 0; layer < layers; ++layer) {
    int bits = std::min(std::max(input.mods[layer], 1), 4);
    double norm = std::sqrt(2.0 * ((1 << (2 * bits)) - 1) / 3.0);
    for (int part = 0; part < 2; ++part) {
      vector.symbols[layer][part] = random_symbol(bits, rng);
      x[layer][part] = vector.symbols[layer][part] / norm;
    }
  }
  vector.has_symbols = true;

  std::normal_distribution<double> noise(0.0, std::sqrt(input.n0_code / 16.0 / 2.0));
  for (int antenna = 0; antenna < antennas; ++antenna) {
    double re = noise(*rng);
    double im = noise(*rng);
    for (int layer = 0; layer < layers; ++layer) {
      double hr = input.h[antenna][layer][0];
      double hi = input.h[antenna][layer][1];
      re += hr * x[layer][0] - hi * x[layer][1];
      im += hr * x[layer][1] + hi * x[layer][0];
    }
    place(&vector.data[antenna / 2], 32 * (antenna % 2), 32, complex_bits(saturate(re), saturate(im)));
  }
  return vector;
}

uint32_t layer_bits(int mod, const int symbol[2], uint32_t* mask) {
  uint32_t bits = 0;
  *mask = 0;
  for (int part = 0; part < 2; ++part) {
    int index = (symbol[part] + (1 << mod) - 1) / 2;
    uint32_t label = ~static_cast<uint32_t>(index ^ (index >> 1)) & ((1u << mod) - 1);
    for (int u = 0; u < mod; ++u) {
      int bit = 2 * u + part;
      bits |= ((label >> (mod - 1 - u)) & 1) << bit;
      *mask |= 1u << bit;
    }
  }
  return bits;
}

std::string describe(const nks_qrd::ContextInput& input) {
  char text[200];
  std::snprintf(text, sizeof text, "tag %d n %d m %d mods %d,%d,%d,%d mmse %d sort %d n0 0x%08x k %d prune %d clip %d",
                input.tag, input.layers, input.antennas, input.mods[0], input.mods[1], input.mods[2], input.mods[3],
                input.mmse ? 1 : 0, input.sort ? 1 : 0, input.n0_code, input.k, input.prune, input.clip);
  return text;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace nks_chain
