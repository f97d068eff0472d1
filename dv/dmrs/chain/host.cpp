#include "host.h"

#include <algorithm>

namespace nks_dmrs_chain {

namespace {

int draw(std::mt19937_64& rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

bool coin(std::mt19937_64& rng) { return rng() & 1; }

}  // namespace

nks_dmrs::JobSpec chain_spec(std::mt19937_64& rng, const nks_dmrs::Build& build, int k_max,
                             const nks_dmrs::JobOptions& options) {
  nks_dmrs::JobSpec spec = nks_dmrs::random_job(rng, build, options);

  // carried fields inside the ranges of the engine and the detector
  spec.mods = 0;
  for (int layer = 0; layer < spec.layers; ++layer) spec.mods |= static_cast<uint16_t>(draw(rng, 1, 4) << (3 * layer));
  spec.k = draw(rng, 1, k_max);
  spec.prune = draw(rng, 0, 2);
  spec.clip = static_cast<uint8_t>(draw(rng, 1, 127));
  spec.sort = coin(rng);
  // zero forcing needs as many antennas as layers
  spec.mmse = spec.antennas < spec.layers || coin(rng);
  return spec;
}

ChainJob make_job(std::mt19937_64& rng, const nks_dmrs::Build& build, int k_max, const JobLimits& limits,
                  uint8_t tag) {
  nks_dmrs::JobOptions options = limits.options;
  options.tag = tag;
  ChainJob job;
  job.spec = chain_spec(rng, build, k_max, options);
  job.job_beats = nks_dmrs::job_packet(job.spec);
  nks_dmrs::scramble_reserved(&job.job_beats, job.spec.layers, rng);
  job.samples = nks_dmrs::sample_packet(job.spec, nks_dmrs::random_style(rng), rng);
  job.symbols = draw(rng, limits.symbols_low, limits.symbols_high);
  job.vectors = draw(rng, limits.vectors_low, limits.vectors_high);
  job.note = nks_dmrs::describe(job.spec);
  return job;
}

void add_header_fault(ChainJob* job, const nks_dmrs::Build& build, std::mt19937_64& rng) {
  // faults of single fields that keep the count, so the sample packet keeps its length
  static const nks_dmrs::HeaderFault kFaults[] = {
      nks_dmrs::HeaderFault::kLayersZero,   nks_dmrs::HeaderFault::kAntennasAbove, nks_dmrs::HeaderFault::kCdmZero,
      nks_dmrs::HeaderFault::kN0Mode,       nks_dmrs::HeaderFault::kSlotAbove,     nks_dmrs::HeaderFault::kSymbolAbove,
      nks_dmrs::HeaderFault::kPortRepeat,   nks_dmrs::HeaderFault::kGroupUnused,   nks_dmrs::HeaderFault::kLastBeat2,
      nks_dmrs::HeaderFault::kLastMissing,
  };
  nks_dmrs::HeaderFault fault = kFaults[draw(rng, 0, static_cast<int>(std::size(kFaults)) - 1)];
  if (fault == nks_dmrs::HeaderFault::kPortRepeat && build.layers < 2) fault = nks_dmrs::HeaderFault::kN0Mode;
  job->job_beats = nks_dmrs::job_packet_faulty(job->spec, fault, build, rng);
  job->header_fault = true;
  job->note = "header fault " + nks_dmrs::fault_name(fault) + ", " + job->note;
}

void add_sample_fault(ChainJob* job, SampleFault fault, uint8_t stray_tag, std::mt19937_64& rng) {
  int beats = static_cast<int>(job->samples.size());
  switch (fault) {
    case SampleFault::kEarlyLast:
      nks_dmrs::early_last(&job->samples, draw(rng, 0, beats - 2));
      break;
    case SampleFault::kMissingLast:
      nks_dmrs::drop_last(&job->samples, draw(rng, 1, 5), rng);
      break;
    case SampleFault::kTagChange:
      // the tail becomes an orphan packet, which the estimator discards
      nks_dmrs::change_tag(&job->samples, draw(rng, 1, beats - 1), stray_tag);
      break;
    case SampleFault::kSkipped:
      job->samples.clear();
      break;
    default:
      break;
  }
  job->sample_fault = fault;
  job->note = fault_text(fault) + ", " + job->note;
}

int complete_blocks(const ChainJob& job) {
  if (job.header_fault) return 0;
  int per_block = job.spec.double_symbol ? 24 : 12;
  int own = 0;
  for (const nks_dmrs::SampleBeat& beat : job.samples) {
    if (beat.tag != job.spec.tag) break;
    ++own;
    if (beat.last) break;
  }
  return std::min(job.spec.count, own / per_block);
}

nks_qrd::ContextInput read_channel(const nks_qrd::Build& build, const std::vector<uint64_t>& beats) {
  nks_qrd::ContextInput input = {};
  if (beats.size() < 3) return input;
  uint64_t head = beats[0];
  input.tag = static_cast<int>(head & 0xFF);
  input.layers = static_cast<int>(head >> 8 & 7);
  input.k = static_cast<int>(head >> 12 & 0x1F);
  input.prune = static_cast<int>(head >> 17 & 3);
  for (int layer = 0; layer < 4; ++layer) input.mods[layer] = static_cast<int>(head >> (20 + 3 * layer) & 7);
  input.antennas = static_cast<int>(head >> 32 & 0xF);
  input.mmse = head >> 36 & 1;
  input.sort = head >> 37 & 1;
  input.clip = static_cast<int>(head >> 48 & 0xFF);
  input.n0_code = static_cast<uint32_t>(beats[1]);
  input.alphas = beats[2];
  for (int layer = 0; layer < std::min(input.layers, build.layers); ++layer) {
    for (int antenna = 0; antenna < std::min(input.antennas, build.antennas); ++antenna) {
      size_t beat = 3 + (layer * build.antennas + antenna) / 2;
      if (beat >= beats.size()) continue;
      uint32_t entry = static_cast<uint32_t>(beats[beat] >> (32 * (antenna % 2)));
      input.h[antenna][layer][0] = static_cast<int16_t>(entry & 0xFFFF);
      input.h[antenna][layer][1] = static_cast<int16_t>(entry >> 16);
    }
  }
  return input;
}

std::vector<uint64_t> with_tag(std::vector<uint64_t> beats, uint8_t tag) {
  if (!beats.empty()) beats[0] = (beats[0] & ~uint64_t{0xFF}) | tag;
  return beats;
}

std::string fault_text(SampleFault fault) {
  switch (fault) {
    case SampleFault::kEarlyLast:
      return "sample TLAST early";
    case SampleFault::kMissingLast:
      return "sample TLAST missing";
    case SampleFault::kTagChange:
      return "sample tag changed";
    case SampleFault::kSkipped:
      return "sample packet skipped";
    default:
      return "clean";
  }
}

}  // namespace nks_dmrs_chain
