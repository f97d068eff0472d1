#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "nks_qrd_model.h"
#include "stimulus.h"

namespace {

constexpr int kMaxVectors = 4;

std::FILE* open_or_die(const std::string& path) {
  std::FILE* file = std::fopen(path.c_str(), "w");
  if (file == nullptr) {
    std::fprintf(stderr, "error: cannot write %s\n", path.c_str());
    std::exit(2);
  }
  return file;
}

}  // namespace

// Every line starts with its phase, the traffic sent after one reset. Each context is sent ahead of its own
// vectors and closed by a vector with TLAST, so binding does not depend on timing.
int main(int argc, char** argv) {
  if (argc != 5) {
    std::fprintf(stderr, "usage: %s DIR SEED PHASES CONTEXTS\n", argv[0]);
    return 2;
  }
  const std::string dir = argv[1];
  const uint64_t seed = std::strtoull(argv[2], nullptr, 0);
  const int phases = std::atoi(argv[3]);
  const int contexts = std::atoi(argv[4]);
  if (phases < 1 || contexts < 2) {
    std::fprintf(stderr, "error: at least one phase and two contexts a phase are needed\n");
    return 2;
  }

#ifdef NKS_BUILD_SMALL
  const nks_qrd::Build build = nks_qrd::build_small();
#else
  const nks_qrd::Build build = nks_qrd::build_large();
#endif

  std::mt19937_64 rng(seed);
  nks_qrd::Model model(build);
  const nks_qrd_tb::ContextSpec spec = nks_qrd_tb::spec_for(build);
  std::FILE* chan_file = open_or_die(dir + "/channel.txt");
  std::FILE* rx_file = open_or_die(dir + "/receive.txt");
  std::FILE* ctx_file = open_or_die(dir + "/expected_ctx.txt");
  std::FILE* vec_file = open_or_die(dir + "/expected_vec.txt");
  std::FILE* ord_file = open_or_die(dir + "/expected_ord.txt");

  for (int phase = 1; phase <= phases; ++phase) {
    model.reset();
    size_t vectors = 0;
    for (int index = 0; index < contexts; ++index) {
      nks_qrd::ContextInput input = nks_qrd_tb::random_context(build, spec, &rng);
      nks_qrd_tb::PacketItem packet = nks_qrd_tb::make_packet(build, input, &rng);
      for (size_t beat = 0; beat < packet.beats.size(); ++beat) {
        std::fprintf(chan_file, "%d %d %016llx\n", phase, packet.last[beat] ? 1 : 0,
                     static_cast<unsigned long long>(packet.beats[beat]));
        model.channel_beat(packet.beats[beat], packet.last[beat] != 0);
      }

      int count = std::uniform_int_distribution<int>(1, kMaxVectors)(rng);
      for (int vector = 0; vector < count; ++vector) {
        nks_qrd_tb::VectorItem item =
            nks_qrd_tb::make_vector(build, input, nks_qrd_tb::VectorStyle::kMixed, &rng);
        item.last = vector == count - 1;
        std::fprintf(rx_file, "%d %d %02x %016llx%016llx%016llx%016llx\n", phase, item.last ? 1 : 0, item.tag,
                     static_cast<unsigned long long>(item.data[3]), static_cast<unsigned long long>(item.data[2]),
                     static_cast<unsigned long long>(item.data[1]), static_cast<unsigned long long>(item.data[0]));
        nks_qrd::Binding binding = model.rx_beat(item.data, item.tag, item.last);
        if (binding.unmatched || binding.stale_closed) {
          std::fprintf(stderr, "error: vector %d of context %d in phase %d did not bind to its context\n", vector,
                       index, phase);
          return 1;
        }
        ++vectors;
      }
    }

    // expected beats of the three outputs, in order
    const size_t packet_beats = static_cast<size_t>(nks_qrd::context_beats(build));
    if (model.ctx.size() != packet_beats * contexts || model.ord.size() != static_cast<size_t>(contexts) ||
        model.vec.size() != vectors || model.err() != 0) {
      std::fprintf(stderr, "error: phase %d gave %zu context, %zu vector and %zu order beats, ERR %x\n", phase,
                   model.ctx.size(), model.vec.size(), model.ord.size(), model.err());
      return 1;
    }
    for (const nks_qrd::CtxBeat& beat : model.ctx) {
      std::fprintf(ctx_file, "%d %d %016llx\n", phase, beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
    }
    for (const nks_qrd::VecBeat& beat : model.vec) {
      std::fprintf(vec_file, "%d %d %02x %016llx%016llx\n", phase, beat.last ? 1 : 0, beat.tag,
                   static_cast<unsigned long long>(beat.data[1]), static_cast<unsigned long long>(beat.data[0]));
    }
    for (const nks_qrd::OrdBeat& beat : model.ord) std::fprintf(ord_file, "%d %04x\n", phase, beat.data);
    model.ctx.clear();
    model.vec.clear();
    model.ord.clear();
    std::printf("phase %d: %d contexts, %zu vectors\n", phase, contexts, vectors);
  }

  std::fclose(chan_file);
  std::fclose(rx_file);
  std::fclose(ctx_file);
  std::fclose(vec_file);
  std::fclose(ord_file);
  return 0;
}
