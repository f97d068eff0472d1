#include "nks_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace nks {

namespace {

constexpr uint32_t kId = 0x4E4B0102;
constexpr uint32_t kAlphaLoReset = 0x535A6066;
constexpr uint32_t kAlphaHiReset = 0x4040464D;

enum Register : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegErr = 0x010,
  kRegIrqMask = 0x014,
  kRegAlphaLo = 0x020,
  kRegAlphaHi = 0x024,
};

enum ErrorBit : uint32_t {
  kErrHeader = 1u << 0,
  kErrFraming = 1u << 1,
  kErrStale = 1u << 2,
  kErrUnmatched = 1u << 3,
};

int points(int m) { return 1 << m; }

int symbol_of(int m, int index) { return 2 * index - points(m) + 1; }

int modulation_of_row(const ContextFields& context, int row) { return context.mod[row / 2]; }

struct Path {
  int symbol[8];
  uint32_t metric;
};

struct Child {
  Path path;
  int parent;
  int symbol;
};

int64_t cancelled(const ContextFields& context, const int16_t z[8], const int symbol[8], int row) {
  int64_t value = z[row];
  for (int column = row + 1; column < 2 * context.layers; ++column) {
    value -= static_cast<int64_t>(context.r[row][column]) * symbol[column];
  }
  return value;
}

int bit_of(const ContextFields& context, const int symbol[8], int layer, int bit) {
  int m = context.mod[layer];
  int row = 2 * layer + (bit & 1);
  int position = bit >> 1;
  return (label(m, symbol[row]) >> (m - 1 - position)) & 1;
}

void set_byte(Llr256* data, int index, int8_t value) {
  uint64_t& word = data->w[index / 8];
  int shift = 8 * (index % 8);
  word &= ~(0xFFull << shift);
  word |= static_cast<uint64_t>(static_cast<uint8_t>(value)) << shift;
}

uint64_t field(uint64_t word, int low, int width) { return (word >> low) & ((1ull << width) - 1); }

}  // namespace

Build Build::large() { return Build{4, 8, 16, 4}; }

Build Build::small() { return Build{2, 4, 8, 2}; }

uint32_t Build::build_register() const {
  return static_cast<uint32_t>(layers) | static_cast<uint32_t>(levels) << 4 |
         static_cast<uint32_t>(k_max) << 8 | static_cast<uint32_t>(engines) << 16 |
         static_cast<uint32_t>(kSlots) << 20 | static_cast<uint32_t>(kCredits) << 24;
}

int64_t raised_diagonal(int16_t diagonal) { return std::max<int64_t>(kDiagonalMin, diagonal); }

uint32_t child_metric(uint32_t parent, int64_t b, int64_t diagonal, int symbol) {
  int64_t residual = b - diagonal * symbol;
  uint64_t square = static_cast<uint64_t>(residual * residual);
  uint64_t sum = static_cast<uint64_t>(parent) + (square >> kMetricShift);
  return sum >= kMetricMax ? kMetricMax : static_cast<uint32_t>(sum);
}

const char* floor_name(Floor floor) {
  switch (floor) {
    case Floor::kNone:
      return "none";
    case Floor::kPartial:
      return "partial";
    case Floor::kEighth:
      return "eighth";
    case Floor::kQuarter:
      return "quarter";
    case Floor::kHalf:
      return "half";
    case Floor::kThreeQuarters:
      return "three-quarters";
    case Floor::kTotal:
      return "total";
    case Floor::kCoefficient:
      return "coefficient";
  }
  return "unknown";
}

bool parse_floor(const std::string& text, Floor* floor) {
  for (Floor candidate : {Floor::kNone, Floor::kPartial, Floor::kEighth, Floor::kQuarter, Floor::kHalf,
                          Floor::kThreeQuarters, Floor::kTotal, Floor::kCoefficient}) {
    if (text == floor_name(candidate)) {
      *floor = candidate;
      return true;
    }
  }
  return false;
}

uint32_t threshold_floor(Floor floor, int coefficient, uint32_t partial, uint32_t total) {
  uint64_t gap = total > partial ? total - partial : 0;
  switch (floor) {
    case Floor::kNone:
      return 0;
    case Floor::kPartial:
      return partial;
    case Floor::kEighth:
      return static_cast<uint32_t>(partial + (gap >> 3));
    case Floor::kQuarter:
      return static_cast<uint32_t>(partial + (gap >> 2));
    case Floor::kHalf:
      return static_cast<uint32_t>(partial + (gap >> 1));
    case Floor::kThreeQuarters:
      return static_cast<uint32_t>(partial + (gap >> 1) + (gap >> 2));
    case Floor::kTotal:
      return std::max(partial, total);
    case Floor::kCoefficient:
      return static_cast<uint32_t>(std::min<uint64_t>(kMetricMax, partial + ((coefficient * gap) >> 6)));
  }
  return partial;
}

uint32_t label(int m, int symbol) {
  uint32_t index = static_cast<uint32_t>((symbol + points(m) - 1) / 2);
  uint32_t gray = index ^ (index >> 1);
  return ~gray & static_cast<uint32_t>(points(m) - 1);
}

bool header_fault(const Build& build, const ContextFields& context) {
  if (context.layers < 1 || context.layers > build.layers) return true;
  if (context.k < 1 || context.k > build.k_max) return true;
  if (context.prune < 0 || context.prune > 2) return true;
  if (context.clip < 1 || context.clip > 127) return true;
  for (int layer = 0; layer < context.layers; ++layer) {
    if (context.mod[layer] < 1 || context.mod[layer] > 4) return true;
  }
  for (int row = 0; row < 2 * context.layers; ++row) {
    if (context.r[row][row] < 0) return true;
  }
  return false;
}

std::vector<uint64_t> encode_context(const Build& build, const ContextFields& context) {
  std::vector<uint64_t> beats(build.context_beats(), 0);

  uint64_t header = context.tag;
  header |= (static_cast<uint64_t>(context.layers) & 0x7) << 8;
  header |= (static_cast<uint64_t>(context.k) & 0x1F) << 12;
  header |= (static_cast<uint64_t>(context.prune) & 0x3) << 17;
  for (int layer = 0; layer < 4; ++layer) {
    header |= (static_cast<uint64_t>(context.mod[layer]) & 0x7) << (20 + 3 * layer);
  }
  header |= static_cast<uint64_t>(context.nvr) << 32;
  header |= static_cast<uint64_t>(context.clip) << 48;
  header |= (static_cast<uint64_t>(context.shift) & 0x3F) << 56;
  beats[0] = header;

  for (int depth = 0; depth < 8; ++depth) {
    beats[1] |= static_cast<uint64_t>(context.alpha[depth]) << (8 * depth);
  }

  int entry = 0;
  for (int row = 0; row < build.levels; ++row) {
    for (int column = row; column < build.levels; ++column, ++entry) {
      beats[2 + entry / 4] |= static_cast<uint64_t>(static_cast<uint16_t>(context.r[row][column]))
                              << (16 * (entry % 4));
    }
  }
  return beats;
}

ContextFields decode_context(const Build& build, const std::vector<uint64_t>& beats) {
  ContextFields context = {};
  uint64_t header = beats.size() > 0 ? beats[0] : 0;
  context.tag = static_cast<uint8_t>(field(header, 0, 8));
  context.layers = static_cast<int>(field(header, 8, 3));
  context.k = static_cast<int>(field(header, 12, 5));
  context.prune = static_cast<int>(field(header, 17, 2));
  for (int layer = 0; layer < 4; ++layer) {
    context.mod[layer] = static_cast<int>(field(header, 20 + 3 * layer, 3));
  }
  context.nvr = static_cast<uint16_t>(field(header, 32, 16));
  context.clip = static_cast<uint8_t>(field(header, 48, 8));
  context.shift = static_cast<int>(field(header, 56, 6));

  uint64_t alphas = beats.size() > 1 ? beats[1] : 0;
  for (int depth = 0; depth < 8; ++depth) {
    context.alpha[depth] = static_cast<uint8_t>(field(alphas, 8 * depth, 8));
  }

  int entry = 0;
  for (int row = 0; row < build.levels; ++row) {
    for (int column = row; column < build.levels; ++column, ++entry) {
      size_t beat = 2 + entry / 4;
      uint64_t word = beat < beats.size() ? beats[beat] : 0;
      context.r[row][column] = static_cast<int16_t>(field(word, 16 * (entry % 4), 16));
    }
  }
  return context;
}

void encode_vector(const int16_t z[8], uint64_t tdata[2]) {
  tdata[0] = tdata[1] = 0;
  for (int row = 0; row < 8; ++row) {
    tdata[row / 4] |= static_cast<uint64_t>(static_cast<uint16_t>(z[row])) << (16 * (row % 4));
  }
}

bool operator==(const OutBeat& a, const OutBeat& b) {
  for (int word = 0; word < 4; ++word) {
    if (a.data.w[word] != b.data.w[word]) return false;
  }
  return a.user == b.user && a.last == b.last;
}

std::string to_string(const OutBeat& beat) {
  char text[160];
  std::snprintf(text, sizeof text, "data %016llx_%016llx_%016llx_%016llx user %012llx last %d",
                static_cast<unsigned long long>(beat.data.w[3]),
                static_cast<unsigned long long>(beat.data.w[2]),
                static_cast<unsigned long long>(beat.data.w[1]),
                static_cast<unsigned long long>(beat.data.w[0]),
                static_cast<unsigned long long>(beat.user), beat.last ? 1 : 0);
  return text;
}

OutBeat error_beat(uint8_t tag, bool last) {
  OutBeat beat = {};
  beat.user = static_cast<uint64_t>(tag) << tuser::kTag | tuser::kError;
  beat.last = last;
  return beat;
}

int alpha_of(const ContextFields& context, const uint32_t alpha_regs[2], int depth) {
  if (context.prune == 2) return context.alpha[depth - 1];
  if (context.prune == 1 && alpha_regs) return (alpha_regs[(depth - 1) / 4] >> (8 * ((depth - 1) % 4))) & 0xFF;
  return 0;
}

int threshold_fraction(int depth, int layers) { return (256 * depth + layers) / (2 * layers); }

int threshold_coefficient(int alpha, int depth, int layers) {
  return (alpha * threshold_fraction(depth, layers) + 128) / 256;
}

void thresholds(const ContextFields& context, const uint32_t alpha_regs[2], const uint32_t partial[9],
                uint32_t threshold[9], Floor floor) {
  int depths = 2 * context.layers;
  uint32_t total = partial[depths];
  for (int depth = 0; depth <= 8; ++depth) threshold[depth] = kMetricMax;
  if (context.prune != 1 && context.prune != 2) return;

  for (int depth = 1; depth <= depths; ++depth) {
    int coefficient = threshold_coefficient(alpha_of(context, alpha_regs, depth), depth, context.layers);
    uint64_t scaled = static_cast<uint64_t>(coefficient) * total / 64;
    uint64_t value = std::max<uint64_t>(threshold_floor(floor, coefficient, partial[depth], total), scaled);
    threshold[depth] = static_cast<uint32_t>(std::min<uint64_t>(kMetricMax, value));
  }
}

OutBeat detect(const Build& build, const ContextFields& context, const int16_t z[8], uint8_t tag,
               bool last, const uint32_t alpha_regs[2], Stats* stats, Floor floor) {
  (void)build;
  const int depths = 2 * context.layers;
  Stats local = {};

  // babai path
  Path babai = {};
  uint32_t partial[9] = {};
  for (int depth = 1; depth <= depths; ++depth) {
    int row = depths - depth;
    int m = modulation_of_row(context, row);
    int64_t b = cancelled(context, z, babai.symbol, row);
    int64_t diagonal = raised_diagonal(context.r[row][row]);

    // nearest point, a midpoint goes to the lower symbol
    int best = 0;
    int64_t best_error = -1;
    for (int index = 0; index < points(m); ++index) {
      int symbol = symbol_of(m, index);
      int64_t error = std::llabs(b - diagonal * symbol);
      if (best_error < 0 || error < best_error) {
        best_error = error;
        best = symbol;
      }
    }
    babai.symbol[row] = best;
    partial[depth] = child_metric(partial[depth - 1], b, diagonal, best);
  }
  babai.metric = partial[depths];

  uint32_t threshold[9];
  thresholds(context, alpha_regs, partial, threshold, floor);

  // breadth-first list
  std::vector<Path> list(1, Path{});
  for (int depth = 1; depth <= depths; ++depth) {
    int row = depths - depth;
    int m = modulation_of_row(context, row);
    int64_t diagonal = raised_diagonal(context.r[row][row]);

    std::vector<Child> children;
    for (int rank = 0; rank < static_cast<int>(list.size()); ++rank) {
      const Path& parent = list[rank];
      int64_t b = cancelled(context, z, parent.symbol, row);
      ++local.expansions;
      for (int index = 0; index < points(m); ++index) {
        int symbol = symbol_of(m, index);
        Child child;
        child.path = parent;
        child.path.symbol[row] = symbol;
        child.path.metric = child_metric(parent.metric, b, diagonal, symbol);
        child.parent = rank;
        child.symbol = symbol;
        ++local.children;
        if (child.path.metric > threshold[depth]) {
          ++local.pruned;
          continue;
        }
        children.push_back(child);
      }
    }

    std::stable_sort(children.begin(), children.end(), [](const Child& a, const Child& b) {
      if (a.path.metric != b.path.metric) return a.path.metric < b.path.metric;
      if (a.parent != b.parent) return a.parent < b.parent;
      return a.symbol < b.symbol;
    });
    if (static_cast<int>(children.size()) > context.k) children.resize(context.k);

    list.clear();
    for (const Child& child : children) list.push_back(child.path);
    local.survivors += static_cast<long>(list.size());
    local.list_size[depth - 1] = static_cast<int>(list.size());
  }

  // hard decision
  bool fallback = list.empty();
  const Path& hard = (fallback || babai.metric < list.front().metric) ? babai : list.front();
  std::vector<const Path*> candidates;
  for (const Path& path : list) candidates.push_back(&path);
  candidates.push_back(&babai);

  OutBeat beat = {};
  bool saturated = hard.metric == kMetricMax;
  uint64_t hard_bits = 0;
  for (int layer = 0; layer < context.layers; ++layer) {
    for (int bit = 0; bit < 2 * context.mod[layer]; ++bit) {
      int hard_bit = bit_of(context, hard.symbol, layer, bit);
      uint32_t other = 0;
      bool found = false;
      for (const Path* path : candidates) {
        if (bit_of(context, path->symbol, layer, bit) == hard_bit) continue;
        if (!found || path->metric < other) other = path->metric;
        found = true;
      }

      int magnitude = context.clip;
      if (found) {
        if (other == kMetricMax) saturated = true;
        uint64_t difference = other >= hard.metric ? other - hard.metric : 0;
        uint64_t rounding = context.shift > 0 ? 1ull << (context.shift - 1) : 0;
        uint64_t value = (difference * context.nvr + rounding) >> context.shift;
        magnitude = static_cast<int>(std::min<uint64_t>(context.clip, std::max<uint64_t>(1, value)));
      }

      int index = 8 * layer + bit;
      set_byte(&beat.data, index, static_cast<int8_t>(hard_bit ? -magnitude : magnitude));
      hard_bits |= static_cast<uint64_t>(hard_bit) << index;
    }
  }

  beat.user = hard_bits | static_cast<uint64_t>(tag) << tuser::kTag;
  if (fallback) beat.user |= tuser::kFallback;
  if (saturated) beat.user |= tuser::kSaturated;
  beat.last = last;

  local.fallback = fallback;
  local.saturated = saturated;
  local.babai_metric = babai.metric;
  local.hard_metric = hard.metric;
  std::copy(babai.symbol, babai.symbol + 8, local.babai_symbol);
  std::copy(partial, partial + 9, local.partial);
  std::copy(threshold, threshold + 9, local.threshold);
  local.final_count = static_cast<int>(list.size());
  for (int rank = 0; rank < local.final_count && rank < 16; ++rank) {
    local.final_metric[rank] = list[rank].metric;
    std::copy(list[rank].symbol, list[rank].symbol + 8, local.final_symbol[rank]);
  }
  if (stats) *stats = local;
  return beat;
}

SoftResult detect_double(const Build& build, const ContextFields& context, const double z[8],
                         bool pruning, const uint32_t alpha_regs[2], Floor floor) {
  (void)build;
  struct RealPath {
    int symbol[8];
    double metric;
  };
  const int depths = 2 * context.layers;

  auto residual = [&](const int symbol[8], int row) {
    double value = z[row];
    for (int column = row + 1; column < depths; ++column) value -= context.r[row][column] * symbol[column];
    return value;
  };

  // babai path
  RealPath babai = {};
  double partial[9] = {};
  for (int depth = 1; depth <= depths; ++depth) {
    int row = depths - depth;
    int m = modulation_of_row(context, row);
    double b = residual(babai.symbol, row);
    double diagonal = context.r[row][row];
    int best = 0;
    double best_error = -1;
    for (int index = 0; index < points(m); ++index) {
      int symbol = symbol_of(m, index);
      double error = std::fabs(b - diagonal * symbol);
      if (best_error < 0 || error < best_error) {
        best_error = error;
        best = symbol;
      }
    }
    babai.symbol[row] = best;
    partial[depth] = partial[depth - 1] + (best_error / 8) * (best_error / 8);
  }
  babai.metric = partial[depths];

  double threshold[9];
  for (int depth = 0; depth <= 8; ++depth) threshold[depth] = INFINITY;
  if (pruning && (context.prune == 1 || context.prune == 2)) {
    for (int depth = 1; depth <= depths; ++depth) {
      int alpha = alpha_of(context, alpha_regs, depth);
      double coefficient = alpha / 64.0 * depth / depths;
      double gap = babai.metric - partial[depth];
      double lower = 0;
      switch (floor) {
        case Floor::kNone:
          break;
        case Floor::kPartial:
          lower = partial[depth];
          break;
        case Floor::kEighth:
          lower = partial[depth] + gap / 8;
          break;
        case Floor::kQuarter:
          lower = partial[depth] + gap / 4;
          break;
        case Floor::kHalf:
          lower = partial[depth] + gap / 2;
          break;
        case Floor::kThreeQuarters:
          lower = partial[depth] + gap * 3 / 4;
          break;
        case Floor::kTotal:
          lower = std::max(partial[depth], babai.metric);
          break;
        case Floor::kCoefficient:
          lower = partial[depth] + coefficient * gap;
          break;
      }
      threshold[depth] = std::max(lower, coefficient * babai.metric);
    }
  }

  // breadth-first list
  struct RealChild {
    RealPath path;
    int parent;
    int symbol;
  };
  std::vector<RealPath> list(1, RealPath{});
  for (int depth = 1; depth <= depths; ++depth) {
    int row = depths - depth;
    int m = modulation_of_row(context, row);
    double diagonal = context.r[row][row];
    std::vector<RealChild> children;
    for (int rank = 0; rank < static_cast<int>(list.size()); ++rank) {
      double b = residual(list[rank].symbol, row);
      for (int index = 0; index < points(m); ++index) {
        int symbol = symbol_of(m, index);
        double error = (b - diagonal * symbol) / 8;
        RealChild child{list[rank], rank, symbol};
        child.path.symbol[row] = symbol;
        child.path.metric += error * error;
        if (child.path.metric > threshold[depth]) continue;
        children.push_back(child);
      }
    }
    std::stable_sort(children.begin(), children.end(), [](const RealChild& a, const RealChild& b) {
      if (a.path.metric != b.path.metric) return a.path.metric < b.path.metric;
      if (a.parent != b.parent) return a.parent < b.parent;
      return a.symbol < b.symbol;
    });
    if (static_cast<int>(children.size()) > context.k) children.resize(context.k);
    list.clear();
    for (const RealChild& child : children) list.push_back(child.path);
  }

  SoftResult result = {};
  result.fallback = list.empty();
  const RealPath& hard = (result.fallback || babai.metric < list.front().metric) ? babai : list.front();
  std::vector<const RealPath*> candidates;
  for (const RealPath& path : list) candidates.push_back(&path);
  candidates.push_back(&babai);

  double scale = context.nvr / std::ldexp(1.0, context.shift);
  for (int layer = 0; layer < context.layers; ++layer) {
    for (int bit = 0; bit < 2 * context.mod[layer]; ++bit) {
      int hard_bit = bit_of(context, hard.symbol, layer, bit);
      double other = INFINITY;
      for (const RealPath* path : candidates) {
        if (bit_of(context, path->symbol, layer, bit) != hard_bit) other = std::min(other, path->metric);
      }
      int index = 8 * layer + bit;
      double magnitude = context.clip;
      if (std::isinf(other)) {
        result.no_counter |= 1u << index;
      } else {
        magnitude = (other - hard.metric) * scale;
      }
      result.llr[index] = hard_bit ? -magnitude : magnitude;
      result.hard |= static_cast<uint32_t>(hard_bit) << index;
    }
  }
  return result;
}

Model::Model(const Build& build) : build_(build) { reset(); }

void Model::reset() {
  for (Slot& slot : slots_) slot = Slot{};
  next_slot_ = 0;
  current_slot_ = -1;
  discarding_ = false;
  age_.clear();
  output_.clear();
  ctrl_ = 1;
  err_ = 0;
  irq_mask_ = 0;
  alpha_[0] = kAlphaLoReset;
  alpha_[1] = kAlphaHiReset;
  stats_ = Stats{};
}

int Model::free_slots() const {
  int count = 0;
  for (const Slot& slot : slots_) count += slot.state == SlotState::kFree;
  return count;
}

int Model::pending_vectors() const {
  int count = 0;
  for (const Expected& vector : output_) count += vector.slot >= 0;
  return count;
}

uint32_t Model::apb_read(uint32_t addr, bool* slverr) {
  bool error = false;
  uint32_t data = 0;
  switch (addr & 0xFFC) {
    case kRegId:
      data = kId;
      break;
    case kRegBuild:
      data = build_.build_register();
      break;
    case kRegCtrl:
      data = ctrl_;
      break;
    case kRegStatus: {
      // vectors of a loading slot are not admitted yet, so they hold no credit
      int credits = kCredits - outstanding() + pending_vectors();
      bool busy = !output_.empty();
      data = static_cast<uint32_t>(free_slots()) | static_cast<uint32_t>(credits) << 8 |
             static_cast<uint32_t>(busy) << 16;
      break;
    }
    case kRegErr:
      data = err_;
      break;
    case kRegIrqMask:
      data = irq_mask_;
      break;
    case kRegAlphaLo:
      data = alpha_[0];
      break;
    case kRegAlphaHi:
      data = alpha_[1];
      break;
    default:
      error = true;
      break;
  }
  if (slverr) *slverr = error;
  return data;
}

void Model::apb_write(uint32_t addr, uint32_t data, uint8_t strb, bool* slverr) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  auto merge = [&](uint32_t old_value) { return (old_value & ~mask) | (data & mask); };

  bool error = false;
  switch (addr & 0xFFC) {
    case kRegCtrl:
      ctrl_ = merge(ctrl_) & 0x1;
      break;
    case kRegErr:
      err_ &= ~(data & mask & 0xF);
      break;
    case kRegIrqMask:
      irq_mask_ = merge(irq_mask_) & 0xF;
      break;
    case kRegAlphaLo:
      alpha_[0] = merge(alpha_[0]);
      break;
    case kRegAlphaHi:
      alpha_[1] = merge(alpha_[1]);
      break;
    default:
      error = true;
      break;
  }
  if (slverr) *slverr = error;
}

void Model::context_beat(uint64_t data, bool last) {
  if (!enabled()) violations_.push_back("context beat accepted while disabled");

  if (discarding_) {
    if (last) discarding_ = false;
    return;
  }

  // allocation at the first header beat
  if (current_slot_ < 0) {
    Slot& next = slots_[next_slot_];
    if (next.state != SlotState::kFree) {
      violations_.push_back("context header accepted while slot " + std::to_string(next_slot_) +
                            " is not free");
      age_.erase(std::remove(age_.begin(), age_.end(), next_slot_), age_.end());
      for (Expected& vector : output_) {
        if (vector.slot == next_slot_) resolve(&vector);
      }
    }
    next = Slot{};
    next.state = SlotState::kLoading;
    age_.push_back(next_slot_);
    current_slot_ = next_slot_;
    next_slot_ = (next_slot_ + 1) % kSlots;
  }

  Slot& slot = slots_[current_slot_];
  slot.words[slot.beats] = data;
  if (slot.beats == 0) slot.fields.tag = static_cast<uint8_t>(data);
  if (slot.beats == 1) {
    slot.alpha_regs[0] = alpha_[0];
    slot.alpha_regs[1] = alpha_[1];
  }
  ++slot.beats;

  int expected = build_.context_beats();
  if (last && slot.beats < expected) {
    err_ |= kErrFraming;
    slot.poisoned = true;
    finish_packet(current_slot_);
  } else if (slot.beats == expected) {
    if (!last) {
      err_ |= kErrFraming;
      slot.poisoned = true;
      discarding_ = true;
    }
    finish_packet(current_slot_);
  }
}

void Model::finish_packet(int slot_index) {
  Slot& slot = slots_[slot_index];
  std::vector<uint64_t> beats(slot.words, slot.words + slot.beats);
  slot.fields = decode_context(build_, beats);
  if (header_fault(build_, slot.fields)) {
    err_ |= kErrHeader;
    slot.poisoned = true;
  }
  // a slot closed while loading stays closed
  if (slot.state == SlotState::kLoading) slot.state = SlotState::kOpen;
  slot.ended = true;
  current_slot_ = -1;

  for (Expected& vector : output_) {
    if (vector.slot == slot_index) resolve(&vector);
  }
  release_closed();
}

void Model::vector_beat(const int16_t z[8], uint8_t tag, bool last) {
  if (!enabled()) violations_.push_back("vector beat accepted while disabled");

  Expected vector = {};
  std::copy(z, z + 8, vector.z);
  vector.tag = tag;
  vector.last = last;
  bind(&vector);
  output_.push_back(vector);
  release_closed();
}

// binding rules on the slot states before this handshake
void Model::bind(Expected* vector) {
  vector->slot = -1;

  bool bindable = false;
  for (int slot : age_) {
    SlotState state = slots_[slot].state;
    bindable = bindable || state == SlotState::kLoading || state == SlotState::kOpen;
  }
  if (!bindable) violations_.push_back("vector accepted while no slot is loading or open");

  int oldest = -1;
  int match = -1;
  for (int slot : age_) {
    if (slots_[slot].state == SlotState::kClosed) continue;
    if (oldest < 0) oldest = slot;
    if (slots_[slot].fields.tag == vector->tag) {
      match = slot;
      break;
    }
  }

  if (match < 0) {
    err_ |= kErrUnmatched;
    vector->beat = error_beat(vector->tag, vector->last);
    return;
  }

  if (match != oldest) {
    for (int slot : age_) {
      if (slot == match) break;
      slots_[slot].state = SlotState::kClosed;
    }
    err_ |= kErrStale;
  }

  vector->slot = match;
  if (vector->last) slots_[match].state = SlotState::kClosed;
  if (slots_[match].ended) resolve(vector);
}

void Model::resolve(Expected* vector) {
  const Slot& slot = slots_[vector->slot];
  if (slot.poisoned) {
    vector->beat = error_beat(vector->tag, vector->last);
  } else {
    vector->beat = detect(build_, slot.fields, vector->z, vector->tag, vector->last, slot.alpha_regs, &stats_);
  }
  vector->slot = -1;
}

void Model::release_closed() {
  for (auto it = age_.begin(); it != age_.end();) {
    Slot& slot = slots_[*it];
    if (slot.state == SlotState::kClosed && slot.ended) {
      slot.state = SlotState::kFree;
      it = age_.erase(it);
    } else {
      ++it;
    }
  }
}

bool Model::pop(OutBeat* out) {
  if (output_.empty() || output_.front().slot >= 0) return false;
  if (out) *out = output_.front().beat;
  output_.pop_front();
  return true;
}

}  // namespace nks
