#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "tests_churn.h"
#include "tests_errors.h"
#include "tests_fullk.h"

namespace nks_tb {

namespace {

constexpr uint32_t kIdValue = 0x4E4B0102;
constexpr uint32_t kStatusIdle = 0x00004008;
constexpr uint32_t kAlphaLoReset = 0x535A6066;
constexpr uint32_t kAlphaHiReset = 0x4040464D;
constexpr int kLatencyLimit = 200;

struct Register {
  uint32_t addr;
  const char* name;
  bool writable;
  uint32_t mask;
  uint32_t reset;
};

uint32_t build_value(const nks::Build& build) {
  return static_cast<uint32_t>(build.layers) | static_cast<uint32_t>(build.levels) << 4 |
         static_cast<uint32_t>(build.k_max) << 8 | static_cast<uint32_t>(build.engines) << 16 |
         static_cast<uint32_t>(nks::kSlots) << 20 | static_cast<uint32_t>(nks::kCredits) << 24;
}

std::vector<Register> register_table(const nks::Build& build) {
  return {
      {reg::kId, "ID", false, 0, kIdValue},
      {reg::kBuild, "BUILD", false, 0, build_value(build)},
      {reg::kCtrl, "CTRL", true, 0x1, 0x1},
      {reg::kStatus, "STATUS", false, 0, kStatusIdle},
      {reg::kErr, "ERR", false, 0, 0x0},
      {reg::kIrqMask, "IRQ_MASK", true, 0xF, 0x0},
      {reg::kAlphaLo, "ALPHA_LO", true, 0xFFFFFFFF, kAlphaLoReset},
      {reg::kAlphaHi, "ALPHA_HI", true, 0xFFFFFFFF, kAlphaHiReset},
  };
}

const Register* find_register(const std::vector<Register>& table, uint32_t addr) {
  for (const Register& entry : table) {
    if (entry.addr == (addr & 0xFFC)) return &entry;
  }
  return nullptr;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t random_alphas(Bench* bench) {
  uint32_t value = 0;
  for (int byte = 0; byte < 4; ++byte) {
    value |= static_cast<uint32_t>(std::uniform_int_distribution<int>(32, 192)(bench->rng)) << (8 * byte);
  }
  return value;
}

void check_reset_values(Bench* bench, const std::string& when) {
  for (const Register& entry : register_table(bench->build)) {
    bool slverr = true;
    uint32_t value = bench->apb_read(entry.addr, &slverr);
    bench->check(value == entry.reset && !slverr, when + ": " + entry.name + " reads " + hex(value) +
                                                      ", reset value " + hex(entry.reset));
  }
}

void check_idle_status(Bench* bench) {
  bench->settle(300);
  bool slverr = false;
  uint32_t status = bench->apb_read(reg::kStatus, &slverr);
  bench->check(status == kStatusIdle, "STATUS reads " + hex(status) + " when idle");
  uint32_t err = bench->apb_read(reg::kErr, &slverr);
  bench->check(err == 0, "ERR reads " + hex(err) + " after fault-free traffic");
}

void check_latency(Bench* bench, bool required) {
  if (bench->latencies.empty()) {
    if (required) bench->check(false, "no vector went through unhindered, latency not measured");
    return;
  }
  auto span = std::minmax_element(bench->latencies.begin(), bench->latencies.end());
  bench->check(*span.first == *span.second,
               "latency varies from " + std::to_string(*span.first) + " to " + std::to_string(*span.second));
  bench->check(*span.second < kLatencyLimit, "latency " + std::to_string(*span.second) + " is not under 200");
}

RandomSpec spec_from(const Bench& bench, const Options& options) {
  RandomSpec spec;
  spec.layers_max = bench.build.layers;
  options.range("layers", &spec.layers_min, &spec.layers_max);
  spec.k = options.list("k", {1, 2});
  spec.prune = options.list("prune", {0});
  spec.vectors_per_context = static_cast<int>(options.number("vpc", 12));
  spec.random_vector_count = options.number("random_vpc", 0) != 0;
  spec.style = parse_style(options.text("style", "mixed"));
  spec.garbage = options.number("garbage", 1) != 0;
  spec.random_alpha = options.text("alpha", "random") == "random";
  spec.clip = static_cast<int>(options.number("clip", 0));
  return spec;
}

void traffic_from(Bench* bench, const Options& options) {
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  bench->traffic.llr_ready = options.real("llr_ready", 0.8);
  bench->traffic.ready_burst = static_cast<int>(options.number("ready_burst", 0));
  bench->traffic.serial_host = options.number("serial", 0) != 0;
  bench->set_watchdog(options.number("watchdog", 4000));
  bench->set_cycle_limit(options.number("cycle_limit", 400000));
}

// the model's encoder against the harness's own reading of the packet layout
void check_encoding(Bench* bench) {
  int mismatches = 0;
  int faults = 0;
  for (ContextItem& item : bench->scenario.contexts) {
    std::vector<uint64_t> reference = nks::encode_context(bench->build, item.fields);
    if (reference != item.beats) ++mismatches;
    if (nks::header_fault(bench->build, item.fields)) ++faults;
  }
  bench->check(mismatches == 0, std::to_string(mismatches) + " contexts encode differently in the model");
  bench->check(faults == 0, std::to_string(faults) + " contexts have header faults in the model");
  bench->check(bench->scenario.contexts.empty() ||
                   static_cast<int>(bench->scenario.contexts[0].beats.size()) == bench->build.context_beats(),
               "context packet length");
}

void scramble(Bench* bench) {
  for (ContextItem& item : bench->scenario.contexts) scramble_ignored(bench->build, &item.beats, &bench->rng);
}

// run until every vector is back, with occasional ALPHA writes in between
bool run_traffic(Bench* bench, long alpha_period, long limit) {
  long stop = bench->cycle() + limit;
  std::uniform_int_distribution<long> draw(0, std::max(1L, alpha_period) - 1);
  while (!(bench->all_sent() && bench->outstanding() == 0)) {
    if (alpha_period > 0 && !bench->apb_busy() && draw(bench->rng) == 0) {
      uint32_t addr = (bench->rng() & 1) ? reg::kAlphaLo : reg::kAlphaHi;
      bench->apb_post_write(addr, random_alphas(bench), static_cast<uint8_t>(bench->rng() & 0xF));
    }
    bench->step();
    if (bench->hung()) return false;
    if (bench->cycle() >= stop) {
      bench->check(false, "traffic did not finish within " + std::to_string(limit) + " cycles");
      return false;
    }
  }
  bench->settle(4);
  return true;
}

bool check_drained(Bench* bench) {
  bool complete = bench->all_sent() && bench->outstanding() == 0 &&
                  bench->received_vectors() + bench->discarded_vectors() == bench->sent_vectors();
  bench->check(complete, std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received, " +
                             std::to_string(bench->discarded_vectors()) + " discarded by reset");
  bench->check(bench->model.outstanding() == 0 && bench->model.pending_vectors() == 0,
               "model still expects " + std::to_string(bench->model.outstanding()) + " beats");
  return complete;
}

// tests

void regs_reset(Bench* bench, const Options&) {
  bench->reset(8, reg::kId);
  bench->check(bench->e0_read_done && bench->e0_read_data == kIdValue,
               "ID read completing at the first edge after reset gave " + hex(bench->e0_read_data));
  check_reset_values(bench, "after power-on reset");

  bench->apb_write(reg::kCtrl, 0);
  bench->apb_write(reg::kIrqMask, 0xF);
  bench->apb_write(reg::kAlphaLo, random_alphas(bench));
  bench->apb_write(reg::kAlphaHi, random_alphas(bench));
  bench->settle(5);

  bench->reset(3, reg::kAlphaLo);
  bench->check(bench->e0_read_done && bench->e0_read_data == kAlphaLoReset,
               "ALPHA_LO read at the first edge after a second reset gave " + hex(bench->e0_read_data));
  check_reset_values(bench, "after a second reset");

  bench->apb_write(reg::kAlphaHi, 0);
  bench->reset(1, reg::kAlphaHi);
  bench->check(bench->e0_read_done && bench->e0_read_data == kAlphaHiReset,
               "ALPHA_HI read after a one-cycle reset gave " + hex(bench->e0_read_data));
  check_reset_values(bench, "after a one-cycle reset");
}

void regs_access(Bench* bench, const Options& options) {
  bench->reset(4);
  std::vector<Register> table = register_table(bench->build);
  std::map<uint32_t, uint32_t> shadow;
  for (const Register& entry : table) shadow[entry.addr] = entry.reset;
  std::vector<uint32_t> near = {0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C,
                                0x020, 0x024, 0x028, 0x02C, 0x100, 0x800, 0xFFC};
  long accesses = options.number("accesses", 400);
  for (long count = 0; count < accesses; ++count) {
    uint32_t addr = (bench->rng() % 10 < 8) ? near[bench->rng() % near.size()] : (bench->rng() & 0xFFC);
    const Register* entry = find_register(table, addr);
    if (bench->rng() & 1) {
      uint32_t data = static_cast<uint32_t>(bench->rng());
      uint8_t strb = static_cast<uint8_t>(bench->rng() & 0xF);
      // keep the block enabled so later reads of STATUS stay meaningful
      if (entry && entry->addr == reg::kCtrl) data |= 1;
      bool slverr = bench->apb_write(addr, data, strb);
      bool expect_error = entry == nullptr || (!entry->writable && entry->addr != reg::kErr);
      bench->check(slverr == expect_error, "write to " + hex(addr) + " pslverr " + std::to_string(slverr));
      if (entry && entry->writable) {
        uint32_t bytes = 0;
        for (int byte = 0; byte < 4; ++byte) {
          if (strb & (1 << byte)) bytes |= 0xFFu << (8 * byte);
        }
        uint32_t& value = shadow[entry->addr];
        value = (value & ~(bytes & entry->mask)) | (data & bytes & entry->mask);
      }
    } else {
      bool slverr = false;
      uint32_t value = bench->apb_read(addr, &slverr);
      uint32_t expected = entry ? shadow[entry->addr] : 0;
      bench->check(value == expected && slverr == (entry == nullptr),
                   "read of " + hex(addr) + " gave " + hex(value) + " pslverr " + std::to_string(slverr) +
                       ", expected " + hex(expected));
    }
  }
}

void traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  RandomSpec spec = spec_from(*bench, options);
  add_random_contexts(&bench->scenario, bench->build, spec, &bench->rng,
                      static_cast<int>(options.number("contexts", 40)));
  check_encoding(bench);
  if (spec.garbage) scramble(bench);

  bench->reset(4);
  if (options.number("alpha_regs", 0)) {
    bench->apb_write(reg::kAlphaLo, random_alphas(bench));
    bench->apb_write(reg::kAlphaHi, random_alphas(bench));
  }
  if (options.number("irq_mask", 0xF)) bench->apb_write(reg::kIrqMask, 0xF);

  run_traffic(bench, options.number("alpha_writes", 0), options.number("cycle_limit", 400000));
  if (check_drained(bench)) check_idle_status(bench);
  check_latency(bench, false);
  bench->report_stats(options.text("test", "traffic"));
}

void latency(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  bench->traffic.sparse = true;
  RandomSpec spec = spec_from(*bench, options);
  spec.vectors_per_context = static_cast<int>(options.number("vpc", 3));
  add_random_contexts(&bench->scenario, bench->build, spec, &bench->rng,
                      static_cast<int>(options.number("contexts", 6)));
  check_encoding(bench);
  bench->reset(4);
  run_traffic(bench, 0, options.number("cycle_limit", 400000));
  check_drained(bench);
  check_latency(bench, true);
  bench->report_stats("latency");
}

void throughput(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  bench->traffic.ctx_valid = 1.0;
  bench->traffic.vec_valid = 1.0;
  bench->traffic.llr_ready = options.real("llr_ready", 1.0);
  bench->traffic.ctx_pause = static_cast<int>(options.number("ctx_pause", 0));
  RandomSpec spec = spec_from(*bench, options);
  add_random_contexts(&bench->scenario, bench->build, spec, &bench->rng,
                      static_cast<int>(options.number("contexts", 40)));
  check_encoding(bench);
  bench->reset(4);
  run_traffic(bench, 0, options.number("cycle_limit", 400000));
  check_drained(bench);

  // skip the start-up, where the input buffer fills ahead of admission
  const std::vector<long>& cycles = bench->handshake_cycles;
  int first = 24;
  int last = static_cast<int>(cycles.size()) - 1;
  if (last - first < 48) {
    bench->check(false, "too few vectors to measure the admission rate");
    return;
  }
  long span = cycles[last] - cycles[first];
  double interval = static_cast<double>(span) / (last - first);
  bool ahead = !bench->traffic.serial_host && bench->traffic.ctx_pause == 0;
  std::printf("throughput: %.3f cycles per vector over %d vectors%s\n", interval, last - first,
              bench->traffic.serial_host ? " with a serializing host"
                                         : ahead ? " with contexts sent ahead" : " with random context pauses");
  if (bench->traffic.serial_host && !spec.random_vector_count) {
    // each context from its first vector to the next context's first, past the start-up
    int per = spec.vectors_per_context;
    long shortest = 0;
    long longest = 0;
    for (int context = 2; (context + 1) * per <= last; context++) {
      long period = cycles[(context + 1) * per] - cycles[context * per];
      shortest = context == 2 ? period : std::min(shortest, period);
      longest = std::max(longest, period);
    }
    std::printf("throughput: %ld to %ld cycles for each context of %d vectors from the third on\n", shortest,
                longest, per);
  }
  if (ahead) {
    bench->check(span <= 4L * (last - first) + 8,
                 "admission slower than one vector every four cycles (" + std::to_string(interval) + ")");
  }
  check_latency(bench, false);
  bench->report_stats("throughput");
}

void case_file(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  std::string path = options.text("case", "");
  std::string error;
  if (!read_case_file(path, bench->build, &bench->scenario, &error)) {
    bench->check(false, error);
    return;
  }
  check_encoding(bench);
  if (options.has("dump")) {
    bench->dump = std::fopen(options.text("dump", "").c_str(), "w");
    bench->check(bench->dump != nullptr, "cannot write " + options.text("dump", ""));
  }
  bench->reset(4);
  run_traffic(bench, 0, options.number("cycle_limit", 400000));
  if (check_drained(bench)) check_idle_status(bench);
  check_latency(bench, false);
  if (bench->dump) {
    std::fclose(bench->dump);
    bench->dump = nullptr;
  }
  long vectors = bench->received_vectors();
  if (options.has("max_fallback")) {
    double limit = options.real("max_fallback", 0.0);
    bench->check(bench->fallbacks <= limit * vectors / 100.0,
                 std::to_string(bench->fallbacks) + " of " + std::to_string(vectors) + " vectors fell back");
  }
  if (options.has("max_ber") && bench->bits_checked > 0) {
    double limit = options.real("max_ber", 0.0);
    bench->check(bench->bit_errors <= limit * bench->bits_checked,
                 std::to_string(bench->bit_errors) + " of " + std::to_string(bench->bits_checked) +
                     " hard bits differ from the sent bits");
  }
  bench->report_stats("case " + path);
}

void reset_traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  RandomSpec spec = spec_from(*bench, options);
  add_random_contexts(&bench->scenario, bench->build, spec, &bench->rng,
                      static_cast<int>(options.number("contexts", 40)));
  check_encoding(bench);
  scramble(bench);
  bench->reset(4);
  std::vector<Register> table = register_table(bench->build);
  int resets = static_cast<int>(options.number("resets", 3));
  for (int count = 0; count < resets; ++count) {
    long run = std::uniform_int_distribution<long>(50, 1500)(bench->rng);
    for (long cycle = 0; cycle < run && !(bench->all_sent() && bench->outstanding() == 0); ++cycle) bench->step();
    const Register& entry = table[bench->rng() % table.size()];
    bench->reset(std::uniform_int_distribution<int>(1, 4)(bench->rng), static_cast<int>(entry.addr));
    bench->check(bench->e0_read_done && bench->e0_read_data == entry.reset,
                 std::string(entry.name) + " read at the first edge after a reset in traffic gave " +
                     hex(bench->e0_read_data));
  }
  run_traffic(bench, 0, options.number("cycle_limit", 400000));
  if (check_drained(bench)) check_idle_status(bench);
  bench->report_stats("reset_traffic");
}

void enable_toggle(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  RandomSpec spec = spec_from(*bench, options);
  add_random_contexts(&bench->scenario, bench->build, spec, &bench->rng,
                      static_cast<int>(options.number("contexts", 24)));
  check_encoding(bench);
  bench->reset(4);
  int toggles = static_cast<int>(options.number("toggles", 3));
  for (int count = 0; count < toggles; ++count) {
    bench->run(std::uniform_int_distribution<long>(40, 600)(bench->rng));
    bench->apb_write(reg::kCtrl, 0);
    bench->run(std::uniform_int_distribution<long>(10, 400)(bench->rng));
    bench->apb_write(reg::kCtrl, 1);
  }
  run_traffic(bench, 0, options.number("cycle_limit", 400000));
  if (check_drained(bench)) check_idle_status(bench);
  bench->report_stats("enable_toggle");
}

}  // namespace

bool run_test(const std::string& name, Bench* bench, const Options& options) {
  static const std::map<std::string, std::function<void(Bench*, const Options&)>> tests = {
      {"regs_reset", regs_reset}, {"regs_access", regs_access},     {"traffic", traffic},
      {"latency", latency},       {"throughput", throughput},       {"case", case_file},
      {"reset_traffic", reset_traffic}, {"enable_toggle", enable_toggle},
      {"err_header", err_header},
      {"err_framing", err_framing},
      {"bind_lost_context", bind_lost_context},
      {"bind_lost_tlast", bind_lost_tlast},
      {"bind_mismatch", bind_mismatch},
      {"bind_early", bind_early},
      {"bind_late_context", bind_late_context},
      {"stale_ring", stale_ring},
      {"stale_slow_context", stale_slow_context},
      {"regs_err", regs_err},
      {"regs_status", regs_status},
      {"status_discard", status_discard},
      {"regs_set_wins", regs_set_wins},
      {"reset_busy", reset_busy},
      {"reset_discard", reset_discard},
      {"reset_stopped_clock", reset_stopped_clock},
      {"ties", ties},
      {"qpsk_full_k", qpsk_full_k},
      {"saturated_order", saturated_order},
      {"near_zero_diagonal", near_zero_diagonal},
      {"full_scale_diagonal", full_scale_diagonal},
      {"raised_diagonal", raised_diagonal},
      {"large_diagonal", large_diagonal},
      {"side_residual", side_residual},
      {"extreme_s", extreme_s},
      {"outer_points", outer_points},
      {"metric_crossing", metric_crossing},
      {"deep_fallback", deep_fallback},
      {"context_churn", context_churn},
      {"churn_throughput", churn_throughput},
  };
  auto found = tests.find(name);
  if (found == tests.end()) return false;
  found->second(bench, options);
  return true;
}

}  // namespace nks_tb
