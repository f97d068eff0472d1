#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <stdexcept>
#include <string>
#include <vector>

namespace nks_qrd {

constexpr int kMaxLayers = 4;
constexpr int kMaxAntennas = 8;
constexpr int kSlots = 12;
constexpr int kDetectorSlots = 8;
constexpr int kChannelHeaderBeats = 3;
constexpr uint64_t kNormFloor = 1024;
constexpr unsigned kLlrFracReset = 2;
constexpr uint32_t kCountMax = 0xFFFF;

// ERR bits
constexpr uint32_t kErrHeader = 1u << 0;
constexpr uint32_t kErrFraming = 1u << 1;
constexpr uint32_t kErrStale = 1u << 2;
constexpr uint32_t kErrUnmatched = 1u << 3;

struct Build {
  int layers;
  int antennas;
};
Build build_large();
Build build_small();
int channel_beats(const Build&);
int context_beats(const Build&);
int extended_rows(const Build&);

struct Rsqrt {
  uint32_t mant;
  int exp;
  uint32_t y;
};
Rsqrt rsqrt(uint64_t x);
// SEED(i) for i from 16 to 63, from its formula
uint32_t rsqrt_seed(int index);
// C(mod) for 1 to 4 bits per real dimension, from its formula
uint32_t symbol_scale(int mod);
// rnd(v, s) of the specification
int64_t round_shift(int64_t value, int shift);

struct CtxBeat {
  uint64_t data;
  bool last;
};

// context, unmatched and seen describe the order rules and are not compared
struct VecBeat {
  uint64_t data[2];
  uint8_t tag;
  bool last;
  uint64_t context = 0;  // context it is bound to, when not unmatched
  bool unmatched = false;
  uint64_t seen = 0;  // contexts whose first beat was accepted before its handshake
};

struct OrdBeat {
  uint16_t data;
};

bool operator==(const CtxBeat& a, const CtxBeat& b);
bool operator==(const VecBeat& a, const VecBeat& b);
bool operator==(const OrdBeat& a, const OrdBeat& b);
inline bool operator!=(const CtxBeat& a, const CtxBeat& b) { return !(a == b); }
inline bool operator!=(const VecBeat& a, const VecBeat& b) { return !(a == b); }
inline bool operator!=(const OrdBeat& a, const OrdBeat& b) { return !(a == b); }
std::string to_string(const CtxBeat& beat);
std::string to_string(const VecBeat& beat);
std::string to_string(const OrdBeat& beat);

// z entry j of a vector beat
int16_t vector_entry(const VecBeat& beat, int j);

// context = 0-based sequence number of channel packets in the order of their
// first beats, counted from the last reset
struct Binding {
  bool unmatched;
  uint64_t context;
  bool stale_closed;
};

using Cplx = std::array<int64_t, 2>;  // {re, im}
using Column = std::vector<Cplx>;     // extended rows

struct StepTrace {
  int pivot;
  bool deficient;
  uint64_t norm;
  Rsqrt inv;  // unused when deficient
  int64_t diag;
  std::vector<Cplx> r;  // r(k, j) by channel layer j, zero where not in S
  std::vector<Cplx> q;  // q_i for every extended row
  std::vector<Column> cols_after;  // by channel layer
  std::vector<uint64_t> norms_after;
};

// Vectors are sized by the build: cols and norms have LAYERS entries (zero
// columns for layers at or above n), steps has n entries, qrows has LAYERS rows
// of ANTENNAS entries.
struct ContextTrace {
  bool fault = false;
  bool header_fault = false;
  bool framing_fault = false;
  int layers = 0;
  int antennas = 0;
  bool mmse = false;
  bool sort = false;
  int mods[4] = {0, 0, 0, 0};
  int block_shift = 0;
  int64_t d0 = 0;
  Rsqrt noise = {0, 0, 0};
  bool noise_zero = true;
  std::vector<Column> cols;
  std::vector<uint64_t> norms;
  std::vector<StepTrace> steps;
  int exponent = 0;
  int nvr = 0;
  int shift = 0;
  bool clamped = false;
  int zshift = 0;
  std::vector<std::vector<Cplx>> qrows;
  std::vector<CtxBeat> packet;
  OrdBeat order = {0};

  // added for the testbenches
  uint8_t tag = 0;
  uint64_t sequence = 0;  // context number, 0 outside the ring model
  unsigned llr_frac = 0;
  int order_of[4] = {0, 0, 0, 0};  // order(p)
  int deficient_count = 0;
  int64_t real_r[8][8] = {};  // detector real R, upper triangle
};

// A call that the block's handshakes cannot produce (a vector accepted with
// no open slot, a first header beat accepted with eight slots open) throws.
class ProtocolError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Model {
 public:
  explicit Model(Build build);
  void reset();
  void set_llr_frac(unsigned value);
  // Within one cycle call rx_beat before channel_beat, because a channel beat
  // accepted with a vector is not seen by its binding.
  void channel_beat(uint64_t data, bool last);
  Binding rx_beat(const uint64_t data[4], uint8_t tag, bool last);

  std::deque<CtxBeat> ctx;
  std::deque<VecBeat> vec;
  std::deque<OrdBeat> ord;
  std::vector<ContextTrace> traces;

  // The header bit is set when beat 0 is accepted, the framing bit at the beat
  // that ends the packet, and stale and unmatched at the vector. RANK_COUNT and
  // CLAMP_COUNT count when the packet is formed, ZSAT_COUNT when the vector's
  // beat is appended to vec.
  uint32_t err() const;
  void clear_err(uint32_t mask);
  uint32_t rank_count() const;
  uint32_t zsat_count() const;
  uint32_t clamp_count() const;
  void clear_counters();
  uint64_t contexts_seen() const;

  // added for the testbenches
  const Build& build() const { return build_; }
  unsigned llr_frac() const { return llr_frac_; }
  int open_slots() const;
  uint64_t vectors_seen() const { return vectors_seen_; }
  uint64_t vectors_pending() const { return pending_.size(); }
  bool discarding() const { return discarding_; }

 private:
  struct Slot {
    uint64_t sequence;
    uint8_t tag;
    bool open;
    bool complete;
  };
  struct Pending {
    uint64_t data[4];
    uint8_t tag;
    bool last;
    bool unmatched;
    uint64_t context;
    uint64_t seen;
  };

  void finish_context(bool framing_fault);
  void flush_vectors();
  void count(uint32_t& counter, uint32_t amount);
  const ContextTrace* completed(uint64_t sequence) const;

  Build build_;
  unsigned llr_frac_ = kLlrFracReset;
  uint32_t err_ = 0;
  uint32_t rank_count_ = 0;
  uint32_t zsat_count_ = 0;
  uint32_t clamp_count_ = 0;
  uint64_t contexts_seen_ = 0;
  uint64_t vectors_seen_ = 0;

  std::deque<Slot> slots_;  // open slots, and closed ones whose packet or vectors are still to come
  std::vector<uint64_t> beats_;  // channel beats of the packet being received
  bool in_packet_ = false;
  bool discarding_ = false;
  std::deque<Pending> pending_;
  std::deque<ContextTrace> done_;  // completed contexts with vectors still to come
};

struct ContextInput {
  int tag, layers, antennas, k, prune, clip;
  int mods[4];
  bool mmse, sort;
  uint32_t n0_code;
  uint64_t alphas;
  int16_t h[8][4][2];  // [antenna][layer]{re, im}
};

std::vector<uint64_t> channel_packet(const Build&, const ContextInput&);
ContextTrace compute_context(const Build&, const ContextInput&, unsigned llr_frac);
VecBeat compute_vector(const Build&, const ContextTrace&, const int16_t y[8][2], uint8_t tag, bool last);

// the whole context from its channel beats, as the ring model forms it;
// framing_fault comes from the framing of the packet
ContextTrace compute_packet(const Build&, const std::vector<uint64_t>& beats, bool framing_fault, unsigned llr_frac);
// z of one receive beat, and whether an entry saturated
VecBeat compute_vector(const Build&, const ContextTrace&, const uint64_t data[4], uint8_t tag, bool last,
                       bool* saturated);

struct DoubleResult {
  std::vector<int> order;
  std::vector<std::vector<std::complex<double>>> r;  // r[k][l] by position, symbol units not applied
  std::vector<std::vector<std::complex<double>>> q;  // Q rows by position over antennas
};
// z_k is the sum over antennas a of conj(q[k][a]) y_a.
// A pivot whose remaining norm is at most 1e-12 of the largest initial norm is
// rank-deficient and gives a zero row.
DoubleResult double_qrd(int m, int n, const std::complex<double>* h /*[a*n+l]*/, double n0, bool mmse, bool sort);
// the same with the order given (order[k] is the channel layer at position k)
DoubleResult double_qrd_ordered(int m, int n, const std::complex<double>* h, double n0, bool mmse,
                                const std::vector<int>& order);

}  // namespace nks_qrd
