#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "nks_qrd_model.h"

namespace nks_qrd_tb {

struct PacketItem {
  std::vector<uint64_t> beats;
  // TLAST per beat
  std::vector<uint8_t> last;
  nks_qrd::ContextInput input = {};
  std::string note;
  // first beat offered once this many vectors are accepted, -1 for no wait
  int after_vectors = -1;
  // first beat offered only together with a paired vector, at an edge where both transfer
  bool paired = false;
  // idle cycles before the first beat
  int delay = 0;
};

struct VectorItem {
  uint64_t data[4] = {};
  uint8_t tag = 0;
  bool last = false;
  // offered once this packet has been sent whole, -1 at once
  int packet = -1;
  // offered only together with the first beat of the next packet
  bool paired = false;
};

struct Scenario {
  std::vector<PacketItem> packets;
  std::vector<VectorItem> vectors;
  // first vector that waits for this packet or a later one, or for none
  int first_vector(int packet) const;
};

struct ContextSpec {
  int layers_min = 1;
  int layers_max = 4;
  int antennas_min = 1;
  int antennas_max = 8;
  std::vector<int> mods = {1, 2, 3, 4};
  // -1 random, 0 or 1 fixed
  int mmse = -1;
  int sort = -1;
  std::string channel = "mixed";
  std::string noise = "mixed";
};

enum class VectorStyle { kChannel, kRandom, kFullScale, kMixed };

ContextSpec spec_for(const nks_qrd::Build& build);

nks_qrd::ContextInput random_context(const nks_qrd::Build& build, const ContextSpec& spec, std::mt19937_64* rng);

// channel packet as the bench reads the specification, with random values in every ignored bit
std::vector<uint64_t> encode_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input);
void scramble_ignored(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::vector<uint64_t>* beats,
                      std::mt19937_64* rng);
PacketItem make_packet(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, std::mt19937_64* rng);

// y = H x + w for random symbols, or random codes, with random values on unused antennas
VectorItem make_vector(const nks_qrd::Build& build, const nks_qrd::ContextInput& input, VectorStyle style,
                       std::mt19937_64* rng);
VectorItem random_vector(uint8_t tag, bool last, std::mt19937_64* rng);

// a context and its vectors, the last with TLAST; returns the packet index
int add_context(Scenario* scenario, const nks_qrd::Build& build, const nks_qrd::ContextInput& input, int vectors,
                VectorStyle style, std::mt19937_64* rng);

void set_entry(VectorItem* vector, int antenna, int re, int im);
void set_h(nks_qrd::ContextInput* input, int antenna, int layer, int re, int im);

VectorStyle parse_vector_style(const std::string& text);
std::string describe(const nks_qrd::ContextInput& input);
std::string hex(uint64_t value);

}  // namespace nks_qrd_tb
