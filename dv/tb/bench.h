#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"
#include "stimulus.h"

class Vnks_top;
class VerilatedContext;
class VerilatedVcdC;

namespace nks_tb {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kErr = 0x010;
constexpr uint32_t kIrqMask = 0x014;
constexpr uint32_t kAlphaLo = 0x020;
constexpr uint32_t kAlphaHi = 0x024;
}  // namespace reg

class Options {
 public:
  Options(int argc, char** argv);
  bool has(const std::string& name) const { return values_.count(name) != 0; }
  std::string text(const std::string& name, const std::string& fallback) const;
  long number(const std::string& name, long fallback) const;
  double real(const std::string& name, double fallback) const;
  std::vector<int> list(const std::string& name, const std::vector<int>& fallback) const;
  // "a:b" as a range, a single value as both ends
  void range(const std::string& name, int* low, int* high) const;

 private:
  std::map<std::string, std::string> values_;
};

struct Traffic {
  double ctx_valid = 0.8;
  double vec_valid = 0.8;
  double llr_ready = 0.8;
  int ready_burst = 0;
  // context stream held for random runs of up to this many cycles, 0 for none
  int ctx_pause = 0;
  bool contexts_enabled = true;
  bool serial_host = false;
  bool sparse = false;
  // contexts that may be started and vectors that may be presented, -1 for all
  int context_limit = -1;
  int vector_limit = -1;
};

class Bench {
 public:
  Bench(const nks::Build& build, VerilatedContext* context, uint64_t seed);
  ~Bench();

  const nks::Build build;
  nks::Model model;
  std::mt19937_64 rng;
  Traffic traffic;
  Scenario scenario;

  // results
  void check(bool ok, const std::string& what);
  void note(const std::string& what);
  long passed() const { return passed_; }
  long failed() const { return failed_; }

  // reset with an optional APB read completing at the first edge after release
  void reset(int cycles, int e0_read_addr = -1);
  // reset with a write completing at the first edge after release
  void reset_with_write(int cycles, uint32_t addr, uint32_t data);
  // reset with no rising edge until E0, which also serves at power-up when nothing has run yet; an
  // optional APB access is set up at E0 and completes at the next edge
  void reset_clock_stopped(int periods, bool fall_with_clock_high, int e0_addr = -1, bool e0_write = false,
                           uint32_t e0_data = 0);
  void step();
  void run(long cycles);
  bool drain(long limit);
  bool idle() const;
  void settle(int cycles);

  // a read taken while the model cannot know the value is compared by the caller
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr, bool against_model = true);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool apb_busy() const { return apb_state_ != ApbState::kIdle || apb_queued_; }

  long cycle() const { return cycle_; }
  int sent_vectors() const { return handshakes_; }
  int discarded_vectors() const { return discarded_; }
  int received_vectors() const { return received_; }
  int outstanding() const { return static_cast<int>(in_flight_.size()); }
  bool all_sent() const;
  int contexts_sent() const { return contexts_done_; }
  int beats_of_current_context() const { return next_beat_; }
  bool in_packet() const { return next_beat_ > 0 || ctx_valid_; }

  // port levels sampled before the next edge
  bool irq() const;
  bool ctx_ready() const;
  bool vec_ready() const;
  bool vec_valid() const;
  bool llr_valid() const;
  // stream transfers at the second edge after the last release
  bool e1_context_transfer = false;
  bool e1_vector_transfer = false;

  void set_watchdog(long cycles) { watchdog_limit_ = cycles; }
  void set_cycle_limit(long cycles) { cycle_limit_ = cycles; }
  void check_irq_quiet(bool on) { irq_quiet_ = on; }
  // vec_tready must be low while the model has no open slot
  void check_vector_ready(bool on) { vector_ready_rule_ = on; }
  bool hung() const { return hung_; }
  bool verbose = false;

  // measurements
  std::vector<int> latencies;
  std::vector<long> handshake_cycles;
  // first cycle with llr_tvalid high for each vector, -1 until then
  std::vector<long> valid_cycles;
  // cycles in which a first header beat waited for a slot, and a vector waited with no slot open
  long header_waits = 0;
  long vector_port_waits = 0;
  // edge of the first and last accepted beat of each context, -1 until then
  std::vector<long> context_first_cycle;
  std::vector<long> context_done_cycle;
  long fallbacks = 0;
  long saturated = 0;
  long errors = 0;
  long bit_errors = 0;
  long bits_checked = 0;
  uint32_t e0_read_data = 0;
  // edge and simulation time of E0 after the last stopped-clock reset
  long e0_cycle = -1;
  uint64_t e0_time = 0;
  bool e0_read_done = false;
  bool e0_stream_transfer = false;
  // received beats are written here when set, one line each
  std::FILE* dump = nullptr;
  // every received beat, by vector index
  std::vector<nks::OutBeat> beats;

  void report_stats(const std::string& name) const;
  // false when the model was built without tracing
  bool open_trace(const std::string& path);

 private:
  enum class ApbState { kIdle, kSetup, kAccess };

  void drive();
  void settle_eval();
  void sample_and_clock();
  void compare_beat(int vector_index);
  void restart_streams();
  void enter_reset();
  void check_reset_levels(const std::string& when);
  void start_reset(int cycles, int e0_addr, bool e0_write, uint32_t e0_data);

  std::unique_ptr<Vnks_top> top_;
  std::unique_ptr<VerilatedVcdC> trace_;
  VerilatedContext* context_;
  long cycle_ = 0;
  long passed_ = 0;
  long failed_ = 0;
  int messages_ = 0;
  bool in_reset_ = true;
  long release_cycle_ = -1;

  // context stream
  int next_context_ = 0;
  int next_beat_ = 0;
  int contexts_done_ = 0;
  bool ctx_valid_ = false;
  bool ctx_fired_ = false;
  int ctx_pause_left_ = 0;
  int ctx_delay_left_ = -1;

  // vector stream
  int next_vector_ = 0;
  bool vec_valid_ = false;
  bool vec_fired_ = false;

  // output side
  bool llr_ready_ = false;
  int ready_run_ = 0;
  int ready_low_ = 0;
  std::deque<int> in_flight_;
  std::vector<bool> qualified_;
  int valid_seen_for_ = -1;
  int received_ = 0;
  int handshakes_ = 0;
  int discarded_ = 0;
  int most_ahead_ = 0;
  bool held_valid_ = false;
  uint64_t held_words_[4] = {};
  uint64_t held_user_ = 0;
  bool held_last_ = false;
  long quiet_cycles_ = 0;
  long quiet_valid_ = 0;
  long quiet_ready_ = 0;
  long watchdog_limit_ = 4000;
  long cycle_limit_ = 400000;
  bool hung_ = false;
  bool irq_quiet_ = true;
  bool vector_ready_rule_ = false;
  long vector_ready_faults_ = 0;
  size_t violations_seen_ = 0;
  bool sampled_irq_ = false;
  bool sampled_ctx_ready_ = false;
  bool sampled_vec_ready_ = false;
  bool sampled_vec_valid_ = false;
  bool sampled_llr_valid_ = false;

  // apb
  ApbState apb_state_ = ApbState::kIdle;
  bool apb_queued_ = false;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint8_t apb_strb_ = 0;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  bool apb_against_model_ = true;
  bool enable_ = true;
  long disable_cycle_ = -1;
};

}  // namespace nks_tb
