#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "dmrs_perf.h"

namespace dmrs_perf {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kGridNs = 10.0;
constexpr double kSpreadNs = 100.0;
constexpr int kProfileTaps = 81;
constexpr int kSurvivors = 16;
constexpr int kClip = 127;
constexpr int kFirstBlockMax = 2473;

int16_t quantize(double value, long* clipped) {
  const double rounded = std::nearbyint(value);
  if (rounded > 32767.0 || rounded < -32768.0) {
    ++*clipped;
    return static_cast<int16_t>(rounded > 0 ? 32767 : -32768);
  }
  return static_cast<int16_t>(rounded);
}

// format rounding of an exact value, floor(v + 1/2) and saturation
int16_t to_entry(double value) {
  const double rounded = std::floor(value + 0.5);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, rounded)));
}

Complex unit_gaussian(std::mt19937_64& rng) {
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  const double re = normal(rng);
  return {re, normal(rng)};
}

double rms_delay(const std::vector<double>& power) {
  double mean = 0.0;
  double square = 0.0;
  for (size_t i = 0; i < power.size(); ++i) {
    mean += power[i] * i * kGridNs;
    square += power[i] * (i * kGridNs) * (i * kGridNs);
  }
  return std::sqrt(square - mean * mean);
}

std::vector<double> exponential(double decay_ns) {
  std::vector<double> power(kProfileTaps);
  double total = 0.0;
  for (int i = 0; i < kProfileTaps; ++i) total += power[i] = std::exp(-i * kGridNs / decay_ns);
  for (double& entry : power) entry /= total;
  return power;
}

// group and element of a subcarrier within its block
void element_of(bool type2, int carrier, int* group, int* element) {
  if (type2) {
    *group = (carrier % 6) / 2;
    *element = (carrier / 6) * 2 + carrier % 2;
  } else {
    *group = carrier % 2;
    *element = carrier / 2;
  }
}

}  // namespace

const std::vector<double>& delay_profile() {
  // the decay constant is found by bisection so that the truncated profile has the rms spread exactly
  static const std::vector<double> profile = [] {
    double low = 10.0;
    double high = 400.0;
    for (int step = 0; step < 60; ++step) {
      const double middle = 0.5 * (low + high);
      (rms_delay(exponential(middle)) < kSpreadNs ? low : high) = middle;
    }
    return exponential(0.5 * (low + high));
  }();
  return profile;
}

double profile_rms_ns() { return rms_delay(delay_profile()); }

Layout layout_for(bool type2, bool double_symbol, int layers) {
  const bool four = layers == 4;
  if (!type2 && !double_symbol) return {"type1-single", false, false, 2, four ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 1}};
  if (!type2) return {"type1-double", false, true, 1, four ? std::vector<int>{0, 1, 4, 5} : std::vector<int>{0, 4}};
  if (!double_symbol) return {"type2-single", true, false, 3, four ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 2}};
  return {"type2-double", true, true, 1, four ? std::vector<int>{0, 1, 6, 7} : std::vector<int>{0, 6}};
}

double layer_power(int layers, double snr_db) {
  const double snr = std::pow(10.0, snr_db / 10.0);
  return 2.0 * kLevel * kLevel / (layers + 1.0 / snr);
}

JobDraw draw_job(const Shape& shape, const Layout& layout, const Propagation& propagation, int count,
                 std::mt19937_64& rng) {
  JobDraw draw;
  draw.count = count;
  draw.start = std::uniform_int_distribution<int>(0, kFirstBlockMax + 1 - count)(rng);
  draw.slot = std::uniform_int_distribution<int>(0, 159)(rng);
  draw.symbol = std::uniform_int_distribution<int>(0, layout.double_symbol ? 12 : 13)(rng);
  for (int g = 0; g < 3; ++g) {
    draw.nid[g] = static_cast<uint16_t>(rng());
    draw.scid[g] = static_cast<int>(rng() & 1);
  }

  // unit-power channel per subcarrier
  const int links = 32;
  draw.response.assign(links, std::vector<Complex>(static_cast<size_t>(count) * kCarriers));
  const std::vector<double>& profile = delay_profile();
  for (int l = 0; l < shape.layers; ++l) {
    for (int a = 0; a < shape.antennas; ++a) {
      std::vector<Complex>& response = draw.response[l * 8 + a];
      if (propagation.fading == Fading::kBlock) {
        for (int b = 0; b < count; ++b) {
          const Complex gain = unit_gaussian(rng);
          for (int k = 0; k < kCarriers; ++k) response[b * kCarriers + k] = gain;
        }
        continue;
      }
      std::vector<Complex> gains(profile.size());
      for (size_t i = 0; i < profile.size(); ++i) gains[i] = std::sqrt(profile[i]) * unit_gaussian(rng);
      for (int b = 0; b < count; ++b) {
        for (int k = 0; k < kCarriers; ++k) {
          const double carrier = kCarriers * (draw.start + b) + k;
          const Complex step = std::polar(1.0, -2.0 * kPi * carrier * kSpacing * kGridNs * 1e-9);
          Complex sum = 0.0;
          for (size_t i = profile.size(); i-- > 0;) sum = sum * step + gains[i];
          response[b * kCarriers + k] =
              sum * std::polar(1.0, -2.0 * kPi * carrier * kSpacing * propagation.offset_ns * 1e-9);
        }
      }
    }
  }

  const int symbols = layout.double_symbol ? 2 : 1;
  draw.dmrs_noise.resize(static_cast<size_t>(count) * kCarriers * symbols * 8);
  for (Complex& value : draw.dmrs_noise) value = unit_gaussian(rng);
  draw.data_noise.resize(static_cast<size_t>(count) * kCarriers * 8);
  for (Complex& value : draw.data_noise) value = unit_gaussian(rng);
  const uint32_t mask = (1u << (2 * shape.mod)) - 1;
  draw.bits.resize(static_cast<size_t>(count) * kCarriers);
  for (auto& entry : draw.bits) {
    entry = {0, 0, 0, 0};
    for (int l = 0; l < shape.layers; ++l) entry[l] = static_cast<uint32_t>(rng()) & mask;
  }
  return draw;
}

JobSamples realize(const Shape& shape, const Layout& layout, const JobDraw& draw, double snr_db, bool smooth,
                   int n0_mode) {
  JobSamples job;
  nks_dmrs::JobSpec& spec = job.spec;
  spec.tag = 0;
  spec.layers = shape.layers;
  spec.antennas = shape.antennas;
  for (int l = 0; l < 4; ++l) spec.ports[l] = l < shape.layers ? layout.ports[l] : 0;
  spec.type2 = layout.type2;
  spec.double_symbol = layout.double_symbol;
  spec.cdm = layout.cdm;
  spec.smooth = smooth;
  spec.n0_mode = n0_mode;
  spec.start = draw.start;
  spec.count = draw.count;
  spec.slot = draw.slot;
  spec.symbol = draw.symbol;
  spec.nid = draw.nid;
  spec.scid = draw.scid;
  spec.lambda = {0, 0, 0};
  spec.mods = 0;
  for (int l = 0; l < shape.layers; ++l) spec.mods |= static_cast<uint16_t>(shape.mod << (3 * l));
  spec.k = kSurvivors;
  spec.prune = 0;
  spec.mmse = true;
  spec.sort = true;
  spec.clip = kClip;
  spec.alphas = 0;

  const double power = layer_power(shape.layers, snr_db);
  const double amplitude = std::sqrt(power);
  job.n0 = power * std::pow(10.0, -snr_db / 10.0);
  const double deviation = std::sqrt(job.n0);
  const double beta = std::sqrt(static_cast<double>(layout.cdm));
  const int symbols = layout.double_symbol ? 2 : 1;
  const int elements = layout.type2 ? 4 : 6;
  const int count = draw.count;

  // sequences per used group and symbol, from the bit-serial generator of the stimulus
  std::vector<uint8_t> sequence[3][2];
  for (int l = 0; l < shape.layers; ++l) {
    const int g = nks_dmrs::group_of(layout.type2, layout.ports[l]);
    for (int s = 0; s < symbols; ++s) {
      if (!sequence[g][s].empty()) continue;
      const uint32_t init = nks_dmrs::gold_init(draw.slot, draw.symbol + s, draw.nid[g], draw.scid[g], 0);
      sequence[g][s] = nks_dmrs::gold_bits(init, 2 * elements * static_cast<size_t>(draw.start + count));
    }
  }

  // DMRS beats
  const Complex* channel[32];
  for (int link = 0; link < 32; ++link) channel[link] = draw.response[link].data();
  job.samples.resize(static_cast<size_t>(count) * kCarriers * symbols);
  for (int b = 0; b < count; ++b) {
    for (int s = 0; s < symbols; ++s) {
      for (int k = 0; k < kCarriers; ++k) {
        const size_t index = (static_cast<size_t>(b) * symbols + s) * kCarriers + k;
        nks_dmrs::SampleBeat& beat = job.samples[index];
        beat.tag = 0;
        beat.last = false;
        beat.part.fill(0);
        int group = 0;
        int element = 0;
        element_of(layout.type2, k, &group, &element);
        Complex r = 0.0;
        if (!sequence[group][s].empty()) {
          const size_t i = static_cast<size_t>(elements) * (draw.start + b) + element;
          r = Complex(1 - 2 * sequence[group][s][2 * i], 1 - 2 * sequence[group][s][2 * i + 1]) / std::sqrt(2.0);
        }
        for (int a = 0; a < shape.antennas; ++a) {
          Complex value = deviation * draw.dmrs_noise[index * 8 + a];
          for (int l = 0; l < shape.layers; ++l) {
            const int port = layout.ports[l];
            if (nks_dmrs::group_of(layout.type2, port) != group) continue;
            const int wf = element % 2 ? nks_dmrs::cover_f(layout.type2, port) : 1;
            const int wt = s ? nks_dmrs::cover_t(layout.type2, port) : 1;
            value += beta * wf * wt * r * amplitude * channel[l * 8 + a][b * kCarriers + k];
          }
          beat.part[2 * a] = quantize(value.real(), &job.clipped);
          beat.part[2 * a + 1] = quantize(value.imag(), &job.clipped);
        }
      }
    }
  }
  job.samples.back().last = true;

  // data vectors and the mean channel of each block
  job.data.resize(static_cast<size_t>(count) * kCarriers);
  job.mean_channel.assign(count, {});
  for (int b = 0; b < count; ++b) {
    for (int k = 0; k < kCarriers; ++k) {
      const size_t index = static_cast<size_t>(b) * kCarriers + k;
      Complex symbol[4];
      for (int l = 0; l < shape.layers; ++l) symbol[l] = qrd_perf::map_symbol(shape.mod, draw.bits[index][l]);
      qrd_perf::Antennas& y = job.data[index];
      for (auto& entry : y) entry = {0, 0};
      for (int a = 0; a < shape.antennas; ++a) {
        Complex value = deviation * draw.data_noise[index * 8 + a];
        for (int l = 0; l < shape.layers; ++l) {
          const Complex h = amplitude * channel[l * 8 + a][index];
          value += h * symbol[l];
          job.mean_channel[b][l * 8 + a] += h / static_cast<double>(kCarriers);
        }
        y[a][0] = quantize(value.real(), &job.clipped);
        y[a][1] = quantize(value.imag(), &job.clipped);
      }
    }
  }
  return job;
}

Estimates estimate(const nks_dmrs::Build& build, bool exact, const JobSamples& job) {
  nks_dmrs::Model model(build, exact);
  for (const nks_dmrs::Beat& beat : nks_dmrs::job_packet(job.spec)) model.job_beat(beat);
  for (const nks_dmrs::SampleBeat& beat : job.samples) model.sample_beat(beat);
  if (model.err != 0) throw std::runtime_error("the estimator flagged an error on a valid job");
  if (static_cast<int>(model.estimates.size()) != job.spec.count) {
    throw std::runtime_error("the estimator sent another number of packets than blocks");
  }

  Estimates result;
  const size_t beats = static_cast<size_t>(nks_dmrs::channel_beats(build));
  if (model.channel.size() != beats * job.spec.count) throw std::runtime_error("channel beats missing");
  for (int b = 0; b < job.spec.count; ++b) {
    const nks_dmrs::Model::Estimate& block = model.estimates[b];
    if (block.poisoned) throw std::runtime_error("the estimator poisoned a block of a valid job");
    result.blocks.push_back(block);
    std::vector<uint64_t> packet;
    for (size_t i = 0; i < beats; ++i) packet.push_back(model.channel[b * beats + i].data);
    if (!model.channel[b * beats + beats - 1].last) throw std::runtime_error("channel packet without TLAST");
    result.packets.push_back(packet);
  }
  result.saturated = model.sat_count;
  return result;
}

qrd_perf::Received from_packet(const Shape& shape, const std::vector<uint64_t>& packet, const JobSamples& job,
                               int block) {
  const nks_qrd::Build engine = nks_qrd::build_large();
  qrd_perf::Received received = {};
  received.n0_code = static_cast<uint32_t>(packet[1]);
  received.n0 = received.n0_code / 16.0;
  for (int l = 0; l < 4; ++l) {
    for (int a = 0; a < 8; ++a) {
      const int slot = l * engine.antennas + a;
      const uint32_t entry = static_cast<uint32_t>(packet[3 + slot / 2] >> (32 * (slot % 2)));
      received.h[a][l][0] = static_cast<int16_t>(entry & 0xFFFF);
      received.h[a][l][1] = static_cast<int16_t>(entry >> 16);
    }
  }

  // the packet must be what the engine's own encoder makes of the same values
  nks_qrd::ContextInput input = {};
  input.tag = static_cast<int>(packet[0] & 0xFF);
  input.layers = shape.layers;
  input.antennas = shape.antennas;
  input.k = kSurvivors;
  input.prune = 0;
  input.clip = kClip;
  for (int l = 0; l < 4; ++l) input.mods[l] = l < shape.layers ? shape.mod : 0;
  input.mmse = true;
  input.sort = true;
  input.n0_code = received.n0_code;
  input.alphas = 0;
  for (int a = 0; a < 8; ++a) {
    for (int l = 0; l < 4; ++l) {
      input.h[a][l][0] = received.h[a][l][0];
      input.h[a][l][1] = received.h[a][l][1];
    }
  }
  if (nks_qrd::channel_packet(engine, input) != packet) {
    throw std::runtime_error("channel packet differs from the engine's format");
  }
  if (input.tag != (block & 0xFF)) throw std::runtime_error("channel packet carries another tag");

  received.y.assign(job.data.begin() + static_cast<long>(block) * kCarriers,
                    job.data.begin() + static_cast<long>(block + 1) * kCarriers);
  return received;
}

qrd_perf::Received from_values(const Shape& shape, const std::vector<Complex>& h, double n0, const JobSamples& job,
                               int block) {
  qrd_perf::Received received = {};
  const double code = std::floor(16.0 * n0 + 0.5);
  received.n0_code = static_cast<uint32_t>(std::max(0.0, std::min(4294967295.0, code)));
  received.n0 = received.n0_code / 16.0;
  for (int l = 0; l < shape.layers; ++l) {
    for (int a = 0; a < shape.antennas; ++a) {
      const Complex entry = h[static_cast<size_t>(l) * shape.antennas + a];
      received.h[a][l][0] = to_entry(entry.real());
      received.h[a][l][1] = to_entry(entry.imag());
    }
  }
  received.y.assign(job.data.begin() + static_cast<long>(block) * kCarriers,
                    job.data.begin() + static_cast<long>(block + 1) * kCarriers);
  return received;
}

qrd_perf::Received from_truth(const Shape& shape, const JobSamples& job, int block) {
  std::vector<Complex> h(static_cast<size_t>(shape.layers) * shape.antennas);
  for (int l = 0; l < shape.layers; ++l) {
    for (int a = 0; a < shape.antennas; ++a) h[static_cast<size_t>(l) * shape.antennas + a] = job.mean_channel[block][l * 8 + a];
  }
  return from_values(shape, h, job.n0, job, block);
}

}  // namespace dmrs_perf
