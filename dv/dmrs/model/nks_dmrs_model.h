#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <stdexcept>
#include <vector>

namespace nks_dmrs {

constexpr int kMaxLayers = 4;
constexpr int kMaxAntennas = 8;
constexpr int kQueueDepth = 4;
constexpr uint32_t kCountMax = 0xFFFFFFFF;

// ERR bits
constexpr uint32_t kErrHeader = 1u << 0;
constexpr uint32_t kErrFraming = 1u << 1;
constexpr uint32_t kErrOrphan = 1u << 2;
constexpr uint32_t kErrTag = 1u << 3;

// report beat 0 fault bits
constexpr uint64_t kReportHeader = uint64_t{1} << 48;
constexpr uint64_t kReportFraming = uint64_t{1} << 49;
constexpr uint64_t kReportTag = uint64_t{1} << 50;

struct Build {
  int layers;
  int antennas;
};
Build build_large();
Build build_small();
int channel_beats(const Build& build);
int report_beats(const Build& build);

struct Beat {
  uint64_t data;
  bool last;
};

struct SampleBeat {
  std::array<int16_t, 16> part;  // antenna a: part[2a] real, part[2a + 1] imaginary
  uint8_t tag;
  bool last;
};

std::array<uint32_t, 8> pack(const SampleBeat& beat);

// arithmetic of the specification, exposed for the testbenches
int64_t round_shift(__int128 value, int shift);        // rnd(v, s)
uint32_t h_scale(bool type2, bool double_symbol, int cdm);  // K
uint32_t inverse_dof(int x);                           // Q(x)
uint32_t inverse_elements(int v);                      // U(v)
uint32_t noise_code(uint64_t residual_sum, int x, int elements);

// gold sequence jumped by powers of the step matrix
std::vector<uint8_t> gold_sequence(uint32_t c_init, uint64_t first, size_t length);
uint32_t scrambling_init(int slot, int symbol, int nid, int scid, int lambda);

// DMRS port tables
int port_group(bool type2, int port);
int port_wf(bool type2, int port, int k_prime);
int port_wt(bool type2, int port, int l_prime);

// a call that the block's handshakes cannot produce (a first sample beat
// accepted while no job waits) throws.
class ProtocolError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Model {
 public:
  Model(Build build, bool exact = true);
  void reset();

  // at one clock edge feed sample beats before job beats, because a job
  // packet that ends at the edge of a first sample beat is not yet waiting.
  void job_beat(const Beat& beat);
  void sample_beat(const SampleBeat& beat);

  std::deque<Beat> channel;
  std::deque<Beat> report;
  uint32_t err = 0;
  uint64_t job_count = 0, block_count = 0, sat_count = 0;

  // one per channel packet. A poisoned packet has an empty h and n0 = 0. In
  // double-precision mode h and n0 hold the unrounded estimates, while the
  // channel and report beats still hold the bit-exact values.
  struct Estimate {
    uint8_t tag;
    bool poisoned;
    int layers, antennas;
    std::vector<std::complex<double>> h;  // index l * antennas + a
    double n0;                            // sample units squared
  };
  std::deque<Estimate> estimates;

  // added for the testbenches
  const Build& build() const { return build_; }
  bool exact() const { return exact_; }
  int waiting_jobs() const { return static_cast<int>(waiting_.size()); }
  bool in_packet() const { return state_ != Stream::idle; }
  uint64_t jobs_queued() const { return jobs_queued_; }
  void clear_counters() { job_count = block_count = sat_count = 0; }

 private:
  struct BlockSums {
    std::array<std::complex<int64_t>, kMaxLayers * kMaxAntennas> s{};  // index l * ANTENNAS + a
    uint64_t residual = 0;
  };
  struct Job {
    std::array<uint64_t, 5> words{};
    uint8_t tag = 0;
    bool header_fault = false;
    int layers = 0, antennas = 0, cdm = 0, n0_mode = 0;
    bool type2 = false, double_symbol = false, smooth = false;
    std::array<int, kMaxLayers> ports{};
    int start = 0, count = 0, slot = 0, symbol = 0;
    uint32_t own_n0 = 0;

    // derived
    int elements = 0;  // N
    int dof = 0;       // D
    uint32_t scale = 0;
    std::array<int, 3> users{};  // P(g)
    std::array<std::array<std::vector<uint8_t>, 2>, 3> sequence;

    // progress
    std::vector<BlockSums> blocks;
    bool ended = false;
    int emitted = 0;
    uint64_t faults = 0;
    int good = 0;
    uint64_t saturated = 0;
    uint64_t n0_sum = 0;
    std::array<uint64_t, kMaxLayers> power{};
  };
  enum class Stream { idle, job, discard };

  void end_job_packet();
  void first_sample(const SampleBeat& beat);
  void job_sample(const SampleBeat& beat);
  void end_sample_packet(uint64_t faults);
  void finish_job(Job& job, uint64_t faults);
  void block_sums(Job& job);
  void emit_ready(Job& job);
  void emit_block(Job& job, int block);
  void emit_poisoned(Job& job, int block);
  void emit_report(Job& job);
  void add(uint64_t& counter, uint64_t amount);

  Build build_;
  bool exact_;

  std::vector<uint64_t> job_words_;
  bool job_discard_ = false;
  std::deque<Job> waiting_;
  uint64_t jobs_queued_ = 0;

  Stream state_ = Stream::idle;
  uint8_t packet_tag_ = 0;
  bool has_job_ = false;  // the discard run belongs to a job with a header fault
  Job current_;
  int packet_beats_ = 0;
  std::vector<SampleBeat> block_beats_;
};

}  // namespace nks_dmrs
