#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>

namespace nks_tb {

namespace {

int16_t clamp16(double value) {
  return static_cast<int16_t>(std::lround(std::min(32767.0, std::max(-32768.0, value))));
}

int uniform(std::mt19937_64* rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(*rng);
}

double real_uniform(std::mt19937_64* rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(*rng);
}

int random_symbol(std::mt19937_64* rng, int bits) {
  int points = 1 << bits;
  return 2 * uniform(rng, 0, points - 1) - (points - 1);
}

int entries_of(const nks::Build& build) { return build.levels * (build.levels + 1) / 2; }

Style pick_style(Style style, std::mt19937_64* rng) {
  if (style != Style::kMixed) return style;
  int draw = uniform(rng, 0, 99);
  if (draw < 60) return Style::kChannel;
  if (draw < 75) return Style::kQuiet;
  if (draw < 90) return Style::kFullScale;
  return Style::kTiny;
}

}  // namespace

int Scenario::first_vector(int context) const {
  for (size_t index = 0; index < vectors.size(); ++index) {
    if (vectors[index].context >= context) return static_cast<int>(index);
  }
  return static_cast<int>(vectors.size());
}

std::vector<uint64_t> encode_fields(const nks::Build& build, const nks::ContextFields& fields) {
  std::vector<uint64_t> beats;
  uint64_t header = fields.tag;
  header |= static_cast<uint64_t>(fields.layers & 0x7) << 8;
  header |= static_cast<uint64_t>(fields.k & 0x1F) << 12;
  header |= static_cast<uint64_t>(fields.prune & 0x3) << 17;
  for (int layer = 0; layer < 4; ++layer) {
    header |= static_cast<uint64_t>(fields.mod[layer] & 0x7) << (20 + 3 * layer);
  }
  header |= static_cast<uint64_t>(fields.nvr) << 32;
  header |= static_cast<uint64_t>(fields.clip) << 48;
  header |= static_cast<uint64_t>(fields.shift & 0x3F) << 56;
  beats.push_back(header);

  uint64_t alphas = 0;
  for (int depth = 0; depth < 8; ++depth) alphas |= static_cast<uint64_t>(fields.alpha[depth]) << (8 * depth);
  beats.push_back(alphas);

  int position = 0;
  for (int row = 0; row < build.levels; ++row) {
    for (int col = row; col < build.levels; ++col) {
      if (position % 4 == 0) beats.push_back(0);
      uint64_t entry = static_cast<uint16_t>(fields.r[row][col]);
      beats.back() |= entry << (16 * (position % 4));
      ++position;
    }
  }
  return beats;
}

void scramble_ignored(const nks::Build& build, std::vector<uint64_t>* beats, std::mt19937_64* rng) {
  uint64_t reserved = (1ull << 11) | (1ull << 19) | (3ull << 62);
  (*beats)[0] = ((*beats)[0] & ~reserved) | ((*rng)() & reserved);
  int used = entries_of(build) % 4;
  if (used != 0) {
    uint64_t keep = (1ull << (16 * used)) - 1;
    beats->back() = (beats->back() & keep) | ((*rng)() & ~keep);
  }
}

void add_random_contexts(Scenario* scenario, const nks::Build& build, const RandomSpec& spec,
                         std::mt19937_64* rng, int count) {
  int tag = scenario->contexts.empty() ? uniform(rng, 0, 255) : scenario->contexts.back().fields.tag;
  for (int index = 0; index < count; ++index) {
    ContextItem item = {};
    nks::ContextFields& fields = item.fields;
    tag = (tag + uniform(rng, 1, 3)) & 0xFF;
    fields.tag = static_cast<uint8_t>(tag);
    fields.layers = uniform(rng, std::max(1, spec.layers_min), std::min(build.layers, spec.layers_max));
    fields.k = std::min(build.k_max, spec.k[uniform(rng, 0, static_cast<int>(spec.k.size()) - 1)]);
    fields.prune = spec.prune[uniform(rng, 0, static_cast<int>(spec.prune.size()) - 1)];
    for (int layer = 0; layer < 4; ++layer) {
      bool active = layer < fields.layers;
      fields.mod[layer] = active ? uniform(rng, 1, 4) : (spec.garbage ? uniform(rng, 0, 7) : 0);
    }
    fields.nvr = static_cast<uint16_t>(uniform(rng, 0, 3) == 0 ? uniform(rng, 1, 255) : uniform(rng, 0, 65535));
    fields.clip = static_cast<uint8_t>(spec.clip ? spec.clip : (uniform(rng, 0, 9) < 7 ? 127 : uniform(rng, 1, 127)));
    fields.shift = uniform(rng, 0, 9) == 0 ? uniform(rng, 0, 63) : uniform(rng, 4, 24);
    static const uint8_t first_set[8] = {102, 96, 90, 83, 77, 70, 64, 64};
    for (int depth = 0; depth < 8; ++depth) {
      fields.alpha[depth] = spec.random_alpha ? static_cast<uint8_t>(uniform(rng, 32, 192)) : first_set[depth];
    }

    // channel
    Style style = pick_style(spec.style, rng);
    int active = 2 * fields.layers;
    double amplitude = std::ldexp(real_uniform(rng, 0.5, 1.0), uniform(rng, 6, 12));
    double snr_db = style == Style::kQuiet ? real_uniform(rng, 35.0, 45.0) : real_uniform(rng, 0.0, 40.0);
    if (style == Style::kQuiet) amplitude = std::ldexp(real_uniform(rng, 0.5, 1.0), uniform(rng, 8, 10));
    double noise = amplitude * std::pow(10.0, -snr_db / 20.0);
    bool loud = style == Style::kTiny && uniform(rng, 0, 1) == 1;
    for (int row = 0; row < build.levels; ++row) {
      for (int col = 0; col < build.levels; ++col) {
        int16_t value = 0;
        bool inside = row < active && col < active;
        if (col < row) {
          value = 0;
        } else if (!inside) {
          value = spec.garbage ? static_cast<int16_t>(uniform(rng, -32768, 32767)) : 0;
        } else if (style == Style::kFullScale) {
          value = static_cast<int16_t>(row == col ? uniform(rng, 0, 32767) : uniform(rng, -32768, 32767));
        } else if (style == Style::kTiny) {
          value = static_cast<int16_t>(row == col ? uniform(rng, 0, 15) : uniform(rng, -16, 16));
        } else if (row == col) {
          value = clamp16(real_uniform(rng, amplitude / 8.0, amplitude));
        } else {
          value = clamp16(real_uniform(rng, -amplitude / 2.0, amplitude / 2.0));
        }
        fields.r[row][col] = value;
      }
    }
    item.beats = encode_fields(build, fields);

    int context = static_cast<int>(scenario->contexts.size());
    scenario->contexts.push_back(item);

    int vectors = spec.random_vector_count ? uniform(rng, 1, 24) : spec.vectors_per_context;
    std::normal_distribution<double> gauss(0.0, 1.0);
    for (int count = 0; count < vectors; ++count) {
      VectorItem vector = {};
      vector.tag = fields.tag;
      vector.last = count == vectors - 1;
      vector.context = context;
      vector.has_sent = style != Style::kFullScale && !loud;
      for (int row = 0; row < build.layers * 2; ++row) {
        int layer = row / 2;
        vector.sent[row] = row < active ? static_cast<int8_t>(random_symbol(rng, fields.mod[layer])) : 0;
      }
      for (int row = 0; row < 8; ++row) {
        if (row >= active) {
          vector.z[row] = spec.garbage ? static_cast<int16_t>(uniform(rng, -32768, 32767)) : 0;
        } else if (style == Style::kFullScale || loud) {
          vector.z[row] = static_cast<int16_t>(uniform(rng, -32768, 32767));
        } else {
          double sum = 0.0;
          for (int col = row; col < active; ++col) sum += fields.r[row][col] * static_cast<double>(vector.sent[col]);
          double spread = style == Style::kTiny ? 4.0 : noise;
          vector.z[row] = clamp16(sum + spread * gauss(*rng));
        }
      }
      scenario->vectors.push_back(vector);
    }
  }
}

bool read_case_file(const std::string& path, const nks::Build& build, Scenario* scenario,
                    std::string* error) {
  std::ifstream input(path);
  if (!input) {
    *error = "cannot open " + path;
    return false;
  }
  std::string line;
  int line_number = 0;
  bool build_seen = false;
  while (std::getline(input, line)) {
    ++line_number;
    std::istringstream words(line);
    std::string kind;
    if (!(words >> kind) || kind[0] == '#') continue;
    std::string where = path + ":" + std::to_string(line_number) + ": ";
    if (kind == "build") {
      std::string name;
      words >> name;
      bool small = build.layers == 2;
      if (name != (small ? "small" : "large")) {
        *error = where + "case is for the " + name + " build";
        return false;
      }
      build_seen = true;
    } else if (kind == "context") {
      if (!build_seen) {
        *error = where + "context before the build line";
        return false;
      }
      int head[19];
      for (int& value : head) words >> value;
      std::string marker;
      words >> marker;
      if (!words || marker != "r") {
        *error = where + "bad context line";
        return false;
      }
      ContextItem item = {};
      nks::ContextFields& fields = item.fields;
      fields.tag = static_cast<uint8_t>(head[0]);
      fields.layers = head[1];
      fields.k = head[2];
      fields.prune = head[3];
      for (int layer = 0; layer < 4; ++layer) fields.mod[layer] = head[4 + layer];
      fields.nvr = static_cast<uint16_t>(head[8]);
      fields.clip = static_cast<uint8_t>(head[9]);
      fields.shift = head[10];
      for (int depth = 0; depth < 8; ++depth) fields.alpha[depth] = static_cast<uint8_t>(head[11 + depth]);
      for (int row = 0; row < build.levels; ++row) {
        for (int col = row; col < build.levels; ++col) {
          int value = 0;
          if (!(words >> value)) {
            *error = where + "short R triangle";
            return false;
          }
          fields.r[row][col] = static_cast<int16_t>(value);
        }
      }
      item.beats = encode_fields(build, fields);
      scenario->contexts.push_back(item);
    } else if (kind == "meta") {
      continue;
    } else if (kind == "vector") {
      if (scenario->contexts.empty()) {
        *error = where + "vector before any context";
        return false;
      }
      VectorItem vector = {};
      int tag = 0;
      int last = 0;
      std::string z_marker;
      std::string s_marker;
      words >> tag >> last >> z_marker;
      for (int16_t& value : vector.z) {
        int entry = 0;
        words >> entry;
        value = static_cast<int16_t>(entry);
      }
      words >> s_marker;
      for (int8_t& value : vector.sent) {
        int symbol = 0;
        words >> symbol;
        value = static_cast<int8_t>(symbol);
      }
      if (!words || z_marker != "z" || s_marker != "s") {
        *error = where + "bad vector line";
        return false;
      }
      vector.tag = static_cast<uint8_t>(tag);
      vector.last = last != 0;
      vector.context = static_cast<int>(scenario->contexts.size()) - 1;
      vector.has_sent = true;
      scenario->vectors.push_back(vector);
    } else {
      *error = where + "unknown line kind " + kind;
      return false;
    }
  }
  if (scenario->contexts.empty()) {
    *error = path + ": no contexts";
    return false;
  }
  return true;
}

uint32_t label_of(int bits, int symbol) {
  uint32_t index = static_cast<uint32_t>((symbol + (1 << bits) - 1) / 2);
  return ~(index ^ (index >> 1)) & ((1u << bits) - 1);
}

void sent_bits(const nks::ContextFields& fields, const int8_t sent[8], uint32_t* mask, uint32_t* bits) {
  *mask = 0;
  *bits = 0;
  for (int layer = 0; layer < fields.layers; ++layer) {
    int m = fields.mod[layer];
    for (int t = 0; t < 2 * m; ++t) {
      int row = 2 * layer + (t & 1);
      int u = t >> 1;
      uint32_t value = (label_of(m, sent[row]) >> (m - 1 - u)) & 1;
      *mask |= 1u << (8 * layer + t);
      *bits |= value << (8 * layer + t);
    }
  }
}

std::string describe(const nks::ContextFields& fields, const nks::Build& build) {
  std::ostringstream out;
  out << "context " << int(fields.tag) << ' ' << fields.layers << ' ' << fields.k << ' ' << fields.prune;
  for (int layer = 0; layer < 4; ++layer) out << ' ' << fields.mod[layer];
  out << ' ' << fields.nvr << ' ' << int(fields.clip) << ' ' << fields.shift;
  for (int depth = 0; depth < 8; ++depth) out << ' ' << int(fields.alpha[depth]);
  out << " r";
  for (int row = 0; row < build.levels; ++row) {
    for (int col = row; col < build.levels; ++col) out << ' ' << fields.r[row][col];
  }
  return out.str();
}

std::string describe(const VectorItem& vector) {
  std::ostringstream out;
  out << "vector " << int(vector.tag) << ' ' << int(vector.last) << " z";
  for (int16_t value : vector.z) out << ' ' << value;
  out << " s";
  for (int8_t value : vector.sent) out << ' ' << int(value);
  return out.str();
}

Style parse_style(const std::string& text) {
  if (text == "channel") return Style::kChannel;
  if (text == "quiet") return Style::kQuiet;
  if (text == "full") return Style::kFullScale;
  if (text == "tiny") return Style::kTiny;
  return Style::kMixed;
}

}  // namespace nks_tb
