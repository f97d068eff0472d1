#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vseq_harness.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

#ifdef NKS_BUILD_SMALL
constexpr int LAYERS = 2;
constexpr int ANTENNAS = 4;
constexpr const char* BUILD_NAME = "small";
#else
constexpr int LAYERS = 4;
constexpr int ANTENNAS = 8;
constexpr const char* BUILD_NAME = "large";
#endif
constexpr int MAX_LAYERS = 4;
constexpr int GROUPS = 3;
constexpr int SYMBOLS = 2;
constexpr int JOB_DEPTH = 4;
constexpr int JOB_BEATS = 5;
constexpr int GOLD_W = 31;
constexpr int OFFSET = 1600;
constexpr int SEQ_BITS = 12;
constexpr int CRB_LAST = 2473;
constexpr int PREPARE_LIMIT = 10;
// the c_init of an entry can wait behind three older entries of three products each
constexpr int CINIT_LIMIT = 15;

// scale of H by type, duration and CDM groups without data, from the specification's table
constexpr uint32_t H_SCALE[2][2][4] = {
    {{0, 494303, 349525, 0}, {0, 247152, 174763, 0}},
    {{0, 741455, 524288, 428079}, {0, 370728, 262144, 214040}},
};

const int SPECIAL_STARTS[] = {0, 274, 2199, 2464, 2465, 2466, 2467, 2468, 2469, 2470, 2471, 2472, 2473};

uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((uint64_t{1} << width) - 1); }

using Cinit = std::array<std::array<uint32_t, SYMBOLS>, GROUPS>;
using Chunk = std::array<std::array<uint32_t, SYMBOLS>, GROUPS>;

// plain bit-serial Gold generators
class Gold {
 public:
  Gold() { grow_x1(OFFSET + 64); }

  // bits c(first) .. c(first + SEQ_BITS - 1), bit i of the result holding c(first + i)
  uint32_t bits(uint32_t c_init, int first) {
    const int end = OFFSET + first + SEQ_BITS;
    grow_x1(end);
    if (c_init != x2_init_ || x2_.empty()) {
      x2_init_ = c_init;
      x2_.assign(GOLD_W, 0);
      for (int i = 0; i < GOLD_W; i++) x2_[i] = (c_init >> i) & 1;
    }
    while (static_cast<int>(x2_.size()) < end) {
      const size_t n = x2_.size() - GOLD_W;
      x2_.push_back(x2_[n + 3] ^ x2_[n + 2] ^ x2_[n + 1] ^ x2_[n]);
    }
    uint32_t value = 0;
    for (int i = 0; i < SEQ_BITS; i++) {
      const int n = OFFSET + first + i;
      value |= static_cast<uint32_t>(x1_[n] ^ x2_[n]) << i;
    }
    return value;
  }

 private:
  void grow_x1(int end) {
    if (x1_.empty()) {
      x1_.assign(GOLD_W, 0);
      x1_[0] = 1;
    }
    while (static_cast<int>(x1_.size()) < end) {
      const size_t n = x1_.size() - GOLD_W;
      x1_.push_back(x1_[n + 3] ^ x1_[n]);
    }
  }

  std::vector<uint8_t> x1_;
  std::vector<uint8_t> x2_;
  uint32_t x2_init_ = 0;
};

Gold gold;

Chunk expected_chunk(const Cinit& c_init, bool type2, int block) {
  Chunk chunk{};
  const int first = type2 ? 8 * block : 12 * block;
  for (int g = 0; g < GROUPS; g++) {
    for (int s = 0; s < SYMBOLS; s++) chunk[g][s] = gold.bits(c_init[g][s], first);
  }
  return chunk;
}

template <size_t WORDS>
uint32_t wide_field(const VlWide<WORDS>& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) value |= ((wide[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
  return value;
}

template <size_t WORDS>
void set_wide_field(VlWide<WORDS>& wide, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

template <size_t WORDS>
Chunk read_chunk(const VlWide<WORDS>& wide) {
  Chunk chunk{};
  for (int g = 0; g < GROUPS; g++) {
    for (int s = 0; s < SYMBOLS; s++) chunk[g][s] = wide_field(wide, (g * SYMBOLS + s) * SEQ_BITS, SEQ_BITS);
  }
  return chunk;
}

template <size_t WORDS>
Cinit read_cinit(const VlWide<WORDS>& wide) {
  Cinit c_init{};
  for (int g = 0; g < GROUPS; g++) {
    for (int s = 0; s < SYMBOLS; s++) c_init[g][s] = wide_field(wide, (g * SYMBOLS + s) * GOLD_W, GOLD_W);
  }
  return c_init;
}

// job as the specification derives it from its beats
struct Job {
  uint32_t tag = 0;
  bool fault = false;
  uint32_t layers = 0;
  uint32_t antennas = 0;
  bool type2 = false;
  bool double_symbol = false;
  uint32_t cdm = 0;
  bool smoothing = false;
  uint32_t n0_mode = 0;
  uint32_t start = 0;
  uint32_t count = 0;
  uint32_t job_n0 = 0;
  uint32_t group[MAX_LAYERS] = {};
  uint32_t wf = 0;
  uint32_t wt = 0;
  uint32_t used = 0;
  uint32_t elements = 0;
  uint32_t dof = 0;
  uint32_t h_scale = 0;
  uint32_t n0_scale = 0;
  uint32_t mods = 0;
  uint32_t k = 0;
  uint32_t prune = 0;
  bool mmse = false;
  bool sort = false;
  uint32_t clip = 0;
  uint64_t alphas = 0;
  Cinit c_init{};
};

uint32_t port_group(bool type2, uint32_t port) { return type2 ? (port % 6) / 2 : (port / 2) % 2; }
bool port_wt(bool type2, uint32_t port) { return type2 ? port >= 6 : port >= 4; }

Job model_job(const uint64_t beat[JOB_BEATS], bool framing_fault) {
  Job job;
  const uint64_t b0 = beat[0];
  const uint64_t b1 = beat[1];
  job.tag = field(b0, 0, 8);
  job.layers = field(b0, 8, 3);
  job.k = field(b0, 12, 5);
  job.prune = field(b0, 17, 2);
  job.mods = field(b0, 20, 12);
  job.antennas = field(b0, 32, 4);
  job.mmse = field(b0, 36, 1);
  job.sort = field(b0, 37, 1);
  job.type2 = field(b0, 40, 1);
  job.double_symbol = field(b0, 41, 1);
  job.cdm = field(b0, 42, 2);
  job.smoothing = field(b0, 44, 1);
  job.n0_mode = field(b0, 45, 2);
  job.clip = field(b0, 48, 8);
  job.start = field(b1, 16, 12);
  job.count = field(b1, 32, 9);
  const uint32_t slot = field(b1, 48, 8);
  const uint32_t symbol = field(b1, 56, 4);
  job.job_n0 = field(beat[3], 0, 32);
  job.alphas = beat[4];

  const uint32_t n = job.layers;
  bool fault = framing_fault;
  fault |= n == 0 || n > LAYERS || job.antennas == 0 || job.antennas > ANTENNAS;
  fault |= job.cdm == 0 || (job.cdm == 3 && !job.type2) || job.n0_mode == 3;
  fault |= job.start > CRB_LAST || job.count == 0 || job.count > 275 || job.start + job.count > 2474;
  fault |= slot > 159 || symbol > 13 || (job.double_symbol && symbol > 12);

  uint32_t per_group[GROUPS] = {};
  for (uint32_t l = 0; l < n && l < MAX_LAYERS; l++) {
    const uint32_t port = field(b1, 4 * l, 4);
    fault |= port > (job.type2 ? 11u : 7u);
    fault |= !job.double_symbol && port_wt(job.type2, port);
    for (uint32_t other = 0; other < l; other++) fault |= field(b1, 4 * other, 4) == port;
    const uint32_t group = port_group(job.type2, port);
    fault |= group >= job.cdm;
    job.group[l] = group;
    job.wf |= (port & 1) << l;
    job.wt |= static_cast<uint32_t>(port_wt(job.type2, port)) << l;
    if (group < GROUPS) {
      job.used |= 1u << group;
      per_group[group]++;
    }
  }
  job.fault = fault;

  job.elements = (job.type2 ? 4 : 6) * (job.double_symbol ? 2 : 1);
  for (int g = 0; g < GROUPS; g++) {
    if ((job.used >> g) & 1) job.dof += job.elements - per_group[g];
  }
  job.h_scale = H_SCALE[job.type2][job.double_symbol][job.cdm];
  const uint64_t product = uint64_t{job.elements} * job.antennas;
  job.n0_scale = product == 0 ? 0 : static_cast<uint32_t>(((uint64_t{1} << 24) + product) / (2 * product));

  for (int g = 0; g < GROUPS; g++) {
    const uint64_t nid = field(beat[2], 16 * g, 16);
    const uint64_t scid = field(beat[2], 48 + g, 1);
    const uint64_t lambda = field(beat[2], 52 + g, 1);
    for (int s = 0; s < SYMBOLS; s++) {
      const uint64_t l = symbol + s;
      const uint64_t value = (uint64_t{1} << 17) * (14 * slot + l + 1) * (2 * nid + 1) + (uint64_t{1} << 17) * lambda +
                             2 * nid + scid;
      job.c_init[g][s] = static_cast<uint32_t>(value & ((uint64_t{1} << 31) - 1));
    }
  }
  return job;
}

struct Beat {
  uint64_t data;
  bool last;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint32_t seed, int jobs, int direct) : rng_(seed), jobs_(jobs), direct_(direct) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vseq_harness>(context_.get());
  }

  int run() {
    reset();
    run_direct();
    reset();
    run_chain();
    std::printf("prepare latency max %d cycles, c_init latency max %d cycles\n", prepare_max_, cinit_max_);
    std::printf("%ld checks, %ld errors\n", checks_, errors_);
    return errors_ == 0 && checks_ > 0 ? 0 : 1;
  }

  void write_coverage(const std::string& path) {
#if VM_COVERAGE
    context_->coveragep()->write(path.c_str());
#else
    (void)path;
#endif
  }

 private:
  void check(bool ok, const char* what) {
    checks_++;
    if (!ok) {
      errors_++;
      if (errors_ <= 20) std::printf("error at cycle %lu: %s\n", static_cast<unsigned long>(cycle_), what);
    }
  }

  uint32_t pick(uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(rng_); }
  bool chance(int percent) { return pick(0, 99) < static_cast<uint32_t>(percent); }
  uint64_t word() { return (uint64_t{rng_()} << 32) | rng_(); }
  uint32_t start_block() { return chance(50) ? SPECIAL_STARTS[pick(0, 12)] : pick(0, CRB_LAST); }

  void idle_inputs() {
    dut_->enable_i = 1;
    dut_->job_tvalid_i = 0;
    dut_->job_tdata_i = 0;
    dut_->job_tlast_i = 0;
    dut_->take_i = 0;
    dut_->drop_i = 0;
    dut_->advance_i = 0;
  }

  void tick() {
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  void reset() {
    idle_inputs();
    dut_->direct_i = 0;
    dut_->direct_valid_i = 0;
    dut_->direct_cinit_ready_i = 0;
    // a falling reset edge, whatever the inputs held before
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      check(!dut_->job_tready_o, "job_tready high in reset");
      tick();
    }
    dut_->rst_n = 1;
    dut_->eval();
    check(!dut_->job_tready_o, "job_tready high before the first edge after reset");
    tick();
  }

  // seq alone, head driven by the bench
  void run_direct() {
    dut_->direct_i = 1;
    for (int n = 0; n < direct_; n++) {
      Cinit c_init{};
      for (auto& group : c_init) {
        for (auto& value : group) value = rng_() & 0x7FFFFFFF;
      }
      const bool type2 = chance(50);
      const int start = static_cast<int>(start_block());
      const bool fault = chance(10);
      for (int g = 0; g < GROUPS; g++) {
        for (int s = 0; s < SYMBOLS; s++) set_wide_field(dut_->direct_cinit_i, (g * SYMBOLS + s) * GOLD_W, GOLD_W, c_init[g][s]);
      }
      dut_->direct_type2_i = type2;
      dut_->direct_start_i = start;
      dut_->direct_fault_i = fault;
      dut_->direct_valid_i = 1;
      dut_->direct_cinit_ready_i = 0;
      for (int wait = pick(0, 3); wait > 0; wait--) {
        dut_->eval();
        check(!dut_->next_ready_o, "next_ready before c_init is ready");
        tick();
      }
      dut_->direct_cinit_ready_i = 1;

      // a faulted head is taken at once now and then, prepared or not
      if (fault && chance(50)) {
        for (int wait = pick(0, 6); wait > 0; wait--) tick();
        dut_->take_i = 1;
        dut_->eval();
        tick();
        dut_->take_i = 0;
        dut_->direct_valid_i = 0;
        tick();
        continue;
      }

      // a drop in the middle of preparation restarts on the next head
      if (chance(15)) {
        for (int wait = pick(0, 6); wait > 0; wait--) tick();
        dut_->drop_i = 1;
        dut_->eval();
        tick();
        dut_->drop_i = 0;
        dut_->direct_valid_i = 0;
        if (chance(50)) tick();
        continue;
      }

      int latency = 0;
      dut_->eval();
      while (!dut_->next_ready_o && latency <= PREPARE_LIMIT + 2) {
        tick();
        latency++;
        dut_->eval();
      }
      prepare_max_ = std::max(prepare_max_, latency);
      check(latency <= PREPARE_LIMIT, "head not prepared within ten cycles");
      check(read_chunk(dut_->head_chunk_o) == expected_chunk(c_init, type2, start), "head chunk");

      dut_->take_i = 1;
      dut_->eval();
      tick();
      dut_->take_i = 0;
      dut_->direct_valid_i = chance(50);
      dut_->direct_cinit_ready_i = 0;
      int block = start;
      const int blocks = static_cast<int>(pick(0, 12));
      for (int b = 0; b <= blocks; b++) {
        for (int wait = pick(1, 3); wait > 0; wait--) {
          dut_->eval();
          check(read_chunk(dut_->chunk_o) == expected_chunk(c_init, type2, block), "current chunk after take or advance");
          tick();
        }
        if (b == blocks) break;
        dut_->advance_i = 1;
        dut_->eval();
        tick();
        dut_->advance_i = 0;
        block++;
      }
      dut_->direct_valid_i = 0;
    }
    dut_->direct_i = 0;
    idle_inputs();
    tick();
  }

  // job packets, framed as the bench chooses
  std::vector<Beat> make_packet() {
    uint64_t beat[JOB_BEATS];
    for (auto& value : beat) value = word();
    const bool type2 = chance(50);
    const bool double_symbol = chance(50);
    const uint32_t cdm = type2 ? pick(1, 3) : pick(1, 2);
    std::vector<uint32_t> ports;
    for (uint32_t port = 0; port < (type2 ? 12u : 8u); port++) {
      if (port_group(type2, port) < cdm && (double_symbol || !port_wt(type2, port))) ports.push_back(port);
    }
    std::shuffle(ports.begin(), ports.end(), rng_);
    const uint32_t layers = pick(1, std::min<uint32_t>(LAYERS, ports.size()));
    uint64_t port_field = word() & 0xFFFF;
    for (uint32_t l = 0; l < layers; l++) port_field = (port_field & ~(uint64_t{0xF} << (4 * l))) | (uint64_t{ports[l]} << (4 * l));
    const uint32_t start = start_block();
    const uint32_t count = pick(1, std::min<uint32_t>(275, 2474 - start));
    const uint32_t slot = pick(0, 159);
    const uint32_t symbol = pick(0, double_symbol ? 12 : 13);

    auto put = [](uint64_t& value, int lsb, int width, uint64_t field_value) {
      const uint64_t mask = ((uint64_t{1} << width) - 1) << lsb;
      value = (value & ~mask) | ((field_value << lsb) & mask);
    };
    put(beat[0], 8, 3, layers);
    put(beat[0], 32, 4, pick(1, ANTENNAS));
    put(beat[0], 40, 1, type2);
    put(beat[0], 41, 1, double_symbol);
    put(beat[0], 42, 2, cdm);
    put(beat[0], 45, 2, pick(0, 2));
    put(beat[1], 0, 16, port_field);
    put(beat[1], 16, 12, start);
    put(beat[1], 32, 9, count);
    put(beat[1], 48, 8, slot);
    put(beat[1], 56, 4, symbol);

    // one field out of range now and then
    if (chance(25)) {
      switch (pick(0, 14)) {
        case 14:
          put(beat[0], 41, 1, 1);
          put(beat[1], 56, 4, 13);
          break;
        case 0: put(beat[0], 8, 3, chance(50) ? 0 : pick(LAYERS + 1, 7)); break;
        case 1: put(beat[0], 32, 4, chance(50) ? 0 : pick(ANTENNAS + 1, 15)); break;
        case 2: put(beat[0], 42, 2, chance(50) ? 0 : 3); break;
        case 3: put(beat[0], 45, 2, 3); break;
        case 4: put(beat[1], 16, 12, pick(CRB_LAST, 4095)); break;
        case 5: put(beat[1], 32, 9, chance(50) ? 0 : pick(275, 511)); break;
        case 6: put(beat[1], 32, 9, std::min<uint32_t>(275, 2475 - std::min<uint32_t>(start, 2473))); break;
        case 7: put(beat[1], 48, 8, pick(159, 255)); break;
        case 8: put(beat[1], 56, 4, pick(12, 15)); break;
        case 9: put(beat[1], 4 * pick(0, layers - 1), 4, pick(0, 15)); break;
        case 10: put(beat[1], 4 * pick(0, layers - 1), 4, ports[pick(0, layers - 1)]); break;
        case 11: put(beat[0], 41, 1, 0); break;
        case 12: put(beat[0], 42, 2, 1); break;
        default: put(beat[0], 40, 1, !type2); break;
      }
    }

    std::vector<Beat> packet;
    const uint32_t framing = pick(0, 99);
    if (framing < 8) {
      const uint32_t end = pick(0, JOB_BEATS - 2);
      for (uint32_t b = 0; b <= end; b++) packet.push_back({beat[b], b == end});
    } else if (framing < 16) {
      for (uint32_t b = 0; b < JOB_BEATS; b++) packet.push_back({beat[b], false});
      const uint32_t extra = pick(1, 3);
      for (uint32_t b = 0; b < extra; b++) packet.push_back({word(), b + 1 == extra});
    } else {
      for (uint32_t b = 0; b < JOB_BEATS; b++) packet.push_back({beat[b], b == JOB_BEATS - 1});
    }
    return packet;
  }

  // the specification's framing of accepted job beats
  void model_beat(const Beat& beat, bool header_error) {
    if (discard_) {
      if (beat.last) discard_ = false;
      check(!header_error, "header error on a discarded beat");
      return;
    }
    model_beats_[model_index_] = beat.data;
    const bool last_beat = model_index_ == JOB_BEATS - 1;
    if (beat.last || last_beat) {
      for (int b = model_index_ + 1; b < JOB_BEATS; b++) model_beats_[b] = 0;
      const Job job = model_job(model_beats_, beat.last != last_beat);
      check(header_error == job.fault, "header error pulse at the packet's last beat");
      queue_.push_back(job);
      entered_.push_back(cycle_ + 1);
      cinit_seen_.push_back(false);
      if (last_beat && !beat.last) discard_ = true;
      model_index_ = 0;
    } else {
      check(!header_error, "header error before the packet's end");
      model_index_++;
    }
  }

  void check_head(const Job& job) {
    check(dut_->tag_o == job.tag, "entry 0 tag");
    check(dut_->header_fault_o == job.fault, "entry 0 header fault");
    if (job.fault) return;
    bool same = dut_->layers_o == job.layers && dut_->antennas_o == job.antennas && dut_->type2_o == job.type2 &&
                dut_->double_symbol_o == job.double_symbol && dut_->cdm_groups_o == job.cdm &&
                dut_->smoothing_o == job.smoothing && dut_->n0_mode_o == job.n0_mode && dut_->start_o == job.start &&
                dut_->count_o == job.count && dut_->job_n0_o == job.job_n0;
    check(same, "entry 0 header fields");
    uint32_t groups = 0;
    for (uint32_t l = 0; l < job.layers; l++) groups |= job.group[l] << (2 * l);
    const uint32_t live = (1u << job.layers) - 1;
    const uint32_t group_mask = (1u << (2 * job.layers)) - 1;
    same = (dut_->layer_group_o & group_mask) == groups && (dut_->layer_wf_o & live) == job.wf &&
           (dut_->layer_wt_o & live) == job.wt && dut_->group_used_o == job.used;
    check(same, "entry 0 layer fields");
    same = dut_->elements_o == job.elements && dut_->dof_o == job.dof && dut_->h_scale_o == job.h_scale &&
           dut_->n0_scale_o == job.n0_scale;
    check(same, "entry 0 derived fields");
    same = dut_->mods_o == job.mods && dut_->k_o == job.k && dut_->prune_o == job.prune && dut_->mmse_o == job.mmse &&
           dut_->sort_o == job.sort && dut_->clip_o == job.clip && dut_->alphas_o == job.alphas;
    check(same, "entry 0 carried fields");
  }

  // despread's use of the queue head and the current job
  struct Current {
    bool live = false;
    bool check = false;
    Cinit c_init{};
    bool type2 = false;
    int block = 0;
    int remaining = 0;
  };

  void run_chain() {
    std::deque<Beat> stream;
    int packets = 0;
    int taken = 0;
    Current current;
    uint64_t head_seen = 0;
    bool head_timed = false;
    bool head_reported = false;
    int head_wait = 0;
    uint64_t last_progress = cycle_;
    const uint64_t reset_at = cycle_ + 2000 + pick(0, 2000);
    bool reset_done = false;

    while (packets < jobs_ || !stream.empty() || !queue_.empty() || current.live) {
      if (cycle_ - last_progress > 2000) {
        check(false, "no progress for 2000 cycles");
        break;
      }

      // reset in the middle of traffic, the upstream restarting at a packet boundary
      if (!reset_done && cycle_ >= reset_at) {
        reset_done = true;
        reset();
        stream.clear();
        queue_.clear();
        entered_.clear();
        cinit_seen_.clear();
        discard_ = false;
        model_index_ = 0;
        current = Current{};
        head_timed = false;
        last_progress = cycle_;
        continue;
      }

      idle_inputs();
      dut_->enable_i = !chance(3);
      if (stream.empty() && packets < jobs_ && chance(40)) {
        for (const Beat& beat : make_packet()) stream.push_back(beat);
        packets++;
      }
      if (!stream.empty() && chance(80)) {
        dut_->job_tvalid_i = 1;
        dut_->job_tdata_i = stream.front().data;
        dut_->job_tlast_i = stream.front().last;
      }
      dut_->eval();

      // queue state after the last edge
      const size_t queued = queue_.size();
      check(dut_->queued_o == queued, "queued count");
      check(dut_->queue_valid_o == (1u << queued) - 1, "queue valid entries");
      check(dut_->job_tready_o == (dut_->enable_i && queued < JOB_DEPTH), "job_tready");
      check(dut_->job_busy_o == (queued != 0 || model_index_ != 0), "job busy");
      if (queued != 0) {
        check_head(queue_.front());
        if (dut_->queue_cinit_ready_o & 1) {
          check(read_cinit(dut_->cinit_o) == queue_.front().c_init || queue_.front().fault, "entry 0 c_init");
        }
      }
      for (size_t e = 0; e < queued; e++) {
        const bool ready = (dut_->queue_cinit_ready_o >> e) & 1;
        const int age = static_cast<int>(cycle_ - entered_[e]);
        if (ready && !cinit_seen_[e]) {
          cinit_seen_[e] = true;
          cinit_max_ = std::max(cinit_max_, age);
        }
        check(ready == cinit_seen_[e], "c_init ready dropped");
        check(ready || age < CINIT_LIMIT, "c_init late");
      }

      // head preparation, timed from the cycle its c_init is seen ready
      if (queued != 0) {
        const Job& head = queue_.front();
        if (!head_timed && (dut_->queue_cinit_ready_o & 1)) {
          head_timed = true;
          head_reported = false;
          head_seen = cycle_;
          head_wait = static_cast<int>(pick(0, 3));
        }
        if (head_timed && !head.fault) {
          const int latency = static_cast<int>(cycle_ - head_seen);
          if (dut_->next_ready_o) {
            if (!head_reported) {
              head_reported = true;
              prepare_max_ = std::max(prepare_max_, latency);
              check(latency <= PREPARE_LIMIT, "head not prepared within ten cycles");
            }
            check(read_chunk(dut_->head_chunk_o) == expected_chunk(head.c_init, head.type2, head.start), "head chunk");
          } else {
            check(latency <= PREPARE_LIMIT, "head not prepared within ten cycles");
          }
        }
      }

      // current job
      if (current.check) {
        check(read_chunk(dut_->chunk_o) == expected_chunk(current.c_init, current.type2, current.block), "current chunk");
      }
      if (current.live) {
        if (current.remaining == 0) {
          current.live = false;
        } else if (chance(40)) {
          dut_->advance_i = 1;
          current.block++;
          current.remaining--;
        }
      } else if (queued != 0 && head_timed) {
        const Job& head = queue_.front();
        if (head.fault) {
          if (head_wait-- <= 0) {
            if (chance(50)) dut_->take_i = 1;
            else dut_->drop_i = 1;
            current.check = false;
          }
        } else if (dut_->next_ready_o) {
          if (head_wait-- <= 0) {
            if (chance(90)) {
              dut_->take_i = 1;
              current.live = true;
              current.check = true;
              current.c_init = head.c_init;
              current.type2 = head.type2;
              current.block = static_cast<int>(head.start);
              current.remaining = std::min<int>(static_cast<int>(head.count) - 1, static_cast<int>(pick(0, 6)));
            } else {
              dut_->drop_i = 1;
            }
          }
        } else if (chance(2)) {
          dut_->drop_i = 1;
        }
      } else if (queued != 0 && chance(4)) {
        // a closed job leaves before its c_init is formed
        if (queue_.front().fault && chance(50)) dut_->take_i = 1;
        else dut_->drop_i = 1;
        current.check = current.check && !dut_->take_i;
      }
      dut_->eval();

      // edge
      const bool accept = dut_->job_tvalid_i && dut_->job_tready_o;
      const bool header_error = dut_->header_error_o;
      if (accept) {
        model_beat(stream.front(), header_error);
        stream.pop_front();
        last_progress = cycle_;
      } else {
        check(!header_error, "header error without a handshake");
      }
      const bool pop = dut_->take_i || dut_->drop_i;
      tick();
      if (pop) {
        queue_.pop_front();
        entered_.pop_front();
        cinit_seen_.pop_front();
        head_timed = false;
        taken++;
        last_progress = cycle_;
      }
      if (dut_->advance_i) last_progress = cycle_;
    }
    std::printf("chain: %d packets, %d heads taken or dropped\n", packets, taken);
  }

  std::mt19937 rng_;
  int jobs_;
  int direct_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vseq_harness> dut_;
  uint64_t cycle_ = 0;
  long checks_ = 0;
  long errors_ = 0;
  int prepare_max_ = 0;
  int cinit_max_ = 0;

  std::deque<Job> queue_;
  std::deque<uint64_t> entered_;
  std::deque<bool> cinit_seen_;
  uint64_t model_beats_[JOB_BEATS] = {};
  int model_index_ = 0;
  bool discard_ = false;
};

int plusarg_int(int argc, char** argv, const std::string& name, int fallback) {
  const std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind(prefix, 0) == 0) return std::atoi(arg.c_str() + prefix.size());
  }
  return fallback;
}

std::string plusarg_string(int argc, char** argv, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  }
  return "";
}

}  // namespace

int main(int argc, char** argv) {
  const int seed = plusarg_int(argc, argv, "seed", 1);
  const int jobs = plusarg_int(argc, argv, "jobs", 400);
  const int direct = plusarg_int(argc, argv, "direct", 400);
  std::printf("seq %s seed %d\n", BUILD_NAME, seed);
  Bench bench(argc, argv, static_cast<uint32_t>(seed), jobs, direct);
  const int status = bench.run();
  const std::string coverage = plusarg_string(argc, argv, "coverage");
  if (!coverage.empty()) bench.write_coverage(coverage);
  return status;
}
