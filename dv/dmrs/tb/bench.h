#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nks_dmrs_model.h"

class VerilatedContext;

namespace nks_dmrs_tb {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kErr = 0x010;
constexpr uint32_t kIrqMask = 0x014;
constexpr uint32_t kJobCount = 0x020;
constexpr uint32_t kBlockCount = 0x024;
constexpr uint32_t kSatCount = 0x028;
}  // namespace reg

constexpr uint32_t kIdValue = 0x4E440102;
constexpr uint32_t kStatusIdle = 0x00080600;
constexpr int kQueueEntries = 4;
constexpr int kChannelCredits = 6;
constexpr int kReportEntries = 8;
constexpr int kWindow = 24;
constexpr int kLatencyLimit = 88;

uint32_t build_value(const nks_dmrs::Build& build);
bool is_large(const nks_dmrs::Build& build);
std::string hex(uint64_t value);
std::string hex32(uint32_t value);

class Options {
 public:
  Options(int argc, char** argv);
  bool has(const std::string& name) const { return values_.count(name) != 0; }
  std::string text(const std::string& name, const std::string& fallback) const;
  long number(const std::string& name, long fallback) const;
  double real(const std::string& name, double fallback) const;
  // "a:b" as a range, a single value as both ends
  void range(const std::string& name, int* low, int* high) const;

 private:
  std::map<std::string, std::string> values_;
};

// A valid or ready level drawn each cycle, or held for random runs of up to
// `burst` cycles. A random level is never low for more than low_cap cycles in
// a row, so that backpressure alone cannot trip the watchdog.
struct Flow {
  double probability = 0.8;
  int burst = 0;
  int low_cap = 1000;
  // low for `hold` cycles, then high for up to a quarter of that, in turn
  int hold = 0;
  int run = 0;
  int low = 0;
  bool level = false;
  bool next(std::mt19937_64* rng);
};

struct Traffic {
  Flow job;
  Flow smp;
  Flow chan;
  Flow rep;
  // last beats of sample blocks at least this many cycles apart, 0 for none
  int pace = 0;
  // job packets that may be started, -1 for all
  int job_limit = -1;
  // random data, TUSER and TLAST on the inputs while TVALID is low, or zero
  bool idle_random = true;
};

// one job packet as the host sends it
struct JobItem {
  std::vector<nks_dmrs::Beat> beats;
  // the bench expects no channel packet from a job with a header fault
  bool header_fault = false;
  std::string note;
};

// one sample packet, offered once job packet `after` has ended at an earlier edge
struct SampleItem {
  std::vector<nks_dmrs::SampleBeat> beats;
  int after = -1;
  int block_beats = 12;
  // beats of a clean packet belong to their own job in order, so the ready rules apply
  bool clean = true;
  std::string note;
};

struct Schedule {
  std::vector<JobItem> jobs;
  std::vector<SampleItem> samples;
};

// one channel packet at the port since the last reset
struct PacketRecord {
  int job = -1;
  int block = -1;
  long first_valid = -1;
  long first_out = -1;
};

// a job accepted since the last reset, for naming packets
struct AcceptedJob {
  uint8_t tag = 0;
  int count = 0;
  bool header_fault = false;
};

// A reset while the clock is stopped low. In traffic rst_n falls between two
// edges, in the high phase or just after the clock falls. It rises while the
// clock is still low, after release_half of the low_halves half periods, and
// the next rising edge is E0.
struct StoppedReset {
  bool power_up = false;
  bool fall_while_high = true;
  int low_halves = 6;
  int release_half = 6;
};

struct ApbResult {
  bool done = false;
  long edge = -1;
  uint32_t rdata = 0;
  bool slverr = false;
};

// the top's ports as the bench sees them
struct Pins {
  bool clk = false;
  bool rst_n = true;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool job_tvalid = false;
  bool job_tready = false;
  uint64_t job_tdata = 0;
  bool job_tlast = false;
  bool smp_tvalid = false;
  bool smp_tready = false;
  uint32_t smp_tdata[8] = {};
  uint8_t smp_tuser = 0;
  bool smp_tlast = false;
  bool chan_tvalid = false;
  bool chan_tready = false;
  uint64_t chan_tdata = 0;
  bool chan_tlast = false;
  bool rep_tvalid = false;
  bool rep_tready = false;
  uint64_t rep_tdata = 0;
  bool rep_tlast = false;
  bool irq = false;
};

// the Verilated top, or the loopback stand-in that checks the bench itself
class Device {
 public:
  virtual ~Device() = default;
  virtual void eval(Pins* pins) = 0;
  // the same without advancing time
  virtual void settle(Pins* pins) { eval(pins); }
  virtual void final() {}
  // design assertions that failed since the last call
  virtual int new_errors() { return 0; }
  virtual bool open_trace(const std::string&) { return false; }
  virtual void dump(uint64_t) {}
};

std::unique_ptr<Device> make_rtl(VerilatedContext* context);
std::unique_ptr<Device> make_loopback(const nks_dmrs::Build& build, uint64_t seed, long fault_beat);

class Bench {
 public:
  // with power_up, rst_n is low from time zero and the clock rests low until the first reset ends
  Bench(const nks_dmrs::Build& build, std::unique_ptr<Device> device, uint64_t seed, bool power_up = false);
  ~Bench();

  const nks_dmrs::Build build;
  nks_dmrs::Model model;
  std::mt19937_64 rng;
  Traffic traffic;
  Schedule schedule;
  bool verbose = false;
  // false in front of the loopback, whose timing means nothing
  bool timed = true;
  // register reads are compared exactly only while nothing is in flight
  bool settled = true;

  // results
  void check(bool ok, const std::string& what);
  long passed() const { return passed_; }
  long failed() const { return failed_; }
  // a hang or an output mismatch ends the test
  bool stopped() const { return stopped_; }

  // rst_n low for `cycles` edges, released between edges
  void reset(int cycles);
  // the same with an APB access whose access phase spans E0, or whose setup phase ends at E0
  ApbResult reset_with_access(int cycles, bool write, uint32_t addr, uint32_t data, bool spanning);
  // a reset with no rising edge, then an APB access whose setup phase ends at E0
  ApbResult stopped_clock_reset(const StoppedReset& form, bool write, uint32_t addr, uint32_t data);
  bool powered_up() const { return powered_up_; }
  void step();
  void run(long cycles);
  bool all_sent() const;
  bool outputs_pending() const;
  bool done() const { return all_sent() && !outputs_pending(); }
  // both inputs rest at a packet boundary with the samples of every ended job sent, and no output is owed
  bool drained() const;

  // a read is checked against what the bench expects unless against_model is false
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr, bool against_model = true);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post_read(uint32_t addr);
  bool apb_busy() const { return apb_state_ != ApbState::kIdle || apb_queued_; }
  bool enabled() const { return enable_; }
  uint32_t irq_mask() const { return irq_mask_; }
  uint32_t err_uncertain() const { return err_uncertain_; }
  bool irq() const { return pins_.irq; }

  long cycle() const { return cycle_; }
  long release_edge() const { return release_cycle_; }
  void set_watchdog(long cycles) { watchdog_limit_ = cycles; }
  void set_cycle_limit(long cycles) { cycle_limit_ = cycles; }
  int jobs_sent() const { return next_job_; }
  int samples_sent() const { return next_sample_; }

  // since the last reset
  std::vector<PacketRecord> packets;
  std::vector<AcceptedJob> accepted;
  // edge of the last beat of each block of the clean sample packets, in order
  std::vector<long> block_last_edges;
  long reports_out = 0;
  long good_packets_out = 0;
  long saturated_out = 0;
  // over the whole test
  long resets = 0;
  long job_beats_in = 0;
  long sample_beats_in = 0;
  long channel_beats_out = 0;
  long report_beats_out = 0;
  long most_reports_owed = 0;
  long first_job_edge = -1;
  long smp_ready_low_mid_block = 0;
  // every ERR bit that the model raised
  uint32_t err_raised = 0;

  bool open_trace(const std::string& path);

 private:
  enum class ApbState { kIdle, kSetup, kAccess };
  struct Seen {
    nks_dmrs::Beat beat;
    long edge;
  };
  struct Held {
    bool valid = false;
    uint64_t data = 0;
    bool last = false;
  };

  void eval();
  void drive();
  void drive_inputs();
  void drive_outputs();
  void drive_apb();
  void sample_and_clock();
  void check_levels(bool running, bool e0);
  void check_irq(bool running);
  void feed(bool sample_fire, bool job_fire);
  void foresee(const nks_dmrs::SampleBeat& beat);
  void on_channel(uint64_t data, bool last);
  void on_report(uint64_t data, bool last);
  void match_outputs();
  void on_apb(uint32_t prdata, bool pslverr);
  bool expected_read(uint32_t addr, uint32_t* value, bool* slverr, bool* exact) const;
  void check_read(uint32_t addr, uint32_t value, bool slverr);
  void restart_streams();
  void restart_state();
  void enter_reset();
  void offer_noise();
  void watch_assertions();
  void start_reset(int cycles, bool apb_setup);
  ApbResult access_after_release(bool queued);
  void name_packet(PacketRecord* record, uint8_t tag);
  std::string packet_name(size_t index) const;

  std::unique_ptr<Device> device_;
  Pins pins_;
  long cycle_ = 0;
  long passed_ = 0;
  long failed_ = 0;
  int messages_ = 0;
  bool stopped_ = false;
  bool in_reset_ = true;
  bool powered_up_ = false;
  long release_cycle_ = -1;

  // job stream
  int next_job_ = 0;
  int next_job_beat_ = 0;
  int jobs_ended_ = 0;
  bool job_valid_ = false;

  // sample stream
  int next_sample_ = 0;
  int next_sample_beat_ = 0;
  bool smp_valid_ = false;
  long block_end_edge_ = -1;

  // outputs
  std::deque<Seen> seen_chan_;
  std::deque<Seen> seen_rep_;
  size_t chan_packet_ = 0;
  int chan_beat_ = 0;
  int rep_packet_ = 0;
  int rep_beat_ = 0;
  int port_chan_beat_ = 0;
  size_t mapped_job_ = 0;
  int mapped_block_ = 0;
  long jobs_out_ = 0;
  long good_reports_out_ = 0;
  int chan_tag_ = 0;
  bool rep_header_fault_ = false;
  Held chan_held_;
  Held rep_held_;
  bool mismatch_ = false;

  // watchdog
  long quiet_cycles_ = 0;
  long watchdog_limit_ = 5000;
  long cycle_limit_ = 2000000;

  // sticky error bits: the edge of each bit's last raise
  long err_raised_[4] = {-100, -100, -100, -100};
  uint32_t err_uncertain_ = 0;
  // bits that the offered first sample beat will raise, which the design may show before the handshake
  uint32_t err_early_ = 0;
  // early bits cleared before the handshake, which the design then need not raise again
  uint32_t early_cleared_ = 0;
  int early_item_ = -1;
  // the model's counters once that beat is taken, since closed jobs may count early
  uint64_t early_counts_[3] = {};
  // Outputs owed when the counters were last cleared in traffic. The design
  // may count each of them after the clear or before it.
  uint64_t count_slack_[3] = {};
  uint32_t irq_expected_ = 0;
  int irq_stable_ = 0;

  // apb and the register copies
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
  long enable_edge_ = -100;
  uint32_t irq_mask_ = 0;
};

}  // namespace nks_dmrs_tb
