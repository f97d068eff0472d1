#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>

namespace nks_chain {

namespace {

// a bound on any one run, far beyond the slowest list line; the watchdog catches a hang first
constexpr long kCycleCap = 2000000;

int draw(Bench* bench, int low, int high) { return std::uniform_int_distribution<int>(low, high)(bench->rng); }

bool chance(Bench* bench, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng) < probability;
}

void flow_from(Bench* bench, const Options& options) {
  Flow& flow = bench->flow;
  double valid = options.real("valid", 1.0);
  double ready = options.real("ready", 1.0);
  flow.chan_valid = options.real("chan_valid", valid);
  flow.rx_valid = options.real("rx_valid", valid);
  flow.llr_ready = options.real("llr_ready", ready);
  flow.ord_ready = options.real("ord_ready", ready);
  flow.burst = static_cast<int>(options.number("burst", 0));
  flow.order_consumer = false;
}

// alphas, interrupt masks and LLR fraction bits, written before any traffic
void configure(Bench* bench, const Options& options) {
  bench->apb_write(Block::kDetector, reg::kAlphaLo, static_cast<uint32_t>(bench->rng()));
  bench->apb_write(Block::kDetector, reg::kAlphaHi, static_cast<uint32_t>(bench->rng()));
  bench->apb_write(Block::kDetector, reg::kIrqMask, static_cast<uint32_t>(draw(bench, 0, 15)));
  bench->apb_write(Block::kEngine, reg::kIrqMask, static_cast<uint32_t>(draw(bench, 0, 15)));
  long fraction = options.number("llr_frac", draw(bench, 0, 6));
  bench->apb_write(Block::kEngine, reg::kLlrFrac, static_cast<uint32_t>(fraction));
  bench->apb_read(Block::kEngine, reg::kId);
  bench->apb_read(Block::kDetector, reg::kId);
}

void start(Bench* bench, const Options& options) {
  bench->reset(static_cast<int>(options.number("reset_cycles", 6)));
  configure(bench, options);
  flow_from(bench, options);
}

void report(const Bench& bench, const std::string& name) {
  std::printf("%s: %d vectors and %d LLR beats since the last reset, %ld error, %ld fallback, %ld saturated, "
              "%ld cycles\n",
              name.c_str(), bench.vectors_accepted(), bench.beats_received(), bench.error_beats,
              bench.fallback_beats, bench.saturated_beats, bench.cycle());
}

bool finish(Bench* bench, const std::string& name, long limit) {
  bool drained = bench->drain(limit);
  if (drained) bench->check_registers();
  report(*bench, name);
  return drained;
}

void figure(const std::string& name, double value) { std::printf("figure: %s %.3f\n", name.c_str(), value); }

// cycles a beat between marks that leave out the first and last contexts
double cycles_per_vector(const std::vector<long>& cycles, int margin, int* intervals) {
  int first = margin;
  int last = static_cast<int>(cycles.size()) - 1 - margin;
  *intervals = std::max(0, last - first);
  if (*intervals == 0) return 0.0;
  return static_cast<double>(cycles[last] - cycles[first]) / *intervals;
}

HeaderSpec spec_from(const Bench& bench, const Options& options) {
  HeaderSpec spec = spec_for(bench.engine_build, bench.detector_build);
  options.range("layers", &spec.layers_low, &spec.layers_high);
  options.range("antennas", &spec.antennas_low, &spec.antennas_high);
  options.range("k", &spec.k_low, &spec.k_high);
  spec.mmse = static_cast<int>(options.number("mmse", -1));
  spec.sort = static_cast<int>(options.number("sort", -1));
  return spec;
}

nks_qrd::ContextInput context_for(Bench* bench, const HeaderSpec& spec, int tag) {
  return random_context(bench->engine_build, spec, tag, &bench->rng);
}

Vector vector_for(Bench* bench, const nks_qrd::ContextInput& input, int packet, bool last) {
  Vector vector = make_vector(bench->engine_build, input, VectorStyle::kChannel, &bench->rng);
  vector.packet = packet;
  vector.last = last;
  return vector;
}

const Received* beat_of_item(const Bench& bench, int item) {
  for (const Received& beat : bench.received) {
    if (beat.item == item) return &beat;
  }
  return nullptr;
}

// contexts sent ahead with twelve vectors each and every outer ready high, the
// rate taken at the LLR port
void rate_run(Bench* bench, const Options& options, const std::string& name) {
  start(bench, options);
  HeaderSpec spec = spec_from(*bench, options);
  int contexts = static_cast<int>(options.number("contexts", 176));
  int per_context = static_cast<int>(options.number("vpc", 12));
  int tag = draw(bench, 0, 255);
  for (int count = 0; count < contexts; ++count) {
    bench->add_context(context_for(bench, spec, tag++), per_context, VectorStyle::kChannel);
  }
  if (!finish(bench, name, 40L * contexts * per_context + 5000)) return;

  int intervals = 0;
  double at_output = cycles_per_vector(bench->llr_cycles, 4 * per_context, &intervals);
  int input_intervals = 0;
  double at_input = cycles_per_vector(bench->rx_cycles, 4 * per_context, &input_intervals);
  std::printf("%s: %.4f cycles a vector at the LLR port over %d vectors, %.4f at the receive port\n", name.c_str(),
              at_output, intervals, at_input);
  figure(name, at_output);
  bench->check(intervals >= static_cast<int>(options.number("min_vectors", 2000)),
               name + ": measured over only " + std::to_string(intervals) + " vectors");
  bench->check(at_output < 4.0005, name + ": " + std::to_string(at_output) + " cycles a vector, above 4.000");
}

void rate_test(Bench* bench, const Options& options) { rate_run(bench, options, "chain_cycles_per_vector"); }

// The order consumer takes an order beat only once an LLR beat of its context, or
// of a later one, shows at the LLR port, which holds each beat for about the
// detector's latency.
void order_hold_test(Bench* bench, const Options& options) {
  start(bench, options);
  bench->flow.order_consumer = true;
  HeaderSpec spec = spec_from(*bench, options);
  int contexts = static_cast<int>(options.number("contexts", 176));
  int per_context = static_cast<int>(options.number("vpc", 12));
  int tag = draw(bench, 0, 255);
  for (int count = 0; count < contexts; ++count) {
    bench->add_context(context_for(bench, spec, tag++), per_context, VectorStyle::kChannel);
  }
  const std::string name = "chain_cycles_per_vector_order_hold";
  if (!finish(bench, name, 40L * contexts * per_context + 5000)) return;

  int intervals = 0;
  double at_output = cycles_per_vector(bench->llr_cycles, 4 * per_context, &intervals);
  std::printf("%s: %.4f cycles a vector at the LLR port over %d vectors, order beats held in %ld cycles, "
              "one for up to %ld\n",
              name.c_str(), at_output, intervals, bench->order_wait_cycles, bench->order_wait_max);
  // a hold longer than one context period makes order beats queue in the engine
  bench->check(bench->order_wait_max > 48, name + ": the consumer never held an order beat past 48 cycles");
  figure(name, at_output);
  bench->check(intervals >= static_cast<int>(options.number("min_vectors", 2000)),
               name + ": measured over only " + std::to_string(intervals) + " vectors");
  bench->check(at_output < 4.0005, name + ": " + std::to_string(at_output) + " cycles a vector, above 4.000");
}

// mixed headers, random valid and ready, and LLR_FRAC writes in traffic
void traffic_test(Bench* bench, const Options& options) {
  start(bench, options);
  HeaderSpec spec = spec_from(*bench, options);
  int contexts = static_cast<int>(options.number("contexts", 40));
  int low = 1;
  int high = 20;
  options.range("vpc", &low, &high);
  int tag = draw(bench, 0, 255);
  for (int count = 0; count < contexts; ++count) {
    bench->add_context(context_for(bench, spec, tag++), draw(bench, low, high), VectorStyle::kMixed);
  }

  // slow flows are left to the watchdog, which catches a hang
  int writes = static_cast<int>(options.number("frac_writes", 0));
  long limit = bench->cycle() + kCycleCap;
  while (!bench->settled() && !bench->broken() && bench->cycle() < limit) {
    bench->step();
    if (writes > 0 && chance(bench, 0.01) &&
        bench->apb_post_write(Block::kEngine, reg::kLlrFrac, static_cast<uint32_t>(draw(bench, 0, 15)))) {
      --writes;
    }
  }
  finish(bench, "traffic", kCycleCap);
}

// PR1: the first channel beat of context C (tag 7) and an unmatched vector with
// tag 7 transfer at one edge while the detector's vector input is backpressured.
// With +later=1 the context follows in a later cycle instead.
void same_cycle_test(Bench* bench, const Options& options) {
  start(bench, options);
  bool later = options.number("later", 0) != 0;
  Flow& flow = bench->flow;
  flow.chan_valid = 1.0;
  flow.rx_valid = 1.0;
  flow.ord_ready = 1.0;
  flow.llr_ready = 0.0;

  HeaderSpec spec = spec_from(*bench, options);
  nks_qrd::ContextInput first = context_for(bench, spec, 5);
  nks_qrd::ContextInput second = context_for(bench, spec, 7);
  int packet_a = bench->add_context(first, 0, VectorStyle::kChannel);

  // fill the detector through its held LLR port until the link stalls
  long guard = bench->cycle() + 20000;
  int fill = 0;
  while (bench->link_stall_run() < 16 && bench->cycle() < guard && !bench->broken()) {
    if (bench->vector_cursor() >= static_cast<int>(bench->vectors.size())) {
      bench->vectors.push_back(vector_for(bench, first, packet_a, false));
      ++fill;
    }
    bench->step();
  }
  bench->check(bench->link_stall_run() >= 16, "same_cycle: the link's vector port never stalled");
  while (bench->vector_cursor() < static_cast<int>(bench->vectors.size()) && bench->cycle() < guard) bench->step();
  std::printf("same_cycle: %d vectors of context A sent before the link stalled\n", fill);

  // the pair
  Packet packet = make_packet(bench->engine_build, second, &bench->rng);
  int handshake = bench->vectors_accepted();
  packet.paired = !later;
  if (later) packet.after_vectors = handshake + 1;
  int packet_c = static_cast<int>(bench->packets.size());
  bench->add_packet(packet);
  Vector stray = vector_for(bench, second, packet_a, true);
  stray.paired = !later;
  int stray_item = static_cast<int>(bench->vectors.size());
  bench->vectors.push_back(stray);

  size_t first_beats = bench->chan_first_cycles.size();
  bool stalled = false;
  bool taken = false;
  while ((!taken || bench->chan_first_cycles.size() == first_beats) && bench->cycle() < guard && !bench->broken()) {
    bench->step();
    if (!taken && bench->vectors_accepted() > handshake) {
      taken = true;
      stalled = bench->link_vector_stalled();
    }
  }
  bench->check(taken && bench->chan_first_cycles.size() > first_beats, "same_cycle: the pair never transferred");
  if (bench->broken() || !taken || bench->chan_first_cycles.size() == first_beats) return;
  bench->check(stalled, "same_cycle: the link's vector port was not stalled at the vector's handshake");
  long vector_edge = bench->rx_cycles[handshake];
  long context_edge = bench->chan_first_cycles.back();
  if (later) {
    bench->check(context_edge > vector_edge, "same_cycle: context C was not accepted after the vector");
  } else {
    bench->check(context_edge == vector_edge, "same_cycle: context C and the vector transferred at edges " +
                                                  std::to_string(context_edge) + " and " +
                                                  std::to_string(vector_edge));
  }

  // C must stay in the engine while the vector waits on the link, well past the context latency
  bench->run(400);
  bench->check(bench->link_ctx_first_cycles.size() == 1,
               "same_cycle: context C reached the detector ahead of the unmatched vector (engine)");

  // release, close A and send C's vectors
  flow_from(bench, options);
  bench->vectors.push_back(vector_for(bench, first, packet_a, true));
  for (int count = 0; count < 6; ++count) bench->vectors.push_back(vector_for(bench, second, packet_c, count == 5));
  if (!finish(bench, "same_cycle", kCycleCap)) return;

  const Received* beat = beat_of_item(*bench, stray_item);
  bench->check(beat && (beat->beat.user & nks::tuser::kError) && beat->unmatched,
               "same_cycle: the vector with tag 7 did not leave the detector as an error beat");
  bench->check(bench->engine.err() == nks_qrd::kErrUnmatched && bench->detector.err_bits() == nks_qrd::kErrUnmatched,
               "same_cycle: the models do not give the unmatched bit alone in both blocks");
  bench->check(bench->error_beats == 1, "same_cycle: " + std::to_string(bench->error_beats) + " error beats, not 1");
}

// both blocks reset in traffic, then traffic against freshly reset models
void reset_traffic_test(Bench* bench, const Options& options) {
  start(bench, options);
  HeaderSpec spec = spec_from(*bench, options);
  int contexts = static_cast<int>(options.number("contexts", 90));
  int low = 2;
  int high = 12;
  options.range("vpc", &low, &high);
  // tags repeat every sixteen contexts, so a context kept across reset would catch new vectors
  for (int count = 0; count < contexts; ++count) {
    bench->add_context(context_for(bench, spec, count & 15), draw(bench, low, high), VectorStyle::kMixed);
  }

  int resets = static_cast<int>(options.number("resets", 4));
  for (int count = 0; count < resets && !bench->broken(); ++count) {
    bench->run(draw(bench, 150, 1200));
    if (bench->all_sent()) break;
    int discarded = bench->vectors_accepted() - bench->beats_received();
    bench->reset(draw(bench, 1, 6), true);
    std::printf("reset_traffic: reset %d at cycle %ld with %d LLR beats outstanding\n", count + 1, bench->cycle(),
                discarded);
    bench->apb_read(Block::kEngine, reg::kErr);
    bench->apb_read(Block::kDetector, reg::kErr);
    bench->apb_read(Block::kEngine, reg::kLlrFrac);
    bench->apb_read(Block::kDetector, reg::kAlphaLo);
  }
  finish(bench, "reset_traffic", kCycleCap);
}

// faulty contexts, stale and unmatched vectors, lost contexts
void faults_test(Bench* bench, const Options& options) {
  start(bench, options);
  HeaderSpec spec = spec_from(*bench, options);
  const nks_qrd::Build& build = bench->engine_build;
  int contexts = static_cast<int>(options.number("contexts", 48));
  int tag = draw(bench, 0, 127);

  for (int count = 0; count < contexts; ++count) {
    nks_qrd::ContextInput input = context_for(bench, spec, tag & 0x7F);
    ++tag;
    double pick = std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng);
    if (pick < 0.14) {
      // faults that the engine finds
      switch (draw(bench, 0, 3)) {
        case 0:
          input.layers = chance(bench, 0.5) ? 0 : draw(bench, build.layers + 1, 7);
          break;
        case 1:
          input.antennas = chance(bench, 0.5) ? 0 : draw(bench, build.antennas + 1, 15);
          break;
        case 2:
          input.mods[draw(bench, 0, input.layers - 1)] = chance(bench, 0.4) ? 0 : draw(bench, 5, 7);
          break;
        default:
          input.mmse = false;
          input.layers = build.layers;
          input.antennas = draw(bench, 1, build.layers - 1);
          for (int layer = 0; layer < input.layers; ++layer) input.mods[layer] = draw(bench, 1, 4);
          break;
      }
    } else if (pick < 0.26) {
      // carried fields that only the detector checks
      switch (draw(bench, 0, 2)) {
        case 0:
          input.k = chance(bench, 0.5) ? 0 : draw(bench, bench->detector_build.k_max + 1, 31);
          break;
        case 1:
          input.prune = 3;
          break;
        default:
          input.clip = chance(bench, 0.5) ? 0 : draw(bench, 128, 255);
          break;
      }
    }

    Packet packet = make_packet(build, input, &bench->rng);
    bool missing = false;
    if (chance(bench, 0.10)) {
      int beats = draw(bench, 1, static_cast<int>(packet.beats.size()) - 1);
      packet.beats.resize(beats);
      packet.last.assign(beats, 0);
      packet.last.back() = 1;
    } else if (chance(bench, 0.08)) {
      packet.last.back() = 0;
      missing = true;
    }
    int index = static_cast<int>(bench->packets.size());
    bench->add_packet(packet);
    if (missing) bench->add_packet(junk_packet(draw(bench, 1, 4), &bench->rng));

    int vectors = draw(bench, 0, 5);
    for (int number = 0; number < vectors; ++number) {
      Vector vector = vector_for(bench, input, index, number == vectors - 1 && chance(bench, 0.8));
      double kind = std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng);
      if (kind < 0.10) {
        vector.tag = static_cast<uint8_t>(128 + draw(bench, 0, 127));
      } else if (kind < 0.18) {
        // the next context's tag, without TLAST, so that the closing context stays open for its own vectors
        vector.tag = static_cast<uint8_t>(tag & 0x7F);
        vector.last = false;
      }
      bench->vectors.push_back(vector);
    }
  }

  // a clean context closes the run
  nks_qrd::ContextInput closing = context_for(bench, spec, tag & 0x7F);
  bench->add_context(closing, 3, VectorStyle::kChannel);
  if (!finish(bench, "faults", kCycleCap)) return;

  std::printf("faults: ERR of the engine %s, of the detector %s\n", hex(bench->engine.err()).c_str(),
              hex(bench->detector.err_bits()).c_str());
  bench->check(bench->engine.err() == 0xF, "faults: the stimulus did not raise every ERR bit of the engine");
  bench->check(bench->detector.err_bits() == (nks_qrd::kErrHeader | nks_qrd::kErrStale | nks_qrd::kErrUnmatched),
               "faults: the stimulus did not raise the detector's header, stale and unmatched bits alone");
  bench->clear_errors();
  bench->check_registers();
}

// Protocol counterexample 3: eight open contexts with tag 0, a ninth with tag 1
// waiting, a vector with tag 1 and then one with tag 0 and TLAST.
void nine_open_test(Bench* bench, const Options& options) {
  start(bench, options);
  HeaderSpec spec = spec_from(*bench, options);
  std::vector<nks_qrd::ContextInput> inputs;
  for (int count = 0; count < 9; ++count) {
    inputs.push_back(context_for(bench, spec, count < 8 ? 0 : 1));
    bench->add_context(inputs.back(), 0, VectorStyle::kChannel);
  }
  int stray_item = static_cast<int>(bench->vectors.size());
  bench->vectors.push_back(vector_for(bench, inputs[8], 7, false));
  // each vector with tag 0 and TLAST closes the oldest open context
  for (int count = 0; count < 8; ++count) bench->vectors.push_back(vector_for(bench, inputs[count], 7, true));
  for (int count = 0; count < 4; ++count) bench->vectors.push_back(vector_for(bench, inputs[8], 8, count == 3));
  if (!finish(bench, "nine_open", kCycleCap)) return;

  bench->check(bench->chan_first_cycles.size() == 9 && bench->rx_cycles.size() >= 2 &&
                   bench->chan_first_cycles[8] > bench->rx_cycles[1],
               "nine_open: the ninth context was accepted before a vector closed one of the eight");
  const Received* beat = beat_of_item(*bench, stray_item);
  bench->check(beat && (beat->beat.user & nks::tuser::kError) && beat->unmatched,
               "nine_open: the vector with tag 1 did not leave the detector as an error beat");
  bench->check(bench->engine.err() == nks_qrd::kErrUnmatched && bench->detector.err_bits() == nks_qrd::kErrUnmatched,
               "nine_open: the models do not give the unmatched bit alone in both blocks");
  bench->check(bench->error_beats == 1, "nine_open: " + std::to_string(bench->error_beats) + " error beats, not 1");
}

// Hard decisions against the sent symbols at high SNR: Rayleigh channels, every
// layer of the build, QPSK and 16-QAM, MMSE with sorting, K at its maximum and
// pruning off. Channel layers are restored from the order beats.
void hard_test(Bench* bench, const Options& options) {
  start(bench, options);
  bench->score_hard = true;
  HeaderSpec spec = spec_from(*bench, options);
  spec.layers_low = bench->engine_build.layers;
  spec.layers_high = bench->engine_build.layers;
  spec.antennas_low = bench->engine_build.layers;
  options.range("antennas", &spec.antennas_low, &spec.antennas_high);
  spec.mods = {1, 2};
  spec.mmse = 1;
  spec.sort = static_cast<int>(options.number("sort", 1));
  spec.k_low = bench->detector_build.k_max;
  spec.k_high = bench->detector_build.k_max;
  spec.prunes = {0};
  spec.clip_low = 127;
  spec.clip_high = 127;
  spec.scale_low = std::log2(1500.0);
  spec.scale_high = spec.scale_low;
  spec.zero_noise = 0.0;
  spec.max_noise = 0.0;
  spec.random_noise = 0.0;
  double snr = options.real("snr", 40.0);
  spec.snr_low = snr;
  spec.snr_high = snr;

  int contexts = static_cast<int>(options.number("contexts", 50));
  int tag = draw(bench, 0, 255);
  for (int count = 0; count < contexts; ++count) {
    bench->add_context(context_for(bench, spec, tag++), 12, VectorStyle::kChannel);
  }
  if (!finish(bench, "hard", kCycleCap)) return;
  bench->score_hard_decisions();

  std::printf("hard: %ld bit errors in %ld bits over %ld vectors, %s build, Es/N0 %.1f dB per layer and antenna, "
              "%d to %d antennas, QPSK and 16-QAM, K %d, pruning off\n",
              bench->bit_errors, bench->bits_checked, bench->vectors_scored,
              bench->engine_build.layers == 4 ? "large" : "small", snr, spec.antennas_low, spec.antennas_high,
              spec.k_high);
  bench->check(bench->vectors_scored == static_cast<long>(contexts) * 12, "hard: not every vector was scored");
  bench->check(bench->bit_errors <= options.number("max_errors", 0),
               "hard: " + std::to_string(bench->bit_errors) + " bit errors");
}

}  // namespace

bool run_test(const std::string& name, Bench* bench, const Options& options) {
  static const std::map<std::string, std::function<void(Bench*, const Options&)>> tests = {
      {"rate", rate_test},
      {"order_hold", order_hold_test},
      {"traffic", traffic_test},
      {"same_cycle", same_cycle_test},
      {"reset_traffic", reset_traffic_test},
      {"faults", faults_test},
      {"nine_open", nine_open_test},
      {"hard", hard_test},
  };
  auto found = tests.find(name);
  if (found == tests.end()) return false;
  found->second(bench, options);
  return true;
}

}  // namespace nks_chain
