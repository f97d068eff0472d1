#include "nks_qrd_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace nks_qrd {

namespace {

constexpr int kSeedFirst = 16;
constexpr int kSeedCount = 48;
constexpr int kSeedIndexLsb = 12;
constexpr int kNewtonSteps = 2;
constexpr int kBlockShiftMax = 15;
constexpr int kExponentMax = 31;
constexpr int kShiftMax = 63;
constexpr int64_t kOutMin = -32768;
constexpr int64_t kOutMax = 32767;

uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((uint64_t{1} << width) - 1); }

int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

uint64_t norm_of(const Column& column) {
  uint64_t sum = 0;
  for (const Cplx& entry : column) {
    sum += static_cast<uint64_t>(entry[0] * entry[0]) + static_cast<uint64_t>(entry[1] * entry[1]);
  }
  return sum;
}

struct Header {
  uint8_t tag;
  int layers;
  int antennas;
  int mods[4];
  bool mmse;
  bool sort;
};

Header decode_header(uint64_t beat) {
  Header header{};
  header.tag = static_cast<uint8_t>(field(beat, 0, 8));
  header.layers = static_cast<int>(field(beat, 8, 3));
  header.antennas = static_cast<int>(field(beat, 32, 4));
  for (int l = 0; l < kMaxLayers; ++l) header.mods[l] = static_cast<int>(field(beat, 20 + 3 * l, 3));
  header.mmse = field(beat, 36, 1) != 0;
  header.sort = field(beat, 37, 1) != 0;
  return header;
}

bool header_faulty(const Build& build, const Header& header) {
  if (header.layers < 1 || header.layers > build.layers) return true;
  if (header.antennas < 1 || header.antennas > build.antennas) return true;
  for (int l = 0; l < header.layers; ++l) {
    if (header.mods[l] < 1 || header.mods[l] > 4) return true;
  }
  return !header.mmse && header.antennas < header.layers;
}

// upper triangle of the real matrix in row-major order, four entries a beat
std::vector<uint64_t> pack_triangle(const Build& build, const int64_t real_r[8][8]) {
  const int levels = 2 * build.layers;
  std::vector<uint64_t> beats;
  int slot = 0;
  uint64_t word = 0;
  for (int row = 0; row < levels; ++row) {
    for (int column = row; column < levels; ++column) {
      word |= static_cast<uint64_t>(static_cast<uint16_t>(real_r[row][column])) << (16 * slot);
      if (++slot == 4) {
        beats.push_back(word);
        word = 0;
        slot = 0;
      }
    }
  }
  if (slot != 0) beats.push_back(word);
  return beats;
}

void fill_fault(const Build& build, ContextTrace& trace, uint8_t tag) {
  trace.fault = true;
  trace.packet.assign(context_beats(build), CtxBeat{0, false});
  trace.packet[0].data = tag;
  trace.packet.back().last = true;
  trace.order.data = tag;
  trace.qrows.assign(build.layers, std::vector<Cplx>(build.antennas, Cplx{0, 0}));
}

}  // namespace

Build build_large() { return Build{4, 8}; }
Build build_small() { return Build{2, 4}; }
int channel_beats(const Build& build) { return kChannelHeaderBeats + build.layers * build.antennas / 2; }
int context_beats(const Build& build) {
  const int levels = 2 * build.layers;
  return 2 + (levels * (levels + 1) / 2 + 3) / 4;
}
int extended_rows(const Build& build) { return build.antennas + build.layers; }

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  const int64_t half = int64_t{1} << (shift - 1);
  const int64_t sum = value + half;
  // floor division by a power of two
  return sum >= 0 ? sum >> shift : -((-sum + (int64_t{1} << shift) - 1) >> shift);
}

uint32_t rsqrt_seed(int index) {
  static std::vector<uint32_t> table = [] {
    std::vector<uint32_t> values;
    for (int i = kSeedFirst; i < kSeedFirst + kSeedCount; ++i) {
      values.push_back(static_cast<uint32_t>(std::llround(524288.0L / std::sqrt(static_cast<long double>(i) + 0.5L))));
    }
    return values;
  }();
  if (index < kSeedFirst || index >= kSeedFirst + kSeedCount) throw std::out_of_range("rsqrt seed index");
  return table[index - kSeedFirst];
}

uint32_t symbol_scale(int mod) {
  if (mod < 1 || mod > 4) throw std::out_of_range("modulation");
  const long double points = 2.0L * ((1 << (2 * mod)) - 1) / 3.0L;
  return static_cast<uint32_t>(std::llround(65536.0L / std::sqrt(points)));
}

Rsqrt rsqrt(uint64_t x) {
  if (x >= (uint64_t{1} << 40)) throw std::out_of_range("rsqrt input beyond 40 bits");
  const uint64_t operand = std::max<uint64_t>(x, 1);
  const int length = bit_length(operand);
  const int exponent = (length + 1) / 2;
  const int shift = 18 - 2 * exponent;
  const int64_t mant = static_cast<int64_t>(shift >= 0 ? operand << shift : operand >> -shift);

  int64_t y = rsqrt_seed(static_cast<int>(mant >> kSeedIndexLsb));
  for (int step = 0; step < kNewtonSteps; ++step) {
    const int64_t t = round_shift(y * y, 16);
    const int64_t u = round_shift(mant * t, 18);
    const int64_t v = 3 * 65536 - u;
    y = round_shift(y * v, 17);
  }
  return Rsqrt{static_cast<uint32_t>(mant), exponent, static_cast<uint32_t>(y)};
}

bool operator==(const CtxBeat& a, const CtxBeat& b) { return a.data == b.data && a.last == b.last; }
bool operator==(const VecBeat& a, const VecBeat& b) {
  return a.data[0] == b.data[0] && a.data[1] == b.data[1] && a.tag == b.tag && a.last == b.last;
}
bool operator==(const OrdBeat& a, const OrdBeat& b) { return a.data == b.data; }

std::string to_string(const CtxBeat& beat) {
  char text[64];
  std::snprintf(text, sizeof text, "ctx %016llx last %d", static_cast<unsigned long long>(beat.data), beat.last);
  return text;
}

std::string to_string(const VecBeat& beat) {
  std::ostringstream text;
  text << "vec tag " << int{beat.tag} << " last " << beat.last << " z";
  for (int j = 0; j < 8; ++j) text << ' ' << vector_entry(beat, j);
  return text.str();
}

std::string to_string(const OrdBeat& beat) {
  char text[32];
  std::snprintf(text, sizeof text, "ord %04x", beat.data);
  return text;
}

int16_t vector_entry(const VecBeat& beat, int j) {
  return static_cast<int16_t>(static_cast<uint16_t>(beat.data[j / 4] >> (16 * (j % 4))));
}

// context arithmetic

ContextTrace compute_packet(const Build& build, const std::vector<uint64_t>& beats, bool framing_fault,
                            unsigned llr_frac) {
  if (beats.empty()) throw std::invalid_argument("empty channel packet");
  ContextTrace trace;
  const Header header = decode_header(beats[0]);
  trace.tag = header.tag;
  trace.llr_frac = llr_frac;
  trace.layers = header.layers;
  trace.antennas = header.antennas;
  trace.mmse = header.mmse;
  trace.sort = header.sort;
  for (int l = 0; l < kMaxLayers; ++l) trace.mods[l] = header.mods[l];
  trace.header_fault = header_faulty(build, header);
  trace.framing_fault = framing_fault;
  if (trace.header_fault || trace.framing_fault) {
    fill_fault(build, trace, header.tag);
    return trace;
  }
  if (static_cast<int>(beats.size()) < channel_beats(build)) throw std::invalid_argument("short channel packet");

  const int layers = header.layers;
  const int antennas = header.antennas;
  const int rows = extended_rows(build);
  const uint64_t code = field(beats[1], 0, 32);

  // channel entries
  int64_t h[kMaxAntennas][kMaxLayers][2] = {};
  int64_t largest = 0;
  for (int l = 0; l < layers; ++l) {
    for (int a = 0; a < antennas; ++a) {
      const uint64_t beat = beats[kChannelHeaderBeats + (l * build.antennas + a) / 2];
      const uint32_t entry = static_cast<uint32_t>(beat >> (32 * (a % 2)));
      h[a][l][0] = static_cast<int16_t>(entry & 0xFFFF);
      h[a][l][1] = static_cast<int16_t>(entry >> 16);
      largest = std::max({largest, magnitude(h[a][l][0]), magnitude(h[a][l][1])});
    }
  }

  // block shift
  int block_shift = 0;
  for (int shift = kBlockShiftMax; shift >= 0; --shift) {
    const bool channel_fits = (largest << shift) <= (int64_t{1} << 15);
    const bool noise_fits = !header.mmse || (code << (2 * shift)) <= (uint64_t{1} << 34);
    if (channel_fits && noise_fits) {
      block_shift = shift;
      break;
    }
  }
  trace.block_shift = block_shift;

  // noise terms
  trace.noise_zero = code == 0;
  if (code > 0) trace.noise = rsqrt(code);
  trace.d0 = 0;
  if (header.mmse && code > 0) {
    trace.d0 = round_shift(static_cast<int64_t>(trace.noise.mant) * trace.noise.y, 36 - trace.noise.exp - block_shift);
  }

  // extended columns
  std::vector<Column> cols(build.layers, Column(rows, Cplx{0, 0}));
  for (int l = 0; l < layers; ++l) {
    for (int a = 0; a < antennas; ++a) {
      cols[l][a] = Cplx{h[a][l][0] * (int64_t{1} << block_shift), h[a][l][1] * (int64_t{1} << block_shift)};
    }
    cols[l][build.antennas + l] = Cplx{trace.d0, 0};
  }
  std::vector<uint64_t> norms(build.layers, 0);
  for (int l = 0; l < build.layers; ++l) norms[l] = norm_of(cols[l]);
  trace.cols = cols;
  trace.norms = norms;

  // sorted Gram-Schmidt
  std::vector<bool> remaining(build.layers, false);
  for (int l = 0; l < layers; ++l) remaining[l] = true;
  int order[kMaxLayers] = {0, 0, 0, 0};
  std::vector<std::vector<Cplx>> qrows(build.layers, std::vector<Cplx>(build.antennas, Cplx{0, 0}));
  for (int k = 0; k < layers; ++k) {
    int pivot = -1;
    for (int l = 0; l < layers; ++l) {
      if (!remaining[l]) continue;
      if (pivot < 0) {
        pivot = l;
        if (!header.sort) break;
      } else if (norms[l] < norms[pivot]) {
        pivot = l;
      }
    }
    order[k] = pivot;
    remaining[pivot] = false;

    StepTrace step;
    step.pivot = pivot;
    step.norm = norms[pivot];
    step.deficient = norms[pivot] < kNormFloor;
    step.inv = Rsqrt{0, 0, 0};
    step.diag = 0;
    step.r.assign(build.layers, Cplx{0, 0});
    step.q.assign(rows, Cplx{0, 0});
    if (!step.deficient) {
      const Rsqrt inv = rsqrt(norms[pivot]);
      step.inv = inv;
      const int64_t y = inv.y;
      step.diag = round_shift(static_cast<int64_t>(inv.mant) * y, 34 - inv.exp);
      const Column& pc = cols[pivot];
      for (int i = 0; i < rows; ++i) {
        step.q[i] = Cplx{round_shift(pc[i][0] * y, inv.exp), round_shift(pc[i][1] * y, inv.exp)};
      }
      for (int j = 0; j < layers; ++j) {
        if (!remaining[j]) continue;
        int64_t gr = 0;
        int64_t gi = 0;
        for (int i = 0; i < rows; ++i) {
          // conj(p) * h
          gr += pc[i][0] * cols[j][i][0] + pc[i][1] * cols[j][i][1];
          gi += pc[i][0] * cols[j][i][1] - pc[i][1] * cols[j][i][0];
        }
        const Cplx r = {round_shift(round_shift(gr, inv.exp) * y, 16), round_shift(round_shift(gi, inv.exp) * y, 16)};
        step.r[j] = r;
        for (int i = 0; i < rows; ++i) {
          const Cplx& q = step.q[i];
          const int64_t pr = r[0] * q[0] - r[1] * q[1];
          const int64_t pi = r[0] * q[1] + r[1] * q[0];
          cols[j][i][0] -= round_shift(pr, 16);
          cols[j][i][1] -= round_shift(pi, 16);
        }
        norms[j] = norm_of(cols[j]);
      }
      for (int a = 0; a < build.antennas; ++a) qrows[k][a] = step.q[a];
    } else {
      ++trace.deficient_count;
    }
    step.cols_after = cols;
    step.norms_after = norms;
    trace.steps.push_back(step);
  }
  trace.qrows = qrows;
  for (int p = 0; p < kMaxLayers; ++p) trace.order_of[p] = p < layers ? order[p] : 0;

  // R by position, scaled to symbol units
  int64_t scaled[kMaxLayers][kMaxLayers][2] = {};
  int levels_mod[kMaxLayers] = {0, 0, 0, 0};
  for (int l = 0; l < layers; ++l) levels_mod[l] = header.mods[order[l]];
  for (int k = 0; k < layers; ++k) {
    for (int l = k; l < layers; ++l) {
      const int64_t scale = symbol_scale(levels_mod[l]);
      const Cplx entry = l == k ? Cplx{trace.steps[k].diag, 0} : trace.steps[k].r[order[l]];
      scaled[k][l][0] = entry[0] * scale;
      scaled[k][l][1] = entry[1] * scale;
    }
  }

  // output exponent
  int64_t bound = 0;
  for (int k = 0; k < layers; ++k) {
    int64_t row = 0;
    for (int l = k; l < layers; ++l) {
      row += (magnitude(scaled[k][l][0]) + magnitude(scaled[k][l][1])) * ((int64_t{1} << levels_mod[l]) - 1);
    }
    bound = std::max(bound, row);
  }
  int exponent = kExponentMax;
  for (int e = 0; e <= kExponentMax; ++e) {
    if (bound + bound / 8 < (int64_t{1} << (31 + e))) {
      exponent = e;
      break;
    }
  }
  trace.exponent = exponent;

  // detector real R
  for (int k = 0; k < layers; ++k) {
    for (int l = k; l < layers; ++l) {
      const int64_t re = round_shift(scaled[k][l][0], 16 + exponent);
      const int64_t im = round_shift(scaled[k][l][1], 16 + exponent);
      trace.real_r[2 * k][2 * l] = re;
      trace.real_r[2 * k][2 * l + 1] = -im;
      trace.real_r[2 * k + 1][2 * l] = l == k ? 0 : im;
      trace.real_r[2 * k + 1][2 * l + 1] = re;
    }
  }

  // LLR scale
  if (code > 0) {
    trace.nvr = static_cast<int>(round_shift(static_cast<int64_t>(trace.noise.y) * trace.noise.y, 19));
    const int s = 3 + 2 * trace.noise.exp + 2 * block_shift - 2 * exponent - static_cast<int>(llr_frac);
    trace.clamped = s < 0 || s > kShiftMax;
    trace.shift = std::min(kShiftMax, std::max(0, s));
  } else {
    trace.nvr = 65535;
    trace.shift = 0;
  }
  trace.zshift = 16 - block_shift + exponent;

  // detector packet
  uint64_t head = 0;
  head |= header.tag;
  head |= static_cast<uint64_t>(layers) << 8;
  head |= beats[0] & (uint64_t{0x1F} << 12);
  head |= beats[0] & (uint64_t{0x3} << 17);
  for (int p = 0; p < layers; ++p) head |= static_cast<uint64_t>(levels_mod[p]) << (20 + 3 * p);
  head |= static_cast<uint64_t>(trace.nvr) << 32;
  head |= beats[0] & (uint64_t{0xFF} << 48);
  head |= static_cast<uint64_t>(trace.shift) << 56;
  trace.packet.push_back(CtxBeat{head, false});
  trace.packet.push_back(CtxBeat{beats[2], false});
  for (uint64_t word : pack_triangle(build, trace.real_r)) trace.packet.push_back(CtxBeat{word, false});
  trace.packet.back().last = true;

  // order beat
  uint32_t order_beat = header.tag;
  for (int p = 0; p < layers; ++p) order_beat |= static_cast<uint32_t>(order[p]) << (8 + 2 * p);
  trace.order.data = static_cast<uint16_t>(order_beat);
  return trace;
}

VecBeat compute_vector(const Build& build, const ContextTrace& trace, const uint64_t data[4], uint8_t tag, bool last,
                       bool* saturated) {
  VecBeat beat{{0, 0}, tag, last};
  bool any = false;
  if (!trace.fault) {
    for (int k = 0; k < build.layers; ++k) {
      int64_t zr = 0;
      int64_t zi = 0;
      for (int a = 0; a < trace.antennas; ++a) {
        const uint32_t entry = static_cast<uint32_t>(data[a / 2] >> (32 * (a % 2)));
        const int64_t yr = static_cast<int16_t>(entry & 0xFFFF);
        const int64_t yi = static_cast<int16_t>(entry >> 16);
        const Cplx& q = trace.qrows[k][a];
        zr += q[0] * yr + q[1] * yi;
        zi += q[0] * yi - q[1] * yr;
      }
      const int64_t parts[2] = {round_shift(zr, trace.zshift), round_shift(zi, trace.zshift)};
      for (int part = 0; part < 2; ++part) {
        int64_t value = parts[part];
        if (value < kOutMin || value > kOutMax) {
          any = true;
          value = std::min(kOutMax, std::max(kOutMin, value));
        }
        const int j = 2 * k + part;
        beat.data[j / 4] |= static_cast<uint64_t>(static_cast<uint16_t>(value)) << (16 * (j % 4));
      }
    }
  }
  if (saturated) *saturated = any;
  return beat;
}

VecBeat compute_vector(const Build& build, const ContextTrace& trace, const int16_t y[8][2], uint8_t tag, bool last) {
  uint64_t data[4] = {0, 0, 0, 0};
  for (int a = 0; a < kMaxAntennas; ++a) {
    const uint64_t entry = static_cast<uint16_t>(y[a][0]) | (static_cast<uint64_t>(static_cast<uint16_t>(y[a][1])) << 16);
    data[a / 2] |= entry << (32 * (a % 2));
  }
  return compute_vector(build, trace, data, tag, last, nullptr);
}

std::vector<uint64_t> channel_packet(const Build& build, const ContextInput& input) {
  std::vector<uint64_t> beats(channel_beats(build), 0);
  uint64_t head = 0;
  head |= static_cast<uint64_t>(input.tag & 0xFF);
  head |= static_cast<uint64_t>(input.layers & 0x7) << 8;
  head |= static_cast<uint64_t>(input.k & 0x1F) << 12;
  head |= static_cast<uint64_t>(input.prune & 0x3) << 17;
  for (int l = 0; l < kMaxLayers; ++l) head |= static_cast<uint64_t>(input.mods[l] & 0x7) << (20 + 3 * l);
  head |= static_cast<uint64_t>(input.antennas & 0xF) << 32;
  head |= static_cast<uint64_t>(input.mmse ? 1 : 0) << 36;
  head |= static_cast<uint64_t>(input.sort ? 1 : 0) << 37;
  head |= static_cast<uint64_t>(input.clip & 0xFF) << 48;
  beats[0] = head;
  beats[1] = input.n0_code;
  beats[2] = input.alphas;
  for (int l = 0; l < build.layers; ++l) {
    for (int a = 0; a < build.antennas; ++a) {
      const uint64_t entry =
          static_cast<uint16_t>(input.h[a][l][0]) | (static_cast<uint64_t>(static_cast<uint16_t>(input.h[a][l][1])) << 16);
      beats[kChannelHeaderBeats + (l * build.antennas + a) / 2] |= entry << (32 * (a % 2));
    }
  }
  return beats;
}

ContextTrace compute_context(const Build& build, const ContextInput& input, unsigned llr_frac) {
  return compute_packet(build, channel_packet(build, input), false, llr_frac);
}

// ring model

Model::Model(Build build) : build_(build) { reset(); }

void Model::reset() {
  llr_frac_ = kLlrFracReset;
  err_ = 0;
  rank_count_ = 0;
  zsat_count_ = 0;
  clamp_count_ = 0;
  contexts_seen_ = 0;
  vectors_seen_ = 0;
  slots_.clear();
  beats_.clear();
  in_packet_ = false;
  discarding_ = false;
  pending_.clear();
  done_.clear();
  ctx.clear();
  vec.clear();
  ord.clear();
  traces.clear();
}

void Model::set_llr_frac(unsigned value) { llr_frac_ = value & 0xF; }

uint32_t Model::err() const { return err_; }
void Model::clear_err(uint32_t mask) { err_ &= ~mask; }
uint32_t Model::rank_count() const { return rank_count_; }
uint32_t Model::zsat_count() const { return zsat_count_; }
uint32_t Model::clamp_count() const { return clamp_count_; }
void Model::clear_counters() {
  rank_count_ = 0;
  zsat_count_ = 0;
  clamp_count_ = 0;
}
uint64_t Model::contexts_seen() const { return contexts_seen_; }

int Model::open_slots() const {
  int count = 0;
  for (const Slot& slot : slots_) count += slot.open ? 1 : 0;
  return count;
}

void Model::count(uint32_t& counter, uint32_t amount) { counter = std::min<uint32_t>(kCountMax, counter + amount); }

void Model::channel_beat(uint64_t data, bool last) {
  if (discarding_) {
    if (last) discarding_ = false;
    return;
  }
  if (!in_packet_) {
    if (open_slots() >= kDetectorSlots) {
      throw ProtocolError("a first header beat was accepted while eight slots are open");
    }
    // every field that the header check reads is in beat 0
    if (header_faulty(build_, decode_header(data))) err_ |= kErrHeader;
    slots_.push_back(Slot{contexts_seen_, static_cast<uint8_t>(data & 0xFF), true, false});
    ++contexts_seen_;
    beats_.clear();
    in_packet_ = true;
  }
  beats_.push_back(data);
  const int received = static_cast<int>(beats_.size());
  if (last) {
    finish_context(received < channel_beats(build_));
  } else if (received == channel_beats(build_)) {
    finish_context(true);
    discarding_ = true;
  }
}

void Model::finish_context(bool framing_fault) {
  ContextTrace trace = compute_packet(build_, beats_, framing_fault, llr_frac_);
  trace.sequence = contexts_seen_ - 1;
  in_packet_ = false;
  beats_.clear();
  for (Slot& slot : slots_) {
    if (slot.sequence == trace.sequence) slot.complete = true;
  }

  if (trace.framing_fault) err_ |= kErrFraming;
  if (!trace.fault) {
    count(rank_count_, static_cast<uint32_t>(trace.deficient_count));
    if (trace.clamped) count(clamp_count_, 1);
  }
  for (const CtxBeat& beat : trace.packet) ctx.push_back(beat);
  ord.push_back(trace.order);
  traces.push_back(trace);
  done_.push_back(trace);
  flush_vectors();
}

const ContextTrace* Model::completed(uint64_t sequence) const {
  for (const ContextTrace& trace : done_) {
    if (trace.sequence == sequence) return &trace;
  }
  return nullptr;
}

void Model::flush_vectors() {
  while (!pending_.empty()) {
    const Pending& head = pending_.front();
    VecBeat beat{{0, 0}, head.tag, head.last};
    if (!head.unmatched) {
      const ContextTrace* trace = completed(head.context);
      if (!trace) break;
      bool saturated = false;
      beat = compute_vector(build_, *trace, head.data, head.tag, head.last, &saturated);
      if (saturated) count(zsat_count_, 1);
    }
    beat.context = head.context;
    beat.unmatched = head.unmatched;
    beat.seen = head.seen;
    vec.push_back(beat);
    pending_.pop_front();
  }

  // closed and complete slots whose vectors have all been formed are released
  auto waiting = [this](uint64_t sequence) {
    for (const Pending& vector : pending_) {
      if (!vector.unmatched && vector.context == sequence) return true;
    }
    return false;
  };
  slots_.erase(std::remove_if(slots_.begin(), slots_.end(),
                              [&](const Slot& slot) { return !slot.open && slot.complete && !waiting(slot.sequence); }),
               slots_.end());
  auto held = [&](const ContextTrace& trace) {
    for (const Slot& slot : slots_) {
      if (slot.sequence == trace.sequence) return true;
    }
    return waiting(trace.sequence);
  };
  done_.erase(std::remove_if(done_.begin(), done_.end(), [&](const ContextTrace& trace) { return !held(trace); }),
              done_.end());
}

Binding Model::rx_beat(const uint64_t data[4], uint8_t tag, bool last) {
  std::vector<size_t> open;
  for (size_t index = 0; index < slots_.size(); ++index) {
    if (slots_[index].open) open.push_back(index);
  }
  if (open.empty()) throw ProtocolError("a vector was accepted while no slot is open");

  Binding binding{false, 0, false};
  Pending vector{};
  for (int word = 0; word < 4; ++word) vector.data[word] = data[word];
  vector.tag = tag;
  vector.last = last;
  vector.seen = contexts_seen_;

  size_t chosen = open.size();
  for (size_t rank = 0; rank < open.size(); ++rank) {
    if (slots_[open[rank]].tag == tag) {
      chosen = rank;
      break;
    }
  }
  if (chosen == open.size()) {
    binding.unmatched = true;
    err_ |= kErrUnmatched;
  } else {
    for (size_t rank = 0; rank < chosen; ++rank) slots_[open[rank]].open = false;
    if (chosen > 0) {
      binding.stale_closed = true;
      err_ |= kErrStale;
    }
    Slot& slot = slots_[open[chosen]];
    binding.context = slot.sequence;
    if (last) slot.open = false;
  }
  vector.unmatched = binding.unmatched;
  vector.context = binding.context;
  pending_.push_back(vector);
  ++vectors_seen_;
  flush_vectors();
  return binding;
}

// double precision

namespace {

using Complex = std::complex<double>;

DoubleResult double_sqrd(int m, int n, const Complex* h, double n0, bool mmse, bool sort, const std::vector<int>* forced) {
  const int rows = mmse ? m + n : m;
  std::vector<std::vector<Complex>> cols(n, std::vector<Complex>(rows, Complex(0, 0)));
  for (int l = 0; l < n; ++l) {
    for (int a = 0; a < m; ++a) cols[l][a] = h[a * n + l];
    if (mmse) cols[l][m + l] = Complex(std::sqrt(std::max(0.0, n0)), 0);
  }
  auto norm = [&](int l) {
    double sum = 0;
    for (const Complex& v : cols[l]) sum += std::norm(v);
    return sum;
  };
  std::vector<double> norms(n);
  double largest = 0;
  for (int l = 0; l < n; ++l) {
    norms[l] = norm(l);
    largest = std::max(largest, norms[l]);
  }
  const double floor_norm = 1e-12 * largest;

  DoubleResult result;
  result.r.assign(n, std::vector<Complex>(n, Complex(0, 0)));
  result.q.assign(n, std::vector<Complex>(m, Complex(0, 0)));
  std::vector<bool> remaining(n, true);
  std::vector<std::vector<Complex>> by_layer(n, std::vector<Complex>(n, Complex(0, 0)));
  for (int k = 0; k < n; ++k) {
    int pivot = -1;
    if (forced) {
      pivot = (*forced)[k];
    } else {
      for (int l = 0; l < n; ++l) {
        if (!remaining[l]) continue;
        if (pivot < 0) {
          pivot = l;
          if (!sort) break;
        } else if (norms[l] < norms[pivot]) {
          pivot = l;
        }
      }
    }
    result.order.push_back(pivot);
    remaining[pivot] = false;
    if (norms[pivot] <= floor_norm || norms[pivot] <= 0) continue;
    const double diag = std::sqrt(norms[pivot]);
    std::vector<Complex> q(rows);
    for (int i = 0; i < rows; ++i) q[i] = cols[pivot][i] / diag;
    by_layer[k][pivot] = diag;
    for (int a = 0; a < m; ++a) result.q[k][a] = q[a];
    for (int j = 0; j < n; ++j) {
      if (!remaining[j]) continue;
      Complex g(0, 0);
      for (int i = 0; i < rows; ++i) g += std::conj(q[i]) * cols[j][i];
      by_layer[k][j] = g;
      for (int i = 0; i < rows; ++i) cols[j][i] -= g * q[i];
      norms[j] = norm(j);
    }
  }
  for (int k = 0; k < n; ++k) {
    for (int l = k; l < n; ++l) result.r[k][l] = by_layer[k][result.order[l]];
  }
  return result;
}

}  // namespace

DoubleResult double_qrd(int m, int n, const std::complex<double>* h, double n0, bool mmse, bool sort) {
  return double_sqrd(m, n, h, n0, mmse, sort, nullptr);
}

DoubleResult double_qrd_ordered(int m, int n, const std::complex<double>* h, double n0, bool mmse,
                                const std::vector<int>& order) {
  if (static_cast<int>(order.size()) != n) throw std::invalid_argument("order size");
  return double_sqrd(m, n, h, n0, mmse, true, &order);
}

}  // namespace nks_qrd
