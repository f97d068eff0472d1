#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace nks_qrd_tb {

namespace {

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

double unit(std::mt19937_64* rng) { return std::uniform_real_distribution<double>(0.0, 1.0)(*rng); }

int16_t clamp16(double value) {
  double rounded = std::nearbyint(value);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, rounded)));
}

uint64_t entry_bits(int re, int im) {
  return static_cast<uint64_t>(static_cast<uint16_t>(re)) | static_cast<uint64_t>(static_cast<uint16_t>(im)) << 16;
}

void fill_channel(const nks_qrd::Build& build, const std::string& style, int layers, int antennas,
                  nks_qrd::ContextInput* input, std::mt19937_64* rng) {
  std::string kind = style;
  if (kind == "mixed") {
    double pick = unit(rng);
    kind = pick < 0.65 ? "gaussian" : pick < 0.75 ? "full" : pick < 0.80 ? "extreme" : pick < 0.90 ? "tiny"
                                                                                                   : "correlated";
  }
  double scale = kind == "tiny" ? std::exp2(std::uniform_real_distribution<double>(0.0, 4.0)(*rng))
                                : std::exp2(std::uniform_real_distribution<double>(2.0, 14.5)(*rng));
  std::normal_distribution<double> normal(0.0, scale / std::sqrt(2.0));
  for (int layer = 0; layer < std::min(layers, build.layers); ++layer) {
    for (int antenna = 0; antenna < std::min(antennas, build.antennas); ++antenna) {
      for (int part = 0; part < 2; ++part) {
        int16_t value = 0;
        if (kind == "full") {
          value = static_cast<int16_t>(draw(rng, -32768, 32767));
        } else if (kind == "extreme") {
          value = (rng->operator()() & 1) ? 32767 : -32768;
        } else if (kind == "correlated" && layer > 0) {
          value = clamp16(input->h[antenna][0][part] * 0.9 + normal(*rng) * 0.05);
        } else {
          value = clamp16(normal(*rng));
        }
        input->h[antenna][layer][part] = value;
      }
    }
  }
}

uint32_t noise_code(const std::string& style, const nks_qrd::ContextInput& input, std::mt19937_64* rng) {
  std::string kind = style;
  if (kind == "mixed") {
    double pick = unit(rng);
    kind = pick < 0.6 ? "snr" : pick < 0.7 ? "zero" : pick < 0.75 ? "max" : "random";
  }
  if (kind == "zero") return 0;
  if (kind == "max") return 0xFFFFFFFFu;
  double power = 0.0;
  for (int antenna = 0; antenna < input.antennas; ++antenna) {
    for (int layer = 0; layer < input.layers; ++layer) {
      double re = input.h[antenna][layer][0];
      double im = input.h[antenna][layer][1];
      power += re * re + im * im;
    }
  }
  power /= std::max(1, input.antennas);
  if (kind == "snr" && power > 0.0) {
    double snr = std::pow(10.0, std::uniform_real_distribution<double>(-5.0, 40.0)(*rng) / 10.0);
    double code = std::nearbyint(16.0 * power / snr);
    return static_cast<uint32_t>(std::max(1.0, std::min(4294967295.0, code)));
  }
  double code = std::exp2(std::uniform_real_distribution<double>(0.0, 32.0)(*rng));
  return static_cast<uint32_t>(std::max(1.0, std::min(4294967295.0, std::floor(code))));
}

double symbol(int bits, std::mt19937_64* rng) {
  int points = 1 << bits;
  int index = draw(rng, 0, points - 1);
  return static_cast<double>(2 * index - (points - 1));
}

}  // namespace

int Scenario::first_vector(int packet) const {
  for (size_t index = 0; index < vectors.size(); ++index) {
    if (vectors[index].packet >= packet || vectors[index].packet < 0) return static_cast<int>(index);
  }
  return static_cast<int>(vectors.size());
}

ContextSpec spec_for(const nks_qrd::Build& build) {
  ContextSpec spec;
  spec.layers_max = build.layers;
  spec.antennas_max = build.antennas;
  return spec;
}

nks_qrd::ContextInput random_context(const nks_qrd::Build& build, const ContextSpec& spec, std::mt19937_64* rng) {
  nks_qrd::ContextInput input = {};
  input.tag = draw(rng, 0, 255);
  input.layers = draw(rng, spec.layers_min, std::min(spec.layers_max, build.layers));
  input.antennas = draw(rng, spec.antennas_min, std::min(spec.antennas_max, build.antennas));
  input.mmse = spec.mmse < 0 ? (rng->operator()() & 1) : spec.mmse != 0;
  input.sort = spec.sort < 0 ? unit(rng) < 0.75 : spec.sort != 0;
  if (!input.mmse && input.antennas < input.layers) {
    int low = std::max(input.layers, spec.antennas_min);
    int high = std::min(spec.antennas_max, build.antennas);
    if (low <= high) {
      input.antennas = draw(rng, low, high);
    } else {
      input.mmse = true;
    }
  }
  input.k = draw(rng, 0, 31);
  input.prune = draw(rng, 0, 3);
  input.clip = draw(rng, 0, 255);
  for (int layer = 0; layer < input.layers; ++layer) {
    input.mods[layer] = spec.mods[draw(rng, 0, static_cast<int>(spec.mods.size()) - 1)];
  }
  input.alphas = rng->operator()();
  fill_channel(build, spec.channel, input.layers, input.antennas, &input, rng);
  input.n0_code = noise_code(spec.noise, input, rng);
  return input;
}

std::vector<uint64_t> encode_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input) {
  std::vector<uint64_t> beats(nks_qrd::channel_beats(build), 0);
  uint64_t header = static_cast<uint64_t>(input.tag & 0xFF) | static_cast<uint64_t>(input.layers & 7) << 8 |
                    static_cast<uint64_t>(input.k & 31) << 12 | static_cast<uint64_t>(input.prune & 3) << 17 |
                    static_cast<uint64_t>(input.antennas & 15) << 32 | static_cast<uint64_t>(input.mmse) << 36 |
                    static_cast<uint64_t>(input.sort) << 37 | static_cast<uint64_t>(input.clip & 255) << 48;
  for (int layer = 0; layer < 4; ++layer) header |= static_cast<uint64_t>(input.mods[layer] & 7) << (20 + 3 * layer);
  beats[0] = header;
  beats[1] = input.n0_code;
  beats[2] = input.alphas;
  for (int layer = 0; layer < build.layers; ++layer) {
    for (int antenna = 0; antenna < build.antennas; ++antenna) {
      int beat = 3 + (layer * build.antennas + antenna) / 2;
      beats[beat] |= entry_bits(input.h[antenna][layer][0], input.h[antenna][layer][1]) << (32 * (antenna % 2));
    }
  }
  return beats;
}

void scramble_ignored(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::vector<uint64_t>* beats,
                      std::mt19937_64* rng) {
  std::vector<uint64_t>& data = *beats;
  uint64_t reserved = (1ull << 11) | (1ull << 19) | (0x3FFull << 38) | (0xFFull << 56);
  for (int layer = std::max(0, input.layers); layer < 4; ++layer) reserved |= 7ull << (20 + 3 * layer);
  data[0] = (data[0] & ~reserved) | (rng->operator()() & reserved);
  data[1] = (data[1] & 0xFFFFFFFFull) | (rng->operator()() << 32);
  for (int layer = 0; layer < build.layers; ++layer) {
    for (int antenna = 0; antenna < build.antennas; ++antenna) {
      if (antenna < input.antennas && layer < input.layers) continue;
      int beat = 3 + (layer * build.antennas + antenna) / 2;
      int shift = 32 * (antenna % 2);
      data[beat] = (data[beat] & ~(0xFFFFFFFFull << shift)) | ((rng->operator()() & 0xFFFFFFFFull) << shift);
    }
  }
}

PacketItem make_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::mt19937_64* rng) {
  PacketItem item;
  item.input = input;
  item.beats = encode_packet(build, input);
  scramble_ignored(build, input, &item.beats, rng);
  item.last.assign(item.beats.size(), 0);
  item.last.back() = 1;
  return item;
}

void set_entry(VectorItem* vector, int antenna, int re, int im) {
  int word = antenna / 2;
  int shift = 32 * (antenna % 2);
  vector->data[word] = (vector->data[word] & ~(0xFFFFFFFFull << shift)) | (entry_bits(re, im) << shift);
}

void set_h(nks_qrd::ContextInput* input, int antenna, int layer, int re, int im) {
  input->h[antenna][layer][0] = static_cast<int16_t>(re);
  input->h[antenna][layer][1] = static_cast<int16_t>(im);
}

VectorItem random_vector(uint8_t tag, bool last, std::mt19937_64* rng) {
  VectorItem vector;
  for (uint64_t& word : vector.data) word = rng->operator()();
  vector.tag = tag;
  vector.last = last;
  return vector;
}

VectorItem make_vector(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, VectorStyle style,
                       std::mt19937_64* rng) {
  VectorItem vector = random_vector(static_cast<uint8_t>(input.tag), false, rng);
  if (style == VectorStyle::kMixed) {
    double pick = unit(rng);
    style = pick < 0.8 ? VectorStyle::kChannel : pick < 0.95 ? VectorStyle::kRandom : VectorStyle::kFullScale;
  }
  if (style == VectorStyle::kRandom) return vector;
  int antennas = std::min(std::max(input.antennas, 0), build.antennas);
  if (style == VectorStyle::kFullScale) {
    for (int antenna = 0; antenna < antennas; ++antenna) {
      set_entry(&vector, antenna, (rng->operator()() & 1) ? 32767 : -32768, (rng->operator()() & 1) ? 32767 : -32768);
    }
    return vector;
  }
  int layers = std::min(std::max(input.layers, 0), build.layers);
  double x[4][2] = {};
  for (int layer = 0; layer < layers; ++layer) {
    int bits = std::min(std::max(input.mods[layer], 1), 4);
    double norm = std::sqrt(2.0 * ((1 << (2 * bits)) - 1) / 3.0);
    x[layer][0] = symbol(bits, rng) / norm;
    x[layer][1] = symbol(bits, rng) / norm;
  }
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
    set_entry(&vector, antenna, clamp16(re), clamp16(im));
  }
  return vector;
}

int add_context(Scenario* scenario, const nks_qrd::Build& build, const nks_qrd::ContextInput& input, int vectors,
                VectorStyle style, std::mt19937_64* rng) {
  int index = static_cast<int>(scenario->packets.size());
  scenario->packets.push_back(make_packet(build, input, rng));
  for (int count = 0; count < vectors; ++count) {
    VectorItem vector = make_vector(build, input, style, rng);
    vector.last = count == vectors - 1;
    vector.packet = index;
    scenario->vectors.push_back(vector);
  }
  return index;
}

VectorStyle parse_vector_style(const std::string& text) {
  if (text == "channel") return VectorStyle::kChannel;
  if (text == "random") return VectorStyle::kRandom;
  if (text == "full") return VectorStyle::kFullScale;
  return VectorStyle::kMixed;
}

std::string describe(const nks_qrd::ContextInput& input) {
  char text[160];
  std::snprintf(text, sizeof text, "tag %d n %d m %d mods %d,%d,%d,%d mmse %d sort %d n0 0x%08x", input.tag,
                input.layers, input.antennas, input.mods[0], input.mods[1], input.mods[2], input.mods[3],
                input.mmse ? 1 : 0, input.sort ? 1 : 0, input.n0_code);
  return text;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace nks_qrd_tb
