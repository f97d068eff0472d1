#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nks_qrd_model.h"
#include "stimulus.h"

class Vnks_qrd_top;
class VerilatedContext;
class VerilatedVcdC;

namespace nks_qrd_tb {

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
}  // namespace reg

constexpr uint32_t kIdValue = 0x4E510102;
constexpr uint32_t kStatusIdle = 0x0010400C;
constexpr uint32_t kStatusBusy = 1u << 24;
constexpr int kContextLatencyLimit = 250;
constexpr int kVectorLatencyLimit = 16;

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

// A valid or ready level drawn each cycle with a probability, or held for
// random runs of up to `burst` cycles. A random level is never low for more
// than kLowCap cycles in a row, so that backpressure alone cannot trip the watchdog.
struct Flow {
  static constexpr int kLowCap = 1000;
  double probability = 0.8;
  int burst = 0;
  int run = 0;
  int low = 0;
  bool level = false;
  bool next(std::mt19937_64* rng);
};

struct Traffic {
  Flow chan;
  Flow rx;
  Flow ctx;
  Flow vec;
  Flow ord;
  // ord_tready held low for this many cycles of every order beat, 0 for the flow above
  int ord_hold = 0;
  bool channel_enabled = true;
  bool vectors_enabled = true;
  // packets that may be started and vectors that may be offered, -1 for all
  int packet_limit = -1;
  int vector_limit = -1;
};

// one channel packet since the last reset, in the order of first beats
struct ContextRecord {
  int tag = -1;
  long first_in = -1;
  long done_in = -1;
  long first_valid = -1;
  long first_out = -1;
  long last_out = -1;
  long ord_out = -1;
  bool ready_low = false;
};

// one accepted vector since the last reset, in handshake order
struct VectorRecord {
  int item = -1;
  long handshake = -1;
  nks_qrd::Binding binding = {};
  long first_valid = -1;
  long out = -1;
  bool ready_low = false;
};

struct ApbResult {
  bool done = false;
  long edge = -1;
  uint32_t rdata = 0;
  bool slverr = false;
};

class Bench {
 public:
  Bench(const nks_qrd::Build& build, VerilatedContext* context, uint64_t seed);
  ~Bench();

  const nks_qrd::Build build;
  nks_qrd::Model model;
  std::mt19937_64 rng;
  Traffic traffic;
  Scenario scenario;
  bool verbose = false;
  // ERR and the counters are compared on reads only while nothing is in flight
  bool settled = true;

  // results
  void check(bool ok, const std::string& what);
  void note(const std::string& what);
  long passed() const { return passed_; }
  long failed() const { return failed_; }

  // rst_n low for `cycles` edges, released between edges
  void reset(int cycles);
  // the same with an APB access whose access phase spans E0, or whose setup phase ends at E0
  ApbResult reset_with_access(int cycles, bool write, uint32_t addr, uint32_t data, bool spanning);
  // rst_n low and released with clk held low for `periods` periods and no edge in
  // between, from time zero when called first, and an APB access set up at E0
  ApbResult reset_with_stopped_clock(int periods, bool write, uint32_t addr, uint32_t data);
  void step();
  void run(long cycles);
  // until every item is sent and every expected output has left
  bool run_until_done(long limit);
  bool all_sent() const;
  bool outputs_pending() const;

  // a read is compared with the value the bench expects unless against_model is false
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr, bool against_model = true);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post_read(uint32_t addr);
  bool apb_busy() const { return apb_state_ != ApbState::kIdle || apb_queued_; }
  // expected read value from the register copies and the model, false where it can't be known
  bool expected_read(uint32_t addr, uint32_t* value, bool* slverr) const;
  bool enabled() const { return enable_; }
  uint32_t irq_mask() const { return irq_mask_; }

  long cycle() const { return cycle_; }
  long release_edge() const { return release_cycle_; }
  int packets_sent() const { return packets_sent_; }
  int next_vector() const { return next_vector_; }
  int vectors_accepted() const { return accepted_; }
  bool irq() const { return sampled_irq_; }
  bool hung() const { return hung_; }
  void set_watchdog(long cycles) { watchdog_limit_ = cycles; }
  void set_cycle_limit(long cycles) { cycle_limit_ = cycles; }
  // irq must stay low while no ERR bit is both set in the model and enabled
  void check_irq_quiet(bool on) { irq_rule_ = on; }

  // since the last reset
  std::vector<ContextRecord> contexts;
  std::vector<VectorRecord> vectors;
  // over the whole test
  std::vector<int> context_latencies;
  std::vector<int> vector_latencies;
  std::vector<long> vector_out_cycles;
  std::vector<long> context_out_cycles;
  long channel_beats_in = 0;
  // order rules 2 and 3 checked, and rule 3 with the vector and the first channel beat at one edge
  long rule2_checks = 0;
  long rule3_checks = 0;
  long rule3_same_edge = 0;
  long unmatched_vectors = 0;
  long resets = 0;
  // edges of the first stream transfers after the last release, -1 until then
  long first_channel_edge = -1;
  long first_rx_edge = -1;

  bool open_trace(const std::string& path);

 private:
  enum class ApbState { kIdle, kSetup, kAccess };

  void drive();
  void drive_inputs();
  void drive_outputs();
  void drive_apb();
  void settle_eval();
  void sample_and_clock();
  void on_rx(const VectorItem& item);
  void on_channel(uint64_t data, bool last);
  void on_ctx(uint64_t data, bool last);
  void on_vec(const uint64_t data[2], uint8_t tag, bool last);
  void on_ord(uint16_t data);
  void on_apb(uint32_t prdata, bool pslverr);
  void watch_valids();
  void restart_streams();
  void clear_for_reset();
  void scramble_inputs();
  void start_reset(int cycles, bool apb_setup);
  ApbResult finish_release_access();

  std::unique_ptr<Vnks_qrd_top> top_;
  std::unique_ptr<VerilatedVcdC> trace_;
  VerilatedContext* context_;
  long cycle_ = 0;
  long passed_ = 0;
  long failed_ = 0;
  int messages_ = 0;
  int assertions_seen_ = 0;
  bool in_reset_ = true;
  long release_cycle_ = -1;

  // channel stream
  int next_packet_ = 0;
  int next_beat_ = 0;
  int packets_sent_ = 0;
  bool chan_valid_ = false;
  int delay_left_ = -1;

  // receive stream
  int next_vector_ = 0;
  bool rx_valid_ = false;
  bool pair_valid_ = false;
  int accepted_ = 0;

  // framing as the bench reads it
  int frame_beats_ = 0;
  bool frame_discard_ = false;

  // outputs
  bool ctx_ready_ = false;
  bool vec_ready_ = false;
  bool ord_ready_ = false;
  int ord_wait_ = 0;
  size_t ctx_packets_out_ = 0;
  int ctx_beat_out_ = 0;
  size_t vec_out_ = 0;
  size_t ord_out_ = 0;
  std::vector<size_t> unmatched_;
  struct Held {
    bool valid = false;
    uint64_t data[2] = {};
    uint32_t user = 0;
    bool last = false;
  };
  Held ctx_held_;
  Held vec_held_;
  Held ord_held_;

  // sampled before the edge
  bool sampled_irq_ = false;

  // watchdog
  long quiet_cycles_ = 0;
  long watchdog_limit_ = 5000;
  long cycle_limit_ = 400000;
  bool hung_ = false;
  bool irq_rule_ = true;
  uint32_t irq_allowed_before_ = 0;

  // apb and register copies
  ApbState apb_state_ = ApbState::kIdle;
  bool apb_queued_ = false;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint8_t apb_strb_ = 0;
  bool apb_against_model_ = true;
  ApbResult apb_result_;
  bool enable_ = true;
  long disable_edge_ = -1;
  long enable_edge_ = -1;
  long beat_waits_ = 0;
  uint32_t irq_mask_ = 0;
};

}  // namespace nks_qrd_tb
