#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "chain/stimulus.h"
#include "dmrs/tb/stimulus.h"

namespace nks_dmrs_chain {

enum class SampleFault { kNone, kEarlyLast, kMissingLast, kTagChange, kSkipped };

// one DMRS occasion and the data symbols that use its estimates
struct ChainJob {
  nks_dmrs::JobSpec spec;
  std::vector<nks_dmrs::Beat> job_beats;
  std::vector<nks_dmrs::SampleBeat> samples;
  bool header_fault = false;
  SampleFault sample_fault = SampleFault::kNone;
  // data symbols of the slot, the first on the estimator's packets and the rest on replays
  int symbols = 1;
  // vectors per block and data symbol, TLAST on the last
  int vectors = 12;
  std::string note;
};

// ranges of a random chain job
struct JobLimits {
  nks_dmrs::JobOptions options;
  int symbols_low = 1;
  int symbols_high = 1;
  int vectors_low = 12;
  int vectors_high = 12;
};

// a legal estimator job whose carried fields the engine and the detector accept
nks_dmrs::JobSpec chain_spec(std::mt19937_64& rng, const nks_dmrs::Build& build, int k_max,
                             const nks_dmrs::JobOptions& options);

ChainJob make_job(std::mt19937_64& rng, const nks_dmrs::Build& build, int k_max, const JobLimits& limits,
                  uint8_t tag);
// the same job with a header fault that leaves its block count legal
void add_header_fault(ChainJob* job, const nks_dmrs::Build& build, std::mt19937_64& rng);
void add_sample_fault(ChainJob* job, SampleFault fault, uint8_t stray_tag, std::mt19937_64& rng);

// blocks that leave as good packets, the rest of the job's count poisoned
int complete_blocks(const ChainJob& job);

// the engine's reading of a channel packet, for the host's data vectors
nks_qrd::ContextInput read_channel(const nks_qrd::Build& build, const std::vector<uint64_t>& beats);
std::vector<uint64_t> with_tag(std::vector<uint64_t> beats, uint8_t tag);

std::string fault_text(SampleFault fault);

}  // namespace nks_dmrs_chain
