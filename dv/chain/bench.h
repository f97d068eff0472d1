#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"
#include "nks_qrd_model.h"
#include "stimulus.h"

class Vnks_chain_tb;
class VerilatedContext;

namespace nks_chain {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kErr = 0x010;
constexpr uint32_t kIrqMask = 0x014;
constexpr uint32_t kLlrFrac = 0x018;
constexpr uint32_t kRankCount = 0x020;
constexpr uint32_t kZsatCount = 0x024;
constexpr uint32_t kClampCount = 0x028;
constexpr uint32_t kAlphaLo = 0x020;
constexpr uint32_t kAlphaHi = 0x024;
}  // namespace reg

constexpr uint32_t kEngineId = 0x4E510102;

class Options {
 public:
  Options(int argc, char** argv);
  bool has(const std::string& name) const { return values_.count(name) != 0; }
  std::string text(const std::string& name, const std::string& fallback) const;
  long number(const std::string& name, long fallback) const;
  double real(const std::string& name, double fallback) const;
  // "a:b" as a range, one value as both ends
  void range(const std::string& name, int* low, int* high) const;

 private:
  std::map<std::string, std::string> values_;
};

enum class Block { kEngine, kDetector };

// valid and ready on the outer ports
struct Flow {
  double chan_valid = 1.0;
  double rx_valid = 1.0;
  double llr_ready = 1.0;
  double ord_ready = 1.0;
  // levels held for random runs of up to this many cycles, 0 for a new draw every cycle
  int burst = 0;
  // order beat taken only once an LLR beat of its context, or of a later one, shows at the LLR port
  bool order_consumer = false;
  bool contexts_enabled = true;
};

// an expected LLR beat and where it came from
struct Expected {
  nks::OutBeat beat;
  uint64_t context = 0;
  bool unmatched = false;
  int item = -1;
};

struct Received {
  nks::OutBeat beat;
  uint64_t context = 0;
  bool unmatched = false;
  int item = -1;
};

struct ApbMaster {
  enum class State { kIdle, kSetup, kAccess };
  uint8_t* psel;
  uint8_t* penable;
  uint8_t* pwrite;
  uint16_t* paddr;
  uint32_t* pwdata;
  uint8_t* pstrb;
  uint8_t* pprot;
  uint32_t* prdata;
  uint8_t* pready;
  uint8_t* pslverr;
  State state = State::kIdle;
  bool queued = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0;
  bool compare = true;
  bool done = false;
  long done_cycle = -1;
  uint32_t rdata = 0;
  bool slverr = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  const nks_qrd::Build engine_build;
  const nks::Build detector_build;
  // the engine's model, and the detector's model fed from it in an order that is
  // free of timing (the chained models)
  nks_qrd::Model engine;
  nks::Model detector;
  // the detector's model fed with the transfers seen on the link, for diagnosis only
  nks::Model observed;
  std::mt19937_64 rng;
  Flow flow;

  // stimulus, which a test may extend while it runs
  std::vector<Packet> packets;
  std::vector<Vector> vectors;
  void add_packet(const Packet& packet) { packets.push_back(packet); }
  // a context with this many vectors, the last with TLAST; returns the packet index
  int add_context(const nks_qrd::ContextInput& input, int count, VectorStyle style);

  // results
  void check(bool ok, const std::string& what);
  long passed() const { return passed_; }
  long failed() const { return failed_; }
  bool broken() const { return broken_; }

  // both blocks share rst_n; with e0_reads an ID read of each block is set up in the
  // last cycle of reset, so that its access phase spans the first edge after it
  void reset(int cycles, bool e0_reads = false);
  void step();
  void run(long cycles);
  // until every item is sent and every output has left
  bool drain(long limit);
  bool all_sent() const;
  bool settled() const;

  uint32_t apb_read(Block block, uint32_t addr, bool compare = true, bool* slverr = nullptr);
  bool apb_write(Block block, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  // a write that completes while traffic runs; false while the block's master is busy
  bool apb_post_write(Block block, uint32_t addr, uint32_t data);
  // feeds the contexts that no vector has needed yet into the chained detector model,
  // which is only correct once no vector is left in the engine's model
  void flush_contexts();
  // ERR of both blocks, the engine's counters and both irq levels against the models
  void check_registers();
  void clear_errors();

  long cycle() const { return cycle_; }
  int vectors_accepted() const { return rx_count_; }
  int beats_received() const { return llr_count_; }
  int vector_cursor() const { return vector_cursor_; }

  // link levels before the last edge
  bool link_vector_stalled() const { return sampled_link_vec_stall_; }
  long link_stall_run() const { return link_stall_run_; }

  void set_watchdog(long cycles) { watchdog_limit_ = cycles; }
  bool verbose = false;

  // measurements since the last reset
  std::vector<long> rx_cycles;
  std::vector<long> llr_cycles;
  std::vector<long> chan_first_cycles;
  std::vector<long> link_ctx_first_cycles;
  std::vector<uint16_t> order_beats;
  std::vector<Received> received;

  // hard decisions against the sent symbols, summed over resets, when scoring is on
  bool score_hard = false;
  long bit_errors = 0;
  long bits_checked = 0;
  long vectors_scored = 0;
  void score_hard_decisions();

  // cycles in which an order beat waited at its port, and the longest wait of one beat
  long order_wait_cycles = 0;
  long order_wait_max = 0;

  long error_beats = 0;
  long fallback_beats = 0;
  long saturated_beats = 0;

 private:
  void drive();
  void drive_apb(ApbMaster* apb);
  void sample_and_clock();
  void settle_eval();
  void collect_engine_outputs();
  void feed_detector();
  void compare_llr(const nks::OutBeat& seen, int index);
  void compare_pending();
  void apb_engine_event(const ApbMaster& apb);
  void apb_detector_event(const ApbMaster& apb);
  void restart_streams();
  bool level(double probability, int* run, int* low_run, bool current);
  bool run_apb(ApbMaster* apb);

  std::unique_ptr<Vnks_chain_tb> top_;
  VerilatedContext* context_;
  long cycle_ = 0;
  long release_cycle_ = 0;
  long passed_ = 0;
  long failed_ = 0;
  int messages_ = 0;
  bool broken_ = false;
  bool in_reset_ = true;

  ApbMaster engine_apb_ = {};
  ApbMaster detector_apb_ = {};
  uint32_t engine_irq_mask_ = 0;

  // channel stream
  int packet_cursor_ = 0;
  int beat_cursor_ = 0;
  bool chan_valid_ = false;
  bool chan_fired_ = false;
  int chan_run_ = 0;
  int chan_low_ = 0;

  // receive stream
  int vector_cursor_ = 0;
  bool rx_valid_ = false;
  bool rx_fired_ = false;
  int rx_run_ = 0;
  int rx_low_ = 0;
  std::vector<int> rx_items_;
  std::vector<nks_qrd::Binding> rx_bindings_;
  int rx_count_ = 0;

  // outputs
  bool llr_ready_ = false;
  int llr_run_ = 0;
  int llr_low_ = 0;
  bool ord_ready_ = false;
  int ord_run_ = 0;
  int ord_low_ = 0;
  int llr_count_ = 0;
  int ord_count_ = 0;
  long llr_context_shown_ = -1;
  bool llr_held_ = false;
  nks::OutBeat llr_last_ = {};
  bool ord_held_ = false;
  uint16_t ord_last_ = 0;
  long ord_wait_run_ = 0;

  // engine model outputs still to be seen on the link and the order port
  std::deque<nks_qrd::CtxBeat> link_ctx_expect_;
  std::deque<nks_qrd::VecBeat> link_vec_expect_;
  std::deque<nks_qrd::OrdBeat> ord_expect_;
  int link_ctx_beats_ = 0;
  int link_packets_started_ = 0;
  int link_packets_done_ = 0;
  bool link_in_packet_ = false;
  int link_vec_count_ = 0;
  // unmatched vectors not yet across the link: receive index and contexts seen before it
  std::deque<std::pair<int, uint64_t>> unmatched_pending_;

  // the chained detector model's inputs
  std::deque<std::vector<nks_qrd::CtxBeat>> feed_packets_;
  std::vector<nks_qrd::CtxBeat> feed_partial_;
  std::deque<nks_qrd::VecBeat> feed_vectors_;
  uint64_t packets_fed_ = 0;
  int vectors_fed_ = 0;
  std::deque<Expected> fed_meta_;
  std::deque<Expected> expected_;
  std::deque<nks::OutBeat> observed_expected_;
  // LLR beats taken before the chained models could give them, because a context
  // that the engine had seen was still arriving
  std::deque<std::pair<nks::OutBeat, int>> pending_llr_;

  // levels sampled before the edge
  bool sampled_link_vec_stall_ = false;
  long link_stall_run_ = 0;

  long quiet_cycles_ = 0;
  long watchdog_limit_ = 5000;
  size_t detector_violations_ = 0;
  size_t observed_violations_ = 0;
};

}  // namespace nks_chain
