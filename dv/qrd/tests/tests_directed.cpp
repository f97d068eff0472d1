#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "common.h"
#include "tests.h"

namespace nks_qrd_tb {

namespace {

void clear_h(nks_qrd::ContextInput* in) {
  for (int antenna = 0; antenna < 8; ++antenna) {
    for (int layer = 0; layer < 4; ++layer) set_h(in, antenna, layer, 0, 0);
  }
}

// every used antenna row at least as many as the layers, as zero forcing needs
void square_up(Bench* bench, nks_qrd::ContextInput* in) {
  if (in->antennas < in->layers) in->antennas = draw(bench, in->layers, bench->build.antennas);
}

int random_code(Bench* bench, int scale) {
  int value = draw(bench, 1, scale);
  return (bench->rng() & 1) ? value : -value;
}

// channel shapes, each an edit of a random context
std::map<std::string, Edit> shapes(Bench* bench) {
  const nks_qrd::Build build = bench->build;
  std::map<std::string, Edit> table;
  table["identity"] = [bench](nks_qrd::ContextInput* in) {
    square_up(bench, in);
    clear_h(in);
    static const int kScales[] = {1, 5, 64, 1000, 32767};
    int scale = kScales[draw(bench, 0, 4)];
    for (int layer = 0; layer < in->layers; ++layer) set_h(in, layer, layer, scale, 0);
  };
  table["diagonal"] = [bench](nks_qrd::ContextInput* in) {
    square_up(bench, in);
    clear_h(in);
    int scale = 1 << draw(bench, 0, 15);
    for (int layer = 0; layer < in->layers; ++layer) {
      set_h(in, layer, layer, random_code(bench, std::min(scale, 32767)), random_code(bench, std::min(scale, 32767)));
    }
  };
  table["rank"] = [bench](nks_qrd::ContextInput* in) {
    // a column repeated or turned by a quarter, with no noise term to lift it
    square_up(bench, in);
    if (chance(bench, 0.5)) {
      in->mmse = false;
    } else {
      in->mmse = true;
      in->n0_code = 0;
    }
    if (in->layers < 2) return;
    int source = draw(bench, 0, in->layers - 1);
    int target = (source + draw(bench, 1, in->layers - 1)) % in->layers;
    bool turn = bench->rng() & 1;
    for (int antenna = 0; antenna < in->antennas; ++antenna) {
      int re = in->h[antenna][source][0];
      int im = in->h[antenna][source][1];
      if (turn) set_h(in, antenna, target, std::min(32767, -im), re);
      else set_h(in, antenna, target, re, im);
    }
  };
  table["zero_column"] = [bench](nks_qrd::ContextInput* in) {
    int layer = draw(bench, 0, in->layers - 1);
    for (int antenna = 0; antenna < 8; ++antenna) set_h(in, antenna, layer, 0, 0);
  };
  table["n0_zero"] = [](nks_qrd::ContextInput* in) {
    in->mmse = true;
    in->n0_code = 0;
  };
  table["n0_max"] = [](nks_qrd::ContextInput* in) { in->n0_code = 0xFFFFFFFFu; };
  table["ties"] = [bench](nks_qrd::ContextInput* in) {
    // columns that are sign flips or antenna permutations of column 0 have its norm exactly
    in->sort = true;
    for (int layer = 1; layer < in->layers; ++layer) {
      int shift = draw(bench, 0, in->antennas - 1);
      bool flip = bench->rng() & 1;
      for (int antenna = 0; antenna < in->antennas; ++antenna) {
        int from = (antenna + shift) % in->antennas;
        int re = in->h[from][0][0];
        int im = in->h[from][0][1];
        if (flip && re != -32768 && im != -32768) set_h(in, antenna, layer, -re, -im);
        else set_h(in, antenna, layer, re, im);
      }
    }
  };
  table["sort_off"] = [](nks_qrd::ContextInput* in) { in->sort = false; };
  table["fewer"] = [bench, build](nks_qrd::ContextInput* in) {
    in->layers = draw(bench, 1, std::max(1, build.layers - 1));
    in->antennas = draw(bench, 1, std::max(1, build.antennas - 1));
    if (!in->mmse) square_up(bench, in);
    for (int layer = in->layers; layer < 4; ++layer) in->mods[layer] = 0;
    for (int antenna = in->antennas; antenna < 8; ++antenna) {
      for (int layer = 0; layer < 4; ++layer) set_h(in, antenna, layer, 0, 0);
    }
    for (int layer = in->layers; layer < 4; ++layer) {
      for (int antenna = 0; antenna < 8; ++antenna) set_h(in, antenna, layer, 0, 0);
    }
  };
  table["mmse_wide"] = [bench, build](nks_qrd::ContextInput* in) {
    in->mmse = true;
    in->layers = build.layers;
    in->antennas = draw(bench, 1, build.layers - 1);
    for (int layer = 0; layer < build.layers; ++layer) {
      if (in->mods[layer] == 0) in->mods[layer] = draw(bench, 1, 4);
      for (int antenna = 0; antenna < in->antennas; ++antenna) {
        if (in->h[antenna][layer][0] == 0 && in->h[antenna][layer][1] == 0) {
          set_h(in, antenna, layer, random_code(bench, 20000), random_code(bench, 20000));
        }
      }
    }
    for (int antenna = in->antennas; antenna < 8; ++antenna) {
      for (int layer = 0; layer < 4; ++layer) set_h(in, antenna, layer, 0, 0);
    }
  };
  table["extreme"] = [bench](nks_qrd::ContextInput* in) {
    // 256-QAM on every layer gives the largest row bound, and so the largest exponent
    if (bench->rng() & 1) {
      for (int layer = 0; layer < in->layers; ++layer) in->mods[layer] = 4;
    }
    int kind = draw(bench, 0, 2);
    for (int antenna = 0; antenna < in->antennas; ++antenna) {
      for (int layer = 0; layer < in->layers; ++layer) {
        for (int part = 0; part < 2; ++part) {
          bool high = kind == 0 ? false : kind == 1 ? true : (bench->rng() & 1);
          in->h[antenna][layer][part] = high ? 32767 : -32768;
        }
      }
    }
  };
  table["clamp"] = [bench](nks_qrd::ContextInput* in) {
    if (bench->rng() & 1) {
      // shift above 63: zero forcing, N0 of 32 bits and a unit diagonal at QPSK give e = 0 and bs = 15
      in->mmse = false;
      square_up(bench, in);
      in->n0_code = 0x80000000u | static_cast<uint32_t>(bench->rng() & 0x7FFFFFFF);
      clear_h(in);
      for (int layer = 0; layer < in->layers; ++layer) {
        in->mods[layer] = 1;
        set_h(in, layer, layer, (bench->rng() & 1) ? 1 : -1, 0);
      }
    } else {
      // shift below 0: a full-scale channel and the smallest N0 codes
      in->n0_code = static_cast<uint32_t>(draw(bench, 1, 3));
      for (int antenna = 0; antenna < in->antennas; ++antenna) {
        for (int layer = 0; layer < in->layers; ++layer) {
          set_h(in, antenna, layer, (bench->rng() & 1) ? 32767 : -32768, (bench->rng() & 1) ? 32767 : -32768);
        }
      }
    }
  };
  table["mixed_mods"] = [bench, build](nks_qrd::ContextInput* in) {
    in->layers = build.layers;
    square_up(bench, in);
    int mods[4] = {1, 2, 3, 4};
    std::shuffle(mods, mods + 4, bench->rng);
    for (int layer = 0; layer < build.layers; ++layer) {
      in->mods[layer] = mods[layer];
      for (int antenna = 0; antenna < in->antennas; ++antenna) {
        if (in->h[antenna][layer][0] == 0 && in->h[antenna][layer][1] == 0) {
          set_h(in, antenna, layer, random_code(bench, 12000), random_code(bench, 12000));
        }
      }
    }
  };
  return table;
}

}  // namespace

// contexts of one channel shape with random vectors, and random contexts between them
void shape_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  std::map<std::string, Edit> table = shapes(bench);
  std::string name = options.text("shape", "");
  auto found = table.find(name);
  if (found == table.end()) {
    bench->check(false, "unknown shape '" + name + "'");
    return;
  }
  Plan plan(bench, spec_from(*bench, options));
  plan.style = parse_vector_style(options.text("style", name == "extreme" ? "full" : "mixed"));
  int count = static_cast<int>(options.number("contexts", 60));
  double mix = options.real("mix", 0.2);
  for (int index = 0; index < count; ++index) {
    if (chance(bench, mix)) {
      plan.context(draw(bench, 1, 12));
    } else {
      plan.context(draw(bench, 1, 12), found->second);
    }
  }
  check_encoding(bench);
  bench->reset(3);
  if (options.has("llr_frac")) bench->apb_write(reg::kLlrFrac, static_cast<uint32_t>(options.number("llr_frac", 2)));
  run_traffic(bench, background_from(options), 200000);
  finish(bench, true);
}

// every header fault, each with its vectors, between good contexts
void err_header_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  const nks_qrd::Build build = bench->build;
  std::vector<std::pair<std::string, Edit>> causes = {
      {"layers 0", [](nks_qrd::ContextInput* in) { in->layers = 0; }},
      {"layers above the build", [bench, build](nks_qrd::ContextInput* in) { in->layers = draw(bench, build.layers + 1, 7); }},
      {"antennas 0", [](nks_qrd::ContextInput* in) { in->antennas = 0; }},
      {"antennas above the build",
       [bench, build](nks_qrd::ContextInput* in) { in->antennas = draw(bench, build.antennas + 1, 15); }},
      {"modulation 0", [bench](nks_qrd::ContextInput* in) { in->mods[draw(bench, 0, in->layers - 1)] = 0; }},
      {"modulation 5 to 7", [bench](nks_qrd::ContextInput* in) { in->mods[draw(bench, 0, in->layers - 1)] = draw(bench, 5, 7); }},
      {"zero forcing with fewer antennas than layers",
       [bench, build](nks_qrd::ContextInput* in) {
         in->mmse = false;
         in->layers = build.layers;
         for (int layer = 0; layer < build.layers; ++layer) in->mods[layer] = draw(bench, 1, 4);
         in->antennas = draw(bench, 1, build.layers - 1);
       }},
  };
  Plan plan(bench, spec_from(*bench, options));
  int rounds = static_cast<int>(options.number("rounds", 6));
  for (int round = 0; round < rounds; ++round) {
    for (const auto& cause : causes) {
      if (chance(bench, 0.5)) plan.context(draw(bench, 1, 6));
      int packet = plan.context(draw(bench, 1, 6), cause.second);
      bench->scenario.packets[packet].note = cause.first;
    }
  }
  plan.context(4);
  bench->reset(3);
  bench->apb_write(reg::kIrqMask, 0x1);
  run_traffic(bench, background_from(options), 200000);
  bench->check(bench->model.err() == 0x1, "the header faults set ERR " + hex32(bench->model.err()) +
                                              " in the model, expected 0x1");
  finish(bench, true);
}

// packets cut short by an early TLAST, and packets without TLAST followed by beats to discard
void err_framing_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, spec_from(*bench, options));
  Scenario& scenario = bench->scenario;
  int beats = nks_qrd::channel_beats(bench->build);
  int count = static_cast<int>(options.number("contexts", 90));
  for (int index = 0; index < count; ++index) {
    int kind = draw(bench, 0, 2);
    int packet = plan.context(draw(bench, 1, 6));
    PacketItem& item = scenario.packets[packet];
    if (kind == 1) {
      int length = draw(bench, 1, beats - 1);
      item.beats.resize(length);
      item.last.assign(length, 0);
      item.last.back() = 1;
      item.note = "TLAST early";
    } else if (kind == 2) {
      item.last.assign(item.beats.size(), 0);
      item.note = "TLAST missing";
      // the beats up to the next TLAST are discarded, so they carry no context of their own
      PacketItem filler;
      int length = draw(bench, 1, beats + 2);
      for (int beat = 0; beat < length; ++beat) filler.beats.push_back(bench->rng());
      filler.last.assign(length, 0);
      filler.last.back() = 1;
      filler.note = "discarded";
      scenario.packets.push_back(filler);
    }
  }
  plan.context(4);
  bench->reset(3);
  bench->apb_write(reg::kIrqMask, 0x2);
  run_traffic(bench, background_from(options), 200000);
  finish(bench, true);
}

// lost packets, lost TLASTs and stray vectors, so that slots close as stale and vectors leave unmatched
void bind_churn_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, spec_from(*bench, options));
  int count = static_cast<int>(options.number("contexts", 300));
  double lose_context = options.real("lose_context", 0.1);
  double lose_tlast = options.real("lose_tlast", 0.1);
  double stray = options.real("stray", 0.1);
  int low = 1;
  int high = 6;
  options.range("vpc", &low, &high);
  int last_sent = -1;
  for (int index = 0; index < count; ++index) {
    bool final = index == count - 1;
    if (!final && last_sent >= 0 && chance(bench, lose_context)) {
      plan.lost(last_sent, draw(bench, low, high));
      continue;
    }
    int packet = plan.context(draw(bench, low, high));
    if (!final && chance(bench, lose_tlast)) plan.drop_last(packet);
    if (!final && chance(bench, stray)) plan.stray(packet, draw(bench, 1, 2), bench->rng() & 1);
    last_sent = packet;
  }
  bench->reset(3);
  bench->apb_write(reg::kIrqMask, 0xC);
  run_traffic(bench, background_from(options), 300000);
  uint32_t wanted = (lose_tlast > 0 ? nks_qrd::kErrStale : 0) | (stray + lose_context > 0 ? nks_qrd::kErrUnmatched : 0);
  bench->check((bench->model.err() & wanted) == wanted, "the churn set ERR " + hex32(bench->model.err()) +
                                                            " in the model, expected the bits of " + hex32(wanted));
  finish(bench, true);
}

// An unmatched vector and the first beat of the context that its tag names
// transfer at one edge. The context must leave after the vector.
void same_cycle_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Flow ctx_flow = bench->traffic.ctx;
  Flow vec_flow = bench->traffic.vec;
  Plan plan(bench, spec_from(*bench, options));
  Scenario& scenario = bench->scenario;
  bench->reset(3);
  int rounds = static_cast<int>(options.number("rounds", 30));
  for (int round = 0; round < rounds && !bench->hung(); ++round) {
    // A is open with one vector bound, then the vector with C's tag meets C's first beat
    int open = plan.context(0);
    nks_qrd::ContextInput older = scenario.packets[open].input;
    VectorItem bound = make_vector(bench->build, older, plan.style, &bench->rng);
    bound.packet = open;
    scenario.vectors.push_back(bound);
    nks_qrd::ContextInput named = plan.input();
    int paired = static_cast<int>(scenario.vectors.size());
    VectorItem unmatched = make_vector(bench->build, named, plan.style, &bench->rng);
    unmatched.packet = open;
    unmatched.paired = true;
    unmatched.last = bench->rng() & 1;
    scenario.vectors.push_back(unmatched);
    int later = plan.context(named, draw(bench, 1, 4));
    scenario.packets[later].paired = true;

    // hold the context output, the vector output or both until the pair has gone
    int hold = round % 3;
    if (hold != 1) bench->traffic.ctx.probability = 0.0;
    if (hold != 0) bench->traffic.vec.probability = 0.0;
    long unmatched_before = bench->unmatched_vectors;
    for (int count = 0; count < 3000 && bench->next_vector() <= paired && !bench->hung(); ++count) bench->step();
    bench->check(bench->next_vector() > paired, "round " + std::to_string(round) +
                                                    ": the paired vector was not accepted");
    bench->run(draw(bench, 10, 120));
    bench->traffic.ctx = ctx_flow;
    bench->traffic.vec = vec_flow;
    bench->check(bench->unmatched_vectors == unmatched_before + 1,
                 "round " + std::to_string(round) + ": the paired vector was not unmatched in the model");

    // the next round holds an output again, so this round's beats must have left
    for (int count = 0; count < 3000 && bench->outputs_pending() && !bench->hung(); ++count) bench->step();
  }
  plan.context(3);
  run_traffic(bench, background_from(options), 100000);
  bench->check(bench->rule3_same_edge >= rounds, "order rule 3 checked at one edge " +
                                                     std::to_string(bench->rule3_same_edge) + " times in " +
                                                     std::to_string(rounds) + " rounds");
  finish(bench, true);
}

// every order beat held for a long time, so that the order buffer fills and holds admission
void order_hold_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  if (bench->traffic.ord_hold == 0) bench->traffic.ord_hold = 300;
  Plan plan(bench, spec_from(*bench, options));
  int count = static_cast<int>(options.number("contexts", 80));
  int low = 1;
  int high = 4;
  options.range("vpc", &low, &high);
  for (int index = 0; index < count; ++index) plan.context(draw(bench, low, high));
  bench->reset(3);
  run_traffic(bench, background_from(options), 300000);
  finish(bench, true);
}

// Nine packets and no TLAST vector: the ninth first beat waits for an open slot
// to close, and a vector with its tag leaves unmatched.
void nine_open_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, spec_from(*bench, options));
  Scenario& scenario = bench->scenario;
  std::vector<nks_qrd::ContextInput> inputs;
  for (int index = 0; index < 9; ++index) {
    int packet = plan.context(0);
    inputs.push_back(scenario.packets[packet].input);
  }
  VectorItem ninth = make_vector(bench->build, inputs[8], VectorStyle::kChannel, &bench->rng);
  ninth.packet = 7;
  scenario.vectors.push_back(ninth);
  bench->reset(3);

  int beats = nks_qrd::channel_beats(bench->build);
  auto left = [bench] { return bench->contexts.size() >= 8 && bench->contexts[7].last_out >= 0; };
  for (int count = 0; count < 5000 && !(bench->vectors_accepted() >= 1 && left()) && !bench->hung(); ++count) {
    bench->step();
  }
  bench->run(300);
  bench->check(bench->vectors_accepted() == 1 && !bench->vectors.empty() && bench->vectors[0].binding.unmatched,
               "the vector with the ninth tag was not accepted as unmatched");
  bench->check(bench->channel_beats_in == 8L * beats, "with eight slots open, " +
                                                          std::to_string(bench->channel_beats_in) +
                                                          " channel beats accepted, expected " +
                                                          std::to_string(8 * beats));
  bench->check(bench->contexts.size() == 8 && bench->contexts[7].last_out >= 0,
               "the eight open contexts did not all leave");
  bool slverr = false;
  uint32_t status = bench->apb_read(reg::kStatus, &slverr, false);
  uint32_t expected = 4u | 64u << 8 | 16u << 16 | kStatusBusy;
  bench->check(status == expected, "STATUS reads " + hex32(status) + " with eight slots open and every output empty, "
                                   "expected " + hex32(expected));

  // one TLAST vector for each context, the first of them frees the ninth
  for (int index = 0; index < 9; ++index) {
    VectorItem vector = make_vector(bench->build, inputs[index], VectorStyle::kChannel, &bench->rng);
    vector.last = true;
    vector.packet = index == 8 ? 8 : 7;
    scenario.vectors.push_back(vector);
  }
  run_traffic(bench, background_from(options), 100000);
  finish(bench, true);
}

}  // namespace nks_qrd_tb
