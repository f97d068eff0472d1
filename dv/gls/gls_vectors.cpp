#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "nks_model.h"
#include "stimulus.h"

namespace {

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegErr = 0x010;
constexpr uint32_t kRegIrqMask = 0x014;
constexpr uint32_t kRegAlphaLo = 0x020;
constexpr uint32_t kRegAlphaHi = 0x024;

enum class Fault { kNone, kClip, kDiagonal };

std::FILE* open_or_die(const std::string& path) {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) {
    std::fprintf(stderr, "error: cannot write %s\n", path.c_str());
    std::exit(2);
  }
  return file;
}

void write_beat(std::FILE* file, const nks::OutBeat& beat) {
  std::fprintf(file, "%016llx%016llx%016llx%016llx %012llx %d\n", static_cast<unsigned long long>(beat.data.w[3]),
               static_cast<unsigned long long>(beat.data.w[2]), static_cast<unsigned long long>(beat.data.w[1]),
               static_cast<unsigned long long>(beat.data.w[0]), static_cast<unsigned long long>(beat.user),
               beat.last ? 1 : 0);
}

// one line per access: op (0 read, 1 write), address, write data, strobes, read data, pslverr, irq after it
class ApbList {
 public:
  ApbList(nks::Model* model, const std::string& path) : model_(model), file_(open_or_die(path)) {}
  ~ApbList() { std::fclose(file_); }

  void read(uint32_t addr) {
    bool slverr = false;
    uint32_t data = model_->apb_read(addr, &slverr);
    std::fprintf(file_, "0 %03x %08x 0 %08x %d %d\n", addr, 0u, data, slverr ? 1 : 0, model_->irq() ? 1 : 0);
  }

  void write(uint32_t addr, uint32_t data, uint8_t strb) {
    bool slverr = false;
    model_->apb_write(addr, data, strb, &slverr);
    std::fprintf(file_, "1 %03x %08x %x %08x %d %d\n", addr, data, strb, 0u, slverr ? 1 : 0, model_->irq() ? 1 : 0);
  }

 private:
  nks::Model* model_;
  std::FILE* file_;
};

void poison(const nks::Build& build, nks_tb::ContextItem* context, Fault fault) {
  if (fault == Fault::kClip) context->fields.clip = 0;
  if (fault == Fault::kDiagonal) context->fields.r[0][0] = -5;
  context->beats = nks_tb::encode_fields(build, context->fields);
  if (!nks::header_fault(build, context->fields)) {
    std::fprintf(stderr, "error: the poisoned context has no header fault\n");
    std::exit(1);
  }
}

// A vector whose tag matches none of the contexts that can be open at its handshake, placed after
// the first vector of a context, binds to nothing whatever the timing, so it leaves as an unmatched
// error vector.
void add_unmatched(nks_tb::Scenario* scenario, int context, std::mt19937_64* rng) {
  uint8_t tag = 0;
  bool used = true;
  while (used) {
    tag = static_cast<uint8_t>((*rng)());
    used = false;
    for (int index = std::max(0, context - nks::kSlots); index <= context + nks::kSlots; ++index) {
      if (index < static_cast<int>(scenario->contexts.size())) {
        used = used || scenario->contexts[index].fields.tag == tag;
      }
    }
  }
  nks_tb::VectorItem vector = {};
  vector.tag = tag;
  vector.last = false;
  vector.context = context;
  for (int row = 0; row < 8; ++row) vector.z[row] = static_cast<int16_t>((*rng)());
  int position = scenario->first_vector(context);
  scenario->vectors.insert(scenario->vectors.begin() + position + 1, vector);
}

int write_phase(const std::string& dir, const nks::Build& build, nks::Model* model, std::mt19937_64* rng,
                int contexts, Fault fault, int poisoned, int unmatched) {
  mkdir(dir.c_str(), 0755);
  nks_tb::Scenario scenario;
  nks_tb::RandomSpec spec;
  spec.layers_max = build.layers;
  spec.k = {1, 2, 3, build.k_max};
  spec.prune = {0, 1, 2};
  spec.random_vector_count = true;
  nks_tb::add_random_contexts(&scenario, build, spec, rng, contexts);
  if (fault != Fault::kNone) poison(build, &scenario.contexts[poisoned], fault);
  if (unmatched >= 0) add_unmatched(&scenario, unmatched, rng);

  std::FILE* context_file = open_or_die(dir + "/contexts.txt");
  std::FILE* vector_file = open_or_die(dir + "/vectors.txt");
  std::FILE* expect_file = open_or_die(dir + "/expected.txt");

  // each context goes in ahead of its own vectors, so binding cannot depend on timing
  int beats_out = 0;
  nks::OutBeat beat;
  for (size_t index = 0; index < scenario.contexts.size(); ++index) {
    const nks_tb::ContextItem& context = scenario.contexts[index];
    for (size_t position = 0; position < context.beats.size(); ++position) {
      bool last = position + 1 == context.beats.size();
      std::fprintf(context_file, "%d %016llx\n", last ? 1 : 0,
                   static_cast<unsigned long long>(context.beats[position]));
      model->context_beat(context.beats[position], last);
    }
    for (const nks_tb::VectorItem& vector : scenario.vectors) {
      if (vector.context != static_cast<int>(index)) continue;
      uint64_t tdata[2];
      nks::encode_vector(vector.z, tdata);
      std::fprintf(vector_file, "%d %02x %016llx%016llx\n", vector.last ? 1 : 0, vector.tag,
                   static_cast<unsigned long long>(tdata[1]), static_cast<unsigned long long>(tdata[0]));
      model->vector_beat(vector.z, vector.tag, vector.last);
      while (model->pop(&beat)) {
        write_beat(expect_file, beat);
        ++beats_out;
      }
    }
  }
  while (model->pop(&beat)) {
    write_beat(expect_file, beat);
    ++beats_out;
  }

  std::fclose(context_file);
  std::fclose(vector_file);
  std::fclose(expect_file);
  if (beats_out != static_cast<int>(scenario.vectors.size()) || !model->violations().empty()) {
    std::fprintf(stderr, "error: the model gave %d beats for %zu vectors and %zu violations\n", beats_out,
                 scenario.vectors.size(), model->violations().size());
    std::exit(1);
  }
  std::printf("%s: %zu contexts, %zu vectors\n", dir.c_str(), scenario.contexts.size(), scenario.vectors.size());
  return beats_out;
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
  const nks::Build build = nks::Build::small();
#else
  const nks::Build build = nks::Build::large();
#endif

  std::mt19937_64 rng(seed);
  nks::Model model(build);

  // reset values, unmapped and read-only accesses, with the streams idle
  {
    ApbList apb(&model, dir + "/apb0.txt");
    for (uint32_t addr : {kRegId, kRegBuild, kRegCtrl, kRegStatus, kRegErr, kRegIrqMask, kRegAlphaLo, kRegAlphaHi}) {
      apb.read(addr);
    }
    apb.read(0x003);
    apb.read(0x018);
    apb.read(0xFFC);
    apb.write(kRegId, 0xFFFFFFFF, 0xF);
    apb.write(kRegStatus, 0xFFFFFFFF, 0x0);
    apb.write(kRegBuild, 0x12345678, 0x3);
    apb.write(0x030, 0xFFFFFFFF, 0xF);
    apb.read(kRegId);
    apb.read(kRegBuild);
  }

  write_phase(dir + "/phase1", build, &model, &rng, contexts, Fault::kClip, 1, 2);

  // fault bits, interrupt and a changed alpha register, read once the block is idle
  {
    ApbList apb(&model, dir + "/apb1.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegId);
    apb.write(kRegIrqMask, 0x0F, 0x1);
    apb.read(kRegIrqMask);
    apb.write(kRegErr, 0x1, 0xF);
    apb.read(kRegErr);
    apb.write(kRegAlphaLo, static_cast<uint32_t>(rng()), 0x5);
    apb.read(kRegAlphaLo);
    apb.write(kRegCtrl, 0x1, 0x1);
  }

  // cut short by a reset, so only a prefix of its beats is seen
  write_phase(dir + "/phase2", build, &model, &rng, contexts, Fault::kNone, -1, -1);
  model.reset();

  // read while the first context after the reset loads, before any fault of phase 3
  {
    ApbList apb(&model, dir + "/apb2.txt");
    apb.read(kRegId);
    apb.read(kRegErr);
    apb.read(kRegIrqMask);
    apb.read(kRegAlphaLo);
    apb.read(kRegCtrl);
  }

  write_phase(dir + "/phase3", build, &model, &rng, contexts, Fault::kDiagonal, 2, 3);

  {
    ApbList apb(&model, dir + "/apb3.txt");
    apb.read(kRegErr);
    apb.read(kRegStatus);
    apb.read(kRegId);
    apb.write(kRegErr, 0xF, 0xF);
    apb.read(kRegErr);
  }
  return 0;
}
