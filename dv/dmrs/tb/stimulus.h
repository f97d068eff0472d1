#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "nks_dmrs_model.h"

namespace nks_dmrs {

// defaults give a legal one-layer, one-antenna, one-block job
struct JobSpec {
  uint8_t tag = 0;
  int layers = 1;
  int antennas = 1;
  std::array<int, 4> ports = {0, 1, 2, 3};
  bool type2 = false;
  bool double_symbol = false;
  int cdm = 2;
  bool smooth = false;
  int n0_mode = 0;
  int start = 0;
  int count = 1;
  int slot = 0;
  int symbol = 2;
  std::array<uint16_t, 3> nid = {0, 0, 0};
  std::array<int, 3> scid = {0, 0, 0};
  std::array<int, 3> lambda = {0, 0, 0};
  uint32_t job_n0 = 0;
  uint16_t mods = 0;  // three bits per layer, layer 0 low
  int k = 0;
  int prune = 0;
  bool mmse = false;
  bool sort = false;
  uint8_t clip = 0;
  uint64_t alphas = 0;
};

// five beats, TLAST on beat 4, reserved bits zero
std::vector<Beat> job_packet(const JobSpec& spec);
// random values in every reserved bit and in the port fields of layers at or above n
void scramble_reserved(std::vector<Beat>* beats, int layers, std::mt19937_64& rng);

// port tables, written again here so that the stimulus does not lean on the model
int group_of(bool type2, int port);
int cover_f(bool type2, int port);  // w_f(1)
int cover_t(bool type2, int port);  // w_t(1)
int port_limit(bool type2);         // ports per type
bool port_allowed(bool type2, bool double_symbol, int cdm, int port);
int used_groups(const JobSpec& spec);  // bit g set for a used CDM group
int sample_beats(const JobSpec& spec);
bool legal(const JobSpec& spec, const Build& build);

enum class Scrambling { kRandom, kSame, kGroupDependent, kPerGroup };

// -1 draws the field at random
struct JobOptions {
  int type = -1;      // 1 or 2
  int duration = -1;  // 1 or 2 symbols
  int cdm = -1;
  int layers_min = 1;
  int layers_max = 4;
  int antennas_min = 1;
  int antennas_max = 8;
  int count_min = 1;
  int count_max = 275;
  int start = -1;
  int smooth = -1;
  int n0_mode = -1;
  int slot = -1;
  int symbol = -1;
  int tag = -1;
  Scrambling scrambling = Scrambling::kRandom;
  // prefer ports spread over every allowed CDM group
  bool spread_groups = false;
  // fixed ports of the layers (its size sets the layer count), empty for random
  std::vector<int> ports;
};

// always legal for the build; an option that cannot be met is widened
JobSpec random_job(std::mt19937_64& rng, const Build& build, const JobOptions& options);
// scrambling fields of the three groups under one of the rules
void set_scrambling(JobSpec* spec, Scrambling scrambling, std::mt19937_64& rng);

enum class SampleKind { kChannel, kRandom, kZero, kFullScale, kExtreme };
enum class Fading { kFlat, kBlock, kSelective };

struct SampleStyle {
  SampleKind kind = SampleKind::kChannel;
  // kFlat keeps one H for the whole job, kBlock draws one per block, kSelective
  // follows a tapped-delay-line channel over the subcarriers; kFullScale keeps
  // its pattern for the job under kFlat and redraws it per block otherwise
  Fading fading = Fading::kBlock;
  // per layer and antenna, |h|^2 against N0
  double snr_db = 20.0;
  bool noise = true;
  // rms per real part of a data element carrying every layer at unit power
  double level = 2048.0;
  double delay_spread_ns = 100.0;
  double timing_offset_ns = 0.0;
  // uniform 16-bit codes on unused-group subcarriers and antennas at or above m,
  // otherwise Gaussian codes at the level
  bool random_unused = true;
};

// channel style at a random SNR, level and fading, or now and then another kind
SampleStyle random_style(std::mt19937_64& rng);

// one beat per subcarrier, blocks of 12 or 12 + 12, TUSER the base tag, TLAST on the last
std::vector<SampleBeat> sample_packet(const JobSpec& spec, const SampleStyle& style, std::mt19937_64& rng);

// the sequence bits c(0) to c(length - 1), stepped bit by bit
std::vector<uint8_t> gold_bits(uint32_t init, size_t length);
uint32_t gold_init(int slot, int symbol, int nid, int scid, int lambda);

// every header check of the specification, each failing alone where the
// fields allow it
enum class HeaderFault {
  kLayersZero,
  kLayersAbove,
  kAntennasZero,
  kAntennasAbove,
  kCdmZero,
  kCdmType1,
  kN0Mode,
  kStartAbove,
  kCountZero,
  kCountAbove,
  kEndAbove,
  kSlotAbove,
  kSymbolAbove,
  kSymbolDouble,
  kPortType1,
  kPortType2,
  kPortSingle,
  kPortRepeat,
  kGroupUnused,
  kLastBeat0,
  kLastBeat1,
  kLastBeat2,
  kLastBeat3,
  kLastMissing,
};
const std::vector<HeaderFault>& header_faults();
std::string fault_name(HeaderFault fault);

// the fields of the faulty job (unchanged for the TLAST faults)
JobSpec with_fault(const JobSpec& spec, HeaderFault fault, const Build& build, std::mt19937_64& rng);
// Early TLAST ends the packet at that beat. Missing TLAST is followed by one to
// three junk beats, the last with TLAST, so that the next job packet survives.
std::vector<Beat> job_packet_faulty(const JobSpec& spec, HeaderFault fault, std::mt19937_64& rng);
// the same on a build, where kLayersAbove and kAntennasAbove need its limits
std::vector<Beat> job_packet_faulty(const JobSpec& spec, HeaderFault fault, const Build& build,
                                    std::mt19937_64& rng);

// sample packet mutators
// TLAST cleared on the last beat, then `extra` beats of the same tag, the last with TLAST
void drop_last(std::vector<SampleBeat>* packet, int extra, std::mt19937_64& rng);
// TLAST on beat `beat`, the rest cut off
void early_last(std::vector<SampleBeat>* packet, int beat);
// TUSER changed from beat `beat` on
void change_tag(std::vector<SampleBeat>* packet, int beat, uint8_t tag);
// uniform random beats with one tag, TLAST on the last
std::vector<SampleBeat> orphan_packet(uint8_t tag, int beats, std::mt19937_64& rng);

std::string describe(const JobSpec& spec);

}  // namespace nks_dmrs
