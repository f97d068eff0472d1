#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"
#include "nks_qrd_model.h"

namespace nks_chain {

struct Packet {
  std::vector<uint64_t> beats;
  std::vector<uint8_t> last;
  nks_qrd::ContextInput input = {};
  // junk after a packet without TLAST, discarded by the engine
  bool discarded = false;
  // first beat offered once this many vectors have been accepted since reset, -1 for no wait
  int after_vectors = -1;
  // first beat offered only with the next vector, at an edge where both are ready
  bool paired = false;
};

struct Vector {
  uint64_t data[4] = {};
  uint8_t tag = 0;
  bool last = false;
  // offered once this packet has been accepted whole, -1 at once
  int packet = -1;
  // offered only with the paired first beat of the next packet
  bool paired = false;
  // symbols of every channel layer, odd integers, when the vector was formed from them
  bool has_symbols = false;
  int symbols[4][2] = {};
};

// ranges of a random context, every one valid for both blocks unless a fault is asked for
struct HeaderSpec {
  int layers_low = 1;
  int layers_high = 4;
  int antennas_low = 1;
  int antennas_high = 8;
  std::vector<int> mods = {1, 2, 3, 4};
  int mmse = -1;  // -1 random
  int sort = -1;
  int k_low = 1;
  int k_high = 16;
  std::vector<int> prunes = {0, 1, 2};
  int clip_low = 1;
  int clip_high = 127;
  // channel scale as log2 of the standard deviation of a real part
  double scale_low = 3.0;
  double scale_high = 13.0;
  // per-antenna SNR in dB, for the share of contexts that take their N0 from it
  double snr_low = -5.0;
  double snr_high = 40.0;
  // shares of N0 = 0, of the largest code and of a random code, the rest from the SNR
  double zero_noise = 0.05;
  double max_noise = 0.03;
  double random_noise = 0.07;
};

HeaderSpec spec_for(const nks_qrd::Build& engine, const nks::Build& detector);

nks_qrd::ContextInput random_context(const nks_qrd::Build& build, const HeaderSpec& spec, int tag,
                                     std::mt19937_64* rng);

// the channel packet as the bench reads the specification, with random values in every ignored bit
Packet make_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::mt19937_64* rng);
// beats that follow a packet without TLAST, up to and including the next TLAST
Packet junk_packet(int beats, std::mt19937_64* rng);

enum class VectorStyle { kChannel, kRandom, kFullScale, kMixed };

// y = H x + w for random symbols of the context's modulations, random values on unused antennas
Vector make_vector(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, VectorStyle style,
                   std::mt19937_64* rng);
Vector random_vector(uint8_t tag, bool last, std::mt19937_64* rng);

// label bits of a layer's symbols in the detector's bit order, and the mask of its used bits
uint32_t layer_bits(int mod, const int symbol[2], uint32_t* mask);

std::string describe(const nks_qrd::ContextInput& input);
std::string hex(uint64_t value);

}  // namespace nks_chain
