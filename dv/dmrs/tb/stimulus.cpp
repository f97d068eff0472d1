#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <map>

namespace nks_dmrs {

namespace {

using Complex = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr double kSpacing = 30e3;
constexpr int kFirstBlockMax = 2473;
constexpr int kEndMax = 2474;
constexpr int kBlocksMax = 275;

int draw(std::mt19937_64& rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

double unit(std::mt19937_64& rng) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

bool coin(std::mt19937_64& rng) { return rng() & 1; }

int16_t quantize(double value) {
  double rounded = std::nearbyint(value);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, rounded)));
}

int16_t random_code(std::mt19937_64& rng) { return static_cast<int16_t>(draw(rng, -32768, 32767)); }

int16_t extreme_code(std::mt19937_64& rng) {
  static const int16_t kCodes[] = {-32768, -32768, -32767, -1, 0, 1, 32767, 32767};
  return kCodes[draw(rng, 0, 7)];
}

uint64_t field(uint64_t value, int low, int width) {
  return (value & ((uint64_t{1} << width) - 1)) << low;
}

int max_cdm(bool type2) { return type2 ? 3 : 2; }

std::vector<int> allowed_ports(bool type2, bool double_symbol, int cdm) {
  std::vector<int> ports;
  for (int port = 0; port < port_limit(type2); ++port) {
    if (port_allowed(type2, double_symbol, cdm, port)) ports.push_back(port);
  }
  return ports;
}

// distinct legal ports for the first `layers` layers, spread over the groups on request
bool pick_ports(JobSpec* spec, int layers, bool spread, std::mt19937_64& rng) {
  std::vector<int> pool = allowed_ports(spec->type2, spec->double_symbol, spec->cdm);
  if (static_cast<int>(pool.size()) < layers) return false;
  std::shuffle(pool.begin(), pool.end(), rng);
  if (spread) {
    std::vector<std::vector<int>> buckets(3);
    for (int port : pool) buckets[group_of(spec->type2, port)].push_back(port);
    std::vector<int> order;
    int group = draw(rng, 0, 2);
    while (order.size() < pool.size()) {
      if (!buckets[group].empty()) {
        order.push_back(buckets[group].back());
        buckets[group].pop_back();
      }
      group = (group + 1) % 3;
    }
    pool = order;
  }
  for (int layer = 0; layer < layers; ++layer) spec->ports[layer] = pool[layer];
  for (int layer = layers; layer < 4; ++layer) spec->ports[layer] = draw(rng, 0, 15);
  return true;
}

uint32_t random_n0(std::mt19937_64& rng) {
  double pick = unit(rng);
  if (pick < 0.1) return 0;
  if (pick < 0.15) return 0xFFFFFFFFu;
  double code = std::exp2(std::uniform_real_distribution<double>(0.0, 32.0)(rng));
  return static_cast<uint32_t>(std::min(4294967295.0, std::floor(code)));
}

int log_uniform(std::mt19937_64& rng, int low, int high) {
  if (low >= high) return low;
  double value = std::exp(std::uniform_real_distribution<double>(std::log(low), std::log(high + 1.0))(rng));
  return std::max(low, std::min(high, static_cast<int>(value)));
}

// the group and element of a subcarrier offset within its block
void element_of(bool type2, int offset, int* group, int* element) {
  if (type2) {
    *group = (offset % 6) / 2;
    *element = (offset / 6) * 2 + offset % 2;
  } else {
    *group = offset % 2;
    *element = offset / 2;
  }
}

struct Taps {
  std::vector<double> delay;
  std::vector<Complex> gain;
};

Complex gaussian(std::mt19937_64& rng, double power) {
  std::normal_distribution<double> normal(0.0, std::sqrt(power / 2.0));
  double re = normal(rng);
  double im = normal(rng);
  return {re, im};
}

Taps draw_taps(std::mt19937_64& rng, double power, double spread) {
  Taps taps;
  int count = spread > 0.0 ? 12 : 1;
  double total = 0.0;
  std::vector<double> weight;
  for (int tap = 0; tap < count; ++tap) {
    double delay = tap == 0 ? 0.0 : unit(rng) * 5.0 * spread;
    taps.delay.push_back(delay);
    weight.push_back(spread > 0.0 ? std::exp(-delay / spread) : 1.0);
    total += weight.back();
  }
  for (int tap = 0; tap < count; ++tap) taps.gain.push_back(gaussian(rng, power * weight[tap] / total));
  return taps;
}

Complex response(const Taps& taps, int subcarrier, double offset) {
  Complex sum = 0.0;
  for (size_t tap = 0; tap < taps.delay.size(); ++tap) {
    double phase = -2.0 * kPi * subcarrier * kSpacing * (taps.delay[tap] + offset);
    sum += taps.gain[tap] * Complex(std::cos(phase), std::sin(phase));
  }
  return sum;
}

// a sign pattern that piles one layer's despread sum of a group onto a full-scale direction
struct Pattern {
  int layer = -1;
  Complex direction;
};

}  // namespace

int group_of(bool type2, int port) { return type2 ? (port % 6) / 2 : (port / 2) % 2; }

int cover_f(bool, int port) { return (port & 1) ? -1 : 1; }

int cover_t(bool type2, int port) { return port >= (type2 ? 6 : 4) ? -1 : 1; }

int port_limit(bool type2) { return type2 ? 12 : 8; }

bool port_allowed(bool type2, bool double_symbol, int cdm, int port) {
  if (port < 0 || port >= port_limit(type2)) return false;
  if (!double_symbol && cover_t(type2, port) < 0) return false;
  return group_of(type2, port) < cdm;
}

int used_groups(const JobSpec& spec) {
  int mask = 0;
  for (int layer = 0; layer < std::min(spec.layers, 4); ++layer) {
    if (spec.ports[layer] < port_limit(spec.type2)) mask |= 1 << group_of(spec.type2, spec.ports[layer]);
  }
  return mask;
}

int sample_beats(const JobSpec& spec) { return spec.count * (spec.double_symbol ? 24 : 12); }

bool legal(const JobSpec& spec, const Build& build) {
  if (spec.layers < 1 || spec.layers > build.layers) return false;
  if (spec.antennas < 1 || spec.antennas > build.antennas) return false;
  if (spec.cdm < 1 || spec.cdm > max_cdm(spec.type2) || spec.n0_mode < 0 || spec.n0_mode > 2) return false;
  if (spec.start < 0 || spec.start > kFirstBlockMax || spec.count < 1 || spec.count > kBlocksMax) return false;
  if (spec.start + spec.count > kEndMax) return false;
  if (spec.slot < 0 || spec.slot > 159 || spec.symbol < 0 || spec.symbol > (spec.double_symbol ? 12 : 13)) {
    return false;
  }
  for (int layer = 0; layer < spec.layers; ++layer) {
    if (!port_allowed(spec.type2, spec.double_symbol, spec.cdm, spec.ports[layer])) return false;
    for (int other = 0; other < layer; ++other) {
      if (spec.ports[other] == spec.ports[layer]) return false;
    }
  }
  return true;
}

std::vector<Beat> job_packet(const JobSpec& spec) {
  std::vector<Beat> beats(5, Beat{0, false});
  beats[0].data = field(spec.tag, 0, 8) | field(spec.layers, 8, 3) | field(spec.k, 12, 5) |
                  field(spec.prune, 17, 2) | field(spec.mods, 20, 12) | field(spec.antennas, 32, 4) |
                  field(spec.mmse, 36, 1) | field(spec.sort, 37, 1) | field(spec.type2, 40, 1) |
                  field(spec.double_symbol, 41, 1) | field(spec.cdm, 42, 2) | field(spec.smooth, 44, 1) |
                  field(spec.n0_mode, 45, 2) | field(spec.clip, 48, 8);
  for (int layer = 0; layer < 4; ++layer) beats[1].data |= field(spec.ports[layer], 4 * layer, 4);
  beats[1].data |= field(spec.start, 16, 12) | field(spec.count, 32, 9) | field(spec.slot, 48, 8) |
                   field(spec.symbol, 56, 4);
  for (int group = 0; group < 3; ++group) {
    beats[2].data |= field(spec.nid[group], 16 * group, 16) | field(spec.scid[group], 48 + group, 1) |
                     field(spec.lambda[group], 52 + group, 1);
  }
  beats[3].data = spec.job_n0;
  beats[4].data = spec.alphas;
  beats[4].last = true;
  return beats;
}

void scramble_reserved(std::vector<Beat>* beats, int layers, std::mt19937_64& rng) {
  static const uint64_t kReserved[5] = {
      uint64_t{0xFF} << 56 | uint64_t{1} << 47 | uint64_t{3} << 38 | uint64_t{1} << 19 | uint64_t{1} << 11,
      uint64_t{0xF} << 60 | uint64_t{0x7F} << 41 | uint64_t{0xF} << 28,
      uint64_t{0x1FF} << 55 | uint64_t{1} << 51,
      uint64_t{0xFFFFFFFF} << 32,
      0};
  for (size_t beat = 0; beat < beats->size() && beat < 5; ++beat) {
    uint64_t mask = kReserved[beat];
    if (beat == 1) {
      for (int layer = std::max(layers, 0); layer < 4; ++layer) mask |= uint64_t{0xF} << (4 * layer);
    }
    (*beats)[beat].data = ((*beats)[beat].data & ~mask) | (rng() & mask);
  }
}

void set_scrambling(JobSpec* spec, Scrambling scrambling, std::mt19937_64& rng) {
  if (scrambling == Scrambling::kRandom) {
    static const Scrambling kRules[] = {Scrambling::kSame, Scrambling::kGroupDependent, Scrambling::kPerGroup};
    scrambling = kRules[draw(rng, 0, 2)];
  }
  std::array<uint16_t, 2> ids = {static_cast<uint16_t>(draw(rng, 0, 65535)),
                                 static_cast<uint16_t>(draw(rng, 0, 65535))};
  int scid = draw(rng, 0, 1);
  for (int group = 0; group < 3; ++group) {
    switch (scrambling) {
      case Scrambling::kSame:
        spec->nid[group] = ids[0];
        spec->scid[group] = scid;
        spec->lambda[group] = 0;
        break;
      case Scrambling::kGroupDependent: {
        int own = group == 1 ? 1 - scid : scid;
        spec->nid[group] = ids[own];
        spec->scid[group] = own;
        spec->lambda[group] = group == 2 ? 1 : 0;
        break;
      }
      default:
        spec->nid[group] = static_cast<uint16_t>(draw(rng, 0, 65535));
        spec->scid[group] = draw(rng, 0, 1);
        spec->lambda[group] = draw(rng, 0, 1);
        break;
    }
  }
}

JobSpec random_job(std::mt19937_64& rng, const Build& build, const JobOptions& options) {
  JobSpec spec;
  spec.tag = static_cast<uint8_t>(options.tag >= 0 ? options.tag : draw(rng, 0, 255));

  int layers_high = std::max(1, std::min(options.layers_max, build.layers));
  int layers_low = std::max(1, std::min(options.layers_min, layers_high));
  spec.layers = options.ports.empty() ? draw(rng, layers_low, layers_high)
                                      : std::min(static_cast<int>(options.ports.size()), build.layers);
  int antennas_high = std::max(1, std::min(options.antennas_max, build.antennas));
  int antennas_low = std::max(1, std::min(options.antennas_min, antennas_high));
  spec.antennas = draw(rng, antennas_low, antennas_high);

  // configuration with enough ports, or the fixed ports
  bool placed = false;
  for (int attempt = 0; attempt < 64 && !placed; ++attempt) {
    spec.type2 = options.type > 0 ? options.type == 2 : coin(rng);
    spec.double_symbol = options.duration > 0 ? options.duration == 2 : coin(rng);
    spec.cdm = options.cdm > 0 ? std::min(options.cdm, max_cdm(spec.type2)) : draw(rng, 1, max_cdm(spec.type2));
    if (!options.ports.empty()) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        int port = options.ports[layer];
        spec.ports[layer] = port;
        if (port >= 8) spec.type2 = true;
      }
      spec.cdm = std::min(spec.cdm, max_cdm(spec.type2));
      for (int layer = 0; layer < spec.layers; ++layer) {
        int port = spec.ports[layer];
        if (cover_t(spec.type2, port) < 0) spec.double_symbol = true;
        spec.cdm = std::max(spec.cdm, group_of(spec.type2, port) + 1);
      }
      for (int layer = spec.layers; layer < 4; ++layer) spec.ports[layer] = draw(rng, 0, 15);
      placed = true;
    } else {
      placed = pick_ports(&spec, spec.layers, options.spread_groups, rng);
    }
  }
  if (!placed) {
    spec.type2 = true;
    spec.double_symbol = true;
    spec.cdm = 3;
    pick_ports(&spec, spec.layers, options.spread_groups, rng);
  }

  // allocation
  int count_high = std::max(1, std::min(options.count_max, kBlocksMax));
  int count_low = std::max(1, std::min(options.count_min, count_high));
  spec.count = log_uniform(rng, count_low, count_high);
  if (options.start >= 0) {
    spec.start = std::min(options.start, kFirstBlockMax);
    spec.count = std::min(spec.count, kEndMax - spec.start);
  } else {
    double pick = unit(rng);
    int last = kEndMax - spec.count;
    spec.start = pick < 0.15 ? 0 : pick < 0.3 ? last : draw(rng, 0, last);
  }

  spec.smooth = options.smooth >= 0 ? options.smooth != 0 : coin(rng);
  spec.n0_mode = options.n0_mode >= 0 ? options.n0_mode : draw(rng, 0, 2);
  spec.slot = options.slot >= 0 ? options.slot : draw(rng, 0, 159);
  int symbol_high = spec.double_symbol ? 12 : 13;
  spec.symbol = options.symbol >= 0 ? std::min(options.symbol, symbol_high) : draw(rng, 0, symbol_high);
  set_scrambling(&spec, options.scrambling, rng);
  spec.job_n0 = random_n0(rng);

  // carried fields
  spec.mods = static_cast<uint16_t>(rng() & 0xFFF);
  spec.k = draw(rng, 0, 31);
  spec.prune = draw(rng, 0, 3);
  spec.mmse = coin(rng);
  spec.sort = coin(rng);
  spec.clip = static_cast<uint8_t>(draw(rng, 0, 255));
  spec.alphas = rng();
  return spec;
}

SampleStyle random_style(std::mt19937_64& rng) {
  SampleStyle style;
  double pick = unit(rng);
  if (pick < 0.04) {
    style.kind = SampleKind::kRandom;
  } else if (pick < 0.06) {
    style.kind = SampleKind::kZero;
  } else if (pick < 0.09) {
    style.kind = SampleKind::kFullScale;
  } else if (pick < 0.11) {
    style.kind = SampleKind::kExtreme;
  }
  static const Fading kFadings[] = {Fading::kFlat, Fading::kBlock, Fading::kSelective};
  style.fading = kFadings[draw(rng, 0, 2)];
  style.snr_db = std::uniform_real_distribution<double>(0.0, 35.0)(rng);
  style.noise = unit(rng) > 0.05;
  style.level = std::exp2(std::uniform_real_distribution<double>(9.0, 12.5)(rng));
  style.delay_spread_ns = std::uniform_real_distribution<double>(30.0, 300.0)(rng);
  style.timing_offset_ns = unit(rng) < 0.2 ? std::uniform_real_distribution<double>(-200.0, 200.0)(rng) : 0.0;
  style.random_unused = unit(rng) < 0.8;
  return style;
}

uint32_t gold_init(int slot, int symbol, int nid, int scid, int lambda) {
  uint64_t value = (uint64_t{1} << 17) * static_cast<uint64_t>(14 * slot + symbol + 1) *
                   static_cast<uint64_t>(2 * nid + 1);
  value += (uint64_t{1} << 17) * static_cast<uint64_t>(lambda) + 2 * static_cast<uint64_t>(nid) +
           static_cast<uint64_t>(scid);
  return static_cast<uint32_t>(value & 0x7FFFFFFFu);
}

std::vector<uint8_t> gold_bits(uint32_t init, size_t length) {
  const size_t offset = 1600;
  size_t total = length + offset + 31;
  std::vector<uint8_t> x1(total, 0), x2(total, 0);
  x1[0] = 1;
  for (int bit = 0; bit < 31; ++bit) x2[bit] = (init >> bit) & 1;
  for (size_t n = 0; n + 31 < total; ++n) {
    x1[n + 31] = x1[n + 3] ^ x1[n];
    x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n];
  }
  std::vector<uint8_t> bits(length);
  for (size_t n = 0; n < length; ++n) bits[n] = x1[n + offset] ^ x2[n + offset];
  return bits;
}

std::vector<SampleBeat> sample_packet(const JobSpec& spec, const SampleStyle& style, std::mt19937_64& rng) {
  const int symbols = spec.double_symbol ? 2 : 1;
  const int per_block = 12 * symbols;
  const int elements = spec.type2 ? 4 : 6;
  const int layers = std::max(0, std::min(spec.layers, 4));
  const int antennas = std::max(0, std::min(spec.antennas, kMaxAntennas));
  const int groups = used_groups(spec);
  const double beta = std::sqrt(static_cast<double>(std::max(spec.cdm, 1)));
  std::vector<SampleBeat> packet(std::max(0, spec.count) * per_block);

  // sequences per used group and symbol
  size_t length = 2 * elements * static_cast<size_t>(std::max(0, spec.start + spec.count));
  std::map<std::pair<int, int>, std::vector<uint8_t>> sequence;
  for (int group = 0; group < 3; ++group) {
    if (!(groups >> group & 1)) continue;
    for (int symbol = 0; symbol < symbols; ++symbol) {
      uint32_t init = gold_init(spec.slot, spec.symbol + symbol, spec.nid[group], spec.scid[group],
                                spec.lambda[group]);
      sequence[{group, symbol}] = gold_bits(init, length);
    }
  }

  // channel
  double snr = std::pow(10.0, style.snr_db / 10.0);
  double power = 2.0 * style.level * style.level / (std::max(layers, 1) + (style.noise ? 1.0 / snr : 0.0));
  double n0 = style.noise ? power / snr : 0.0;
  double spread = style.fading == Fading::kSelective ? style.delay_spread_ns * 1e-9 : 0.0;
  double offset = style.timing_offset_ns * 1e-9;
  std::vector<Taps> taps(layers * antennas);
  auto new_channel = [&]() {
    for (auto& entry : taps) entry = draw_taps(rng, power, spread);
  };
  new_channel();

  // full-scale patterns per antenna and group
  std::vector<Pattern> patterns(antennas * 3);
  auto new_patterns = [&]() {
    static const Complex kDirections[] = {{1, 0}, {-1, 0}, {0, 1}, {0, -1}, {1, 1}, {1, -1}, {-1, 1}, {-1, -1}};
    for (int antenna = 0; antenna < antennas; ++antenna) {
      for (int group = 0; group < 3; ++group) {
        std::vector<int> members;
        for (int layer = 0; layer < layers; ++layer) {
          if (spec.ports[layer] < port_limit(spec.type2) && group_of(spec.type2, spec.ports[layer]) == group) {
            members.push_back(layer);
          }
        }
        Pattern& pattern = patterns[antenna * 3 + group];
        pattern.layer = members.empty() ? -1 : members[draw(rng, 0, static_cast<int>(members.size()) - 1)];
        pattern.direction = kDirections[draw(rng, 0, 7)];
      }
    }
  };
  new_patterns();

  auto unused_code = [&]() -> int16_t {
    if (style.random_unused) return random_code(rng);
    return quantize(std::normal_distribution<double>(0.0, style.level)(rng));
  };

  for (int block = 0; block < spec.count; ++block) {
    int common = spec.start + block;
    if (block > 0 && style.fading == Fading::kBlock) {
      new_channel();
      new_patterns();
    }
    for (int symbol = 0; symbol < symbols; ++symbol) {
      for (int offset_in_block = 0; offset_in_block < 12; ++offset_in_block) {
        SampleBeat& beat = packet[block * per_block + symbol * 12 + offset_in_block];
        beat.tag = spec.tag;
        beat.last = false;
        beat.part.fill(0);
        if (style.kind == SampleKind::kZero) continue;

        int subcarrier = 12 * common + offset_in_block;
        int group = 0;
        int element = 0;
        element_of(spec.type2, offset_in_block, &group, &element);
        bool used = groups >> group & 1;
        int s0 = 1;
        int s1 = 1;
        int k_prime = element % 2;
        if (used) {
          const std::vector<uint8_t>& bits = sequence[{group, symbol}];
          size_t index = static_cast<size_t>(elements) * common + element;
          s0 = 1 - 2 * bits[2 * index];
          s1 = 1 - 2 * bits[2 * index + 1];
        }

        for (int antenna = 0; antenna < kMaxAntennas; ++antenna) {
          int16_t& re = beat.part[2 * antenna];
          int16_t& im = beat.part[2 * antenna + 1];
          if (style.kind == SampleKind::kRandom) {
            re = random_code(rng);
            im = random_code(rng);
            continue;
          }
          if (style.kind == SampleKind::kExtreme) {
            re = extreme_code(rng);
            im = extreme_code(rng);
            continue;
          }
          if (!used || antenna >= antennas) {
            re = unused_code();
            im = unused_code();
            continue;
          }
          if (style.kind == SampleKind::kFullScale) {
            const Pattern& pattern = patterns[antenna * 3 + group];
            int port = spec.ports[pattern.layer];
            int wf = k_prime ? cover_f(spec.type2, port) : 1;
            int wt = symbol ? cover_t(spec.type2, port) : 1;
            Complex target = pattern.direction * static_cast<double>(wf * wt) * Complex(s0, s1);
            re = target.real() > 0 ? 32767 : target.real() < 0 ? -32768 : (coin(rng) ? 32767 : -32768);
            im = target.imag() > 0 ? 32767 : target.imag() < 0 ? -32768 : (coin(rng) ? 32767 : -32768);
            continue;
          }
          Complex value = 0.0;
          Complex r = Complex(s0, s1) / std::sqrt(2.0);
          for (int layer = 0; layer < layers; ++layer) {
            int port = spec.ports[layer];
            if (port >= port_limit(spec.type2) || group_of(spec.type2, port) != group) continue;
            int wf = k_prime ? cover_f(spec.type2, port) : 1;
            int wt = symbol ? cover_t(spec.type2, port) : 1;
            value += beta * wf * wt * r * response(taps[layer * antennas + antenna], subcarrier, offset);
          }
          if (n0 > 0.0) value += gaussian(rng, n0);
          re = quantize(value.real());
          im = quantize(value.imag());
        }
      }
    }
  }
  if (!packet.empty()) packet.back().last = true;
  return packet;
}

const std::vector<HeaderFault>& header_faults() {
  static const std::vector<HeaderFault> kAll = {
      HeaderFault::kLayersZero,  HeaderFault::kLayersAbove, HeaderFault::kAntennasZero, HeaderFault::kAntennasAbove,
      HeaderFault::kCdmZero,     HeaderFault::kCdmType1,    HeaderFault::kN0Mode,       HeaderFault::kStartAbove,
      HeaderFault::kCountZero,   HeaderFault::kCountAbove,  HeaderFault::kEndAbove,     HeaderFault::kSlotAbove,
      HeaderFault::kSymbolAbove, HeaderFault::kSymbolDouble, HeaderFault::kPortType1,   HeaderFault::kPortType2,
      HeaderFault::kPortSingle,  HeaderFault::kPortRepeat,  HeaderFault::kGroupUnused,  HeaderFault::kLastBeat0,
      HeaderFault::kLastBeat1,   HeaderFault::kLastBeat2,   HeaderFault::kLastBeat3,    HeaderFault::kLastMissing};
  return kAll;
}

std::string fault_name(HeaderFault fault) {
  switch (fault) {
    case HeaderFault::kLayersZero: return "layers_zero";
    case HeaderFault::kLayersAbove: return "layers_above";
    case HeaderFault::kAntennasZero: return "antennas_zero";
    case HeaderFault::kAntennasAbove: return "antennas_above";
    case HeaderFault::kCdmZero: return "cdm_zero";
    case HeaderFault::kCdmType1: return "cdm_type1";
    case HeaderFault::kN0Mode: return "n0_mode";
    case HeaderFault::kStartAbove: return "start_above";
    case HeaderFault::kCountZero: return "count_zero";
    case HeaderFault::kCountAbove: return "count_above";
    case HeaderFault::kEndAbove: return "end_above";
    case HeaderFault::kSlotAbove: return "slot_above";
    case HeaderFault::kSymbolAbove: return "symbol_above";
    case HeaderFault::kSymbolDouble: return "symbol_double";
    case HeaderFault::kPortType1: return "port_type1";
    case HeaderFault::kPortType2: return "port_type2";
    case HeaderFault::kPortSingle: return "port_single";
    case HeaderFault::kPortRepeat: return "port_repeat";
    case HeaderFault::kGroupUnused: return "group_unused";
    case HeaderFault::kLastBeat0: return "last_beat0";
    case HeaderFault::kLastBeat1: return "last_beat1";
    case HeaderFault::kLastBeat2: return "last_beat2";
    case HeaderFault::kLastBeat3: return "last_beat3";
    case HeaderFault::kLastMissing: return "last_missing";
  }
  return "unknown";
}

JobSpec with_fault(const JobSpec& base, HeaderFault fault, const Build& build, std::mt19937_64& rng) {
  JobSpec spec = base;
  // ports for up to four layers that pass every port check, on a wider configuration if needed
  auto fit_ports = [&](int layers) {
    if (!pick_ports(&spec, layers, false, rng)) {
      spec.type2 = true;
      spec.cdm = 3;
      if (!pick_ports(&spec, layers, false, rng)) {
        spec.double_symbol = true;
        if (spec.symbol > 12) spec.symbol = 12;
        pick_ports(&spec, layers, false, rng);
      }
    }
  };

  switch (fault) {
    case HeaderFault::kLayersZero:
      spec.layers = 0;
      break;
    case HeaderFault::kLayersAbove:
      // a count above four has no port fields beyond layer 3, which are left legal
      spec.layers = draw(rng, build.layers + 1, 7);
      fit_ports(std::min(spec.layers, 4));
      break;
    case HeaderFault::kAntennasZero:
      spec.antennas = 0;
      break;
    case HeaderFault::kAntennasAbove:
      spec.antennas = draw(rng, build.antennas + 1, 15);
      break;
    case HeaderFault::kCdmZero:
      // no group is below zero, so the group check fails with it
      spec.cdm = 0;
      break;
    case HeaderFault::kCdmType1:
      spec.type2 = false;
      spec.cdm = 2;
      if (!pick_ports(&spec, spec.layers, false, rng)) {
        spec.double_symbol = true;
        if (spec.symbol > 12) spec.symbol = 12;
        pick_ports(&spec, spec.layers, false, rng);
      }
      spec.cdm = 3;
      break;
    case HeaderFault::kN0Mode:
      spec.n0_mode = 3;
      break;
    case HeaderFault::kStartAbove:
      // start + count exceeds the end as well, whatever the count
      spec.start = draw(rng, kFirstBlockMax + 1, 4095);
      break;
    case HeaderFault::kCountZero:
      spec.count = 0;
      break;
    case HeaderFault::kCountAbove:
      spec.count = draw(rng, kBlocksMax + 1, 511);
      spec.start = draw(rng, 0, kEndMax - spec.count);
      break;
    case HeaderFault::kEndAbove:
      spec.count = draw(rng, 2, kBlocksMax);
      spec.start = draw(rng, kEndMax - spec.count + 1, kFirstBlockMax);
      break;
    case HeaderFault::kSlotAbove:
      spec.slot = draw(rng, 160, 255);
      break;
    case HeaderFault::kSymbolAbove:
      spec.symbol = draw(rng, 14, 15);
      break;
    case HeaderFault::kSymbolDouble:
      spec.double_symbol = true;
      spec.symbol = 13;
      break;
    case HeaderFault::kPortType1:
    case HeaderFault::kPortType2: {
      // double symbol and every group present, so only the range check sees the port
      spec.type2 = fault == HeaderFault::kPortType2;
      spec.double_symbol = true;
      if (spec.symbol > 12) spec.symbol = 12;
      spec.cdm = max_cdm(spec.type2);
      pick_ports(&spec, spec.layers, false, rng);
      spec.ports[draw(rng, 0, spec.layers - 1)] = draw(rng, port_limit(spec.type2), 15);
      break;
    }
    case HeaderFault::kPortSingle: {
      spec.double_symbol = false;
      spec.cdm = max_cdm(spec.type2);
      pick_ports(&spec, spec.layers, false, rng);
      int first = spec.type2 ? 6 : 4;
      spec.ports[draw(rng, 0, spec.layers - 1)] = draw(rng, first, port_limit(spec.type2) - 1);
      break;
    }
    case HeaderFault::kPortRepeat: {
      spec.layers = std::max(spec.layers, 2);
      fit_ports(spec.layers);
      int target = draw(rng, 1, spec.layers - 1);
      spec.ports[target] = spec.ports[draw(rng, 0, target - 1)];
      break;
    }
    case HeaderFault::kGroupUnused: {
      // a group at or above cdm for one layer, the others inside
      for (int attempt = 0; attempt < 64; ++attempt) {
        spec.type2 = attempt < 32 ? base.type2 : coin(rng);
        spec.double_symbol = attempt < 16 ? base.double_symbol : true;
        if (spec.double_symbol && spec.symbol > 12) spec.symbol = 12;
        spec.cdm = draw(rng, 1, max_cdm(spec.type2) - 1);
        std::vector<int> outside;
        for (int port = 0; port < port_limit(spec.type2); ++port) {
          if ((spec.double_symbol || cover_t(spec.type2, port) > 0) && group_of(spec.type2, port) >= spec.cdm) {
            outside.push_back(port);
          }
        }
        if (outside.empty() || !pick_ports(&spec, spec.layers - 1, false, rng)) continue;
        std::vector<int> chosen(spec.ports.begin(), spec.ports.begin() + spec.layers - 1);
        int bad = draw(rng, 0, spec.layers - 1);
        chosen.insert(chosen.begin() + bad, outside[draw(rng, 0, static_cast<int>(outside.size()) - 1)]);
        for (int layer = 0; layer < spec.layers; ++layer) spec.ports[layer] = chosen[layer];
        break;
      }
      break;
    }
    default:
      break;
  }
  return spec;
}

std::vector<Beat> job_packet_faulty(const JobSpec& spec, HeaderFault fault, const Build& build,
                                    std::mt19937_64& rng) {
  std::vector<Beat> beats = job_packet(with_fault(spec, fault, build, rng));
  switch (fault) {
    case HeaderFault::kLastBeat0:
    case HeaderFault::kLastBeat1:
    case HeaderFault::kLastBeat2:
    case HeaderFault::kLastBeat3: {
      int end = static_cast<int>(fault) - static_cast<int>(HeaderFault::kLastBeat0);
      beats.resize(end + 1);
      beats[end].last = true;
      break;
    }
    case HeaderFault::kLastMissing: {
      beats[4].last = false;
      int extra = draw(rng, 1, 3);
      for (int beat = 0; beat < extra; ++beat) beats.push_back(Beat{rng(), beat == extra - 1});
      break;
    }
    default:
      break;
  }
  return beats;
}

std::vector<Beat> job_packet_faulty(const JobSpec& spec, HeaderFault fault, std::mt19937_64& rng) {
  // limits above those of every build
  return job_packet_faulty(spec, fault, build_large(), rng);
}

void drop_last(std::vector<SampleBeat>* packet, int extra, std::mt19937_64& rng) {
  if (packet->empty()) return;
  uint8_t tag = packet->back().tag;
  packet->back().last = false;
  std::vector<SampleBeat> tail = orphan_packet(tag, extra, rng);
  packet->insert(packet->end(), tail.begin(), tail.end());
}

void early_last(std::vector<SampleBeat>* packet, int beat) {
  if (beat < 0 || beat >= static_cast<int>(packet->size())) return;
  packet->resize(beat + 1);
  packet->back().last = true;
}

void change_tag(std::vector<SampleBeat>* packet, int beat, uint8_t tag) {
  for (size_t index = std::max(beat, 0); index < packet->size(); ++index) (*packet)[index].tag = tag;
}

std::vector<SampleBeat> orphan_packet(uint8_t tag, int beats, std::mt19937_64& rng) {
  std::vector<SampleBeat> packet(std::max(beats, 0));
  for (SampleBeat& beat : packet) {
    for (int16_t& part : beat.part) part = random_code(rng);
    beat.tag = tag;
    beat.last = false;
  }
  if (!packet.empty()) packet.back().last = true;
  return packet;
}

std::string describe(const JobSpec& spec) {
  char text[256];
  std::string ports;
  for (int layer = 0; layer < std::min(std::max(spec.layers, 0), 4); ++layer) {
    ports += (layer ? "," : "") + std::to_string(spec.ports[layer]);
  }
  std::snprintf(text, sizeof(text),
                "tag %u n %d m %d type %d %s cdm %d ports %s start %d count %d slot %d symbol %d smooth %d n0 %d",
                spec.tag, spec.layers, spec.antennas, spec.type2 ? 2 : 1, spec.double_symbol ? "double" : "single",
                spec.cdm, ports.c_str(), spec.start, spec.count, spec.slot, spec.symbol, spec.smooth ? 1 : 0,
                spec.n0_mode);
  return text;
}

}  // namespace nks_dmrs
