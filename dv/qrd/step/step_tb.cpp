#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cmath>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vstep_harness.h"
#include "nks_qrd_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

#ifdef NKS_BUILD_SMALL
constexpr int LAYERS = 2;
constexpr int ANTENNAS = 4;
#else
constexpr int LAYERS = 4;
constexpr int ANTENNAS = 8;
#endif
constexpr int ROWS = ANTENNAS + LAYERS;
constexpr int WINDOW = 48;

// record field widths
constexpr int CW = 20;
constexpr int NW = 40;
constexpr int RW = 21;
constexpr int QW = 18;
constexpr int ORDER_W = 2;

constexpr uint64_t NORM_FLOOR = 1024;
constexpr int64_t COMP_LIMIT = int64_t{1} << 18;
constexpr uint64_t NORM_LIMIT = uint64_t{1} << 40;

using Cplx = std::array<int64_t, 2>;

struct Desc {
  uint32_t slot = 0;
  uint32_t seq = 0;
  uint32_t tag = 0;
  bool fault = false;
  uint32_t layers = 0;
  uint32_t antennas = 0;
  uint32_t mods[4] = {0, 0, 0, 0};
  bool mmse = false;
  bool sort = false;
  uint32_t k = 0;
  uint32_t prune = 0;
  uint32_t clip = 0;
  uint64_t alphas = 0;
  uint32_t block_shift = 0;
  bool noise_zero = false;
  uint32_t noise_rsqrt = 0;
  uint32_t noise_exp = 0;
  uint32_t llr_frac = 0;
};

struct Record {
  Desc desc;
  Cplx comp[LAYERS][ROWS] = {};
  uint64_t norm[LAYERS] = {};
  uint32_t remaining = 0;
  uint32_t order[LAYERS] = {};
  uint32_t deficient = 0;
  int64_t diag[LAYERS] = {};
  Cplx entry[LAYERS][LAYERS] = {};
  Cplx q[LAYERS][ANTENNAS] = {};
};

// Visits every field from bit 0 upwards, in the order of the packed record.
template <class Rec, class Visitor>
void visit(Rec& rec, Visitor&& field) {
  for (int k = 0; k < LAYERS; ++k) {
    for (int a = 0; a < ANTENNAS; ++a) {
      field(rec.q[k][a][0], QW, true);
      field(rec.q[k][a][1], QW, true);
    }
  }
  for (int k = 0; k < LAYERS; ++k) {
    for (int j = 0; j < LAYERS; ++j) {
      field(rec.entry[k][j][0], RW, true);
      field(rec.entry[k][j][1], RW, true);
    }
    field(rec.diag[k], RW - 1, false);
  }
  field(rec.deficient, LAYERS, false);
  for (int k = 0; k < LAYERS; ++k) field(rec.order[k], ORDER_W, false);
  field(rec.remaining, LAYERS, false);
  for (int l = 0; l < LAYERS; ++l) {
    field(rec.norm[l], NW, false);
    for (int i = 0; i < ROWS; ++i) {
      field(rec.comp[l][i][0], CW, true);
      field(rec.comp[l][i][1], CW, true);
    }
  }
  auto& d = rec.desc;
  field(d.llr_frac, 4, false);
  field(d.noise_exp, 5, false);
  field(d.noise_rsqrt, 18, false);
  field(d.noise_zero, 1, false);
  field(d.block_shift, 4, false);
  field(d.alphas, 64, false);
  field(d.clip, 8, false);
  field(d.prune, 2, false);
  field(d.k, 5, false);
  field(d.sort, 1, false);
  field(d.mmse, 1, false);
  for (int l = 0; l < 4; ++l) field(d.mods[l], 3, false);
  field(d.antennas, 4, false);
  field(d.layers, 3, false);
  field(d.fault, 1, false);
  field(d.tag, 8, false);
  field(d.seq, 6, false);
  field(d.slot, 4, false);
}

int record_bits() {
  Record rec;
  int bits = 0;
  visit(rec, [&](auto&, int width, bool) { bits += width; });
  return bits;
}

const int REC_BITS = record_bits();

using Words = std::vector<uint32_t>;

void put_bits(Words* words, int offset, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = offset + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) (*words)[bit / 32] |= mask;
    else (*words)[bit / 32] &= ~mask;
  }
}

uint64_t get_bits(const Words& words, int offset, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = offset + b;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= uint64_t{1} << b;
  }
  return value;
}

void pack(const Record& rec, Words* words, int base) {
  int offset = base;
  Record copy = rec;
  visit(copy, [&](auto& value, int width, bool) {
    put_bits(words, offset, width, static_cast<uint64_t>(value));
    offset += width;
  });
}

Record unpack(const Words& words, int base) {
  Record rec;
  int offset = base;
  visit(rec, [&](auto& value, int width, bool is_signed) {
    uint64_t raw = get_bits(words, offset, width);
    offset += width;
    if (is_signed && width < 64 && ((raw >> (width - 1)) & 1)) raw |= ~uint64_t{0} << width;
    value = static_cast<std::remove_reference_t<decltype(value)>>(raw);
  });
  return rec;
}

// the specification's step arithmetic, written apart from the RTL

int64_t rnd(int64_t value, int shift) {
  if (shift <= 0) return value;
  const int64_t sum = value + (int64_t{1} << (shift - 1));
  // arithmetic right shift floors for negative values too
  return sum >> shift;
}

struct Inverse {
  int64_t m;
  int e;
  int64_t y;
};

Inverse inverse_sqrt(uint64_t x) {
  const uint64_t operand = std::max<uint64_t>(x, 1);
  int length = 0;
  while ((operand >> length) != 0) ++length;
  const int e = (length + 1) / 2;
  const int64_t m = static_cast<int64_t>(2 * e <= 18 ? operand << (18 - 2 * e) : operand >> (2 * e - 18));
  const int index = static_cast<int>(m >> 12);
  int64_t y = std::llround(524288.0L / std::sqrt(static_cast<long double>(index) + 0.5L));
  for (int step = 0; step < 2; ++step) {
    const int64_t t = rnd(y * y, 16);
    const int64_t u = rnd(m * t, 18);
    const int64_t v = 3 * 65536 - u;
    y = rnd(y * v, 17);
  }
  return Inverse{m, e, y};
}

uint64_t column_norm(const Cplx* column) {
  uint64_t sum = 0;
  for (int i = 0; i < ROWS; ++i) {
    sum += static_cast<uint64_t>(column[i][0] * column[i][0]) + static_cast<uint64_t>(column[i][1] * column[i][1]);
  }
  return sum;
}

struct Outcome {
  Record rec;
  bool in_range = true;  // working values within the specification's bounds
  bool tie = false;      // the pivot tied on norm with a later layer
  bool deficient = false;
  bool active = false;
};

Outcome reference_step(const Record& in, int position) {
  Outcome out;
  Record& rec = out.rec;
  rec = in;
  for (int k = position; k < LAYERS; ++k) {
    rec.order[k] = 0;
    rec.deficient &= ~(1u << k);
    rec.diag[k] = 0;
    for (int j = 0; j < LAYERS; ++j) rec.entry[k][j] = Cplx{0, 0};
    for (int a = 0; a < ANTENNAS; ++a) rec.q[k][a] = Cplx{0, 0};
  }
  for (int l = 0; l < LAYERS; ++l) {
    for (int i = 0; i < ROWS; ++i) {
      for (int part = 0; part < 2; ++part) out.in_range &= std::abs(in.comp[l][i][part]) < COMP_LIMIT;
    }
    out.in_range &= in.norm[l] < NORM_LIMIT;
  }
  if (in.desc.fault || position >= static_cast<int>(in.desc.layers)) return out;
  out.active = true;

  int pivot = -1;
  for (int l = 0; l < LAYERS; ++l) {
    if (!((in.remaining >> l) & 1)) continue;
    if (pivot < 0) {
      pivot = l;
      if (!in.desc.sort) break;
    } else if (in.norm[l] < in.norm[pivot]) {
      pivot = l;
    } else if (in.norm[l] == in.norm[pivot]) {
      out.tie = true;
    }
  }
  if (pivot < 0) {
    out.in_range = false;
    return out;
  }
  rec.remaining &= ~(1u << pivot);
  rec.order[position] = static_cast<uint32_t>(pivot);
  if (in.norm[pivot] < NORM_FLOOR) {
    rec.deficient |= 1u << position;
    out.deficient = true;
    return out;
  }

  const Inverse inv = inverse_sqrt(in.norm[pivot]);
  rec.diag[position] = rnd(inv.m * inv.y, 34 - inv.e);
  Cplx q[ROWS];
  for (int i = 0; i < ROWS; ++i) {
    for (int part = 0; part < 2; ++part) q[i][part] = rnd(in.comp[pivot][i][part] * inv.y, inv.e);
  }
  for (int a = 0; a < ANTENNAS; ++a) rec.q[position][a] = q[a];
  for (int j = 0; j < LAYERS; ++j) {
    if (!((rec.remaining >> j) & 1)) continue;
    int64_t g_re = 0;
    int64_t g_im = 0;
    for (int i = 0; i < ROWS; ++i) {
      const Cplx& p = in.comp[pivot][i];
      const Cplx& h = in.comp[j][i];
      g_re += p[0] * h[0] + p[1] * h[1];
      g_im += p[0] * h[1] - p[1] * h[0];
    }
    const Cplx r = {rnd(rnd(g_re, inv.e) * inv.y, 16), rnd(rnd(g_im, inv.e) * inv.y, 16)};
    rec.entry[position][j] = r;
    for (int i = 0; i < ROWS; ++i) {
      rec.comp[j][i][0] -= rnd(r[0] * q[i][0] - r[1] * q[i][1], 16);
      rec.comp[j][i][1] -= rnd(r[0] * q[i][1] + r[1] * q[i][0], 16);
      for (int part = 0; part < 2; ++part) out.in_range &= std::abs(rec.comp[j][i][part]) < COMP_LIMIT;
    }
    rec.norm[j] = column_norm(rec.comp[j]);
    out.in_range &= rec.norm[j] < NORM_LIMIT;
  }
  return out;
}

// stimulus

struct Case {
  Record input;
  Record expected;
  std::string note;
};

struct Tally {
  long passed = 0;
  long failed = 0;
  long reference_checked = 0;
  long ties = 0;
  long deficient = 0;
  long inactive = 0;
  long faults = 0;
  long sort_off = 0;
  long extreme = 0;
  long at_floor = 0;
};

int64_t uniform(std::mt19937_64* rng, int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(*rng);
}

void random_desc(Desc* d, std::mt19937_64* rng) {
  d->slot = static_cast<uint32_t>(uniform(rng, 0, 11));
  d->seq = static_cast<uint32_t>(uniform(rng, 0, 63));
  d->tag = static_cast<uint32_t>(uniform(rng, 0, 255));
  d->antennas = static_cast<uint32_t>(uniform(rng, 1, ANTENNAS));
  for (auto& mod : d->mods) mod = static_cast<uint32_t>(uniform(rng, 0, 7));
  d->mmse = (*rng)() & 1;
  d->sort = (*rng)() & 1;
  d->k = static_cast<uint32_t>(uniform(rng, 0, 31));
  d->prune = static_cast<uint32_t>(uniform(rng, 0, 3));
  d->clip = static_cast<uint32_t>(uniform(rng, 0, 255));
  d->alphas = (*rng)();
  d->block_shift = static_cast<uint32_t>(uniform(rng, 0, 15));
  d->noise_zero = (*rng)() & 1;
  d->noise_rsqrt = static_cast<uint32_t>(uniform(rng, 0, (1 << 18) - 1));
  d->noise_exp = static_cast<uint32_t>(uniform(rng, 0, 31));
  d->llr_frac = static_cast<uint32_t>(uniform(rng, 0, 15));
}

// record seen by step `position` of a context traced by the model
Record record_from_trace(const nks_qrd::ContextTrace& trace, int position, const Desc& extra) {
  Record rec;
  rec.desc = extra;
  rec.desc.tag = trace.tag;
  rec.desc.fault = false;
  rec.desc.layers = static_cast<uint32_t>(trace.layers);
  rec.desc.antennas = static_cast<uint32_t>(trace.antennas);
  for (int l = 0; l < 4; ++l) rec.desc.mods[l] = static_cast<uint32_t>(trace.mods[l]);
  rec.desc.mmse = trace.mmse;
  rec.desc.sort = trace.sort;
  rec.desc.block_shift = static_cast<uint32_t>(trace.block_shift);
  rec.desc.noise_zero = trace.noise_zero;
  rec.desc.noise_rsqrt = trace.noise.y;
  rec.desc.noise_exp = static_cast<uint32_t>(trace.noise.exp);
  rec.desc.llr_frac = trace.llr_frac;

  const int done = std::min(position, trace.layers);
  const std::vector<nks_qrd::Column>& cols = done == 0 ? trace.cols : trace.steps[done - 1].cols_after;
  const std::vector<uint64_t>& norms = done == 0 ? trace.norms : trace.steps[done - 1].norms_after;
  for (int l = 0; l < LAYERS; ++l) {
    rec.norm[l] = norms[l];
    for (int i = 0; i < ROWS; ++i) rec.comp[l][i] = Cplx{cols[l][i][0], cols[l][i][1]};
  }
  rec.remaining = (1u << trace.layers) - 1;
  for (int k = 0; k < done; ++k) {
    const nks_qrd::StepTrace& step = trace.steps[k];
    rec.remaining &= ~(1u << step.pivot);
    rec.order[k] = static_cast<uint32_t>(step.pivot);
    if (step.deficient) rec.deficient |= 1u << k;
    rec.diag[k] = step.diag;
    for (int j = 0; j < LAYERS; ++j) rec.entry[k][j] = Cplx{step.r[j][0], step.r[j][1]};
    for (int a = 0; a < ANTENNAS; ++a) rec.q[k][a] = Cplx{step.q[a][0], step.q[a][1]};
  }
  return rec;
}

struct ContextStyle {
  std::string name;
  int layers = 0;    // 0 for random
  int antennas = 0;  // 0 for random
  int mmse = -1;
  int sort = -1;
};

nks_qrd::ContextInput random_input(const ContextStyle& style, std::mt19937_64* rng) {
  nks_qrd::ContextInput input{};
  input.tag = static_cast<int>(uniform(rng, 0, 255));
  input.layers = style.layers > 0 ? style.layers : static_cast<int>(uniform(rng, 1, LAYERS));
  input.mmse = style.mmse >= 0 ? style.mmse != 0 : ((*rng)() & 1) != 0;
  input.sort = style.sort >= 0 ? style.sort != 0 : ((*rng)() % 4) != 0;
  const int least = input.mmse ? 1 : input.layers;
  input.antennas = style.antennas > 0 ? std::max(style.antennas, least) : static_cast<int>(uniform(rng, least, ANTENNAS));
  input.k = static_cast<int>(uniform(rng, 1, 16));
  input.prune = static_cast<int>(uniform(rng, 0, 3));
  input.clip = static_cast<int>(uniform(rng, 1, 127));
  for (int l = 0; l < 4; ++l) input.mods[l] = static_cast<int>(uniform(rng, 1, 4));
  input.alphas = (*rng)();
  switch ((*rng)() % 5) {
    case 0: input.n0_code = 0; break;
    case 1: input.n0_code = static_cast<uint32_t>(uniform(rng, 1, 64)); break;
    case 2: input.n0_code = static_cast<uint32_t>(uniform(rng, 1, 1 << 20)); break;
    case 3: input.n0_code = static_cast<uint32_t>((*rng)()); break;
    default: input.n0_code = static_cast<uint32_t>(uniform(rng, 1 << 20, 1 << 30)); break;
  }

  std::normal_distribution<double> normal(0.0, 1.0);
  const double scales[] = {3.0, 40.0, 600.0, 8000.0, 30000.0};
  const double scale = scales[(*rng)() % 5];
  for (int a = 0; a < input.antennas; ++a) {
    for (int l = 0; l < input.layers; ++l) {
      for (int part = 0; part < 2; ++part) {
        const double value = std::round(normal(*rng) * scale);
        input.h[a][l][part] = static_cast<int16_t>(std::clamp(value, -32768.0, 32767.0));
      }
    }
  }
  return input;
}

// directed channels through the model
std::vector<nks_qrd::ContextInput> directed_inputs(std::mt19937_64* rng) {
  std::vector<nks_qrd::ContextInput> inputs;
  auto base = [&](int layers, int antennas, bool mmse, bool sort, uint32_t n0) {
    nks_qrd::ContextInput input{};
    input.tag = static_cast<int>(uniform(rng, 0, 255));
    input.layers = layers;
    input.antennas = antennas;
    input.mmse = mmse;
    input.sort = sort;
    input.n0_code = n0;
    input.k = 8;
    input.clip = 100;
    for (int l = 0; l < 4; ++l) input.mods[l] = 1 + l % 4;
    input.alphas = (*rng)();
    return input;
  };

  for (int mmse = 0; mmse < 2; ++mmse) {
    for (int sort = 0; sort < 2; ++sort) {
      // identity, every norm equal
      for (int16_t level : {int16_t{1}, int16_t{181}, int16_t{32767}, int16_t{-32768}}) {
        for (uint32_t n0 : {0u, 16u, 100000u}) {
          auto input = base(LAYERS, ANTENNAS, mmse, sort, n0);
          for (int l = 0; l < LAYERS; ++l) input.h[l][l][0] = level;
          inputs.push_back(input);
        }
      }
      // diagonal with distinct entries, weakest last
      {
        auto input = base(LAYERS, ANTENNAS, mmse, sort, 32);
        for (int l = 0; l < LAYERS; ++l) input.h[l][l][0] = static_cast<int16_t>(30000 - 7000 * l);
        inputs.push_back(input);
      }
      // equal norms in different directions
      {
        auto input = base(LAYERS, ANTENNAS, mmse, sort, 64);
        for (int l = 0; l < LAYERS; ++l) {
          for (int a = 0; a < ANTENNAS; ++a) {
            input.h[(a + l) % ANTENNAS][l][0] = static_cast<int16_t>(1000 * (a + 1) * (a % 2 ? -1 : 1));
            input.h[(a + l) % ANTENNAS][l][1] = static_cast<int16_t>(300 * a);
          }
        }
        inputs.push_back(input);
      }
      // a zero column
      for (int zero = 0; zero < LAYERS; ++zero) {
        auto input = base(LAYERS, ANTENNAS, mmse, sort, mmse ? 48 : 0);
        for (int l = 0; l < LAYERS; ++l) {
          if (l == zero) continue;
          for (int a = 0; a < ANTENNAS; ++a) {
            input.h[a][l][0] = static_cast<int16_t>(uniform(rng, -20000, 20000));
            input.h[a][l][1] = static_cast<int16_t>(uniform(rng, -20000, 20000));
          }
        }
        inputs.push_back(input);
      }
      // two equal columns, rank-deficient without noise
      {
        auto input = base(LAYERS, ANTENNAS, mmse, sort, 0);
        for (int l = 0; l < LAYERS; ++l) {
          for (int a = 0; a < ANTENNAS; ++a) {
            input.h[a][l][0] = static_cast<int16_t>(uniform(rng, -9000, 9000));
            input.h[a][l][1] = static_cast<int16_t>(uniform(rng, -9000, 9000));
          }
        }
        for (int a = 0; a < ANTENNAS; ++a) {
          input.h[a][1][0] = input.h[a][0][0];
          input.h[a][1][1] = input.h[a][0][1];
        }
        inputs.push_back(input);
      }
      // full-scale entries
      {
        auto input = base(LAYERS, ANTENNAS, mmse, sort, 0xFFFFFFFFu);
        for (int l = 0; l < LAYERS; ++l) {
          for (int a = 0; a < ANTENNAS; ++a) {
            input.h[a][l][0] = ((a + l) % 3) ? int16_t{32767} : int16_t{-32768};
            input.h[a][l][1] = ((a * l) % 2) ? int16_t{-32768} : int16_t{32767};
          }
        }
        inputs.push_back(input);
      }
      // fewer layers than the build, and m < n with the noise rows
      for (int layers = 1; layers < LAYERS; ++layers) {
        auto input = base(layers, mmse ? 1 : layers, mmse, sort, 5000);
        for (int l = 0; l < layers; ++l) {
          for (int a = 0; a < input.antennas; ++a) {
            input.h[a][l][0] = static_cast<int16_t>(uniform(rng, -3000, 3000));
            input.h[a][l][1] = static_cast<int16_t>(uniform(rng, -3000, 3000));
          }
        }
        inputs.push_back(input);
      }
    }
  }
  return inputs;
}

// records that no channel gives: components up to the working bound, ties, faults
Record synthetic_record(int position, std::mt19937_64* rng, std::string* note) {
  Record rec;
  random_desc(&rec.desc, rng);
  const int kind = static_cast<int>((*rng)() % 10);
  const bool inactive = kind == 0;
  const bool fault = kind == 1;
  rec.desc.fault = fault;
  int layers;
  if (inactive) {
    if (position == 0) {
      rec.desc.fault = true;
      layers = static_cast<int>(uniform(rng, 1, LAYERS));
    } else {
      layers = static_cast<int>(uniform(rng, 1, position));
    }
  } else {
    layers = static_cast<int>(uniform(rng, position + 1, LAYERS));
  }
  // header faults can carry any layer count
  rec.desc.layers = rec.desc.fault && ((*rng)() & 1) ? static_cast<uint32_t>(uniform(rng, 0, 7))
                                                      : static_cast<uint32_t>(layers);

  // earlier positions took a random order of the other layers
  std::vector<int> layer_order(layers);
  for (int l = 0; l < layers; ++l) layer_order[l] = l;
  std::shuffle(layer_order.begin(), layer_order.end(), *rng);
  const int done = std::min(position, layers);
  rec.remaining = 0;
  for (int l = done; l < layers; ++l) rec.remaining |= 1u << layer_order[l];
  for (int k = 0; k < done; ++k) {
    rec.order[k] = static_cast<uint32_t>(layer_order[k]);
    if ((*rng)() % 4 == 0) rec.deficient |= 1u << k;
    rec.diag[k] = uniform(rng, 0, (int64_t{1} << (RW - 1)) - 1);
    for (int j = 0; j < LAYERS; ++j) {
      for (int part = 0; part < 2; ++part) rec.entry[k][j][part] = uniform(rng, -(int64_t{1} << 20), (int64_t{1} << 20) - 1);
    }
    for (int a = 0; a < ANTENNAS; ++a) {
      for (int part = 0; part < 2; ++part) rec.q[k][a][part] = uniform(rng, -(int64_t{1} << 16), int64_t{1} << 16);
    }
  }

  // columns
  const int style = static_cast<int>((*rng)() % 7);
  const char* names[] = {"uniform 2^17", "sparse near 2^18", "one row", "small", "tied norms", "mixed", "at the floor"};
  *note = fault ? "fault" : inactive ? "no layer" : names[style];
  const int64_t big = (int64_t{1} << 18) - 1;
  for (int l = 0; l < LAYERS; ++l) {
    for (int i = 0; i < ROWS; ++i) {
      for (int part = 0; part < 2; ++part) {
        int64_t value = 0;
        switch (style) {
          case 0: value = uniform(rng, -(int64_t{1} << 17), int64_t{1} << 17); break;
          case 1: value = (*rng)() % 5 == 0 ? uniform(rng, big - 3000, big) * (((*rng)() & 1) ? 1 : -1) : uniform(rng, -99, 99); break;
          case 2: value = 0; break;
          case 3: value = uniform(rng, -9, 9); break;
          case 4: value = uniform(rng, -50000, 50000); break;
          default: value = uniform(rng, -(int64_t{1} << uniform(rng, 0, 17)), int64_t{1} << uniform(rng, 0, 17)); break;
        }
        rec.comp[l][i][part] = value;
      }
    }
    if (style == 2) {
      const int row = static_cast<int>(uniform(rng, 0, ROWS - 1));
      rec.comp[l][row][0] = uniform(rng, -big, big);
      rec.comp[l][row][1] = uniform(rng, -big, big);
    }
  }
  // norms of 0, 1, 1023, 1024 and 1025 around the rank floor
  if (style == 6) {
    const int64_t shapes[5][4] = {{0, 0, 0, 0}, {1, 0, 0, 0}, {31, 7, 3, 2}, {32, 0, 0, 0}, {32, 1, 0, 0}};
    for (int l = 0; l < LAYERS; ++l) {
      const int64_t* shape = shapes[(*rng)() % 2 ? 3 : uniform(rng, 0, 4)];
      for (int i = 0; i < ROWS; ++i) rec.comp[l][i] = Cplx{0, 0};
      for (int t = 0; t < 4; ++t) {
        const int row = (t * 5 + l) % ROWS;
        rec.comp[l][row][t % 2] = ((*rng)() & 1) ? shape[t] : -shape[t];
      }
    }
  }
  // tied norms: later columns are row permutations of column 0
  if (style == 4) {
    for (int l = 1; l < LAYERS; ++l) {
      for (int i = 0; i < ROWS; ++i) {
        const Cplx& source = rec.comp[0][(i + 3 * l) % ROWS];
        rec.comp[l][i] = ((*rng)() & 1) ? Cplx{source[1], -source[0]} : source;
      }
    }
  }
  for (int l = 0; l < LAYERS; ++l) rec.norm[l] = column_norm(rec.comp[l]);
  return rec;
}

// bench

class Bench {
 public:
  explicit Bench(std::mt19937_64* rng) : rng_(rng), dut_(std::make_unique<Vstep_harness>()) {
    image_.assign(words_of_port(), 0);
  }

  static int words_of_port() { return (LAYERS * REC_BITS + 31) / 32; }

  Vstep_harness* dut() { return dut_.get(); }

  void set_inputs(const std::vector<const Record*>& starting) {
    // every record bit is random outside a start, so only the start cycle may be sampled
    for (auto& word : image_) word = static_cast<uint32_t>((*rng_)());
    uint8_t start = 0;
    for (int p = 0; p < LAYERS; ++p) {
      if (starting[p] != nullptr) {
        pack(*starting[p], &image_, p * REC_BITS);
        start |= static_cast<uint8_t>(1u << p);
      }
    }
    for (int w = 0; w < words_of_port(); ++w) dut_->rec_i[w] = image_[w];
    dut_->start_i = start;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    rise();
  }

  void rise() {
    dut_->clk = 1;
    dut_->eval();
    ++cycle_;
  }

  Words output_words() const {
    Words words(words_of_port());
    for (int w = 0; w < words_of_port(); ++w) words[w] = dut_->rec_o[w];
    return words;
  }

  long cycle() const { return cycle_; }

 private:
  std::mt19937_64* rng_;
  std::unique_ptr<Vstep_harness> dut_;
  Words image_;
  long cycle_ = 0;
};

std::string describe_difference(const Record& got, const Record& want) {
  std::string text;
  char line[256];
  int shown = 0;
  auto note = [&](const char* what, long long g, long long w) {
    if (shown++ < 12) {
      std::snprintf(line, sizeof line, "    %s: got %lld expected %lld\n", what, g, w);
      text += line;
    }
  };
  for (int l = 0; l < LAYERS; ++l) {
    if (got.norm[l] != want.norm[l]) note(("norm " + std::to_string(l)).c_str(), static_cast<long long>(got.norm[l]), static_cast<long long>(want.norm[l]));
    for (int i = 0; i < ROWS; ++i) {
      for (int part = 0; part < 2; ++part) {
        if (got.comp[l][i][part] != want.comp[l][i][part]) {
          note(("col " + std::to_string(l) + " row " + std::to_string(i) + (part ? " im" : " re")).c_str(),
               got.comp[l][i][part], want.comp[l][i][part]);
        }
      }
    }
  }
  if (got.remaining != want.remaining) note("remaining", got.remaining, want.remaining);
  if (got.deficient != want.deficient) note("deficient", got.deficient, want.deficient);
  for (int k = 0; k < LAYERS; ++k) {
    if (got.order[k] != want.order[k]) note(("order " + std::to_string(k)).c_str(), got.order[k], want.order[k]);
    if (got.diag[k] != want.diag[k]) note(("diag " + std::to_string(k)).c_str(), got.diag[k], want.diag[k]);
    for (int j = 0; j < LAYERS; ++j) {
      for (int part = 0; part < 2; ++part) {
        if (got.entry[k][j][part] != want.entry[k][j][part]) {
          note(("r " + std::to_string(k) + "," + std::to_string(j) + (part ? " im" : " re")).c_str(),
               got.entry[k][j][part], want.entry[k][j][part]);
        }
      }
    }
    for (int a = 0; a < ANTENNAS; ++a) {
      for (int part = 0; part < 2; ++part) {
        if (got.q[k][a][part] != want.q[k][a][part]) {
          note(("q " + std::to_string(k) + "," + std::to_string(a) + (part ? " im" : " re")).c_str(),
               got.q[k][a][part], want.q[k][a][part]);
        }
      }
    }
  }
  Words gw(Bench::words_of_port(), 0);
  Words ww(Bench::words_of_port(), 0);
  pack(got, &gw, 0);
  pack(want, &ww, 0);
  if (shown == 0 && gw != ww) text += "    descriptor differs\n";
  return text;
}

bool same_record(const Record& a, const Record& b) {
  Words aw(Bench::words_of_port(), 0);
  Words bw(Bench::words_of_port(), 0);
  pack(a, &aw, 0);
  pack(b, &bw, 0);
  return aw == bw;
}

std::string arg_value(int argc, char** argv, const std::string& name, const std::string& fallback) {
  const std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = static_cast<unsigned>(std::stoul(arg_value(argc, argv, "seed", "1")));
  const int contexts = std::stoi(arg_value(argc, argv, "contexts", "300"));
  const int synthetic = std::stoi(arg_value(argc, argv, "synthetic", "300"));
  const std::string coverage = arg_value(argc, argv, "coverage", "");
  std::mt19937_64 rng(seed);
  Tally tally;

  const nks_qrd::Build build = LAYERS == 4 ? nks_qrd::build_large() : nks_qrd::build_small();
  std::vector<std::vector<Case>> cases(LAYERS);

  // contexts traced by the model, checked against the reference step as well
  std::vector<nks_qrd::ContextInput> inputs = directed_inputs(&rng);
  const size_t directed = inputs.size();
  const ContextStyle styles[] = {{"random"}, {"sort off", 0, 0, -1, 0}, {"zero forcing", 0, 0, 0, -1}, {"full", LAYERS, ANTENNAS}};
  for (int c = 0; c < contexts; ++c) inputs.push_back(random_input(styles[c % 4], &rng));
  for (size_t c = 0; c < inputs.size(); ++c) {
    const nks_qrd::ContextTrace trace = nks_qrd::compute_context(build, inputs[c], static_cast<unsigned>(uniform(&rng, 0, 15)));
    if (trace.fault) continue;
    Desc extra;
    random_desc(&extra, &rng);
    for (int p = 0; p < LAYERS; ++p) {
      Case item;
      item.input = record_from_trace(trace, p, extra);
      item.expected = p < trace.layers ? record_from_trace(trace, p + 1, extra) : item.input;
      item.note = c < directed ? "directed context " + std::to_string(c) : "random context " + std::to_string(c);
      const Outcome outcome = reference_step(item.input, p);
      ++tally.reference_checked;
      if (!outcome.in_range || !same_record(outcome.rec, item.expected)) {
        ++tally.failed;
        std::printf("FAIL reference step and model differ, position %d, %s\n%s", p, item.note.c_str(),
                    describe_difference(outcome.rec, item.expected).c_str());
      }
      tally.ties += outcome.tie;
      tally.deficient += outcome.deficient;
      tally.inactive += !outcome.active;
      tally.sort_off += outcome.active && !item.input.desc.sort;
      cases[p].push_back(item);
    }
  }

  // synthetic records against the reference step alone
  for (int p = 0; p < LAYERS; ++p) {
    int made = 0;
    while (made < synthetic) {
      Case item;
      item.input = synthetic_record(p, &rng, &item.note);
      const Outcome outcome = reference_step(item.input, p);
      if (!outcome.in_range) continue;
      item.expected = outcome.rec;
      tally.ties += outcome.tie;
      tally.deficient += outcome.deficient;
      tally.inactive += !outcome.active;
      tally.faults += item.input.desc.fault;
      tally.sort_off += outcome.active && !item.input.desc.sort;
      tally.extreme += item.note == "sparse near 2^18" || item.note == "uniform 2^17";
      tally.at_floor += outcome.active && item.input.norm[item.expected.order[p]] == NORM_FLOOR;
      cases[p].push_back(item);
      ++made;
    }
    std::shuffle(cases[p].begin(), cases[p].end(), rng);
  }

  // run every position side by side
  Bench bench(&rng);
  Vstep_harness* dut = bench.dut();

  // reset from a random state
  dut->rst_n = 0;
  bench.set_inputs(std::vector<const Record*>(LAYERS, nullptr));
  for (int i = 0; i < 5; ++i) bench.tick();
  dut->rst_n = 1;

  if (dut->rec_bits_o != REC_BITS) {
    std::printf("FAIL record layout: the bench packs %d bits, the package has %d\n", REC_BITS, dut->rec_bits_o);
    std::printf("%ld passed, %ld failed\n", tally.passed, tally.failed + 1);
    return 1;
  }
  const int latency = dut->latency_o;
  std::printf("step latency %d cycles, record %d bits\n", latency, REC_BITS);
  if (latency < 1 || latency > WINDOW) {
    std::printf("FAIL step latency %d outside 1 to %d\n", latency, WINDOW);
    ++tally.failed;
  }

  std::vector<size_t> next(LAYERS, 0);
  std::vector<long> start_at(LAYERS, 0);
  std::vector<long> done_at(LAYERS, -1);
  std::vector<long> last_start(LAYERS, -1000);
  std::vector<const Case*> flying(LAYERS, nullptr);
  std::vector<Words> held(LAYERS);
  std::vector<bool> holding(LAYERS, false);
  size_t total = 0;
  for (int p = 0; p < LAYERS; ++p) total += cases[p].size();
  const size_t reset_after = total / 2;
  size_t started = 0;
  bool reset_done = false;
  long reset_until = -1;
  long protocol_errors = 0;
  auto protocol = [&](const char* text, int p) {
    if (protocol_errors++ < 20) std::printf("FAIL cycle %ld position %d: %s\n", bench.cycle(), p, text);
  };

  for (int p = 0; p < LAYERS; ++p) start_at[p] = bench.cycle() + static_cast<long>(uniform(&rng, 0, 20));

  const long limit = static_cast<long>(total) * (WINDOW + 8) + 2000;
  while (bench.cycle() < limit) {
    const long now = bench.cycle();
    bool pending = false;
    for (int p = 0; p < LAYERS; ++p) pending |= next[p] < cases[p].size() || flying[p] != nullptr;
    if (!pending) break;

    // a reset in mid-window drops every context in flight
    const bool in_reset = now < reset_until;
    if (!reset_done && started >= reset_after && !in_reset) {
      bool mid = false;
      for (int p = 0; p < LAYERS; ++p) mid |= flying[p] != nullptr && now - last_start[p] > 5;
      if (mid) {
        reset_done = true;
        reset_until = now + 3;
        for (int p = 0; p < LAYERS; ++p) {
          flying[p] = nullptr;
          done_at[p] = -1;
          holding[p] = false;
          start_at[p] = reset_until;
          last_start[p] = -1000;
        }
      }
    }
    dut->rst_n = now < reset_until ? 0 : 1;

    std::vector<const Record*> starting(LAYERS, nullptr);
    std::vector<const Case*> starting_case(LAYERS, nullptr);
    if (dut->rst_n) {
      for (int p = 0; p < LAYERS; ++p) {
        if (now >= start_at[p] && next[p] < cases[p].size() && now - last_start[p] >= WINDOW) {
          starting_case[p] = &cases[p][next[p]++];
          starting[p] = &starting_case[p]->input;
        }
      }
    }
    bench.set_inputs(starting);
    dut->clk = 0;
    dut->eval();

    // outputs of this cycle
    const Words out = bench.output_words();
    for (int p = 0; p < LAYERS; ++p) {
      const bool done = (dut->done_o >> p) & 1;
      const bool busy = (dut->busy_o >> p) & 1;
      if (!dut->rst_n) {
        if (done || busy) protocol("done or busy in reset", p);
        continue;
      }
      if (done != (now == done_at[p])) protocol(done ? "done_o without a start due" : "done_o missing", p);
      if (last_start[p] >= 0 && now > last_start[p] && now <= last_start[p] + latency && flying[p] != nullptr && !busy) {
        protocol("busy_o low with a context in flight", p);
      }
      if (flying[p] == nullptr && now > last_start[p] + latency && starting[p] == nullptr && busy) {
        protocol("busy_o high while idle", p);
      }
      Words slice(Bench::words_of_port(), 0);
      for (int b = 0; b < REC_BITS; b += 32) {
        const int width = std::min(32, REC_BITS - b);
        put_bits(&slice, b, width, get_bits(out, p * REC_BITS + b, width));
      }
      if (done && flying[p] != nullptr) {
        const Record got = unpack(slice, 0);
        if (same_record(got, flying[p]->expected)) {
          ++tally.passed;
        } else {
          ++tally.failed;
          std::printf("FAIL position %d, %s, cycle %ld\n%s", p, flying[p]->note.c_str(), now,
                      describe_difference(got, flying[p]->expected).c_str());
        }
        flying[p] = nullptr;
        done_at[p] = -1;
        held[p] = slice;
        holding[p] = true;
      } else if (holding[p] && slice != held[p]) {
        protocol("rec_o changed between done pulses", p);
        holding[p] = false;
      }
    }

    // layout probes on position 0 at its start
    if (starting[0] != nullptr) {
      const Record& r = *starting[0];
      const bool probes_ok = dut->probe_layers_o == r.desc.layers && dut->probe_fault_o == r.desc.fault &&
                             dut->probe_sort_o == r.desc.sort && dut->probe_remaining_o == r.remaining &&
                             dut->probe_norm_o == r.norm[LAYERS - 1] &&
                             static_cast<int64_t>(static_cast<int32_t>(dut->probe_comp_o << 12) >> 12) == r.comp[1][ROWS - 1][1] &&
                             static_cast<int64_t>(static_cast<int32_t>(dut->probe_entry_o << 11) >> 11) == r.entry[LAYERS - 1][1][1] &&
                             dut->probe_diag_o == r.diag[1] &&
                             static_cast<int64_t>(static_cast<int32_t>(dut->probe_q_o << 14) >> 14) == r.q[LAYERS - 1][ANTENNAS - 1][0] &&
                             dut->probe_order_o == r.order[LAYERS - 1] && dut->probe_tag_o == r.desc.tag;
      if (!probes_ok) protocol("record layout probes disagree with the bench's packing", 0);
    }

    for (int p = 0; p < LAYERS; ++p) {
      if (starting_case[p] != nullptr) {
        flying[p] = starting_case[p];
        done_at[p] = now + latency;
        last_start[p] = now;
        ++started;
        // mostly back to back, sometimes with a gap
        start_at[p] = now + WINDOW + (rng() % 3 == 0 ? static_cast<long>(uniform(&rng, 1, 30)) : 0);
      }
    }
    bench.rise();
  }

  for (int p = 0; p < LAYERS; ++p) {
    if (flying[p] != nullptr || next[p] < cases[p].size()) {
      std::printf("FAIL position %d did not finish its cases\n", p);
      ++tally.failed;
    }
  }
  if (!reset_done) {
    std::printf("FAIL the mid-window reset never happened\n");
    ++tally.failed;
  }
  tally.failed += protocol_errors;

  std::printf("cases: %ld ties, %ld deficient pivots, %ld pivots at the floor, %ld without a layer, %ld faults, "
              "%ld sort off, %ld extreme; %ld reference checks against the model\n",
              tally.ties, tally.deficient, tally.at_floor, tally.inactive, tally.faults, tally.sort_off,
              tally.extreme, tally.reference_checked);
  const bool covered = tally.ties > 0 && tally.deficient > 0 && tally.at_floor > 0 && tally.inactive > 0 &&
                       tally.faults > 0 && tally.sort_off > 0 && tally.extreme > 0;
  if (!covered) {
    std::printf("FAIL a directed class had no case\n");
    ++tally.failed;
  }
#if VM_COVERAGE
  if (!coverage.empty()) Verilated::threadContextp()->coveragep()->write(coverage.c_str());
#endif
  dut->final();
  std::printf("%ld passed, %ld failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
