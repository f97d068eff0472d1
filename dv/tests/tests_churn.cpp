#include "tests_churn.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

namespace nks_tb {

namespace {

constexpr uint32_t kErrHeader = 0x1;
constexpr uint32_t kErrFraming = 0x2;
constexpr uint32_t kStatusIdle = 0x00004008;
constexpr int kStartup = 24;
constexpr int kLoadCycles = 8;
constexpr int kQuiet = 300;
constexpr double kWholeShare = 90.0;

enum class Timing { kAhead, kJustInTime, kLate };
enum class Poison { kNone, kHeader, kFraming };

int draw(std::mt19937_64* rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(*rng); }

double real_draw(std::mt19937_64* rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(*rng);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// each context leans the other way from its predecessor in every field
struct Leaning {
  bool wide = false;
  bool dense = false;
  bool deep = false;
  bool strong = false;
  bool keen = false;
  bool loud = false;
  bool tight = false;
  int prune = 0;
};

Leaning random_leaning(std::mt19937_64* rng) {
  Leaning side;
  side.wide = draw(rng, 0, 1);
  side.dense = draw(rng, 0, 1);
  side.deep = draw(rng, 0, 1);
  side.strong = draw(rng, 0, 1);
  side.keen = draw(rng, 0, 1);
  side.loud = draw(rng, 0, 1);
  side.tight = draw(rng, 0, 1);
  side.prune = draw(rng, 0, 2);
  return side;
}

Leaning opposite(const Leaning& previous, std::mt19937_64* rng) {
  Leaning side;
  side.wide = !previous.wide;
  side.dense = !previous.dense;
  side.deep = !previous.deep;
  side.strong = !previous.strong;
  side.keen = !previous.keen;
  side.loud = !previous.loud;
  side.tight = !previous.tight;
  side.prune = (previous.prune + draw(rng, 1, 2)) % 3;
  return side;
}

struct Drawn {
  nks::ContextFields fields;
  double amplitude;
  double noise;
};

Drawn contrasting_context(const nks::Build& build, const Leaning& side, int tag, std::mt19937_64* rng) {
  Drawn out = {};
  nks::ContextFields& fields = out.fields;
  fields.tag = static_cast<uint8_t>(tag);
  int half = build.layers / 2;
  fields.layers = side.wide ? draw(rng, half + 1, build.layers) : draw(rng, 1, half);
  for (int layer = 0; layer < 4; ++layer) {
    fields.mod[layer] = layer < fields.layers ? (side.dense ? draw(rng, 3, 4) : draw(rng, 1, 2)) : draw(rng, 0, 7);
  }
  if (side.deep) {
    fields.k = draw(rng, 0, 1) ? build.k_max : draw(rng, build.k_max / 2 + 1, build.k_max);
  } else {
    fields.k = draw(rng, 1, std::max(1, build.k_max / 4));
  }
  fields.prune = side.prune;
  for (int depth = 0; depth < 8; ++depth) {
    fields.alpha[depth] = static_cast<uint8_t>(side.keen ? draw(rng, 128, 192) : draw(rng, 32, 64));
  }

  // strong diagonals are about a hundred times the weak ones, which are often raised
  double amplitude = side.strong ? std::exp2(real_draw(rng, 11.0, 12.5)) : std::exp2(real_draw(rng, 3.0, 6.0));
  int active = 2 * fields.layers;
  for (int row = 0; row < build.levels; ++row) {
    for (int col = 0; col < build.levels; ++col) {
      int value = 0;
      if (col < row) {
        value = 0;
      } else if (row >= active || col >= active) {
        value = draw(rng, -32768, 32767);
      } else if (row == col) {
        value = static_cast<int>(side.strong ? real_draw(rng, amplitude / 4, amplitude) : real_draw(rng, 0, amplitude));
      } else {
        double spread = side.strong ? amplitude / 4 : amplitude / 2;
        value = static_cast<int>(std::lround(real_draw(rng, -spread, spread)));
      }
      fields.r[row][col] = static_cast<int16_t>(value);
    }
  }

  // LLR of a nearest neighbour near 8 to 48 before the clip
  fields.nvr = static_cast<uint16_t>(side.loud ? draw(rng, 4096, 65535) : draw(rng, 1, 64));
  double diagonal = std::max(16.0, 0.6 * amplitude);
  double step = diagonal * diagonal / 16.0;
  double target = real_draw(rng, 8.0, 48.0);
  int shift = static_cast<int>(std::lround(std::log2(step * fields.nvr / target)));
  fields.shift = std::min(63, std::max(0, shift));
  fields.clip = static_cast<uint8_t>(side.tight ? draw(rng, 4, 24) : draw(rng, 100, 127));

  out.amplitude = amplitude;
  out.noise = amplitude * std::pow(10.0, -real_draw(rng, 6.0, 30.0) / 20.0);
  return out;
}

// edits that each set the header bit
void poison_header(const nks::Build& build, nks::ContextFields* fields, std::mt19937_64* rng) {
  switch (draw(rng, 0, 8)) {
    case 0: fields->layers = 0; break;
    case 1: fields->k = 0; break;
    case 2: fields->k = build.k_max + 1; break;
    case 3: fields->mod[0] = 0; break;
    case 4: fields->mod[fields->layers - 1] = 5; break;
    case 5: fields->clip = 0; break;
    case 6: fields->clip = 128; break;
    case 7: fields->prune = 3; break;
    default: {
      int row = draw(rng, 0, 2 * fields->layers - 1);
      fields->r[row][row] = static_cast<int16_t>(-draw(rng, 1, 32768));
      break;
    }
  }
}

void add_vectors(Scenario* scenario, const nks::Build& build, const Drawn& drawn, int context, int count,
                 bool poisoned, std::mt19937_64* rng) {
  const nks::ContextFields& fields = drawn.fields;
  int active = 2 * fields.layers;
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int index = 0; index < count; ++index) {
    VectorItem vector = {};
    vector.tag = fields.tag;
    vector.last = index == count - 1;
    vector.context = context;
    bool clamped = false;
    for (int row = 0; row < build.layers * 2; ++row) {
      int bits = fields.mod[row / 2];
      vector.sent[row] = row < active ? static_cast<int8_t>(2 * draw(rng, 0, (1 << bits) - 1) - (1 << bits) + 1) : 0;
    }
    for (int row = 0; row < 8; ++row) {
      if (row >= active) {
        vector.z[row] = static_cast<int16_t>(draw(rng, -32768, 32767));
        continue;
      }
      double sum = drawn.noise * gauss(*rng);
      for (int col = row; col < active; ++col) sum += fields.r[row][col] * static_cast<double>(vector.sent[col]);
      double value = std::round(sum);
      clamped = clamped || value > 32767.0 || value < -32768.0;
      vector.z[row] = static_cast<int16_t>(std::min(32767.0, std::max(-32768.0, value)));
    }
    vector.has_sent = !clamped && !poisoned;
    scenario->vectors.push_back(vector);
  }
}

struct Plan {
  std::vector<Timing> timing;
  std::vector<Poison> poison;
};

// timing is set once all vectors are placed, because it counts handshakes
Plan build_scenario(Bench* bench, const Options& options) {
  const nks::Build& build = bench->build;
  std::mt19937_64* rng = &bench->rng;
  Scenario& scenario = bench->scenario;
  Plan plan;

  int contexts = static_cast<int>(options.number("contexts", 120));
  int vectors_per_context = static_cast<int>(options.number("vpc", 12));
  int longest = static_cast<int>(options.number("vpc_max", 16));
  std::string timing = options.text("timing", "ahead");
  double poison = options.real("poison", 0.0);

  Leaning side = random_leaning(rng);
  int tag = draw(rng, 0, 255);
  for (int context = 0; context < contexts; ++context) {
    if (context > 0) side = opposite(side, rng);
    tag = (tag + draw(rng, 1, 3)) & 0xFF;
    Drawn drawn = contrasting_context(build, side, tag, rng);

    Poison fault = Poison::kNone;
    if (real_draw(rng, 0.0, 1.0) < poison) fault = draw(rng, 0, 2) ? Poison::kHeader : Poison::kFraming;
    nks::ContextFields sent = drawn.fields;
    if (fault == Poison::kHeader) poison_header(build, &sent, rng);

    ContextItem item = {};
    item.fields = sent;
    item.beats = encode_fields(build, sent);
    scramble_ignored(build, &item.beats, rng);
    if (fault == Poison::kFraming) item.beats.resize(draw(rng, 1, static_cast<int>(item.beats.size()) - 1));
    scenario.contexts.push_back(item);

    int count = vectors_per_context > 0 ? vectors_per_context : draw(rng, 1, longest);
    add_vectors(&scenario, build, drawn, context, count, fault != Poison::kNone, rng);
    plan.poison.push_back(fault);
  }

  // runs of contexts sent ahead long enough to fill the ring
  Timing chosen = Timing::kAhead;
  int run = 0;
  for (int context = 0; context < contexts; ++context) {
    if (timing == "mixed" && run-- == 0) {
      chosen = static_cast<Timing>(draw(rng, 0, 2));
      run = chosen == Timing::kAhead ? draw(rng, 0, 11) : draw(rng, 0, 2);
    }
    plan.timing.push_back(chosen);
    ContextItem& item = scenario.contexts[context];
    int first = scenario.first_vector(context);
    int beats = static_cast<int>(item.beats.size());
    int after_beats = -1;
    if (chosen == Timing::kJustInTime) {
      // the header goes out as the previous context's last vectors are offered
      item.after_vectors = std::max(0, first - draw(rng, 0, 2));
      if (beats > 1 && draw(rng, 0, 1)) after_beats = draw(rng, 1, beats - 1);
    } else if (chosen == Timing::kLate) {
      // the first vector waits at the port with no slot open
      item.after_vectors = first;
      item.delay = draw(rng, 1, 48);
      after_beats = 0;
    }
    for (VectorItem& vector : scenario.vectors) {
      if (vector.context == context) vector.after_beats = after_beats;
    }
  }
  return plan;
}

// the model and the harness must agree on which contexts are faulty
void check_stimulus(Bench* bench, const Plan& plan) {
  int wrong = 0;
  for (size_t context = 0; context < bench->scenario.contexts.size(); ++context) {
    const ContextItem& item = bench->scenario.contexts[context];
    bool fault = nks::header_fault(bench->build, item.fields);
    if (fault != (plan.poison[context] == Poison::kHeader)) ++wrong;
  }
  bench->check(wrong == 0, std::to_string(wrong) + " contexts disagree with the model on header faults");
}

// share of beats that change when one group of fields comes from a neighbour
const char* const kGroups[] = {"whole context", "one row of R", "K", "layers and modulations", "pruning",
                               "LLR scaling"};
constexpr int kGroupCount = 6;

nks::ContextFields swapped(const nks::ContextFields& own, const nks::ContextFields& other, int group, int row) {
  nks::ContextFields out = own;
  switch (group) {
    case 0:
      out = other;
      out.tag = own.tag;
      break;
    case 1:
      for (int col = row; col < 8; ++col) out.r[row][col] = other.r[row][col];
      break;
    case 2: out.k = other.k; break;
    case 3:
      out.layers = other.layers;
      std::copy(other.mod, other.mod + 4, out.mod);
      break;
    case 4:
      out.prune = other.prune;
      std::copy(other.alpha, other.alpha + 8, out.alpha);
      break;
    default:
      out.nvr = other.nvr;
      out.shift = other.shift;
      out.clip = other.clip;
      break;
  }
  return out;
}

std::vector<double> neighbour_sensitivity(Bench* bench, const Plan& plan) {
  const Scenario& scenario = bench->scenario;
  bool slverr = false;
  uint32_t alpha_regs[2] = {bench->model.apb_read(reg::kAlphaLo, &slverr),
                            bench->model.apb_read(reg::kAlphaHi, &slverr)};
  int contexts = static_cast<int>(scenario.contexts.size());
  std::vector<long> changed(kGroupCount, 0);
  std::vector<long> tried(kGroupCount, 0);
  for (size_t index = 0; index < scenario.vectors.size(); ++index) {
    const VectorItem& vector = scenario.vectors[index];
    int context = vector.context;
    if (plan.poison[context] != Poison::kNone) continue;
    const nks::ContextFields& own = scenario.contexts[context].fields;
    nks::OutBeat expected = nks::detect(bench->build, own, vector.z, vector.tag, vector.last, alpha_regs);
    for (int neighbour : {context - 1, context + 1}) {
      if (neighbour < 0 || neighbour >= contexts || plan.poison[neighbour] != Poison::kNone) continue;
      const nks::ContextFields& other = scenario.contexts[neighbour].fields;
      int row = static_cast<int>(index % (2 * own.layers));
      for (int group = 0; group < kGroupCount; ++group) {
        nks::ContextFields trial = swapped(own, other, group, row);
        if (nks::header_fault(bench->build, trial)) continue;
        ++tried[group];
        if (nks::detect(bench->build, trial, vector.z, vector.tag, vector.last, alpha_regs) != expected) {
          ++changed[group];
        }
      }
    }
  }
  std::vector<double> share(kGroupCount, 0.0);
  for (int group = 0; group < kGroupCount; ++group) {
    share[group] = tried[group] ? 100.0 * changed[group] / tried[group] : 0.0;
  }
  return share;
}

void report_sensitivity(Bench* bench, const Plan& plan, const std::string& name) {
  std::vector<double> share = neighbour_sensitivity(bench, plan);
  std::printf("%s: a neighbour's fields change this share of beats:", name.c_str());
  for (int group = 0; group < kGroupCount; ++group) {
    std::printf("%s %s %.1f %%", group ? "," : "", kGroups[group], share[group]);
  }
  std::printf("\n");
  bench->check(share[0] >= kWholeShare, "a neighbour's whole context changes only " + std::to_string(share[0]) +
                                            " % of beats");
}

bool run_to_end(Bench* bench, long limit) {
  long stop = bench->cycle() + limit;
  while (!(bench->all_sent() && bench->outstanding() == 0)) {
    bench->step();
    if (bench->hung()) return false;
    if (bench->cycle() >= stop) {
      bench->check(false, "traffic did not finish within " + std::to_string(limit) + " cycles");
      return false;
    }
  }
  return true;
}

bool drained(Bench* bench) {
  bool complete = bench->all_sent() && bench->outstanding() == 0 &&
                  bench->received_vectors() == bench->sent_vectors() &&
                  bench->sent_vectors() == static_cast<int>(bench->scenario.vectors.size());
  bench->check(complete, std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received");
  bench->check(bench->model.outstanding() == 0 && bench->model.pending_vectors() == 0,
               "model still expects " + std::to_string(bench->model.outstanding()) + " beats");
  return complete;
}

// admission rate from the handshakes after start-up, as cycles per vector
double rate_of(const Bench& bench, int* count, long* widest) {
  const std::vector<long>& cycles = bench.handshake_cycles;
  int last = static_cast<int>(cycles.size()) - 1;
  *count = last - kStartup;
  *widest = 0;
  if (*count <= 0) return 0.0;
  for (int index = kStartup + 1; index <= last; ++index) *widest = std::max(*widest, cycles[index] - cycles[index - 1]);
  return static_cast<double>(cycles[last] - cycles[kStartup]) / *count;
}

void set_traffic(Bench* bench, const Options& options) {
  bench->traffic.ctx_valid = options.real("ctx_valid", 1.0);
  bench->traffic.vec_valid = options.real("vec_valid", 1.0);
  bench->traffic.llr_ready = options.real("llr_ready", 1.0);
  bench->traffic.ready_burst = static_cast<int>(options.number("ready_burst", 0));
  bench->set_watchdog(options.number("watchdog", 4000));
  bench->set_cycle_limit(options.number("cycle_limit", 400000));
}

void start(Bench* bench, const Options& options) {
  bench->reset(4);
  bench->apb_write(reg::kAlphaLo, static_cast<uint32_t>(bench->rng()));
  bench->apb_write(reg::kAlphaHi, static_cast<uint32_t>(bench->rng()));
  // header and framing faults are expected, stale and unmatched vectors never are
  bench->apb_write(reg::kIrqMask, options.real("poison", 0.0) > 0.0 ? 0xC : 0xF);
  bench->check_vector_ready(true);
}

}  // namespace

void context_churn(Bench* bench, const Options& options) {
  set_traffic(bench, options);
  Plan plan = build_scenario(bench, options);
  check_stimulus(bench, plan);
  start(bench, options);
  run_to_end(bench, options.number("cycle_limit", 400000));
  if (!drained(bench)) {
    bench->report_stats("context_churn");
    return;
  }

  // error beats exactly for the poisoned contexts
  uint32_t expected_err = 0;
  int wrong_flags = 0;
  for (size_t index = 0; index < bench->scenario.vectors.size(); ++index) {
    Poison fault = plan.poison[bench->scenario.vectors[index].context];
    bool error = index < bench->beats.size() && (bench->beats[index].user & nks::tuser::kError);
    if (error != (fault != Poison::kNone)) ++wrong_flags;
  }
  for (Poison fault : plan.poison) {
    if (fault == Poison::kHeader) expected_err |= kErrHeader;
    if (fault == Poison::kFraming) expected_err |= kErrFraming;
  }
  bench->check(wrong_flags == 0,
               std::to_string(wrong_flags) + " beats have the error flag where the context says otherwise");

  bench->settle(kQuiet);
  uint32_t err = bench->apb_read(reg::kErr);
  bench->check(err == expected_err, "ERR reads " + hex(err) + ", expected " + hex(expected_err));
  uint32_t status = bench->apb_read(reg::kStatus);
  bench->check(status == kStatusIdle, "STATUS reads " + hex(status) + " when idle");

  // stimulus
  int early = 0;
  int loading = 0;
  int counts[3] = {};
  for (Timing timing : plan.timing) ++counts[static_cast<int>(timing)];
  for (size_t index = 0; index < bench->scenario.vectors.size(); ++index) {
    int context = bench->scenario.vectors[index].context;
    long done = bench->context_done_cycle[context];
    long handshake = bench->handshake_cycles[index];
    if (handshake <= done) ++early;
    if (handshake <= done + kLoadCycles) ++loading;
  }
  std::string timing = options.text("timing", "ahead");
  bench->check(bench->header_waits > 0, "the ring never filled");
  if (timing == "mixed") {
    bench->check(early > 0, "no vector was accepted before its context packet ended");
    bench->check(bench->vector_port_waits > 0, "no vector waited at the port for a late context");
  }

  int count = 0;
  long widest = 0;
  double rate = rate_of(*bench, &count, &widest);
  report_sensitivity(bench, plan, "context_churn");
  std::printf("context_churn: %d ahead, %d just in time, %d late contexts\n", counts[0], counts[1], counts[2]);
  std::printf("context_churn: %d vectors accepted before their packet ended, %d within %d cycles after it\n", early,
              loading, kLoadCycles);
  std::printf("context_churn: %ld cycles with a header waiting for a slot, %ld with a vector waiting for its context\n",
              bench->header_waits, bench->vector_port_waits);
  std::printf("context_churn: %.3f cycles per vector over %d vectors, widest gap %ld\n", rate, count, widest);
  bench->report_stats("context_churn");
}

void churn_throughput(Bench* bench, const Options& options) {
  set_traffic(bench, options);
  Plan plan = build_scenario(bench, options);
  check_stimulus(bench, plan);
  start(bench, options);
  run_to_end(bench, options.number("cycle_limit", 400000));
  if (!drained(bench)) {
    bench->report_stats("churn_throughput");
    return;
  }

  int count = 0;
  long widest = 0;
  double rate = rate_of(*bench, &count, &widest);
  const std::vector<long>& cycles = bench->handshake_cycles;
  bench->check(count >= 48, "too few vectors to measure the admission rate");
  bench->check(count > 0 && cycles.back() - cycles[kStartup] == 4L * count,
               "admission is not one vector every four cycles: " + std::to_string(rate) +
                   " cycles per vector, widest gap " + std::to_string(widest));

  // every vector after start-up takes the same time from its handshake to its beat
  int low = 1 << 30;
  int high = 0;
  for (size_t index = kStartup; index < cycles.size(); ++index) {
    long valid = index < bench->valid_cycles.size() ? bench->valid_cycles[index] : -1;
    int latency = valid < 0 ? -1 : static_cast<int>(valid - cycles[index]);
    low = std::min(low, latency);
    high = std::max(high, latency);
  }
  bench->check(low == high && low > 0, "handshake to llr_tvalid varies from " + std::to_string(low) + " to " +
                                           std::to_string(high) + " cycles at full rate");
  bench->check(bench->header_waits > 0, "the ring never filled");
  report_sensitivity(bench, plan, "churn_throughput");
  std::printf("churn_throughput: %.3f cycles per vector over %d vectors, widest gap %ld\n", rate, count, widest);
  std::printf("churn_throughput: handshake to llr_tvalid %d to %d cycles at full rate\n", low, high);
  bench->report_stats("churn_throughput");
}

}  // namespace nks_tb
