#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace nks {

constexpr uint32_t kMetricMax = (1u << 24) - 1;
constexpr int kSlots = 8;
constexpr int kCredits = 64;

struct Build {
  int layers;
  int levels;
  int k_max;
  int engines;
  static Build large();
  static Build small();
  int context_beats() const { return 2 + (levels * (levels + 1) / 2 + 3) / 4; }
  uint32_t build_register() const;
};

struct ContextFields {
  uint8_t tag;
  int layers;
  int k;
  int prune;
  int mod[4];
  uint16_t nvr;
  uint8_t clip;
  int shift;
  uint8_t alpha[8];
  int16_t r[8][8];  // r[j][k], upper triangle
};

// header faults of a decoded context, ERR bit 0
bool header_fault(const Build& build, const ContextFields& context);

// packet beats in order, TLAST on the last one
std::vector<uint64_t> encode_context(const Build& build, const ContextFields& context);
// fields of a packet, missing beats read as zero
ContextFields decode_context(const Build& build, const std::vector<uint64_t>& beats);
// vector TDATA, tdata[0] is bits 63:0
void encode_vector(const int16_t z[8], uint64_t tdata[2]);

struct Llr256 {
  uint64_t w[4];  // byte i of TDATA is bits 8i+7:8i
  int8_t byte(int i) const { return static_cast<int8_t>(w[i / 8] >> (8 * (i % 8))); }
};

namespace tuser {
constexpr int kTag = 32;
constexpr uint64_t kFallback = 1ull << 40;
constexpr uint64_t kSaturated = 1ull << 41;
constexpr uint64_t kError = 1ull << 42;
}  // namespace tuser

struct OutBeat {
  Llr256 data;
  uint64_t user;  // 48-bit TUSER
  bool last;
};

bool operator==(const OutBeat& a, const OutBeat& b);
inline bool operator!=(const OutBeat& a, const OutBeat& b) { return !(a == b); }
std::string to_string(const OutBeat& beat);

OutBeat error_beat(uint8_t tag, bool last);

struct Stats {
  long expansions;   // parents expanded over the active depths
  long children;     // children formed
  long pruned;       // children dropped by a threshold
  long survivors;    // list entries kept over the active depths
  int list_size[8];  // list length after active depth i+1
  bool fallback;
  bool saturated;
  uint32_t babai_metric;
  uint32_t hard_metric;
};

// one real dimension, m bits: label of symbol s, first bit most significant
uint32_t label(int m, int symbol);
// alpha of active depth (1-based) for the context's prune setting
int alpha_of(const ContextFields& context, const uint32_t alpha_regs[2], int depth);
int threshold_fraction(int depth, int layers);
int threshold_coefficient(int alpha, int depth, int layers);
// thresholds per active depth (1-based index), METRIC_MAX when pruning is off
void thresholds(const ContextFields& context, const uint32_t alpha_regs[2], const uint32_t partial[9],
                uint32_t threshold[9], bool floor = true);

// bit-exact detection of one vector against a decoded, fault-free context
// floor = false leaves out the threshold floor at D_i. The block always has the floor, so this is
// only for measuring what the floor saves.
OutBeat detect(const Build& build, const ContextFields& context, const int16_t z[8], uint8_t tag,
               bool last, const uint32_t alpha_regs[2], Stats* stats = nullptr, bool floor = true);

// Real-valued max-log K-best with the same K and candidate rules, without grid, saturation or
// clip. Metrics are on the scale of the grid, ((b - R_jj s) / 8)^2, so an LLR is
// (Mo - Mh) * nvr / 2^shift and compares with detect() directly. Bits with no counter-hypothesis
// are marked in no_counter and carry +-clip. Unused entries are 0.
struct SoftResult {
  double llr[32];
  uint32_t hard;
  uint32_t no_counter;
  bool fallback;
};

SoftResult detect_double(const Build& build, const ContextFields& context, const double z[8],
                         bool pruning = false, const uint32_t alpha_regs[2] = nullptr);

// Whole-block model, driven by the handshakes seen at the ports.
//
// Feed every transfer in the order of the clock edges at which it happens. At one edge, feed
// the vector handshake first, because a vector does not see a context beat accepted at the same
// edge, then the context beat, then the APB access, because a context takes its prune-1 alphas
// before a write completing at that edge, and enable takes effect from the next cycle.
//
// A vector binds at its handshake, to a loading or an open slot, and its beat is formed once
// that slot's packet has ended. ERR bits are set at the handshake that causes them, and a slot
// is freed as soon as it is closed, its packet has ended and no bound vector waits for it. The
// block does both some cycles later, so read or clear ERR and read STATUS only when the block is
// idle (no stream transfer for at least 256 cycles and every expected beat popped).
// pop() returns the next expected LLR beat once it is formed. Call it when the LLR beat is
// accepted, which also returns the credit.
class Model {
 public:
  explicit Model(const Build& build);
  void reset();

  uint32_t apb_read(uint32_t addr, bool* slverr);
  void apb_write(uint32_t addr, uint32_t data, uint8_t strb, bool* slverr);

  void context_beat(uint64_t data, bool last);
  void vector_beat(const int16_t z[8], uint8_t tag, bool last);
  bool pop(OutBeat* out);

  uint32_t err_bits() const { return err_; }
  bool irq() const { return (err_ & irq_mask_ & 0xF) != 0; }
  bool enabled() const { return ctrl_ & 1; }
  int pending_vectors() const { return static_cast<int>(input_.size()); }
  int outstanding() const { return static_cast<int>(output_.size()); }
  int free_slots() const;
  const Stats& last_stats() const { return stats_; }

  // transfers the block should not have accepted (slot not free, disabled, input buffer full)
  const std::vector<std::string>& violations() const { return violations_; }

  enum class SlotState { kFree, kLoading, kOpen, kClosed };
  SlotState slot_state(int slot) const { return slots_[slot].state; }

 private:
  struct Slot {
    SlotState state = SlotState::kFree;
    bool poisoned = false;
    bool ended = false;
    int waiting = 0;
    int beats = 0;
    uint64_t words[16] = {};
    uint32_t alpha_regs[2] = {};
    ContextFields fields = {};
  };
  struct Pending {
    int16_t z[8];
    uint8_t tag;
    bool last;
    int slot;
  };

  void finish_packet(Slot& slot);
  int bind(uint8_t tag, bool last);
  void flush();
  int oldest_open_slot() const;
  void emit(const Pending& vector, int slot);
  void release_closed();

  Build build_;
  Slot slots_[kSlots];
  int next_slot_ = 0;
  int current_slot_ = -1;
  bool discarding_ = false;
  std::deque<int> age_;
  std::deque<Pending> input_;
  std::deque<OutBeat> output_;
  uint32_t ctrl_ = 1;
  uint32_t err_ = 0;
  uint32_t irq_mask_ = 0;
  uint32_t alpha_[2] = {};
  Stats stats_ = {};
  std::vector<std::string> violations_;
};

}  // namespace nks
