#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "nks_model.h"
#include "stimulus.h"

namespace {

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

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: %s DIR SEED CONTEXTS\n", argv[0]);
    return 2;
  }
  const std::string dir = argv[1];
  const uint64_t seed = std::strtoull(argv[2], nullptr, 0);
  const int contexts = std::atoi(argv[3]);

#ifdef NKS_BUILD_SMALL
  const nks::Build build = nks::Build::small();
#else
  const nks::Build build = nks::Build::large();
#endif

  std::mt19937_64 rng(seed);
  nks_tb::Scenario scenario;
  nks_tb::RandomSpec spec;
  spec.layers_max = build.layers;
  spec.k = {1, 2, 3, build.k_max};
  spec.prune = {0, 1, 2};
  nks_tb::add_random_contexts(&scenario, build, spec, &rng, contexts);

  nks::Model model(build);
  std::FILE* context_file = open_or_die(dir + "/contexts.txt");
  std::FILE* vector_file = open_or_die(dir + "/vectors.txt");
  std::FILE* expect_file = open_or_die(dir + "/expected.txt");
  std::FILE* register_file = open_or_die(dir + "/registers.txt");

  // reset values of the registers read after reset
  for (uint32_t addr : {0x000u, 0x004u, 0x008u, 0x00Cu, 0x010u, 0x014u, 0x020u, 0x024u}) {
    bool slverr = false;
    uint32_t data = model.apb_read(addr, &slverr);
    std::fprintf(register_file, "%03x %08x %d\n", addr, data, slverr ? 1 : 0);
  }

  // each context goes in ahead of its own vectors, so binding cannot depend on timing
  int beats_out = 0;
  for (size_t index = 0; index < scenario.contexts.size(); ++index) {
    const nks_tb::ContextItem& context = scenario.contexts[index];
    for (size_t beat = 0; beat < context.beats.size(); ++beat) {
      bool last = context.last.empty() ? beat + 1 == context.beats.size() : context.last[beat];
      std::fprintf(context_file, "%d %016llx\n", last ? 1 : 0, static_cast<unsigned long long>(context.beats[beat]));
      model.context_beat(context.beats[beat], last);
    }
    for (const nks_tb::VectorItem& vector : scenario.vectors) {
      if (vector.context != static_cast<int>(index)) continue;
      uint64_t tdata[2];
      nks::encode_vector(vector.z, tdata);
      std::fprintf(vector_file, "%d %02x %016llx%016llx\n", vector.last ? 1 : 0, vector.tag,
                   static_cast<unsigned long long>(tdata[1]), static_cast<unsigned long long>(tdata[0]));
      model.vector_beat(vector.z, vector.tag, vector.last);
      nks::OutBeat beat;
      while (model.pop(&beat)) {
        write_beat(expect_file, beat);
        ++beats_out;
      }
    }
  }
  nks::OutBeat beat;
  while (model.pop(&beat)) {
    write_beat(expect_file, beat);
    ++beats_out;
  }

  std::fclose(context_file);
  std::fclose(vector_file);
  std::fclose(expect_file);
  std::fclose(register_file);
  if (beats_out != static_cast<int>(scenario.vectors.size())) {
    std::fprintf(stderr, "error: the model gave %d beats for %zu vectors\n", beats_out, scenario.vectors.size());
    return 1;
  }
  std::printf("%zu contexts, %zu vectors\n", scenario.contexts.size(), scenario.vectors.size());
  return 0;
}
