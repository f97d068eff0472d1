#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "common.h"

namespace nks_qrd_tb {

namespace {

struct Register {
  uint32_t addr;
  const char* name;
  bool writable;
  uint32_t reset;
};

std::vector<Register> register_table(const Bench& bench) {
  uint32_t build_value = static_cast<uint32_t>(bench.build.layers) | static_cast<uint32_t>(bench.build.antennas) << 4 |
                         12u << 8 | 64u << 12 | 16u << 20;
  return {
      {reg::kId, "ID", false, kIdValue},
      {reg::kBuild, "BUILD", false, build_value},
      {reg::kCtrl, "CTRL", true, 0x1},
      {reg::kStatus, "STATUS", false, kStatusIdle},
      {reg::kErr, "ERR", true, 0x0},
      {reg::kIrqMask, "IRQ_MASK", true, 0x0},
      {reg::kLlrFrac, "LLR_FRAC", true, 0x2},
      {reg::kRankCount, "RANK_COUNT", false, 0x0},
      {reg::kZsatCount, "ZSAT_COUNT", false, 0x0},
      {reg::kClampCount, "CLAMP_COUNT", false, 0x0},
  };
}

void check_reset_values(Bench* bench, const std::string& when) {
  for (const Register& entry : register_table(*bench)) {
    bool slverr = true;
    uint32_t value = bench->apb_read(entry.addr, &slverr, false);
    bench->check(value == entry.reset && !slverr, when + ": " + entry.name + " reads " + hex32(value) +
                                                      (slverr ? " with pslverr" : "") + ", reset value " +
                                                      hex32(entry.reset));
  }
}

void random_traffic(Bench* bench, const Options& options, int default_contexts) {
  Plan plan(bench, spec_from(*bench, options));
  plan.style = parse_vector_style(options.text("style", "mixed"));
  int low = 1;
  int high = 24;
  options.range("vpc", &low, &high);
  int count = static_cast<int>(options.number("contexts", default_contexts));

  // the last contexts get no vector and stay open, at most eight or the channel port holds
  int open_at_end = static_cast<int>(options.number("open_at_end", 0));
  bench->check(open_at_end >= 0 && open_at_end <= nks_qrd::kDetectorSlots && open_at_end <= count,
               "+open_at_end=" + std::to_string(open_at_end) + " is outside 0 to 8 or above +contexts");
  for (int index = 0; index < count; ++index) plan.context(index < count - open_at_end ? draw(bench, low, high) : 0);
  check_encoding(bench);
}

// tests

void traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  random_traffic(bench, options, 150);
  bench->reset(draw(bench, 1, 4));
  uint32_t mask = static_cast<uint32_t>(options.number("irq_mask", 0xF));
  bench->apb_write(reg::kIrqMask, mask);
  if (options.has("llr_frac")) bench->apb_write(reg::kLlrFrac, static_cast<uint32_t>(options.number("llr_frac", 2)));
  run_traffic(bench, background_from(options), options.number("limit", 200000));
  finish(bench, true);
}

// contexts sent ahead, twelve vectors each, every valid and ready high
void rate(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  bench->set_watchdog(2000);
  Plan plan(bench, spec_from(*bench, options));
  plan.style = VectorStyle::kChannel;
  int count = static_cast<int>(options.number("contexts", 180));
  int per_context = 12;
  for (int index = 0; index < count; ++index) plan.context(per_context);
  bench->reset(4);
  run_traffic(bench, Background(), 100000);
  finish(bench, true);

  const std::vector<long>& vectors = bench->vector_out_cycles;
  const std::vector<long>& contexts = bench->context_out_cycles;
  size_t skip_contexts = 10;
  size_t skip_vectors = skip_contexts * per_context;
  bench->check(vectors.size() >= 2000 + skip_vectors,
               "only " + std::to_string(vectors.size() - std::min(vectors.size(), skip_vectors)) + " vectors measured");
  if (vectors.size() <= skip_vectors + 1 || contexts.size() <= skip_contexts + 1) return;
  double per_vector = static_cast<double>(vectors.back() - vectors[skip_vectors]) / (vectors.size() - 1 - skip_vectors);
  double per_packet =
      static_cast<double>(contexts.back() - contexts[skip_contexts]) / (contexts.size() - 1 - skip_contexts);
  char text[32];
  std::snprintf(text, sizeof text, "%.3f", per_vector);
  figure(*bench, "cycles_per_vector", text);
  std::snprintf(text, sizeof text, "%.3f", per_packet);
  figure(*bench, "cycles_per_context", text);
  bench->check(per_vector <= 4.0, "one vector every " + std::to_string(per_vector) + " cycles, required 4");
  bench->check(per_packet <= 48.0, "one context every " + std::to_string(per_packet) + " cycles, required 48");
}

// one context at a time with every output idle, then its vectors one at a time
void latency(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  Plan plan(bench, spec_from(*bench, options));
  int count = static_cast<int>(options.number("contexts", 24));
  int per_context = static_cast<int>(options.number("vpc", 4));
  double faults = options.real("faults", 0.0);
  for (int index = 0; index < count; ++index) {
    if (chance(bench, faults)) {
      int packet = plan.context(per_context, [](nks_qrd::ContextInput* in) { in->layers = 0; });
      bench->scenario.packets[packet].note = "header fault";
    } else {
      plan.context(per_context);
    }
  }
  bench->traffic.packet_limit = 0;
  bench->traffic.vector_limit = 0;
  bench->reset(4);
  bench->run(10);

  auto wait_for = [bench](const std::function<bool()>& ready, const std::string& what) {
    for (int count = 0; count < 2000; ++count) {
      if (ready()) return true;
      bench->step();
    }
    bench->check(false, what + " did not happen within 2,000 cycles");
    return false;
  };
  for (int index = 0; index < count; ++index) {
    bench->traffic.packet_limit = index + 1;
    size_t packet = static_cast<size_t>(index);
    if (!wait_for([bench, packet] {
          return bench->contexts.size() > packet && bench->contexts[packet].last_out >= 0 &&
                 bench->contexts[packet].ord_out >= 0;
        }, "context " + std::to_string(index) + " leaving")) {
      return;
    }
    bench->run(20);
    for (int vector = 0; vector < per_context; ++vector) {
      size_t item = static_cast<size_t>(index * per_context + vector);
      bench->traffic.vector_limit = static_cast<int>(item) + 1;
      if (!wait_for([bench, item] { return bench->vectors.size() > item && bench->vectors[item].out >= 0; },
                    "vector " + std::to_string(item) + " leaving")) {
        return;
      }
      bench->run(12);
    }
    bench->run(70);
  }
  finish(bench, true);
  check_latency(bench, true, true);
  if (!bench->context_latencies.empty()) {
    figure(*bench, "context_latency", std::to_string(bench->context_latencies.front()));
  }
  if (!bench->vector_latencies.empty()) {
    figure(*bench, "vector_latency", std::to_string(bench->vector_latencies.front()));
  }
  bench->check(bench->context_latencies.size() == static_cast<size_t>(count),
               std::to_string(bench->context_latencies.size()) + " of " + std::to_string(count) +
                   " contexts met the latency conditions");
  bench->check(bench->vector_latencies.size() == static_cast<size_t>(count * per_context),
               std::to_string(bench->vector_latencies.size()) + " of " + std::to_string(count * per_context) +
                   " vectors met the latency conditions");
}

void regs_reset(Bench* bench, const Options&) {
  ApbResult result = bench->reset_with_access(8, false, reg::kId, 0, true);
  bench->check(result.edge == bench->release_edge() + 1 && result.rdata == kIdValue && !result.slverr,
               "ID read spanning E0 completed at edge " + std::to_string(result.edge - bench->release_edge()) +
                   " after E0 with " + hex32(result.rdata));
  check_reset_values(bench, "after the first reset");

  bench->apb_write(reg::kCtrl, 0);
  bench->apb_write(reg::kIrqMask, 0xF);
  bench->apb_write(reg::kLlrFrac, 0xB);
  bench->run(5);
  result = bench->reset_with_access(3, false, reg::kLlrFrac, 0, false);
  bench->check(result.edge == bench->release_edge() + 1 && result.rdata == 0x2 && !result.slverr,
               "LLR_FRAC read set up at E0 completed at edge " + std::to_string(result.edge - bench->release_edge()) +
                   " after E0 with " + hex32(result.rdata));
  check_reset_values(bench, "after a second reset");

  // a write whose access phase spans E0 takes effect at the edge after E0
  bench->apb_write(reg::kCtrl, 0);
  result = bench->reset_with_access(1, true, reg::kIrqMask, 0x5, true);
  bench->check(result.edge == bench->release_edge() + 1 && !result.slverr,
               "IRQ_MASK write spanning E0 completed at edge " + std::to_string(result.edge - bench->release_edge()) +
                   " after E0");
  bool slverr = false;
  uint32_t mask = bench->apb_read(reg::kIrqMask, &slverr);
  bench->check(mask == 0x5, "IRQ_MASK reads " + hex32(mask) + " after a write spanning E0");
  uint32_t control = bench->apb_read(reg::kCtrl, &slverr);
  bench->check(control == 0x1, "CTRL reads " + hex32(control) + " after a one-cycle reset");
}

// a context, rank-deficient pivots, saturated vectors and a clamped shift
struct CounterStimulus {
  nks_qrd::ContextInput rank = {};
  nks_qrd::ContextInput clamp = {};
  nks_qrd::ContextInput saturate = {};
  VectorItem saturating;
  bool found = false;
};

// the inputs come from a plan of their own, so the tags are still to be given
CounterStimulus counter_stimulus(Bench* bench) {
  Plan scratch(bench, spec_for(bench->build));
  Plan* plan = &scratch;
  CounterStimulus stimulus;
  const nks_qrd::Build& build = bench->build;
  unsigned frac = bench->model.llr_frac();
  bool rank = false;
  bool clamp = false;
  bool saturate = false;
  for (int attempt = 0; attempt < 400 && !(rank && clamp && saturate); ++attempt) {
    if (!rank) {
      stimulus.rank = plan->input([&](nks_qrd::ContextInput* in) {
        in->mmse = false;
        in->antennas = std::max(in->antennas, in->layers);
        for (int antenna = 0; antenna < 8; ++antenna) set_h(in, antenna, 0, 0, 0);
      });
      rank = nks_qrd::compute_context(build, stimulus.rank, frac).deficient_count > 0;
    }
    if (!clamp) {
      bool low = attempt % 2 == 0;
      stimulus.clamp = plan->input([&](nks_qrd::ContextInput* in) {
        in->mmse = !low ? false : in->mmse;
        in->antennas = std::max(in->antennas, in->layers);
        in->n0_code = low ? 1u : 0xFFFFFFFFu;
        for (int antenna = 0; antenna < in->antennas; ++antenna) {
          for (int layer = 0; layer < in->layers; ++layer) {
            int value = low ? 32767 - draw(bench, 0, 3) : draw(bench, -2, 2);
            set_h(in, antenna, layer, value, low ? -value : 0);
          }
        }
      });
      clamp = nks_qrd::compute_context(build, stimulus.clamp, frac).clamped;
    }
    if (!saturate) {
      stimulus.saturate = plan->input([&](nks_qrd::ContextInput* in) {
        for (int antenna = 0; antenna < in->antennas; ++antenna) {
          for (int layer = 0; layer < in->layers; ++layer) set_h(in, antenna, layer, draw(bench, -3, 3), 0);
        }
        set_h(in, 0, 0, 1, 0);
      });
      nks_qrd::ContextTrace trace = nks_qrd::compute_context(build, stimulus.saturate, frac);
      stimulus.saturating = make_vector(build, stimulus.saturate, VectorStyle::kFullScale, &bench->rng);
      nks_qrd::compute_vector(build, trace, stimulus.saturating.data, static_cast<uint8_t>(stimulus.saturate.tag),
                              false, &saturate);
    }
  }
  bench->check(rank, "no rank-deficient context found for the counter test");
  bench->check(clamp, "no clamped context found for the counter test");
  bench->check(saturate, "no saturating vector found for the counter test");
  stimulus.found = rank && clamp && saturate;
  return stimulus;
}

void regs_access(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  bench->reset(4);
  std::vector<Register> table = register_table(*bench);

  // unmapped reads and writes
  std::vector<uint32_t> unmapped = {0x01C, 0x02C, 0x030, 0x034, 0x040, 0x100, 0x7FC, 0x800, 0xFFC};
  for (int count = 0; count < 8; ++count) unmapped.push_back(static_cast<uint32_t>(draw(bench, 0x2C, 0x3FF) * 4));
  for (uint32_t addr : unmapped) {
    bool slverr = false;
    uint32_t value = bench->apb_read(addr, &slverr, false);
    bench->check(value == 0 && slverr, "read of unmapped " + hex32(addr) + " gave " + hex32(value) +
                                           (slverr ? "" : " without pslverr"));
    bench->check(bench->apb_write(addr, static_cast<uint32_t>(bench->rng())), "write to unmapped " + hex32(addr) +
                                                                                  " without pslverr");
  }

  // read-only registers keep their values
  for (const Register& entry : table) {
    if (entry.writable) continue;
    bool slverr = bench->apb_write(entry.addr, ~entry.reset, 0xF);
    bench->check(slverr, std::string("write to read-only ") + entry.name + " without pslverr");
  }
  check_reset_values(bench, "after writes to read-only and unmapped registers");

  // byte strobes and reserved bits
  struct Field {
    uint32_t addr;
    const char* name;
    uint32_t mask;
  };
  for (const Field& field : {Field{reg::kIrqMask, "IRQ_MASK", 0xF}, Field{reg::kLlrFrac, "LLR_FRAC", 0xF}}) {
    for (int round = 0; round < 8; ++round) {
      uint32_t value = static_cast<uint32_t>(bench->rng());
      uint8_t strb = static_cast<uint8_t>(draw(bench, 0, 15));
      uint32_t before = 0;
      bool slverr = false;
      before = bench->apb_read(field.addr, &slverr);
      bench->apb_write(field.addr, value, strb);
      uint32_t after = bench->apb_read(field.addr, &slverr);
      uint32_t expected = (strb & 1) ? value & field.mask : before;
      bench->check(after == expected, std::string(field.name) + " reads " + hex32(after) + " after writing " +
                                          hex32(value) + " with pstrb " + std::to_string(strb) + ", expected " +
                                          hex32(expected));
    }
  }
  bench->apb_write(reg::kCtrl, 0x0, 0xE);
  bool slverr = false;
  bench->check(bench->apb_read(reg::kCtrl, &slverr) == 1, "CTRL changed by a write without pstrb bit 0");
  bench->apb_write(reg::kIrqMask, 0);
  bench->apb_write(reg::kLlrFrac, 2);

  // one fault of each kind and every counter event
  CounterStimulus counters = counter_stimulus(bench);
  Plan plan(bench, spec_for(bench->build));
  Scenario& scenario = bench->scenario;
  int header = plan.context(2, [](nks_qrd::ContextInput* in) { in->layers = 0; });
  scenario.packets[header].note = "header fault";
  int framing = plan.context(2);
  scenario.packets[framing].beats.resize(5);
  scenario.packets[framing].last.assign(5, 0);
  scenario.packets[framing].last[4] = 1;
  scenario.packets[framing].note = "framing fault";
  int old = plan.context(2);
  plan.drop_last(old);
  plan.context(3);
  plan.stray(old + 1, 1, false);
  if (counters.found) {
    counters.rank.tag = plan.next_tag();
    counters.clamp.tag = plan.next_tag();
    counters.saturate.tag = plan.next_tag();
    plan.context(counters.rank, 2);
    plan.context(counters.clamp, 2);
    int saturate = plan.context(counters.saturate, 3);
    VectorItem vector = counters.saturating;
    vector.tag = static_cast<uint8_t>(counters.saturate.tag);
    vector.packet = saturate;
    std::vector<VectorItem>& vectors = scenario.vectors;
    vectors.insert(vectors.begin() + scenario.first_vector(saturate), vector);
  }
  plan.context(2);
  run_traffic(bench, Background(), 40000);
  bench->run(40);
  nks_qrd::Model& model = bench->model;
  bench->check(model.err() == 0xF, "the faults set ERR " + hex32(model.err()) + " in the model, expected 0xf");
  bench->apb_read(reg::kErr);

  // irq per bit, and write-one-to-clear
  for (int bit = 0; bit < 4; ++bit) {
    bench->apb_write(reg::kIrqMask, 1u << bit);
    bench->run(2);
    bench->check(bench->irq(), "irq low with ERR bit " + std::to_string(bit) + " set and enabled");
    bench->apb_write(reg::kErr, 1u << bit, 0xE);
    bench->apb_read(reg::kErr);
    bench->apb_write(reg::kErr, (1u << bit) | 0xFFFFFFF0u, 0xF);
    bench->apb_read(reg::kErr);
    bench->run(2);
    bench->check(!bench->irq(), "irq high after ERR bit " + std::to_string(bit) + " was cleared");
  }
  bench->apb_write(reg::kIrqMask, 0);

  // counters and their clear
  for (uint32_t addr : {reg::kRankCount, reg::kZsatCount, reg::kClampCount}) {
    uint32_t value = bench->apb_read(addr, &slverr);
    if (counters.found) bench->check(value > 0, "counter " + hex32(addr) + " did not count");
  }
  bench->apb_write(reg::kCtrl, 0x3, 0xE);
  bench->check(bench->apb_read(reg::kRankCount, &slverr) == model.rank_count() && model.rank_count() > 0,
               "counters cleared by a write without pstrb bit 0");
  bench->apb_write(reg::kCtrl, 0x3, 0x1);
  for (uint32_t addr : {reg::kRankCount, reg::kZsatCount, reg::kClampCount}) {
    bench->check(bench->apb_read(addr, &slverr) == 0, "counter " + hex32(addr) + " not cleared");
  }
  bench->check(bench->apb_read(reg::kCtrl, &slverr) == 1, "CTRL bit 1 does not read 0, or enable changed");
  finish(bench, true);
}

// an APB access and stream beats offered from the first cycle after reset
void first_cycle(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  Plan plan(bench, spec_from(*bench, options));
  struct Round {
    bool write;
    uint32_t addr;
    uint32_t data;
    bool spanning;
  };
  const Round rounds[] = {{false, reg::kId, 0, true},
                          {true, reg::kLlrFrac, 0x7, false},
                          {true, reg::kIrqMask, 0xA, true},
                          {false, reg::kStatus, 0, false}};
  for (const Round& round : rounds) {
    int packet = plan.context(draw(bench, 2, 8));
    bench->scenario.vectors[bench->scenario.first_vector(packet)].packet = -1;
    plan.context(draw(bench, 1, 6));
    ApbResult result = bench->reset_with_access(draw(bench, 1, 4), round.write, round.addr, round.data, round.spanning);
    long e0 = bench->release_edge();
    bench->check(result.edge == e0 + 1, std::string(round.spanning ? "APB access spanning E0" : "APB access set up at E0") +
                                            " completed " + std::to_string(result.edge - e0) + " edges after E0");
    if (!round.write) {
      // nothing is accepted before the edge at which the read completes
      uint32_t expected = round.addr == reg::kId ? kIdValue : kStatusIdle;
      bench->check(result.rdata == expected && !result.slverr,
                   "read of " + hex32(round.addr) + " completing at E0 + 1 gave " + hex32(result.rdata));
    }
    for (int count = 0; count < 8 && bench->first_channel_edge < 0; ++count) bench->step();
    bench->check(bench->first_channel_edge == e0 + 1, "first channel beat accepted " +
                                                          std::to_string(bench->first_channel_edge - e0) +
                                                          " edges after E0, at E0 + 1 expected");
    run_traffic(bench, Background(), 20000);
    bench->check(bench->first_rx_edge > bench->first_channel_edge,
                 "vector offered from E0 accepted at edge " + std::to_string(bench->first_rx_edge - e0) +
                     " after E0, not after the first channel beat");
    if (round.write) {
      bool slverr = false;
      uint32_t value = bench->apb_read(round.addr, &slverr);
      bench->check(value == round.data, "register written at E0 + 1 reads " + hex32(value));
    }
  }
  finish(bench, true);
}

// traffic with resets in mid-traffic, some with an access around E0
void reset_traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  random_traffic(bench, options, 200);
  bench->reset(3);
  int resets = static_cast<int>(options.number("resets", 6));
  Background background = background_from(options);
  for (int index = 0; index < resets && !bench->hung(); ++index) {
    long at = bench->cycle() + draw(bench, 20, static_cast<int>(options.number("reset_gap", 1500)));
    while (bench->cycle() < at && !(bench->all_sent() && !bench->outputs_pending()) && !bench->hung()) bench->step();
    if (index % 3 == 2) {
      bool spanning = bench->rng() & 1;
      ApbResult result = bench->reset_with_access(draw(bench, 1, 4), false, reg::kErr, 0, spanning);
      bench->check(result.rdata == 0 && !result.slverr, "ERR reads " + hex32(result.rdata) + " after a reset");
    } else {
      bench->reset(draw(bench, 1, 5));
    }
    if (chance(bench, 0.5)) bench->apb_post_write(reg::kIrqMask, 0xF);
  }
  run_traffic(bench, background, options.number("limit", 200000));
  finish(bench, true);
}

// since the last reset every output has carried a beat, and a context and a
// vector are still inside the block
bool beats_in_flight(const Bench& bench) {
  bool context_left = false;
  bool order_left = false;
  bool context_inside = false;
  for (const ContextRecord& record : bench.contexts) {
    context_left = context_left || record.last_out >= 0;
    order_left = order_left || record.ord_out >= 0;
    context_inside = context_inside || record.last_out < 0 || record.ord_out < 0;
  }
  bool vector_left = false;
  bool vector_inside = false;
  for (const VectorRecord& record : bench.vectors) {
    vector_left = vector_left || record.out >= 0;
    vector_inside = vector_inside || record.out < 0;
  }
  return context_left && order_left && vector_left && context_inside && vector_inside;
}

// Reset held with the clock stopped, first from time zero and then in
// mid-traffic, alternately with beats in flight and after the outputs have
// drained. Every release is followed by an APB access set up at E0 and by
// traffic checked against the model.
void reset_stopped_clock(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, spec_from(*bench, options));
  int low = 1;
  int high = 12;
  options.range("vpc", &low, &high);
  int per_round = static_cast<int>(options.number("contexts", 12));
  int periods = static_cast<int>(options.number("stopped_periods", 3));
  int resets = static_cast<int>(options.number("resets", 4));
  long limit = options.number("limit", 40000);
  Background background = background_from(options);
  auto add_traffic = [&] {
    for (int index = 0; index < per_round; ++index) plan.context(draw(bench, low, high));
  };

  struct Access {
    bool write;
    uint32_t addr;
    uint32_t data;
  };
  const Access accesses[] = {{false, reg::kId, 0},      {true, reg::kLlrFrac, 0x9}, {false, reg::kErr, 0},
                             {false, reg::kStatus, 0},  {true, reg::kIrqMask, 0xF}, {false, reg::kLlrFrac, 0},
                             {false, reg::kCtrl, 0}};
  std::map<uint32_t, uint32_t> reset_values;
  for (const Register& entry : register_table(*bench)) reset_values[entry.addr] = entry.reset;

  auto release = [&](int round, const std::string& form) {
    const Access& access = accesses[round % (sizeof accesses / sizeof accesses[0])];
    ApbResult result = bench->reset_with_stopped_clock(periods, access.write, access.addr, access.data);
    long e0 = bench->release_edge();
    std::string what = form + ": " + (access.write ? "write to " : "read of ") + hex32(access.addr);
    bench->check(result.edge == e0 + 1 && !result.slverr, what + " set up at E0 completed " +
                                                               std::to_string(result.edge - e0) + " edges after E0" +
                                                               (result.slverr ? " with pslverr" : ""));
    if (access.write) {
      bool slverr = false;
      uint32_t value = bench->apb_read(access.addr, &slverr);
      bench->check(value == access.data, what + " at E0 + 1 reads back " + hex32(value));
    } else {
      bench->check(result.rdata == reset_values[access.addr],
                   what + " at E0 + 1 gave " + hex32(result.rdata) + ", reset value " +
                       hex32(reset_values[access.addr]));
    }
  };

  // power-up
  add_traffic();
  release(0, "power-up");

  for (int round = 1; round <= resets && !bench->hung(); ++round) {
    bool in_flight = round % 2 == 1;
    if (in_flight) {
      add_traffic();
      long at = bench->cycle() + draw(bench, 50, 800);
      long stop = bench->cycle() + limit;
      while (!(bench->cycle() >= at && beats_in_flight(*bench)) && !bench->hung() && bench->cycle() < stop &&
             !(bench->all_sent() && !bench->outputs_pending())) {
        bench->step();
      }
      bool found = beats_in_flight(*bench);
      bench->check(found, "round " + std::to_string(round) + ": no cycle with beats in flight before the traffic ended");
      if (!found) return;
    } else {
      if (!run_traffic(bench, background, limit)) return;
      bench->run(draw(bench, 0, 4));
      add_traffic();
    }
    std::printf("round %d: reset at edge %ld %s, %zu contexts and %zu vectors since the last reset\n", round,
                bench->cycle(), in_flight ? "with beats in flight" : "after the outputs drained",
                bench->contexts.size(), bench->vectors.size());
    release(round, in_flight ? "reset with beats in flight" : "reset after the outputs drained");
  }
  run_traffic(bench, background, limit);
  finish(bench, true);
}

// ZSAT_COUNT stops at 0xFFFF: one context whose vectors all saturate
void counter_saturation(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  Plan plan(bench, spec_for(bench->build));
  nks_qrd::ContextInput input = plan.input([](nks_qrd::ContextInput* in) {
    for (int antenna = 0; antenna < in->antennas; ++antenna) {
      for (int layer = 0; layer < in->layers; ++layer) set_h(in, antenna, layer, 0, 0);
    }
    set_h(in, 0, 0, 1, 0);
  });
  nks_qrd::ContextTrace trace = nks_qrd::compute_context(bench->build, input, bench->model.llr_frac());
  VectorItem saturating;
  bool saturated = false;
  for (int attempt = 0; attempt < 100 && !saturated; ++attempt) {
    saturating = make_vector(bench->build, input, VectorStyle::kFullScale, &bench->rng);
    nks_qrd::compute_vector(bench->build, trace, saturating.data, static_cast<uint8_t>(input.tag), false, &saturated);
  }
  bench->check(saturated, "no saturating vector found");
  if (!saturated) return;
  int packet = static_cast<int>(bench->scenario.packets.size());
  bench->scenario.packets.push_back(make_packet(bench->build, input, &bench->rng));
  long count = options.number("vectors", 0x10000 + 40);
  saturating.packet = packet;
  bench->scenario.vectors.assign(count, saturating);
  bench->scenario.vectors.back().last = true;
  bench->reset(3);
  run_traffic(bench, Background(), 8 * count);
  bench->check(bench->model.zsat_count() == 0xFFFF, "the model counted " + hex32(bench->model.zsat_count()) +
                                                        " saturated vectors");
  finish(bench, true);
}

}  // namespace

bool run_test(const std::string& name, Bench* bench, const Options& options) {
  static const std::map<std::string, std::function<void(Bench*, const Options&)>> tests = {
      {"traffic", traffic},
      {"rate", rate},
      {"latency", latency},
      {"regs_reset", regs_reset},
      {"regs_access", regs_access},
      {"first_cycle", first_cycle},
      {"reset_traffic", reset_traffic},
      {"reset_stopped_clock", reset_stopped_clock},
      {"counter_saturation", counter_saturation},
      {"shape", shape_test},
      {"err_header", err_header_test},
      {"err_framing", err_framing_test},
      {"bind_churn", bind_churn_test},
      {"same_cycle", same_cycle_test},
      {"order_hold", order_hold_test},
      {"nine_open", nine_open_test},
      {"case", case_test},
  };
  auto found = tests.find(name);
  if (found == tests.end()) return false;
  found->second(bench, options);
  return true;
}

}  // namespace nks_qrd_tb
