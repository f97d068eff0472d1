#include <algorithm>
#include <bitset>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "nks_model.h"
#include "stimulus.h"

namespace {

// ALPHA_LO and ALPHA_HI after reset, the first alpha set
const uint32_t kResetAlphas[2] = {0x535A6066, 0x4040464D};

struct Beat {
  uint64_t user;
  nks::Llr256 data;
};

bool read_dump(const std::string& path, std::map<int, Beat>* beats, std::string* error) {
  std::ifstream input(path);
  if (!input) {
    *error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream words(line);
    std::string kind;
    int index = 0;
    Beat beat = {};
    if (!(words >> kind >> index) || kind != "beat") continue;
    words >> std::hex >> beat.user >> beat.data.w[0] >> beat.data.w[1] >> beat.data.w[2] >> beat.data.w[3];
    if (!words) {
      *error = path + ": bad line '" + line + "'";
      return false;
    }
    (*beats)[index] = beat;
  }
  return true;
}

int bit_errors(const nks::ContextFields& fields, const nks_tb::VectorItem& vector, uint64_t user, long* bits) {
  uint32_t mask = 0;
  uint32_t sent = 0;
  nks_tb::sent_bits(fields, vector.sent, &mask, &sent);
  *bits += static_cast<long>(std::bitset<32>(mask).count());
  return static_cast<int>(std::bitset<32>((static_cast<uint32_t>(user) ^ sent) & mask).count());
}

// LLR NMSE of the dumped beats against the double-precision K-best, on unclipped values
int nmse(const nks::Build& build, const nks_tb::Scenario& scenario, const std::map<int, Beat>& beats,
         double limit_db) {
  double error = 0.0;
  double power = 0.0;
  long entries = 0;
  long excluded = 0;
  long mismatches = 0;
  long hard_agree = 0;
  long saturated = 0;
  long fallbacks = 0;
  std::vector<double> vector_errors;
  double small_diagonal_error = 0.0;
  long small_diagonal_vectors = 0;
  for (const auto& [index, beat] : beats) {
    const nks_tb::VectorItem& vector = scenario.vectors.at(index);
    const nks::ContextFields& fields = scenario.contexts.at(vector.context).fields;

    nks::OutBeat exact = nks::detect(build, fields, vector.z, vector.tag, vector.last, kResetAlphas);
    bool same = static_cast<uint64_t>(exact.user) == beat.user;
    for (int word = 0; word < 4; ++word) same = same && exact.data.w[word] == beat.data.w[word];
    mismatches += !same;

    double z[8];
    for (int row = 0; row < 8; ++row) z[row] = vector.z[row];
    nks::SoftResult soft = nks::detect_double(build, fields, z, fields.prune != 0, kResetAlphas);
    hard_agree += static_cast<uint32_t>(beat.user) == soft.hard;
    saturated += (beat.user & nks::tuser::kSaturated) != 0;
    fallbacks += (beat.user & nks::tuser::kFallback) != 0;

    double vector_error = 0.0;
    for (int layer = 0; layer < fields.layers; ++layer) {
      for (int bit = 0; bit < 2 * fields.mod[layer]; ++bit) {
        int position = 8 * layer + bit;
        int value = beat.data.byte(position);
        double reference = soft.llr[position];
        if ((soft.no_counter >> position) & 1 || std::abs(value) >= fields.clip ||
            std::fabs(reference) >= fields.clip) {
          ++excluded;
          continue;
        }
        vector_error += (value - reference) * (value - reference);
        power += reference * reference;
        ++entries;
      }
    }
    error += vector_error;
    vector_errors.push_back(vector_error);

    // contexts with an active diagonal under 200, a grid diagonal of 25 or less
    bool small_diagonal = false;
    for (int row = 0; row < 2 * fields.layers; ++row) small_diagonal = small_diagonal || fields.r[row][row] < 200;
    if (small_diagonal) {
      small_diagonal_error += vector_error;
      ++small_diagonal_vectors;
    }
  }

  std::sort(vector_errors.begin(), vector_errors.end(), std::greater<double>());
  double worst = 0.0;
  for (size_t rank = 0; rank < vector_errors.size() && rank < 50; ++rank) worst += vector_errors[rank];
  double db = power > 0 ? 10.0 * std::log10(std::max(error, 1e-300) / power) : INFINITY;
  std::printf("vectors=%zu llrs=%ld excluded=%ld nmse_db=%.2f limit_db=%.1f hard_agree=%ld saturated=%ld "
              "fallback=%ld model_mismatch=%ld\n",
              beats.size(), entries, excluded, db, limit_db, hard_agree, saturated, fallbacks, mismatches);
  if (error > 0) {
    std::printf("share of the error: worst 50 vectors %.2f, %ld vectors with a diagonal under 200 %.2f\n",
                worst / error, small_diagonal_vectors, small_diagonal_error / error);
  }
  if (beats.size() != scenario.vectors.size()) {
    std::printf("error: %zu beats for %zu vectors\n", beats.size(), scenario.vectors.size());
    return 1;
  }
  if (mismatches > 0 || entries == 0) return 1;
  return db <= limit_db ? 0 : 1;
}

// bit-exact model with pruning off, on (first alpha set from the reset registers) and on without the floor
int prune(const nks::Build& build, const nks_tb::Scenario& scenario) {
  struct Setting {
    const char* name;
    int prune;
    nks::Floor floor;
    long bit_errors = 0;
    long bits = 0;
    long fallbacks = 0;
    long expansions = 0;
    long children = 0;
  };
  Setting settings[] = {{"off", 0, nks::kBlockFloor}, {"on", 1, nks::kBlockFloor}, {"nofloor", 1, nks::Floor::kNone}};
  for (const nks_tb::VectorItem& vector : scenario.vectors) {
    nks::ContextFields fields = scenario.contexts.at(vector.context).fields;
    for (Setting& setting : settings) {
      fields.prune = setting.prune;
      nks::Stats stats = {};
      nks::OutBeat beat =
          nks::detect(build, fields, vector.z, vector.tag, vector.last, kResetAlphas, &stats, setting.floor);
      setting.bit_errors += bit_errors(fields, vector, beat.user, &setting.bits);
      setting.fallbacks += stats.fallback;
      setting.expansions += stats.expansions;
      setting.children += stats.children - stats.pruned;
    }
  }
  for (const Setting& setting : settings) {
    std::printf("setting=%s vectors=%zu bit_errors=%ld bits=%ld fallback=%ld expansions=%ld kept_children=%ld\n",
                setting.name, scenario.vectors.size(), setting.bit_errors, setting.bits, setting.fallbacks,
                setting.expansions, setting.children);
  }
  return 0;
}

struct Candidate {
  int symbol[8];
  double metric;
};

// max-log LLRs, without rounding or clip, of a candidate list whose first entry is the hard decision
void candidate_llrs(const nks::ContextFields& fields, const std::vector<Candidate>& candidates, double llr[32],
                    uint32_t* no_counter) {
  double scale = fields.nvr / std::ldexp(1.0, fields.shift);
  const Candidate& hard = candidates.front();
  *no_counter = 0;
  for (int layer = 0; layer < fields.layers; ++layer) {
    int m = fields.mod[layer];
    for (int bit = 0; bit < 2 * m; ++bit) {
      auto bit_of = [&](const Candidate& path) {
        return (nks::label(m, path.symbol[2 * layer + (bit & 1)]) >> (m - 1 - bit / 2)) & 1;
      };
      uint32_t hard_bit = bit_of(hard);
      double other = INFINITY;
      for (const Candidate& path : candidates) {
        if (bit_of(path) != hard_bit) other = std::min(other, path.metric);
      }
      int position = 8 * layer + bit;
      if (std::isinf(other)) *no_counter |= 1u << position;
      double magnitude = std::isinf(other) ? fields.clip : (other - hard.metric) * scale;
      llr[position] = hard_bit ? -magnitude : magnitude;
    }
  }
}

// real metric of a path on the true diagonal, in the block's unit
double real_metric(const nks::ContextFields& fields, const int16_t z[8], const int symbol[8]) {
  int rows = 2 * fields.layers;
  double total = 0.0;
  for (int row = 0; row < rows; ++row) {
    double residual = z[row];
    for (int column = row; column < rows; ++column) residual -= fields.r[row][column] * symbol[column];
    total += (residual / 8) * (residual / 8);
  }
  return total;
}

// Splits the model's LLR error against the double-precision K-best. Every part uses the LLRs that
// the full comparison keeps. "unrounded" takes the bit-exact metrics without the LLR rounding,
// "same list" takes real metrics on the bit-exact model's candidates, so what it leaves is the
// list difference, and the step between the two is the metric quantization.
int nmse_parts(const nks::Build& build, const nks_tb::Scenario& scenario) {
  double power = 0.0;
  double error_full = 0.0;
  double error_unrounded = 0.0;
  double error_same_list = 0.0;
  long entries = 0;
  long list_differs = 0;
  long hard_differs = 0;
  long vectors = 0;
  for (const nks_tb::VectorItem& vector : scenario.vectors) {
    const nks::ContextFields& fields = scenario.contexts.at(vector.context).fields;
    nks::Stats stats = {};
    nks::OutBeat beat = nks::detect(build, fields, vector.z, vector.tag, vector.last, kResetAlphas, &stats);
    double z[8];
    for (int row = 0; row < 8; ++row) z[row] = vector.z[row];
    nks::SoftResult soft = nks::detect_double(build, fields, z, fields.prune != 0, kResetAlphas);
    ++vectors;

    // candidates in model order, the hard decision first
    std::vector<Candidate> exact;
    std::vector<Candidate> real;
    bool babai_first = stats.final_count == 0 || stats.babai_metric < stats.final_metric[0];
    auto add = [&](const int symbol[8], uint32_t metric, bool front) {
      Candidate path = {};
      std::copy(symbol, symbol + 8, path.symbol);
      path.metric = metric;
      Candidate path_real = path;
      path_real.metric = real_metric(fields, vector.z, symbol);
      exact.insert(front ? exact.begin() : exact.end(), path);
      real.insert(front ? real.begin() : real.end(), path_real);
    };
    for (int rank = 0; rank < stats.final_count; ++rank) add(stats.final_symbol[rank], stats.final_metric[rank], false);
    add(stats.babai_symbol, stats.babai_metric, babai_first);
    // real metrics can reorder the hard decision
    std::stable_sort(real.begin(), real.end(), [](const Candidate& a, const Candidate& b) { return a.metric < b.metric; });

    double unrounded[32];
    double same_list[32];
    uint32_t no_counter_exact = 0;
    uint32_t no_counter_real = 0;
    candidate_llrs(fields, exact, unrounded, &no_counter_exact);
    candidate_llrs(fields, real, same_list, &no_counter_real);

    hard_differs += static_cast<uint32_t>(beat.user) != soft.hard;
    bool differs = false;
    for (int layer = 0; layer < fields.layers; ++layer) {
      for (int bit = 0; bit < 2 * fields.mod[layer]; ++bit) {
        int position = 8 * layer + bit;
        int value = beat.data.byte(position);
        double reference = soft.llr[position];
        if ((soft.no_counter >> position) & 1 || std::abs(value) >= fields.clip ||
            std::fabs(reference) >= fields.clip) {
          continue;
        }
        double clip = fields.clip;
        double rounded_free = std::max(-clip, std::min(clip, unrounded[position]));
        double list_only = std::max(-clip, std::min(clip, same_list[position]));
        error_full += (value - reference) * (value - reference);
        error_unrounded += (rounded_free - reference) * (rounded_free - reference);
        error_same_list += (list_only - reference) * (list_only - reference);
        differs = differs || std::fabs(list_only - reference) > 1e-6 * std::max(1.0, std::fabs(reference));
        power += reference * reference;
        ++entries;
      }
    }
    list_differs += differs;
  }
  auto db = [&](double error) { return error > 0 ? 10.0 * std::log10(error / power) : -INFINITY; };
  std::printf("vectors=%ld llrs=%ld nmse_db=%.2f unrounded_db=%.2f same_list_db=%.2f "
              "vectors_with_list_difference=%ld hard_differs=%ld\n",
              vectors, entries, db(error_full), db(error_unrounded), db(error_same_list), list_differs, hard_differs);
  return entries > 0 ? 0 : 1;
}

// bit-exact model with pruning off, and on with every threshold floor for both alpha sets
int floors(const nks::Build& build, const nks_tb::Scenario& scenario) {
  const uint32_t kAggressiveAlphas[2] = {0x40404040, 0x40404040};
  const nks::Floor kFloors[] = {nks::Floor::kNone,          nks::Floor::kPartial, nks::Floor::kEighth,
                                nks::Floor::kQuarter,       nks::Floor::kHalf,    nks::Floor::kThreeQuarters,
                                nks::Floor::kTotal,         nks::Floor::kCoefficient};
  struct Setting {
    std::string name;
    int prune;
    const uint32_t* alphas;
    nks::Floor floor;
    long bit_errors = 0;
    long bits = 0;
    long fallbacks = 0;
    long expansions = 0;
    long children = 0;
  };
  std::vector<Setting> settings;
  settings.push_back({"off", 0, kResetAlphas, nks::kBlockFloor});
  for (const auto& [set, alphas] : {std::pair<const char*, const uint32_t*>{"first", kResetAlphas},
                                    std::pair<const char*, const uint32_t*>{"aggressive", kAggressiveAlphas}}) {
    for (nks::Floor floor : kFloors) {
      settings.push_back({std::string(set) + "-" + nks::floor_name(floor), 1, alphas, floor});
    }
  }

  for (const nks_tb::VectorItem& vector : scenario.vectors) {
    nks::ContextFields fields = scenario.contexts.at(vector.context).fields;
    for (Setting& setting : settings) {
      fields.prune = setting.prune;
      nks::Stats stats = {};
      nks::OutBeat beat =
          nks::detect(build, fields, vector.z, vector.tag, vector.last, setting.alphas, &stats, setting.floor);
      setting.bit_errors += bit_errors(fields, vector, beat.user, &setting.bits);
      setting.fallbacks += stats.fallback;
      setting.expansions += stats.expansions;
      setting.children += stats.children - stats.pruned;
    }
  }
  for (const Setting& setting : settings) {
    std::printf("setting=%s vectors=%zu bit_errors=%ld bits=%ld fallback=%ld expansions=%ld kept_children=%ld\n",
                setting.name.c_str(), scenario.vectors.size(), setting.bit_errors, setting.bits, setting.fallbacks,
                setting.expansions, setting.children);
  }
  return 0;
}

int usage() {
  std::fprintf(stderr,
               "usage: perf_model nmse large|small CASE DUMP LIMIT_DB\n"
               "       perf_model prune large|small CASE\n"
               "       perf_model floors large|small CASE\n"
               "       perf_model nmse-model large|small CASE LIMIT_DB\n"
               "       perf_model nmse-parts large|small CASE\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 4) return usage();
  std::string mode = argv[1];
  std::string build_name = argv[2];
  nks::Build build = build_name == "small" ? nks::Build::small() : nks::Build::large();
  nks_tb::Scenario scenario;
  std::string error;
  if (!nks_tb::read_case_file(argv[3], build, &scenario, &error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }

  if (mode == "nmse" && argc == 6) {
    std::map<int, Beat> beats;
    if (!read_dump(argv[4], &beats, &error)) {
      std::fprintf(stderr, "error: %s\n", error.c_str());
      return 2;
    }
    return nmse(build, scenario, beats, std::atof(argv[5]));
  }
  if (mode == "prune" && argc == 4) return prune(build, scenario);
  if (mode == "floors" && argc == 4) return floors(build, scenario);
  if (mode == "nmse-parts" && argc == 4) return nmse_parts(build, scenario);

  // the bit-exact model's beats in place of a dump, an estimate of what the RTL will give
  if (mode == "nmse-model" && argc == 5) {
    std::map<int, Beat> beats;
    for (size_t index = 0; index < scenario.vectors.size(); ++index) {
      const nks_tb::VectorItem& vector = scenario.vectors[index];
      const nks::ContextFields& fields = scenario.contexts.at(vector.context).fields;
      nks::OutBeat exact = nks::detect(build, fields, vector.z, vector.tag, vector.last, kResetAlphas);
      beats[static_cast<int>(index)] = Beat{exact.user, exact.data};
    }
    return nmse(build, scenario, beats, std::atof(argv[4]));
  }
  return usage();
}
