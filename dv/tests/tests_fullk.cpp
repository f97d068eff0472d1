#include "tests_fullk.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace nks_tb {

namespace {

constexpr uint32_t kStatusIdle = 0x00004008;
constexpr int kLatencyLimit = 200;
constexpr int64_t kDiagonalFloor = 16;

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

bool chance(std::mt19937_64* rng, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(*rng) < probability;
}

int16_t clamp16(int64_t value) {
  return static_cast<int16_t>(std::min<int64_t>(32767, std::max<int64_t>(-32768, value)));
}

bool fits16(int64_t value) { return value >= -32768 && value <= 32767; }

int16_t garbage16(std::mt19937_64* rng) { return static_cast<int16_t>(draw(rng, -32768, 32767)); }

template <typename T>
T pick(std::mt19937_64* rng, const std::vector<T>& values) {
  return values[draw(rng, 0, static_cast<int>(values.size()) - 1)];
}

int points(int bits) { return 1 << bits; }

int symbol_at(int bits, int index) { return 2 * index - points(bits) + 1; }

int random_symbol(std::mt19937_64* rng, int bits) { return symbol_at(bits, draw(rng, 0, points(bits) - 1)); }

int row_bits(const nks::ContextFields& fields, int row) { return fields.mod[row / 2]; }

// r_j of an active row
int64_t raised(int16_t diagonal) { return std::max<int64_t>(kDiagonalFloor, diagonal); }

// nearest point by the exact residual, the lower one on a midpoint
int nearest_symbol(int64_t b, int64_t r, int bits) {
  int best = symbol_at(bits, 0);
  for (int index = 1; index < points(bits); ++index) {
    int symbol = symbol_at(bits, index);
    if (std::llabs(b - r * symbol) < std::llabs(b - r * best)) best = symbol;
  }
  return best;
}

int64_t cancelled(const nks::ContextFields& fields, const int path[8], int row) {
  int64_t sum = 0;
  for (int col = row + 1; col < 2 * fields.layers; ++col) sum += static_cast<int64_t>(fields.r[row][col]) * path[col];
  return sum;
}

// Babai symbols of a vector, from the specification
void babai_path(const nks::ContextFields& fields, const int16_t z[8], int path[8]) {
  std::fill(path, path + 8, 0);
  for (int row = 2 * fields.layers - 1; row >= 0; --row) {
    int64_t b = z[row] - cancelled(fields, path, row);
    path[row] = nearest_symbol(b, raised(fields.r[row][row]), row_bits(fields, row));
  }
}

struct Plan {
  std::vector<int> k;
  int layers_min = 1;
  int layers_max = 4;
  std::vector<int> prune;
  int contexts = 24;
  int vectors = 12;
};

Plan plan_from(const Bench& bench, const Options& options, int contexts) {
  Plan plan;
  plan.k = options.list("k", {bench.build.k_max});
  plan.layers_max = bench.build.layers;
  options.range("layers", &plan.layers_min, &plan.layers_max);
  plan.layers_max = std::min(plan.layers_max, bench.build.layers);
  plan.layers_min = std::max(1, std::min(plan.layers_min, plan.layers_max));
  plan.prune = options.list("prune", {0, 1, 2});
  plan.contexts = static_cast<int>(options.number("contexts", contexts));
  plan.vectors = static_cast<int>(options.number("vpc", 12));
  return plan;
}

// legal header, random values in every unused field
nks::ContextFields header(const nks::Build& build, const Plan& plan, std::mt19937_64* rng, int tag) {
  nks::ContextFields fields = {};
  fields.tag = static_cast<uint8_t>(tag);
  fields.layers = draw(rng, plan.layers_min, plan.layers_max);
  fields.k = std::min(build.k_max, std::max(1, pick(rng, plan.k)));
  fields.prune = pick(rng, plan.prune);
  for (int layer = 0; layer < 4; ++layer) fields.mod[layer] = layer < fields.layers ? draw(rng, 1, 4) : draw(rng, 0, 7);
  fields.nvr = static_cast<uint16_t>(chance(rng, 0.25) ? draw(rng, 1, 255) : draw(rng, 0, 65535));
  fields.clip = static_cast<uint8_t>(chance(rng, 0.7) ? 127 : draw(rng, 1, 127));
  fields.shift = chance(rng, 0.1) ? draw(rng, 0, 63) : draw(rng, 4, 24);
  for (uint8_t& alpha : fields.alpha) alpha = static_cast<uint8_t>(draw(rng, 32, 192));
  for (int row = 0; row < build.levels; ++row) {
    for (int col = row; col < build.levels; ++col) fields.r[row][col] = garbage16(rng);
  }
  return fields;
}

// A saturated counter-hypothesis stays under the clip with this scaling, so the
// LLR magnitudes show which bit values the final list holds.
void small_llr_scale(nks::ContextFields* fields, std::mt19937_64* rng) {
  fields->nvr = static_cast<uint16_t>(draw(rng, 1, 7));
  fields->shift = draw(rng, 19, 22);
  fields->clip = 127;
}

VectorItem blank_vector(const nks::ContextFields& fields, std::mt19937_64* rng) {
  VectorItem vector = {};
  vector.tag = fields.tag;
  for (int16_t& entry : vector.z) entry = garbage16(rng);
  return vector;
}

void add_context(Scenario* scenario, const nks::Build& build, const nks::ContextFields& fields,
                 std::vector<VectorItem> vectors, std::mt19937_64* rng) {
  ContextItem item;
  item.fields = fields;
  item.beats = encode_fields(build, fields);
  scramble_ignored(build, &item.beats, rng);
  int context = static_cast<int>(scenario->contexts.size());
  scenario->contexts.push_back(item);
  for (size_t index = 0; index < vectors.size(); ++index) {
    vectors[index].context = context;
    vectors[index].tag = fields.tag;
    vectors[index].last = index + 1 == vectors.size();
    scenario->vectors.push_back(vectors[index]);
  }
}

int next_tag(std::mt19937_64* rng, int tag) { return (tag + draw(rng, 1, 3)) & 0xFF; }

// z = R s + noise
VectorItem channel_vector(const nks::ContextFields& fields, std::mt19937_64* rng, double noise) {
  VectorItem vector = blank_vector(fields, rng);
  int active = 2 * fields.layers;
  for (int row = 0; row < active; ++row) {
    vector.sent[row] = static_cast<int8_t>(random_symbol(rng, row_bits(fields, row)));
  }
  std::normal_distribution<double> gauss(0.0, noise);
  for (int row = 0; row < active; ++row) {
    double sum = gauss(*rng);
    for (int col = row; col < active; ++col) sum += fields.r[row][col] * static_cast<double>(vector.sent[col]);
    vector.z[row] = clamp16(std::llround(sum));
  }
  vector.has_sent = true;
  return vector;
}

void channel_matrix(nks::ContextFields* fields, std::mt19937_64* rng, double amplitude) {
  int active = 2 * fields->layers;
  for (int row = 0; row < active; ++row) {
    for (int col = row; col < active; ++col) {
      double value = row == col ? std::uniform_real_distribution<double>(amplitude / 8, amplitude)(*rng)
                                : std::uniform_real_distribution<double>(-amplitude / 2, amplitude / 2)(*rng);
      fields->r[row][col] = clamp16(std::llround(value));
    }
  }
}

// Off-diagonals of row j and z_j are multiples of r_j, so every path sees b_j
// exactly on a point or a midpoint. A quarter of the vectors move z_j by a few
// LSBs, which gives ties between parents through the floor of e^2 / 64.
void tie_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng, int tag,
                 bool qpsk) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  if (qpsk) {
    for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = 1;
  }
  int active = 2 * fields.layers;
  int64_t step[8] = {};
  bool wide = chance(rng, 0.25);
  for (int row = 0; row < active; ++row) {
    if (!wide && chance(rng, 0.3)) {
      fields.r[row][row] = static_cast<int16_t>(draw(rng, 0, 15));
    } else {
      fields.r[row][row] = static_cast<int16_t>(wide ? draw(rng, 49, 2400) : draw(rng, 16, 48));
    }
    step[row] = raised(fields.r[row][row]);
    for (int col = row + 1; col < active; ++col) {
      int factor = chance(rng, 0.5) ? 0 : draw(rng, -3, 3);
      int64_t value = step[row] * factor;
      fields.r[row][col] = static_cast<int16_t>(fits16(value) ? value : 0);
    }
  }

  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) {
    VectorItem vector = blank_vector(fields, rng);
    bool nudged = chance(rng, 0.25);
    for (int row = 0; row < active; ++row) {
      int reach = static_cast<int>(std::min<int64_t>(points(row_bits(fields, row)) + 1, 32767 / step[row]));
      int multiple = draw(rng, -reach, reach);
      vector.z[row] = clamp16(step[row] * multiple + (nudged ? draw(rng, -3, 3) : 0));
    }
    vectors.push_back(vector);
  }
  add_context(scenario, build, fields, vectors, rng);
}

void qpsk_channel_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                          int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = 1;
  double amplitude = std::ldexp(std::uniform_real_distribution<double>(0.5, 1.0)(*rng), draw(rng, 6, 12));
  channel_matrix(&fields, rng, amplitude);
  double noise = amplitude * std::pow(10.0, -std::uniform_real_distribution<double>(0.0, 40.0)(*rng) / 20.0);
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(channel_vector(fields, rng, noise));
  add_context(scenario, build, fields, vectors, rng);
}

// Children saturate on far, split and wide rows. Wide modulations go on top
// and narrow ones below, because one parent's saturated order reaches the
// ports only where the next level has fewer children per parent than K.
enum class Shape { kFar, kSplit, kWide, kNear };

void saturated_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                       int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  small_llr_scale(&fields, rng);
  for (int layer = 0; layer < fields.layers; ++layer) {
    bool upper = layer == fields.layers - 1;
    fields.mod[layer] = upper ? draw(rng, 3, 4) : (chance(rng, 0.6) ? draw(rng, 1, 2) : draw(rng, 1, 4));
  }
  int active = 2 * fields.layers;
  Shape shape[8];
  for (int row = 0; row < active; ++row) {
    shape[row] = static_cast<Shape>(draw(rng, 0, 3));
    switch (shape[row]) {
      case Shape::kFar:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 0, 27));
        break;
      case Shape::kSplit:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 2192, 4680));
        break;
      case Shape::kWide:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 12000, 32767));
        break;
      case Shape::kNear:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 32, 512));
        break;
    }
    for (int col = row + 1; col < active; ++col) {
      fields.r[row][col] = chance(rng, 0.6) ? 0 : static_cast<int16_t>(draw(rng, -64, 64));
    }
  }

  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) {
    VectorItem vector = blank_vector(fields, rng);
    for (int row = 0; row < active; ++row) {
      int64_t r = raised(fields.r[row][row]);
      switch (shape[row]) {
        case Shape::kFar:
          vector.z[row] = clamp16((chance(rng, 0.5) ? 1 : -1) * draw(rng, 31200, 32768));
          break;
        case Shape::kSplit:
          vector.z[row] = clamp16(draw(rng, -static_cast<int>(r), static_cast<int>(r)));
          break;
        case Shape::kWide:
          vector.z[row] = garbage16(rng);
          break;
        case Shape::kNear:
          vector.z[row] = clamp16(r * random_symbol(rng, row_bits(fields, row)) +
                                  draw(rng, -static_cast<int>(r / 2), static_cast<int>(r / 2)));
          break;
      }
    }
    vectors.push_back(vector);
  }
  add_context(scenario, build, fields, vectors, rng);
}

// diagonals raised to 16, with 0, 1, 4, 15 and 16 drawn most often
int16_t small_diagonal(std::mt19937_64* rng) {
  static const std::vector<int16_t> marked = {0, 1, 4, 15, 16};
  return chance(rng, 0.6) ? pick(rng, marked) : static_cast<int16_t>(draw(rng, 0, 16));
}

void near_zero_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                       int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  int active = 2 * fields.layers;
  int coupling = draw(rng, 0, 2);
  for (int row = 0; row < active; ++row) {
    fields.r[row][row] = small_diagonal(rng);
    for (int col = row + 1; col < active; ++col) {
      switch (coupling) {
        case 0:
          fields.r[row][col] = 0;
          break;
        case 1:
          fields.r[row][col] = static_cast<int16_t>(draw(rng, -16, 16));
          break;
        default:
          fields.r[row][col] = garbage16(rng);
          break;
      }
    }
  }
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) {
    VectorItem vector = blank_vector(fields, rng);
    for (int row = 0; row < active; ++row) {
      switch (draw(rng, 0, 3)) {
        case 0:
          vector.z[row] = 32767;
          break;
        case 1:
          vector.z[row] = -32768;
          break;
        case 2:
          vector.z[row] = static_cast<int16_t>((chance(rng, 0.5) ? 1 : -1) * draw(rng, 30000, 32767));
          break;
        default:
          vector.z[row] = garbage16(rng);
          break;
      }
    }
    vectors.push_back(vector);
  }
  add_context(scenario, build, fields, vectors, rng);
}

// Candidate (symbol, b - r s) pairs of one row for aimed_vector. Symbol 0
// stands for every point of the row.
struct Aim {
  int symbol;
  int64_t offset;
};

using Aims = std::vector<std::vector<Aim>>;

// Builds z from the top row down so that b_j along the Babai path takes one
// of the row's aims wherever z_j fits in 16 bits, and is random elsewhere.
VectorItem aimed_vector(const nks::ContextFields& fields, const Aims& aims, std::mt19937_64* rng) {
  VectorItem vector = blank_vector(fields, rng);
  int path[8] = {};
  for (int row = 2 * fields.layers - 1; row >= 0; --row) {
    int bits = row_bits(fields, row);
    int64_t r = raised(fields.r[row][row]);
    int64_t cancel = cancelled(fields, path, row);
    std::vector<int64_t> fitting;
    for (const Aim& aim : aims[row]) {
      for (int index = 0; index < points(bits); ++index) {
        int symbol = symbol_at(bits, index);
        if (aim.symbol != 0 && aim.symbol != symbol) continue;
        int64_t z = r * symbol + aim.offset + cancel;
        if (fits16(z)) fitting.push_back(z);
      }
    }
    vector.z[row] = fitting.empty() ? garbage16(rng) : static_cast<int16_t>(pick(rng, fitting));
    path[row] = nearest_symbol(vector.z[row] - cancel, r, bits);
  }
  return vector;
}

// b_j is one LSB above a point along the Babai path wherever z_j fits
void full_scale_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                        int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  int active = 2 * fields.layers;
  for (int row = 0; row < active; ++row) {
    switch (draw(rng, 0, 3)) {
      case 0:
        fields.r[row][row] = 32767;
        break;
      case 1:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 32756, 32766));
        break;
      case 2:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 11600, 16383));
        break;
      default:
        fields.r[row][row] = static_cast<int16_t>(draw(rng, 16384, 32767));
        break;
    }
    int reach = pick(rng, std::vector<int>{0, 2048, 32767});
    for (int col = row + 1; col < active; ++col) fields.r[row][col] = static_cast<int16_t>(draw(rng, -reach, reach));
  }
  Aims aims(8, std::vector<Aim>{{0, 1}});
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(aimed_vector(fields, aims, rng));
  add_context(scenario, build, fields, vectors, rng);
}

// LLR scaling that shows metric differences of a few units below the clip
void fine_llr_scale(nks::ContextFields* fields) {
  fields->nvr = 1024;
  fields->shift = 8;
  fields->clip = 127;
}

// one context on the top `layers` of the build, every active layer on `bits`
nks::ContextFields directed_header(const nks::Build& build, const Plan& plan, std::mt19937_64* rng, int tag,
                                   int layers, int bits, int k) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  fields.layers = std::min(layers, build.layers);
  fields.k = std::min(k, build.k_max);
  for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = bits;
  return fields;
}

void set_row(nks::ContextFields* fields, int row, int16_t diagonal, int16_t coupling) {
  fields->r[row][row] = diagonal;
  for (int col = row + 1; col < 2 * fields->layers; ++col) fields->r[row][col] = coupling;
}

VectorItem plain_vector(const nks::ContextFields& fields, std::mt19937_64* rng, std::vector<int16_t> z) {
  VectorItem vector = blank_vector(fields, rng);
  for (size_t row = 0; row < z.size(); ++row) vector.z[row] = z[row];
  return vector;
}

// DR14: 16-QAM with R_jj = 1 and b = 0, QPSK with R_jj = 4 and b = 1, both at K = 2
void raised_diagonal_cases(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                           int tag) {
  struct Case {
    int bits;
    int16_t diagonal;
    int16_t b;
  };
  for (const Case& item : {Case{2, 1, 0}, Case{1, 4, 1}, Case{2, 0, 0}, Case{3, 15, -1}}) {
    for (int k : {2, build.k_max}) {
      nks::ContextFields fields = directed_header(build, plan, rng, tag, 1, item.bits, k);
      tag = next_tag(rng, tag);
      fine_llr_scale(&fields);
      set_row(&fields, 0, item.diagonal, 0);
      set_row(&fields, 1, item.diagonal, 0);
      std::vector<VectorItem> vectors;
      for (int16_t nudge : {0, 0, 1, -1, 16, -16, 32, -32}) {
        vectors.push_back(plain_vector(fields, rng, {static_cast<int16_t>(item.b + nudge), item.b}));
      }
      add_context(scenario, build, fields, vectors, rng);
    }
  }
}

// diagonals of 0, 1, 4, 15 and 16 with b near zero or on and beside a midpoint
void raised_diagonal_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                             int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  fine_llr_scale(&fields);
  int active = 2 * fields.layers;
  int coupling = draw(rng, 0, 2);
  Aims aims(8);
  for (int row = 0; row < active; ++row) {
    static const std::vector<int16_t> marked = {0, 1, 4, 15, 16};
    fields.r[row][row] = pick(rng, marked);
    for (int col = row + 1; col < active; ++col) {
      fields.r[row][col] = coupling == 0 ? 0 : static_cast<int16_t>(coupling == 1 ? 32 * draw(rng, -2, 2)
                                                                                 : draw(rng, -2000, 2000));
    }
    for (int nudge = -2; nudge <= 2; ++nudge) {
      aims[row].push_back({1, -kDiagonalFloor + nudge});
      aims[row].push_back({0, kDiagonalFloor + nudge});
      aims[row].push_back({0, -kDiagonalFloor + nudge});
    }
  }
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(aimed_vector(fields, aims, rng));
  add_context(scenario, build, fields, vectors, rng);
}

// DR15: R_jj of 12,000, 16,000 and 16,383 with b on and beside a point
void large_diagonal_cases(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                          int tag) {
  struct Case {
    int16_t diagonal;
    int16_t b;
  };
  for (const Case& item : {Case{12000, -12000}, Case{16000, -15999}, Case{16383, 16383}, Case{16383, -16384},
                           Case{12000, 12001}, Case{16000, 16000}}) {
    for (int k : {2, build.k_max}) {
      nks::ContextFields fields = directed_header(build, plan, rng, tag, 1, 2, k);
      tag = next_tag(rng, tag);
      small_llr_scale(&fields, rng);
      set_row(&fields, 0, item.diagonal, 0);
      set_row(&fields, 1, item.diagonal, 0);
      std::vector<VectorItem> vectors;
      for (int16_t nudge : {0, 1, -1, 2}) {
        vectors.push_back(plain_vector(fields, rng, {clamp16(item.b + nudge), item.b}));
        vectors.push_back(plain_vector(fields, rng, {item.b, clamp16(item.b - nudge)}));
      }
      add_context(scenario, build, fields, vectors, rng);
    }
  }
}

void large_diagonal_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                            int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  small_llr_scale(&fields, rng);
  int active = 2 * fields.layers;
  int coupling = draw(rng, 0, 2);
  for (int row = 0; row < active; ++row) {
    fields.r[row][row] = pick(rng, std::vector<int16_t>{12000, 16000, 16383});
    for (int col = row + 1; col < active; ++col) {
      // minus the diagonal on the next row up lets b reach the outer points
      bool chained = coupling == 1 && col == row + 1;
      fields.r[row][col] = coupling == 0 ? 0 : chained ? static_cast<int16_t>(-fields.r[row][row]) : garbage16(rng);
    }
  }
  Aims aims(8, std::vector<Aim>{{0, 0}, {0, 1}, {0, -1}, {0, 2}, {0, -2}});
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(aimed_vector(fields, aims, rng));
  add_context(scenario, build, fields, vectors, rng);
}

// |b| up to the limit of the S values: full-scale z and every off-diagonal at
// one extreme, so that paths of outer symbols add the largest terms
void extreme_s_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                       int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  fields.layers = build.layers;
  for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = chance(rng, 0.8) ? 4 : draw(rng, 1, 4);
  int active = 2 * fields.layers;
  int pattern = draw(rng, 0, 2);
  for (int row = 0; row < active; ++row) {
    bool top = row == active - 1;
    fields.r[row][row] = top ? pick(rng, std::vector<int16_t>{0, 16, 2184}) : static_cast<int16_t>(draw(rng, 0, 32767));
    for (int col = row + 1; col < active; ++col) {
      int16_t low = -32768;
      int16_t high = 32767;
      fields.r[row][col] = pattern == 0 ? low : pattern == 1 ? high : (chance(rng, 0.5) ? low : high);
    }
  }
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) {
    VectorItem vector = blank_vector(fields, rng);
    int sign = draw(rng, 0, 2);
    for (int row = 0; row < active; ++row) {
      bool negative = sign == 0 || (sign == 2 && chance(rng, 0.5));
      vector.z[row] = negative ? -32768 : 32767;
    }
    vectors.push_back(vector);
  }
  add_context(scenario, build, fields, vectors, rng);
}

// 256-QAM with b on, beside, between and beyond the outer points
void outer_point_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                         int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  small_llr_scale(&fields, rng);
  for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = 4;
  int active = 2 * fields.layers;
  Aims aims(8);
  for (int row = 0; row < active; ++row) {
    fields.r[row][row] = static_cast<int16_t>(chance(rng, 0.3) ? draw(rng, 0, 16) : draw(rng, 17, 2184));
    int reach = pick(rng, std::vector<int>{0, 2000, 16384});
    for (int col = row + 1; col < active; ++col) fields.r[row][col] = static_cast<int16_t>(draw(rng, -reach, reach));
    int64_t r = raised(fields.r[row][row]);
    for (int64_t offset : {int64_t{0}, int64_t{1}, int64_t{-1}, -r, -r + 1, r, r + 1, 2 * r, 3 * r + 5,
                           int64_t{32768}, int64_t{40000}}) {
      aims[row].push_back({15, offset});
      aims[row].push_back({-15, -offset});
    }
    for (int64_t offset : {int64_t{0}, r, r - 1, -r}) {
      aims[row].push_back({13, offset});
      aims[row].push_back({-13, -offset});
    }
  }
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(aimed_vector(fields, aims, rng));
  add_context(scenario, build, fields, vectors, rng);
}

// The top active row puts the Babai prefix within about 1.8 million of the
// metric maximum, so the children of the next row cross it part way along a side.
void crossing_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                      int tag) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  small_llr_scale(&fields, rng);
  int active = 2 * fields.layers;
  int top = active - 1;
  for (int layer = 0; layer < fields.layers; ++layer) fields.mod[layer] = draw(rng, 2, 4);
  Aims aims(8);
  for (int row = 0; row < active; ++row) {
    int next = top - 1;
    fields.r[row][row] = static_cast<int16_t>(row == top ? draw(rng, 0, 16) : row == next ? draw(rng, 1500, 3000)
                                                                                          : draw(rng, 16, 3000));
    for (int col = row + 1; col < active; ++col) fields.r[row][col] = static_cast<int16_t>(draw(rng, -300, 300));
    int64_t r = raised(fields.r[row][row]);
    if (row == top) {
      int edge = points(row_bits(fields, row)) - 1;
      for (int count = 0; count < 8; ++count) {
        int64_t beyond = draw(rng, 31000, 32767 - 16 * edge);
        aims[row].push_back({edge, beyond});
        aims[row].push_back({-edge, -beyond});
      }
    } else if (row == next) {
      aims[row] = {{0, 0}, {0, r / 4}, {0, -r / 4}, {0, r / 2}, {0, -r / 2}, {0, 7}};
    } else {
      aims[row] = {{0, 0}, {0, 3}, {0, -5}};
    }
  }
  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) vectors.push_back(aimed_vector(fields, aims, rng));
  add_context(scenario, build, fields, vectors, rng);
}

// DR4, deeper level: K = 2 on QPSK or 16-QAM in the two upper active layers.
// The second top symbol has two children far better than the Babai child, so
// they fill the list at depth 2, and all their children at depth 3 lie about
// nine times C away. The Babai prefix is gone, and any threshold up to that
// distance empties the list.
void emptied_context(Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng, int tag,
                     int prune) {
  nks::ContextFields fields = header(build, plan, rng, tag);
  fields.layers = draw(rng, 2, build.layers);
  fields.k = 2;
  fields.prune = prune;
  fields.clip = static_cast<uint8_t>(draw(rng, 1, 127));
  int active = 2 * fields.layers;
  int top = active - 1;
  for (int layer = 0; layer < fields.layers; ++layer) {
    fields.mod[layer] = layer >= fields.layers - 2 ? draw(rng, 1, 2) : draw(rng, 1, 4);
  }
  for (int row = 0; row < active; ++row) {
    fields.r[row][row] = static_cast<int16_t>(draw(rng, 16, 400));
    for (int col = row + 1; col < active; ++col) fields.r[row][col] = 0;
  }
  fields.r[top][top] = 100;
  fields.r[top - 1][top - 1] = 16;
  fields.r[top - 1][top] = 1000;
  fields.r[top - 2][top - 2] = 16;
  fields.r[top - 2][top] = 3000;

  std::vector<VectorItem> vectors;
  for (int count = 0; count < plan.vectors; ++count) {
    VectorItem vector = blank_vector(fields, rng);
    int sign = chance(rng, 0.5) ? 1 : -1;
    vector.z[top] = static_cast<int16_t>(10 * sign);
    vector.z[top - 1] = static_cast<int16_t>(-1000 * sign);
    vector.z[top - 2] = static_cast<int16_t>(3000 * sign);
    for (int row = top - 3; row >= 0; --row) {
      vector.z[row] = static_cast<int16_t>(raised(fields.r[row][row]) * random_symbol(rng, row_bits(fields, row)));
    }
    vectors.push_back(vector);
  }
  add_context(scenario, build, fields, vectors, rng);
}

using ContextMaker = void (*)(Scenario*, const nks::Build&, const Plan&, std::mt19937_64*, int);

void fill(Bench* bench, const Plan& plan, const std::vector<ContextMaker>& makers) {
  int tag = draw(&bench->rng, 0, 255);
  for (int count = 0; count < plan.contexts; ++count) {
    tag = next_tag(&bench->rng, tag);
    ContextMaker maker = makers[count % makers.size()];
    maker(&bench->scenario, bench->build, plan, &bench->rng, tag);
  }
}

void traffic_settings(Bench* bench, const Options& options) {
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  bench->traffic.llr_ready = options.real("llr_ready", 0.8);
  bench->traffic.ready_burst = static_cast<int>(options.number("ready_burst", 0));
  bench->set_watchdog(options.number("watchdog", 4000));
  bench->set_cycle_limit(options.number("cycle_limit", 400000));
}

void run_scenario(Bench* bench, const Options& options, const std::string& name, double saturated_share = 0.0) {
  int header_faults = 0;
  for (const ContextItem& item : bench->scenario.contexts) {
    header_faults += nks::header_fault(bench->build, item.fields);
  }
  bench->check(header_faults == 0, std::to_string(header_faults) + " generated contexts have header faults");

  bench->reset(4);
  bench->apb_write(reg::kIrqMask, 0xF);
  if (options.number("alpha_regs", 0)) {
    for (uint32_t addr : {reg::kAlphaLo, reg::kAlphaHi}) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; ++byte) value |= static_cast<uint32_t>(draw(&bench->rng, 32, 192)) << (8 * byte);
      bench->apb_write(addr, value);
    }
  }

  long stop = bench->cycle() + options.number("cycle_limit", 400000);
  while (!(bench->all_sent() && bench->outstanding() == 0) && !bench->hung() && bench->cycle() < stop) bench->step();
  bench->settle(4);

  bool complete = bench->all_sent() && bench->outstanding() == 0 && bench->received_vectors() == bench->sent_vectors();
  bench->check(complete, std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received");
  bench->check(bench->model.outstanding() == 0, "model still expects " + std::to_string(bench->model.outstanding()) +
                                                     " beats");
  if (complete) {
    bench->settle(300);
    uint32_t status = bench->apb_read(reg::kStatus);
    uint32_t err = bench->apb_read(reg::kErr);
    bench->check(status == kStatusIdle, "STATUS reads " + std::to_string(status) + " when idle");
    bench->check(err == 0, "ERR reads " + std::to_string(err) + " after fault-free traffic");
  }
  // guards the stimulus rather than the design
  bench->check(bench->saturated >= saturated_share * bench->received_vectors(),
               "only " + std::to_string(bench->saturated) + " beats carry the saturated flag");
  if (!bench->latencies.empty()) {
    auto span = std::minmax_element(bench->latencies.begin(), bench->latencies.end());
    bench->check(*span.first == *span.second && *span.second < kLatencyLimit,
                 "latency from " + std::to_string(*span.first) + " to " + std::to_string(*span.second));
  }
  bench->report_stats(name);
}

}  // namespace

void ties(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  fill(bench, plan, {[](Scenario* scenario, const nks::Build& build, const Plan& plan, std::mt19937_64* rng,
                        int tag) { tie_context(scenario, build, plan, rng, tag, false); }});
  run_scenario(bench, options, "ties");
}

void qpsk_full_k(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 32);
  fill(bench, plan, {qpsk_channel_context, [](Scenario* scenario, const nks::Build& build, const Plan& plan,
                                              std::mt19937_64* rng, int tag) {
         tie_context(scenario, build, plan, rng, tag, true);
       }});
  run_scenario(bench, options, "qpsk_full_k");
}

void saturated_order(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  fill(bench, plan, {saturated_context});
  run_scenario(bench, options, "saturated_order", 0.25);
}

void near_zero_diagonal(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 32);
  fill(bench, plan, {near_zero_context});
  run_scenario(bench, options, "near_zero_diagonal", 0.5);
}

void full_scale_diagonal(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 32);
  fill(bench, plan, {full_scale_context});
  run_scenario(bench, options, "full_scale_diagonal", 0.1);
}


void raised_diagonal(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  if (!options.has("k")) plan.k = {2, bench->build.k_max};
  raised_diagonal_cases(&bench->scenario, bench->build, plan, &bench->rng, draw(&bench->rng, 0, 255));
  fill(bench, plan, {raised_diagonal_context});
  run_scenario(bench, options, "raised_diagonal");
}

void large_diagonal(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  if (!options.has("k")) plan.k = {2, bench->build.k_max};
  large_diagonal_cases(&bench->scenario, bench->build, plan, &bench->rng, draw(&bench->rng, 0, 255));
  fill(bench, plan, {large_diagonal_context});
  run_scenario(bench, options, "large_diagonal");
}

// DR16: 64-QAM, R_jj = 100, b = -97 (or +97). The side through b reaches its
// third child at e = 203 + 200 = 403, whose metric is 2,537. Byte `byte` of
// the beat carries the LLR of the one bit whose nearest counter-hypothesis is
// that child, and the scaling makes 2,537 and 2,536 give different LLRs.
void side_residual(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 0);
  const nks::Build& build = bench->build;
  int vectors = plan.vectors;

  // nvr and shift that tell 2,537 from 2,536 under the clip
  auto scaled = [](int64_t difference, int nvr, int shift) {
    int64_t round = shift > 0 ? int64_t{1} << (shift - 1) : 0;
    return (difference * nvr + round) >> shift;
  };
  int nvr = 0;
  int shift = 0;
  for (int trial_shift = 8; trial_shift <= 20 && nvr == 0; ++trial_shift) {
    for (int trial = 1; trial <= 65535; ++trial) {
      int64_t value = scaled(2537, trial, trial_shift);
      if (value > 127) break;
      if (value >= 64 && value != scaled(2536, trial, trial_shift)) {
        nvr = trial;
        shift = trial_shift;
        break;
      }
    }
  }
  bench->check(nvr != 0, "no scaling separates metrics 2,536 and 2,537");
  int expected_llr = static_cast<int>(scaled(2537, nvr, shift));

  struct Watch {
    int first;
    int count;
    int byte;
  };
  std::vector<Watch> watches;
  int tag = draw(&bench->rng, 0, 255);
  for (int placement = 0; placement < 2; ++placement) {
    for (int sign : {-1, 1}) {
      for (int k : {build.k_max, std::min(build.k_max, 8)}) {
        // placement 0 puts the case on the top row, 1 on the row below it
        nks::ContextFields fields = directed_header(build, plan, &bench->rng, tag, 1, 3, k);
        tag = next_tag(&bench->rng, tag);
        fields.prune = 0;
        fields.nvr = static_cast<uint16_t>(nvr);
        fields.shift = shift;
        fields.clip = 127;
        int residual_row = placement == 0 ? 1 : 0;
        int other_row = 1 - residual_row;
        set_row(&fields, 0, 0, 0);
        set_row(&fields, 1, 0, 0);
        fields.r[residual_row][residual_row] = 100;
        fields.r[other_row][other_row] = 2000;
        std::vector<VectorItem> items;
        for (int count = 0; count < vectors; ++count) {
          VectorItem vector = blank_vector(fields, &bench->rng);
          vector.z[residual_row] = static_cast<int16_t>(97 * sign);
          vector.z[other_row] = static_cast<int16_t>(2000 * random_symbol(&bench->rng, 3));
          items.push_back(vector);
        }
        // label bit 1 of the residual row: bit 2u + 1 of the layer for the upper row, 2u for the lower
        watches.push_back({static_cast<int>(bench->scenario.vectors.size()), vectors, residual_row == 1 ? 3 : 2});
        add_context(&bench->scenario, build, fields, items, &bench->rng);
      }
    }
  }
  run_scenario(bench, options, "side_residual");

  int wrong = 0;
  for (const Watch& watch : watches) {
    for (int index = watch.first; index < watch.first + watch.count; ++index) {
      if (static_cast<size_t>(index) >= bench->beats.size()) continue;
      int seen = bench->beats[index].data.byte(watch.byte);
      if (seen != expected_llr) {
        if (++wrong <= 4) {
          bench->note("vector " + std::to_string(index) + ": LLR byte " + std::to_string(watch.byte) + " is " +
                      std::to_string(seen) + ", metric 2,537 gives " + std::to_string(expected_llr));
        }
      }
    }
  }
  bench->check(wrong == 0, std::to_string(wrong) + " vectors carry an LLR other than the third child's");
  std::printf("side_residual: nvr %d shift %d, expected LLR %d\n", nvr, shift, expected_llr);
}

void extreme_s(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 24);
  fill(bench, plan, {extreme_s_context});
  run_scenario(bench, options, "extreme_s", 0.5);
}

void outer_points(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  fill(bench, plan, {outer_point_context});
  run_scenario(bench, options, "outer_points");
}

// whether a side of the Babai prefix's children on the second active row has
// metrics on both sides of the maximum
bool side_crosses(const nks::ContextFields& fields, const int16_t z[8]) {
  int path[8];
  babai_path(fields, z, path);
  int top = 2 * fields.layers - 1;
  int64_t residual = z[top] - raised(fields.r[top][top]) * path[top];
  int64_t parent = std::min<int64_t>(nks::kMetricMax, residual * residual / 64);
  int row = top - 1;
  int64_t b = z[row] - static_cast<int64_t>(fields.r[row][top]) * path[top];
  int64_t r = raised(fields.r[row][row]);
  bool below[2] = {};
  bool reached[2] = {};
  int bits = row_bits(fields, row);
  for (int index = 0; index < points(bits); ++index) {
    int symbol = symbol_at(bits, index);
    int64_t e = b - r * symbol;
    int side = r * symbol <= b ? 0 : 1;
    (parent + e * e / 64 >= nks::kMetricMax ? reached : below)[side] = true;
  }
  return (below[0] && reached[0]) || (below[1] && reached[1]);
}

void metric_crossing(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 40);
  fill(bench, plan, {crossing_context});
  run_scenario(bench, options, "metric_crossing");

  // guards the stimulus rather than the design
  long crossing = 0;
  for (const VectorItem& vector : bench->scenario.vectors) {
    crossing += side_crosses(bench->scenario.contexts[vector.context].fields, vector.z);
  }
  long total = static_cast<long>(bench->scenario.vectors.size());
  std::printf("metric_crossing: a side of the Babai prefix crosses the metric maximum in %ld of %ld vectors\n",
              crossing, total);
  bench->check(2 * crossing >= total, "a side crosses the metric maximum in only " + std::to_string(crossing) +
                                          " of " + std::to_string(total) + " vectors");
}

// Vectors of pruned contexts must fall back, and those of unpruned ones must not.
void deep_fallback(Bench* bench, const Options& options) {
  traffic_settings(bench, options);
  Plan plan = plan_from(*bench, options, 24);
  int tag = draw(&bench->rng, 0, 255);
  for (int count = 0; count < plan.contexts; ++count) {
    tag = next_tag(&bench->rng, tag);
    emptied_context(&bench->scenario, bench->build, plan, &bench->rng, tag, count % 4 == 3 ? 0 : 1 + count % 2);
  }
  run_scenario(bench, options, "deep_fallback");

  long pruned = 0;
  long fell = 0;
  long wrong = 0;
  for (size_t index = 0; index < bench->scenario.vectors.size() && index < bench->beats.size(); ++index) {
    const VectorItem& vector = bench->scenario.vectors[index];
    const nks::ContextFields& fields = bench->scenario.contexts[vector.context].fields;
    const nks::OutBeat& beat = bench->beats[index];
    bool fallback = beat.user & nks::tuser::kFallback;
    fell += fallback;
    if (fields.prune == 0) {
      if (fallback) ++wrong;
      continue;
    }
    ++pruned;
    int path[8];
    babai_path(fields, vector.z, path);
    uint32_t mask = 0;
    uint32_t bits = 0;
    int8_t sent[8];
    for (int row = 0; row < 8; ++row) sent[row] = static_cast<int8_t>(path[row]);
    sent_bits(fields, sent, &mask, &bits);
    bool good = fallback && !(beat.user & nks::tuser::kSaturated) && (static_cast<uint32_t>(beat.user) == bits);
    for (int byte = 0; byte < 32; ++byte) {
      if (!(mask >> byte & 1)) continue;
      int expected = (bits >> byte & 1) ? -fields.clip : fields.clip;
      good = good && beat.data.byte(byte) == expected;
    }
    if (!good && ++wrong <= 4) {
      bench->note("vector " + std::to_string(index) + ": not the Babai fallback beat, " + nks::to_string(beat));
    }
  }
  std::printf("deep_fallback: %ld of %zu vectors fell back, %ld pruned vectors were built to fall back\n", fell,
              bench->beats.size(), pruned);
  bench->check(wrong == 0, std::to_string(wrong) + " vectors break the fallback rule");
}

}  // namespace nks_tb
