#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "host.h"
#include "nks_dmrs_model.h"
#include "nks_model.h"
#include "nks_qrd_model.h"

class Vnks_dmrs_chain_tb;
class VerilatedContext;

namespace nks_dmrs_chain {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kErr = 0x010;
constexpr uint32_t kIrqMask = 0x014;
constexpr uint32_t kJobCount = 0x020;
constexpr uint32_t kBlockCount = 0x024;
constexpr uint32_t kSatCount = 0x028;
constexpr uint32_t kRankCount = 0x020;
constexpr uint32_t kZsatCount = 0x024;
constexpr uint32_t kClampCount = 0x028;
}  // namespace reg

constexpr uint32_t kEstimatorId = 0x4E440102;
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

enum class Block { kEstimator, kEngine, kDetector };

// A level drawn every cycle, or held for random runs of up to `burst` cycles.
// With `hold` it is low for that many cycles and high for up to a quarter of it, in turn.
struct Level {
  double probability = 1.0;
  int burst = 0;
  int hold = 0;
  int run = 0;
  int low = 0;
  bool value = false;
  bool next(std::mt19937_64* rng);
};

struct Flow {
  Level job;
  Level smp;
  Level replay;
  Level rx;
  Level rep;
  Level llr;
  Level ord;
  // chance of taking a waiting replay ahead of the estimator's next packet
  double replay_share = 0.5;
};

struct ApbPort {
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
  bool done = false;
  long done_cycle = -1;
  uint32_t rdata = 0;
  bool slverr = false;
};

// a channel packet that crossed into the engine
struct LinkContext {
  uint8_t tag = 0;
  bool replay = false;
  int job = -1;
  int block = -1;
  int symbol = 0;
  bool poisoned = false;
  std::vector<uint64_t> beats;
};

struct Replay {
  std::vector<uint64_t> beats;
  int job = -1;
  int block = -1;
  int symbol = 0;
};

struct Sent {
  nks_chain::Vector vector;
  // the link context it was formed for, -1 for a vector of a job with a header fault
  int context = -1;
  int job = -1;
};

struct Expected {
  nks::OutBeat beat;
  bool unmatched = false;
  int item = -1;
};

struct Received {
  nks::OutBeat beat;
  bool unmatched = false;
  int item = -1;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  const nks_dmrs::Build estimator_build;
  const nks_qrd::Build engine_build;
  const nks::Build detector_build;
  nks_dmrs::Model estimator;
  nks_qrd::Model engine;
  // the detector's model fed from the engine's model, and the one fed from the link for diagnosis
  nks::Model detector;
  nks::Model observed;
  std::mt19937_64 rng;
  Flow flow;
  bool verbose = false;

  // the host's plan, which a test may extend while it runs
  std::vector<ChainJob> jobs;
  void add_job(const ChainJob& job) { jobs.push_back(job); }
  uint8_t next_tag(int count);

  void check(bool ok, const std::string& what);
  long passed() const { return passed_; }
  long failed() const { return failed_; }
  bool broken() const { return broken_; }

  // all three blocks share rst_n; every unsent item of the plan is dropped
  void reset(int cycles);
  // an ID read of every block set up at the first edge after reset, which must complete at the next
  void check_first_access();
  void step();
  void run(long cycles);
  bool drain(long limit);
  bool all_sent() const;
  bool settled() const;

  uint32_t apb_read(Block block, uint32_t addr, bool* slverr = nullptr);
  bool apb_write(Block block, uint32_t addr, uint32_t data);
  // ERR, counters and irq of all three blocks against the models, once the chain is idle
  void check_registers();

  long cycle() const { return cycle_; }
  int vectors_sent() const { return static_cast<int>(rx_cycles.size()); }
  int beats_received() const { return llr_count_; }
  int jobs_started() const { return job_cursor_; }

  // since the last reset
  std::vector<long> rx_cycles;
  std::vector<long> llr_cycles;
  std::vector<LinkContext> contexts;
  std::vector<Sent> sent;
  std::vector<Received> received;
  long reports = 0;
  long estimator_packets = 0;
  long replay_packets = 0;
  long poisoned_packets = 0;
  long unmatched_vectors = 0;
  long error_beats = 0;
  long report_stall_cycles = 0;
  long report_mismatches = 0;

  void set_watchdog(long cycles) { watchdog_limit_ = cycles; }

 private:
  void drive();
  void drive_apb(ApbPort* apb);
  void choose_route();
  void sample_and_clock();
  void on_job_and_samples(bool job_fire, bool smp_fire);
  uint64_t on_estimator(uint64_t data, bool last);
  void on_report(uint64_t data, bool last);
  void match_estimator();
  void on_link_channel(uint64_t data, bool last, bool replay);
  void context_done(LinkContext context);
  void queue_vectors(int context, int job, uint8_t tag, int count, const nks_qrd::ContextInput& input);
  void queue_header_faults(int before_job);
  void collect_engine_outputs();
  void feed_detector();
  void compare_pending();
  void compare_llr(const nks::OutBeat& seen, int index);
  void apb_event(Block block, const ApbPort& apb);
  bool run_apb(ApbPort* apb);
  ApbPort* port(Block block);

  std::unique_ptr<Vnks_dmrs_chain_tb> top_;
  VerilatedContext* context_;
  long cycle_ = 0;
  long release_cycle_ = 0;
  long passed_ = 0;
  long failed_ = 0;
  int messages_ = 0;
  bool broken_ = false;
  bool in_reset_ = true;
  int tag_counter_ = 0;

  ApbPort estimator_apb_ = {};
  ApbPort engine_apb_ = {};
  ApbPort detector_apb_ = {};
  uint32_t irq_mask_[3] = {};

  // job and sample streams
  int job_cursor_ = 0;
  int job_beat_ = 0;
  bool job_valid_ = false;
  std::vector<long> job_end_cycle_;
  int sample_cursor_ = 0;
  int sample_beat_ = 0;
  bool smp_valid_ = false;

  // estimator output, matched with its model in order
  std::deque<nks_dmrs::Beat> estimator_seen_;
  std::deque<nks_dmrs::Beat> report_seen_;
  long estimator_beats_ = 0;
  long report_beats_ = 0;
  bool estimator_held_ = false;
  nks_dmrs::Beat estimator_last_ = {};
  bool report_held_ = false;
  nks_dmrs::Beat report_last_ = {};

  // estimator packets on the link, named by job and block in order
  int packet_job_ = 0;
  int report_job_ = 0;
  int packet_block_ = 0;
  int header_faults_queued_ = 0;

  // the engine's channel port
  bool route_ = false;
  bool link_open_ = false;
  bool link_route_ = false;
  std::vector<uint64_t> link_beats_;
  bool link_stalled_ = false;
  uint64_t link_last_data_ = 0;
  bool link_last_last_ = false;
  bool link_last_route_ = false;
  std::deque<Replay> replays_;
  int replay_beat_ = 0;
  bool replay_valid_ = false;
  std::map<int, std::vector<std::vector<uint64_t>>> captured_;

  // receive stream
  std::deque<int> rx_queue_;
  bool rx_valid_ = false;
  int rx_count_ = 0;
  std::vector<int> rx_items_;

  // engine model outputs still to be seen on the link and the order port
  std::deque<nks_qrd::CtxBeat> link_ctx_expect_;
  std::deque<nks_qrd::VecBeat> link_vec_expect_;
  std::deque<nks_qrd::OrdBeat> ord_expect_;
  int link_ctx_beats_ = 0;
  int link_vec_count_ = 0;
  int ord_count_ = 0;

  // the chained detector model
  std::deque<std::vector<nks_qrd::CtxBeat>> feed_packets_;
  std::vector<nks_qrd::CtxBeat> feed_partial_;
  std::deque<nks_qrd::VecBeat> feed_vectors_;
  uint64_t packets_fed_ = 0;
  int vectors_fed_ = 0;
  std::deque<Expected> fed_meta_;
  std::deque<Expected> expected_;
  std::deque<nks::OutBeat> observed_expected_;
  std::deque<std::pair<nks::OutBeat, int>> pending_llr_;
  int llr_count_ = 0;
  bool llr_held_ = false;
  nks::OutBeat llr_last_ = {};
  bool ord_held_ = false;
  uint16_t ord_last_ = 0;

  long quiet_cycles_ = 0;
  long watchdog_limit_ = 5000;
  size_t detector_violations_ = 0;
  size_t observed_violations_ = 0;
};

std::string hex(uint64_t value);

}  // namespace nks_dmrs_chain
