#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"

namespace nks_tb {

struct ContextItem {
  nks::ContextFields fields;
  std::vector<uint64_t> beats;
  // TLAST per beat, empty for TLAST on the last beat only
  std::vector<bool> last;
  // first beat offered once this many vectors are accepted, -1 for no wait
  int after_vectors = -1;
  // and then only in a cycle where the next vector is offered with vec_tready high
  bool at_vector_edge = false;
  // and then held back for this many more cycles
  int delay = 0;
};

struct VectorItem {
  int16_t z[8];
  uint8_t tag;
  bool last;
  int context;
  bool has_sent;
  int8_t sent[8];
  // presented once this many beats of its own context are accepted, -1 for the whole packet
  int after_beats = -1;
};

struct Scenario {
  std::vector<ContextItem> contexts;
  std::vector<VectorItem> vectors;
  int first_vector(int context) const;
};

enum class Style { kMixed, kChannel, kQuiet, kFullScale, kTiny };

struct RandomSpec {
  int layers_min = 1;
  int layers_max = 4;
  std::vector<int> k = {2};
  std::vector<int> prune = {0};
  int vectors_per_context = 12;
  bool random_vector_count = false;
  Style style = Style::kMixed;
  bool garbage = true;
  bool random_alpha = true;
  int clip = 0;
};

// header fields and R as the packet carries them
std::vector<uint64_t> encode_fields(const nks::Build& build, const nks::ContextFields& fields);

// random values in the bits the specification ignores
void scramble_ignored(const nks::Build& build, std::vector<uint64_t>* beats, std::mt19937_64* rng);

void add_random_contexts(Scenario* scenario, const nks::Build& build, const RandomSpec& spec,
                         std::mt19937_64* rng, int count);

bool read_case_file(const std::string& path, const nks::Build& build, Scenario* scenario,
                    std::string* error);

uint32_t label_of(int bits, int symbol);

// TUSER hard-bit mask and value that the sent symbols stand for
void sent_bits(const nks::ContextFields& fields, const int8_t sent[8], uint32_t* mask, uint32_t* bits);

std::string describe(const nks::ContextFields& fields, const nks::Build& build);
std::string describe(const VectorItem& vector);

Style parse_style(const std::string& text);

}  // namespace nks_tb
