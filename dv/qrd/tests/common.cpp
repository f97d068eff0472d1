#include "common.h"

#include <algorithm>
#include <cstdio>

namespace nks_qrd_tb {

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

int draw(Bench* bench, int low, int high) { return std::uniform_int_distribution<int>(low, high)(bench->rng); }

bool chance(Bench* bench, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng) < probability;
}

void traffic_from(Bench* bench, const Options& options) {
  double valid = options.real("valid", 0.8);
  double ready = options.real("ready", 0.8);
  int valid_burst = static_cast<int>(options.number("valid_burst", 0));
  int ready_burst = static_cast<int>(options.number("ready_burst", 0));
  Traffic& traffic = bench->traffic;
  traffic.chan.probability = options.real("chan_valid", valid);
  traffic.chan.burst = static_cast<int>(options.number("chan_burst", valid_burst));
  traffic.rx.probability = options.real("rx_valid", valid);
  traffic.rx.burst = static_cast<int>(options.number("rx_burst", valid_burst));
  traffic.ctx.probability = options.real("ctx_ready", ready);
  traffic.ctx.burst = static_cast<int>(options.number("ctx_burst", ready_burst));
  traffic.vec.probability = options.real("vec_ready", ready);
  traffic.vec.burst = static_cast<int>(options.number("vec_burst", ready_burst));
  traffic.ord.probability = options.real("ord_ready", ready);
  traffic.ord.burst = static_cast<int>(options.number("ord_burst", ready_burst));
  traffic.ord_hold = static_cast<int>(options.number("ord_hold", 0));
  bench->set_watchdog(options.number("watchdog", 5000));
  bench->set_cycle_limit(options.number("cycle_limit", 400000));
}

void set_all(Bench* bench, double valid, double ready) {
  Traffic& traffic = bench->traffic;
  traffic.chan.probability = valid;
  traffic.rx.probability = valid;
  traffic.ctx.probability = ready;
  traffic.vec.probability = ready;
  traffic.ord.probability = ready;
  traffic.chan.burst = traffic.rx.burst = traffic.ctx.burst = traffic.vec.burst = traffic.ord.burst = 0;
  traffic.ord_hold = 0;
}

ContextSpec spec_from(const Bench& bench, const Options& options) {
  ContextSpec spec = spec_for(bench.build);
  options.range("layers", &spec.layers_min, &spec.layers_max);
  options.range("antennas", &spec.antennas_min, &spec.antennas_max);
  spec.mods = options.list("mods", spec.mods);
  spec.mmse = static_cast<int>(options.number("mmse", -1));
  spec.sort = static_cast<int>(options.number("sort", -1));
  spec.channel = options.text("channel", spec.channel);
  spec.noise = options.text("noise", spec.noise);
  return spec;
}

// plan

Plan::Plan(Bench* bench, const ContextSpec& spec_in) : spec(spec_in), bench_(bench), tag_(draw(bench, 0, 255)) {}

nks_qrd::ContextInput Plan::input(const Edit& edit) {
  nks_qrd::ContextInput in = random_context(bench_->build, spec, &bench_->rng);
  tag_ = (tag_ + 1) & 0xFF;
  in.tag = tag_;
  if (edit) edit(&in);
  return in;
}

int Plan::context(int vectors, const Edit& edit) { return context(input(edit), vectors); }

int Plan::next_tag() {
  tag_ = (tag_ + 1) & 0xFF;
  return tag_;
}

int Plan::context(const nks_qrd::ContextInput& in, int vectors) {
  return add_context(&bench_->scenario, bench_->build, in, vectors, style, &bench_->rng);
}

void Plan::stray(int after, int count, bool last) {
  uint8_t tag = static_cast<uint8_t>((tag_ + 128) & 0xFF);
  for (int index = 0; index < count; ++index) {
    VectorItem vector = random_vector(tag, last && index == count - 1, &bench_->rng);
    vector.packet = after;
    bench_->scenario.vectors.push_back(vector);
  }
}

void Plan::lost(int after, int vectors) {
  nks_qrd::ContextInput in = input();
  for (int index = 0; index < vectors; ++index) {
    VectorItem vector = make_vector(bench_->build, in, style, &bench_->rng);
    vector.last = index == vectors - 1;
    vector.packet = after;
    bench_->scenario.vectors.push_back(vector);
  }
}

void Plan::drop_last(int packet) {
  std::vector<VectorItem>& vectors = bench_->scenario.vectors;
  for (auto it = vectors.rbegin(); it != vectors.rend(); ++it) {
    if (it->packet == packet && it->last) {
      it->last = false;
      return;
    }
  }
}

// running

Background background_from(const Options& options) {
  Background background;
  background.read_period = options.number("apb_reads", 0);
  background.frac_period = options.number("llr_writes", 0);
  background.enable_period = options.number("enable_toggles", 0);
  background.enable_low_max = static_cast<int>(options.number("enable_low", 200));
  return background;
}

bool run_traffic(Bench* bench, const Background& background, long limit) {
  static const uint32_t kReadable[] = {reg::kId,      reg::kBuild,     reg::kCtrl,      reg::kStatus,
                                       reg::kErr,     reg::kIrqMask,   reg::kLlrFrac,   reg::kRankCount,
                                       reg::kZsatCount, reg::kClampCount, 0x01C,        0x02C,
                                       0x100,         0xFFC};
  long stop = bench->cycle() + limit;
  long enable_at = -1;
  bench->settled = false;
  while (!(bench->all_sent() && !bench->outputs_pending()) || enable_at >= 0) {
    if (!bench->apb_busy()) {
      if (enable_at >= 0 && bench->cycle() >= enable_at) {
        bench->apb_post_write(reg::kCtrl, 1, 0x1);
        enable_at = -1;
      } else if (enable_at < 0 && background.enable_period > 0 && chance(bench, 1.0 / background.enable_period)) {
        bench->apb_post_write(reg::kCtrl, 0, static_cast<uint8_t>(draw(bench, 0, 15) | 1));
        enable_at = bench->cycle() + draw(bench, 1, background.enable_low_max);
      } else if (background.frac_period > 0 && chance(bench, 1.0 / background.frac_period)) {
        bench->apb_post_write(reg::kLlrFrac, bench->rng() & 0xFFFFFFFF, static_cast<uint8_t>(draw(bench, 0, 15)));
      } else if (background.read_period > 0 && chance(bench, 1.0 / background.read_period)) {
        bench->apb_post_read(kReadable[draw(bench, 0, sizeof kReadable / sizeof kReadable[0] - 1)]);
      }
    }
    bench->step();
    if (bench->hung()) break;
    if (bench->cycle() >= stop) {
      bench->check(false, "traffic did not finish within " + std::to_string(limit) + " cycles");
      break;
    }
  }
  while (bench->apb_busy()) bench->step();
  bench->run(4);
  bench->settled = true;
  return !bench->hung() && bench->cycle() < stop;
}

namespace {

// A context that no vector closed stays open and keeps its slot, so STATUS
// counts it out of the free slots and stays busy. Everything else is free.
uint32_t status_at_rest(int open) {
  uint32_t status = (kStatusIdle & ~0xFu) | static_cast<uint32_t>(nks_qrd::kSlots - open);
  return open > 0 ? status | kStatusBusy : status;
}

void check_status_at_rest(Bench* bench, const std::string& when) {
  int open = bench->model.open_slots();
  uint32_t expected = status_at_rest(open);
  bool slverr = false;
  uint32_t status = bench->apb_read(reg::kStatus, &slverr, false);
  bench->check(status == expected && !slverr, "STATUS reads " + hex32(status) + " " + when + " with " +
                                                  std::to_string(open) + " contexts open, expected " +
                                                  hex32(expected));
}

// The open contexts are the youngest ones, because a vector bound to a slot
// closes every older open slot. One TLAST vector with each tag, oldest first,
// must bind to that context with neither a stale nor an unmatched bind.
void close_open_contexts(Bench* bench) {
  int open = bench->model.open_slots();
  if (open == 0) return;
  bench->check(static_cast<size_t>(open) <= bench->contexts.size(),
               std::to_string(open) + " contexts open, more than were sent since the reset");
  if (static_cast<size_t>(open) > bench->contexts.size()) return;
  size_t first = bench->contexts.size() - open;
  size_t before = bench->vectors.size();
  uint32_t err = bench->model.err();
  for (size_t index = first; index < bench->contexts.size(); ++index) {
    uint8_t tag = static_cast<uint8_t>(bench->contexts[index].tag);
    bench->scenario.vectors.push_back(random_vector(tag, true, &bench->rng));
  }
  bench->traffic.vector_limit = -1;
  if (!run_traffic(bench, Background(), 20000)) return;

  for (int index = 0; index < open; ++index) {
    size_t item = before + index;
    if (item >= bench->vectors.size()) {
      bench->check(false, "the vector for open context " + std::to_string(first + index) + " was not accepted");
      continue;
    }
    const nks_qrd::Binding& binding = bench->vectors[item].binding;
    bench->check(!binding.unmatched && !binding.stale_closed && binding.context == first + index,
                 "the vector for open context " + std::to_string(first + index) + " did not bind to it alone");
  }
  bench->check(bench->model.err() == err, "closing the open contexts changed ERR to " + hex32(bench->model.err()));
  bench->run(300);
  check_status_at_rest(bench, "after the open contexts were closed");
}

}  // namespace

void finish(Bench* bench, bool check_status) {
  if (bench->hung()) return;
  bench->settled = true;
  bench->run(40);
  nks_qrd::Model& model = bench->model;
  bench->check(model.ctx.empty() && model.vec.empty() && model.ord.empty() && model.vectors_pending() == 0,
               "the model still expects " + std::to_string(model.ctx.size()) + " context beats, " +
                   std::to_string(model.vec.size() + model.vectors_pending()) + " vector beats and " +
                   std::to_string(model.ord.size()) + " order beats");
  bench->check(!bench->outputs_pending(), "outputs outstanding at the end of the test");
  for (uint32_t addr : {reg::kErr, reg::kRankCount, reg::kZsatCount, reg::kClampCount}) bench->apb_read(addr);
  bench->run(2);
  bool expected_irq = (model.err() & bench->irq_mask()) != 0;
  bench->check(bench->irq() == expected_irq, "irq " + std::to_string(bench->irq()) + " with ERR " +
                                                 hex32(model.err()) + " and IRQ_MASK " + hex32(bench->irq_mask()));
  int open = model.open_slots();
  if (check_status) {
    bench->run(300);
    check_status_at_rest(bench, "at the end of the traffic");
    close_open_contexts(bench);
  }
  check_latency(bench, false, false);
  std::printf("ERR %s, %u rank-deficient pivots, %u saturated vectors, %u clamped contexts\n", hex32(model.err()).c_str(),
              model.rank_count(), model.zsat_count(), model.clamp_count());
  std::printf("%ld cycles, %d vectors accepted, %ld unmatched, %ld resets, %d contexts open at the end, order rule 2 "
              "checked %ld times, rule 3 %ld times (%ld at one edge)\n",
              bench->cycle(), bench->vectors_accepted(), bench->unmatched_vectors, bench->resets, open,
              bench->rule2_checks, bench->rule3_checks, bench->rule3_same_edge);
}

void check_latency(Bench* bench, bool required_contexts, bool required_vectors) {
  struct Figure {
    const std::vector<int>* values;
    const char* name;
    int limit;
    bool required;
  };
  Figure figures[] = {{&bench->context_latencies, "context", kContextLatencyLimit, required_contexts},
                      {&bench->vector_latencies, "vector", kVectorLatencyLimit, required_vectors}};
  for (const Figure& entry : figures) {
    if (entry.values->empty()) {
      if (entry.required) bench->check(false, std::string("no ") + entry.name + " latency measured");
      continue;
    }
    auto span = std::minmax_element(entry.values->begin(), entry.values->end());
    std::printf("%s latency %d to %d cycles over %zu\n", entry.name, *span.first, *span.second, entry.values->size());
    bench->check(*span.first == *span.second, std::string(entry.name) + " latency varies from " +
                                                  std::to_string(*span.first) + " to " + std::to_string(*span.second));
    bench->check(*span.second <= entry.limit, std::string(entry.name) + " latency " + std::to_string(*span.second) +
                                                  " is over " + std::to_string(entry.limit));
  }
}

void check_encoding(Bench* bench) {
  int compared = 0;
  int mismatches = 0;
  for (const PacketItem& item : bench->scenario.packets) {
    if (!item.note.empty() || compared >= 32) continue;
    ++compared;
    if (encode_packet(bench->build, item.input) != nks_qrd::channel_packet(bench->build, item.input)) ++mismatches;
  }
  bench->check(mismatches == 0, std::to_string(mismatches) + " of " + std::to_string(compared) +
                                    " packets encode differently in the model");
}

void figure(const Bench& bench, const std::string& name, const std::string& value) {
  std::printf("figure: %s_%s %s\n", bench.build.layers == nks_qrd::build_large().layers ? "large" : "small",
              name.c_str(), value.c_str());
}

}  // namespace nks_qrd_tb
