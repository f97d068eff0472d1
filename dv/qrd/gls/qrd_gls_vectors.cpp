#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <string>

#include "nks_qrd_model.h"
#include "stimulus.h"

namespace {

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegErr = 0x010;
constexpr uint32_t kRegIrqMask = 0x014;
constexpr uint32_t kRegLlrFrac = 0x018;
constexpr uint32_t kRegRankCount = 0x020;
constexpr uint32_t kRegZsatCount = 0x024;
constexpr uint32_t kRegClampCount = 0x028;

constexpr uint32_t kIdValue = 0x4E510102;
constexpr uint32_t kStatusIdle = 0x0010400C;
constexpr int kMaxVectors = 24;

enum class Fault { kNone, kLayers, kZeroForcing };

std::FILE* open_or_die(const std::string& path) {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) {
    std::fprintf(stderr, "error: cannot write %s\n", path.c_str());
    std::exit(2);
  }
  return file;
}

uint32_t byte_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

// register copies beside the model, which holds ERR, LLR_FRAC and the counters
class Registers {
 public:
  explicit Registers(nks_qrd::Model* model) : model_(model) {}

  void reset() {
    irq_mask_ = 0;
    enable_ = true;
  }

  bool irq() const { return (model_->err() & irq_mask_) != 0; }

  uint32_t read(uint32_t addr, bool* slverr) const {
    *slverr = false;
    const nks_qrd::Build& build = model_->build();
    switch (addr & 0xFFC) {
      case kRegId:
        return kIdValue;
      case kRegBuild:
        return static_cast<uint32_t>(build.layers) | static_cast<uint32_t>(build.antennas) << 4 |
               static_cast<uint32_t>(nks_qrd::kSlots) << 8 | 64u << 12 | 16u << 20;
      case kRegCtrl:
        return enable_ ? 1u : 0u;
      case kRegStatus:
        return kStatusIdle;
      case kRegErr:
        return model_->err();
      case kRegIrqMask:
        return irq_mask_;
      case kRegLlrFrac:
        return model_->llr_frac();
      case kRegRankCount:
        return model_->rank_count();
      case kRegZsatCount:
        return model_->zsat_count();
      case kRegClampCount:
        return model_->clamp_count();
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
        model_->clear_err(value & 0xF);
        return false;
      case kRegIrqMask:
        if (strb & 1) irq_mask_ = value & 0xF;
        return false;
      case kRegLlrFrac:
        if (strb & 1) model_->set_llr_frac(value & 0xF);
        return false;
      default:
        return true;
    }
  }

 private:
  nks_qrd::Model* model_;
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

void make_faulty(nks_qrd::ContextInput* input, Fault fault) {
  if (fault == Fault::kLayers) {
    // three layers, one more than the small build holds
    input->layers = 3;
    input->mods[2] = 2;
  } else if (fault == Fault::kZeroForcing) {
    input->layers = 2;
    input->antennas = 1;
    input->mmse = false;
    input->mods[0] = 1;
    input->mods[1] = 3;
  }
}

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

struct PhaseCounts {
  size_t contexts = 0;
  size_t vectors = 0;
};

// Contexts go in ahead of their own vectors and every context ends with a TLAST vector, so a vector is
// always offered while its own context is the oldest open one, and binding cannot depend on timing.
PhaseCounts write_phase(const std::string& dir, const nks_qrd::Build& build, nks_qrd::Model* model,
                        std::mt19937_64* rng, int contexts, Fault fault, int faulty, int unmatched) {
  mkdir(dir.c_str(), 0755);
  nks_qrd_tb::ContextSpec spec = nks_qrd_tb::spec_for(build);

  std::vector<nks_qrd_tb::PacketItem> packets;
  std::vector<std::vector<nks_qrd_tb::VectorItem>> vectors;
  std::set<int> tags;
  for (int index = 0; index < contexts; ++index) {
    nks_qrd::ContextInput input = nks_qrd_tb::random_context(build, spec, rng);
    if (index == faulty) make_faulty(&input, fault);
    tags.insert(input.tag);
    packets.push_back(nks_qrd_tb::make_packet(build, input, rng));
    int count = draw(rng, index == unmatched ? 2 : 1, kMaxVectors);
    std::vector<nks_qrd_tb::VectorItem> list;
    for (int vector = 0; vector < count; ++vector) {
      nks_qrd_tb::VectorItem item = nks_qrd_tb::make_vector(build, input, nks_qrd_tb::VectorStyle::kMixed, rng);
      item.last = vector == count - 1;
      list.push_back(item);
    }
    vectors.push_back(list);
  }

  // the unmatched vector follows the first vector of its context, with a tag no context of the phase has
  if (unmatched >= 0) {
    int tag = draw(rng, 0, 255);
    while (tags.count(tag) != 0) tag = (tag + 1) % 256;
    nks_qrd_tb::VectorItem item = nks_qrd_tb::random_vector(static_cast<uint8_t>(tag), false, rng);
    vectors[unmatched].insert(vectors[unmatched].begin() + 1, item);
  }

  std::FILE* chan_file = open_or_die(dir + "/channel.txt");
  std::FILE* rx_file = open_or_die(dir + "/receive.txt");
  PhaseCounts counts;
  int unmatched_seen = 0;
  for (size_t index = 0; index < packets.size(); ++index) {
    const nks_qrd_tb::PacketItem& packet = packets[index];
    for (size_t beat = 0; beat < packet.beats.size(); ++beat) {
      std::fprintf(chan_file, "%d %016llx\n", packet.last[beat] ? 1 : 0,
                   static_cast<unsigned long long>(packet.beats[beat]));
      model->channel_beat(packet.beats[beat], packet.last[beat] != 0);
    }
    for (const nks_qrd_tb::VectorItem& item : vectors[index]) {
      std::fprintf(rx_file, "%d %02x %016llx%016llx%016llx%016llx\n", item.last ? 1 : 0, item.tag,
                   static_cast<unsigned long long>(item.data[3]), static_cast<unsigned long long>(item.data[2]),
                   static_cast<unsigned long long>(item.data[1]), static_cast<unsigned long long>(item.data[0]));
      nks_qrd::Binding binding = model->rx_beat(item.data, item.tag, item.last);
      if (binding.stale_closed) {
        std::fprintf(stderr, "error: a vector of %s closed a slot as stale\n", dir.c_str());
        std::exit(1);
      }
      unmatched_seen += binding.unmatched ? 1 : 0;
      ++counts.vectors;
    }
    ++counts.contexts;
  }
  std::fclose(chan_file);
  std::fclose(rx_file);

  if (unmatched_seen != (unmatched >= 0 ? 1 : 0)) {
    std::fprintf(stderr, "error: %d unmatched vectors in %s\n", unmatched_seen, dir.c_str());
    std::exit(1);
  }
  if (faulty >= 0 && !model->traces[model->traces.size() - packets.size() + faulty].header_fault) {
    std::fprintf(stderr, "error: the poisoned context of %s has no header fault\n", dir.c_str());
    std::exit(1);
  }

  // expected beats of the three outputs, in order
  const size_t context_beats = static_cast<size_t>(nks_qrd::context_beats(build));
  if (model->ctx.size() != counts.contexts * context_beats || model->ord.size() != counts.contexts ||
      model->vec.size() != counts.vectors) {
    std::fprintf(stderr, "error: the model gave %zu context beats, %zu order beats and %zu vectors for %zu contexts\n",
                 model->ctx.size(), model->ord.size(), model->vec.size(), counts.contexts);
    std::exit(1);
  }
  std::FILE* ctx_file = open_or_die(dir + "/expected_ctx.txt");
  for (const nks_qrd::CtxBeat& beat : model->ctx) {
    std::fprintf(ctx_file, "%d %016llx\n", beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
  }
  std::fclose(ctx_file);
  std::FILE* vec_file = open_or_die(dir + "/expected_vec.txt");
  for (const nks_qrd::VecBeat& beat : model->vec) {
    std::fprintf(vec_file, "%d %02x %016llx%016llx\n", beat.last ? 1 : 0, beat.tag,
                 static_cast<unsigned long long>(beat.data[1]), static_cast<unsigned long long>(beat.data[0]));
  }
  std::fclose(vec_file);
  std::FILE* ord_file = open_or_die(dir + "/expected_ord.txt");
  for (const nks_qrd::OrdBeat& beat : model->ord) std::fprintf(ord_file, "%04x\n", beat.data);
  std::fclose(ord_file);
  model->ctx.clear();
  model->vec.clear();
  model->ord.clear();

  std::printf("%s: %zu contexts, %zu vectors\n", dir.c_str(), counts.contexts, counts.vectors);
  return counts;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: %s DIR SEED CONTEXTS\n", argv[0]);
    return 2;
  }
  const std::string dir = argv[1];
  const uint64_t seed = std::strtoull(argv[2], nullptr, 0);
  const int contexts = std::atoi(argv[3]);
  if (contexts < 4) {
    std::fprintf(stderr, "error: at least 4 contexts a phase are needed for the faults\n");
    return 2;
  }

#ifdef NKS_BUILD_SMALL
  const nks_qrd::Build build = nks_qrd::build_small();
#else
  const nks_qrd::Build build = nks_qrd::build_large();
#endif

  std::mt19937_64 rng(seed);
  nks_qrd::Model model(build);
  Registers registers(&model);

  // reset values, unmapped and read-only accesses, with the streams idle
  {
    ApbList apb(&registers, dir + "/apb0.txt");
    for (uint32_t addr : {kRegId, kRegBuild, kRegCtrl, kRegStatus, kRegErr, kRegIrqMask, kRegLlrFrac, kRegRankCount,
                          kRegZsatCount, kRegClampCount}) {
      apb.read(addr);
    }
    apb.read(0x003);
    apb.read(0x01C);
    apb.read(0xFFC);
    apb.write(kRegId, 0xFFFFFFFF, 0xF);
    apb.write(kRegStatus, 0xFFFFFFFF, 0x0);
    apb.write(kRegRankCount, 0x1234, 0x3);
    apb.write(0x030, 0xFFFFFFFF, 0xF);
    apb.write(kRegLlrFrac, 0x9, 0x0);
    apb.read(kRegLlrFrac);
    apb.write(kRegLlrFrac, 0xFFFFFF05, 0xF);
    apb.read(kRegLlrFrac);
  }

  write_phase(dir + "/phase1", build, &model, &rng, contexts, Fault::kLayers, 1, 2);

  // fault bits, counters and the interrupt, once the block is idle
  {
    ApbList apb(&registers, dir + "/apb1.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegRankCount);
    apb.read(kRegZsatCount);
    apb.read(kRegClampCount);
    apb.write(kRegIrqMask, 0x0F, 0x1);
    apb.read(kRegIrqMask);
    apb.write(kRegErr, 0x1, 0xF);
    apb.read(kRegErr);
    apb.write(kRegErr, 0xFFFFFFFF, 0x1);
    apb.read(kRegErr);
    apb.write(kRegCtrl, 0x3, 0x1);
    apb.read(kRegCtrl);
    apb.read(kRegRankCount);
    apb.read(kRegZsatCount);
    apb.read(kRegClampCount);
    apb.write(kRegLlrFrac, 0x7, 0x1);
    apb.read(kRegLlrFrac);
  }

  // cut short by a reset, so only a prefix of each output is seen
  write_phase(dir + "/phase2", build, &model, &rng, contexts, Fault::kNone, -1, -1);
  model.reset();
  registers.reset();

  // read while the first context after the reset loads, before any fault or count of phase 3
  {
    ApbList apb(&registers, dir + "/apb2.txt");
    apb.read(kRegId);
    apb.read(kRegErr);
    apb.read(kRegIrqMask);
    apb.read(kRegLlrFrac);
    apb.read(kRegCtrl);
    apb.read(kRegRankCount);
    apb.read(kRegClampCount);
  }

  write_phase(dir + "/phase3", build, &model, &rng, contexts, Fault::kZeroForcing, 2, 3);

  {
    ApbList apb(&registers, dir + "/apb3.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegRankCount);
    apb.read(kRegZsatCount);
    apb.read(kRegClampCount);
    apb.write(kRegIrqMask, 0x8, 0x1);
    apb.write(kRegErr, 0xF, 0xF);
    apb.read(kRegErr);
    apb.read(kRegId);
  }
  return 0;
}
