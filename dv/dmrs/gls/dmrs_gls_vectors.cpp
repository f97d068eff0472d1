#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "nks_dmrs_model.h"
#include "stimulus.h"

namespace {

using nks_dmrs::Beat;
using nks_dmrs::SampleBeat;

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegErr = 0x010;
constexpr uint32_t kRegIrqMask = 0x014;
constexpr uint32_t kRegJobCount = 0x020;
constexpr uint32_t kRegBlockCount = 0x024;
constexpr uint32_t kRegSatCount = 0x028;

constexpr uint32_t kIdValue = 0x4E440102;
constexpr uint32_t kStatusIdle = 0x00080600;
constexpr int kQueueEntries = 4;
constexpr int kChannelCredits = 6;
constexpr int kReportEntries = 8;
constexpr int kMaxBlocks = 5;

std::FILE* open_or_die(const std::string& path) {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) {
    std::fprintf(stderr, "error: cannot write %s\n", path.c_str());
    std::exit(2);
  }
  return file;
}

[[noreturn]] void die(const std::string& what) {
  std::fprintf(stderr, "error: %s\n", what.c_str());
  std::exit(1);
}

uint32_t byte_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

uint32_t saturate32(uint64_t value) { return static_cast<uint32_t>(std::min<uint64_t>(value, 0xFFFFFFFFu)); }

// register copies beside the model, which holds ERR and the counters
class Registers {
 public:
  explicit Registers(nks_dmrs::Model* model) : model_(model) {}

  void reset() {
    irq_mask_ = 0;
    enable_ = true;
  }

  bool irq() const { return (model_->err & irq_mask_) != 0; }

  uint32_t read(uint32_t addr, bool* slverr) const {
    *slverr = false;
    const nks_dmrs::Build& build = model_->build();
    switch (addr & 0xFFC) {
      case kRegId:
        return kIdValue;
      case kRegBuild:
        return static_cast<uint32_t>(build.layers) | static_cast<uint32_t>(build.antennas) << 4 |
               static_cast<uint32_t>(kQueueEntries) << 8 | static_cast<uint32_t>(kChannelCredits) << 12 |
               static_cast<uint32_t>(kReportEntries) << 16;
      case kRegCtrl:
        return enable_ ? 1u : 0u;
      case kRegStatus:
        return kStatusIdle;
      case kRegErr:
        return model_->err;
      case kRegIrqMask:
        return irq_mask_;
      case kRegJobCount:
        return saturate32(model_->job_count);
      case kRegBlockCount:
        return saturate32(model_->block_count);
      case kRegSatCount:
        return saturate32(model_->sat_count);
      default:
        *slverr = true;
        return 0;
    }
  }

  bool write(uint32_t addr, uint32_t data, uint8_t strb) {
    uint32_t value = data & byte_mask(strb);
    switch (addr & 0xFFC) {
      case kRegCtrl:
        if (strb & 1) {
          enable_ = (value & 1) != 0;
          if (value & 2) model_->clear_counters();
        }
        return false;
      case kRegErr:
        model_->err &= ~(value & 0xF);
        return false;
      case kRegIrqMask:
        if (strb & 1) irq_mask_ = value & 0xF;
        return false;
      default:
        return true;
    }
  }

 private:
  nks_dmrs::Model* model_;
  uint32_t irq_mask_ = 0;
  bool enable_ = true;
};

// one line per access: op (0 read, 1 write), address, write data, strobes, read data, pslverr, irq after it
class ApbList {
 public:
  ApbList(Registers* registers, const std::string& path) : registers_(registers), file_(open_or_die(path)) {}
  ~ApbList() { std::fclose(file_); }

  void read(uint32_t addr) {
    bool slverr = false;
    uint32_t data = registers_->read(addr, &slverr);
    std::fprintf(file_, "0 %03x %08x 0 %08x %d %d\n", addr, 0u, data, slverr ? 1 : 0, registers_->irq() ? 1 : 0);
  }

  void write(uint32_t addr, uint32_t data, uint8_t strb) {
    bool slverr = registers_->write(addr, data, strb);
    std::fprintf(file_, "1 %03x %08x %x %08x %d %d\n", addr, data, strb, 0u, slverr ? 1 : 0,
                 registers_->irq() ? 1 : 0);
  }

 private:
  Registers* registers_;
  std::FILE* file_;
};

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

struct PhasePlan {
  int jobs = 0;
  int header_fault = -1;
  int full_scale = -1;
  int early_last = -1;
  int missing_last = -1;
  int skipped = -1;  // its sample packet never comes, so the next job's closes it
  int orphan_before = -1;
};

struct SamplePacket {
  std::vector<SampleBeat> beats;
  size_t after = 0;  // job beats that must have transferred at an earlier edge
};

// Each sample packet is offered only after the job beats it depends on, so the pairing of every packet,
// and hence every expected beat, does not depend on timing.
void write_phase(const std::string& dir, const nks_dmrs::Build& build, nks_dmrs::Model* model,
                 std::mt19937_64* rng, const PhasePlan& plan, uint32_t expected_err) {
  mkdir(dir.c_str(), 0755);
  const std::vector<nks_dmrs::HeaderFault>& faults = nks_dmrs::header_faults();

  std::vector<Beat> job_beats;
  std::vector<size_t> job_end;
  std::vector<SamplePacket> samples;
  int tag = draw(rng, 0, 255);
  for (int index = 0; index < plan.jobs; ++index) {
    tag = (tag + 1) & 0xFF;
    nks_dmrs::JobOptions options;
    options.type = 1 + index % 2;
    options.duration = 1 + (index / 2) % 2;
    options.smooth = (index / 4 + index) % 2;
    options.n0_mode = index % 3;
    options.count_max = kMaxBlocks;
    if (index == plan.early_last || index == plan.missing_last) options.count_min = 2;
    // full-scale samples saturate H only at the largest scale, which one CDM group gives
    if (index == plan.full_scale) options.cdm = 1;
    options.tag = tag;
    nks_dmrs::JobSpec spec = nks_dmrs::random_job(*rng, build, options);

    std::vector<Beat> packet;
    std::vector<SampleBeat> beats;
    if (index == plan.header_fault) {
      nks_dmrs::HeaderFault fault = faults[static_cast<size_t>(draw(rng, 0, static_cast<int>(faults.size()) - 1))];
      packet = nks_dmrs::job_packet_faulty(spec, fault, build, *rng);
      int count = std::min(std::max(spec.count, 1), 2) * (spec.double_symbol ? 24 : 12);
      beats = nks_dmrs::orphan_packet(spec.tag, count, *rng);
      std::printf("%s: job %d has the header fault %s\n", dir.c_str(), index, nks_dmrs::fault_name(fault).c_str());
    } else {
      packet = nks_dmrs::job_packet(spec);
      if (draw(rng, 0, 1) != 0) nks_dmrs::scramble_reserved(&packet, spec.layers, *rng);
      nks_dmrs::SampleStyle style = nks_dmrs::random_style(*rng);
      if (index == plan.full_scale) style.kind = nks_dmrs::SampleKind::kFullScale;
      beats = nks_dmrs::sample_packet(spec, style, *rng);
      if (index == plan.early_last) nks_dmrs::early_last(&beats, draw(rng, 1, static_cast<int>(beats.size()) - 2));
      if (index == plan.missing_last) nks_dmrs::drop_last(&beats, draw(rng, 1, 4), *rng);
    }
    job_beats.insert(job_beats.end(), packet.begin(), packet.end());
    job_end.push_back(job_beats.size());

    if (index == plan.orphan_before) {
      samples.push_back({nks_dmrs::orphan_packet(static_cast<uint8_t>(tag + 128), draw(rng, 1, 30), *rng),
                         job_end.back()});
    }
    if (index != plan.skipped) samples.push_back({beats, job_end.back()});
  }

  // the model takes every job beat a sample packet depends on ahead of it, and the rest at the end
  std::FILE* job_file = open_or_die(dir + "/job.txt");
  for (const Beat& beat : job_beats) {
    std::fprintf(job_file, "%d %016llx\n", beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
  }
  std::fclose(job_file);
  std::FILE* sample_file = open_or_die(dir + "/sample.txt");
  size_t fed = 0;
  size_t sample_beats = 0;
  for (const SamplePacket& packet : samples) {
    for (; fed < packet.after; ++fed) model->job_beat(job_beats[fed]);
    for (const SampleBeat& beat : packet.beats) {
      std::array<uint32_t, 8> words = nks_dmrs::pack(beat);
      std::fprintf(sample_file, "%zu %d %02x ", packet.after, beat.last ? 1 : 0, beat.tag);
      for (int word = 7; word >= 0; --word) std::fprintf(sample_file, "%08x", words[static_cast<size_t>(word)]);
      std::fprintf(sample_file, "\n");
      try {
        model->sample_beat(beat);
      } catch (const nks_dmrs::ProtocolError& error) {
        die(dir + ": " + error.what());
      }
      ++sample_beats;
    }
  }
  for (; fed < job_beats.size(); ++fed) model->job_beat(job_beats[fed]);
  std::fclose(sample_file);

  if (model->err != expected_err) {
    char text[128];
    std::snprintf(text, sizeof text, "%s: ERR would be %x, the plan asks for %x", dir.c_str(), model->err,
                  expected_err);
    die(text);
  }

  // expected beats of both outputs, in order
  const size_t chan_beats = model->channel.size();
  const size_t rep_beats = model->report.size();
  if (rep_beats != static_cast<size_t>(plan.jobs * nks_dmrs::report_beats(build)) ||
      chan_beats % static_cast<size_t>(nks_dmrs::channel_beats(build)) != 0) {
    die(dir + ": the model's channel or report beats do not fit the jobs of the phase");
  }
  std::FILE* chan_file = open_or_die(dir + "/expected_chan.txt");
  for (const Beat& beat : model->channel) {
    std::fprintf(chan_file, "%d %016llx\n", beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
  }
  std::fclose(chan_file);
  std::FILE* rep_file = open_or_die(dir + "/expected_rep.txt");
  for (const Beat& beat : model->report) {
    std::fprintf(rep_file, "%d %016llx\n", beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
  }
  std::fclose(rep_file);
  model->channel.clear();
  model->report.clear();
  model->estimates.clear();

  std::printf("%s: %d jobs, %zu job beats, %zu sample beats, %zu channel and %zu report beats expected, "
              "counters %llu %llu %llu\n",
              dir.c_str(), plan.jobs, job_beats.size(), sample_beats, chan_beats, rep_beats,
              static_cast<unsigned long long>(model->job_count), static_cast<unsigned long long>(model->block_count),
              static_cast<unsigned long long>(model->sat_count));
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: %s DIR SEED JOBS\n", argv[0]);
    return 2;
  }
  const std::string dir = argv[1];
  const uint64_t seed = std::strtoull(argv[2], nullptr, 0);
  const int jobs = std::atoi(argv[3]);
  if (jobs < 8) {
    std::fprintf(stderr, "error: at least 8 jobs a phase are needed for the faults\n");
    return 2;
  }

#ifdef NKS_BUILD_SMALL
  const nks_dmrs::Build build = nks_dmrs::build_small();
#else
  const nks_dmrs::Build build = nks_dmrs::build_large();
#endif

  std::mt19937_64 rng(seed);
  nks_dmrs::Model model(build);
  Registers registers(&model);

  // reset values, unmapped and read-only accesses, strobes, with the streams idle
  {
    ApbList apb(&registers, dir + "/apb0.txt");
    for (uint32_t addr : {kRegId, kRegBuild, kRegCtrl, kRegStatus, kRegErr, kRegIrqMask, kRegJobCount,
                          kRegBlockCount, kRegSatCount}) {
      apb.read(addr);
    }
    apb.read(0x003);
    apb.read(0x018);
    apb.read(0x01C);
    apb.read(0xFFC);
    apb.write(kRegId, 0xFFFFFFFF, 0xF);
    apb.write(kRegStatus, 0xFFFFFFFF, 0x0);
    apb.write(kRegJobCount, 0x1234, 0x3);
    apb.write(0x030, 0xFFFFFFFF, 0xF);
    apb.write(kRegIrqMask, 0xF, 0x0);
    apb.read(kRegIrqMask);
    apb.write(kRegIrqMask, 0xFFFFFF05, 0xE);
    apb.read(kRegIrqMask);
    apb.write(kRegIrqMask, 0xFFFFFFF5, 0xF);
    apb.read(kRegIrqMask);
    apb.write(kRegErr, 0xFFFFFFFF, 0xF);
    apb.read(kRegErr);
    apb.write(kRegCtrl, 0x3, 0x1);
    apb.read(kRegCtrl);
    apb.read(kRegJobCount);
    apb.write(kRegIrqMask, 0x0, 0x1);
    apb.read(kRegIrqMask);
  }

  // header fault and early TLAST, irq masked
  PhasePlan first;
  first.jobs = jobs;
  first.header_fault = 2;
  first.full_scale = 3;
  first.early_last = 5;
  write_phase(dir + "/phase1", build, &model, &rng, first, nks_dmrs::kErrHeader | nks_dmrs::kErrFraming);

  // fault bits, counters and the interrupt, once the block is idle
  {
    ApbList apb(&registers, dir + "/apb1.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegJobCount);
    apb.read(kRegBlockCount);
    apb.read(kRegSatCount);
    apb.write(kRegIrqMask, 0x1, 0x1);
    apb.read(kRegIrqMask);
    apb.write(kRegErr, 0x1, 0xF);
    apb.read(kRegErr);
    apb.write(kRegIrqMask, 0x2, 0x1);
    apb.write(kRegErr, 0xFFFFFFFF, 0x0);
    apb.read(kRegErr);
    apb.write(kRegErr, 0xFFFFFFFF, 0x1);
    apb.read(kRegErr);
    apb.write(kRegCtrl, 0x3, 0x1);
    apb.read(kRegCtrl);
    apb.read(kRegJobCount);
    apb.read(kRegBlockCount);
    apb.read(kRegSatCount);
    apb.write(kRegIrqMask, 0xF, 0x1);
    apb.read(kRegStatus);
  }

  // good jobs cut short by the second reset, so only a prefix of each output is seen
  PhasePlan second;
  second.jobs = jobs;
  write_phase(dir + "/phase2", build, &model, &rng, second, 0);
  model.reset();
  registers.reset();

  // Accesses from E0 while the first jobs load. The first fault of phase 3 comes with job 5, whose
  // packet cannot end within these accesses because the job queue holds four.
  {
    ApbList apb(&registers, dir + "/apb2.txt");
    apb.read(kRegId);
    apb.write(kRegIrqMask, 0xF, 0x1);
    apb.read(kRegErr);
    apb.read(kRegIrqMask);
    apb.read(kRegCtrl);
    apb.read(kRegJobCount);
    apb.read(kRegBlockCount);
    apb.read(kRegSatCount);
  }

  // header fault, missing TLAST, a job closed by the next job's tag and an orphan packet, irq enabled
  PhasePlan third;
  third.jobs = jobs;
  third.skipped = 4;
  third.header_fault = 5;
  third.orphan_before = 6;
  third.missing_last = 7;
  third.full_scale = 1;
  write_phase(dir + "/phase3", build, &model, &rng, third,
              nks_dmrs::kErrHeader | nks_dmrs::kErrFraming | nks_dmrs::kErrOrphan);

  {
    ApbList apb(&registers, dir + "/apb3.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegJobCount);
    apb.read(kRegBlockCount);
    apb.read(kRegSatCount);
    apb.write(kRegIrqMask, 0x4, 0x1);
    apb.write(kRegErr, 0x4, 0x1);
    apb.read(kRegErr);
    apb.write(kRegErr, 0xF, 0xF);
    apb.read(kRegErr);
    apb.read(kRegId);
  }
  return 0;
}
