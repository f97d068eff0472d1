#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

namespace nks_dmrs_chain {

namespace {

constexpr long kCycleCap = 3000000;

int draw(Bench* bench, int low, int high) { return std::uniform_int_distribution<int>(low, high)(bench->rng); }

double unit(Bench* bench) { return std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng); }

void flow_from(Bench* bench, const Options& options) {
  Flow& flow = bench->flow;
  double valid = options.real("valid", 1.0);
  double ready = options.real("ready", 1.0);
  int burst = static_cast<int>(options.number("burst", 0));
  for (Level* level : {&flow.job, &flow.smp, &flow.replay, &flow.rx}) *level = Level{valid, burst};
  for (Level* level : {&flow.rep, &flow.llr, &flow.ord}) *level = Level{ready, burst};
  flow.job.probability = options.real("job_valid", valid);
  flow.smp.probability = options.real("smp_valid", valid);
  flow.replay.probability = options.real("replay_valid", valid);
  flow.rx.probability = options.real("rx_valid", valid);
  flow.rep.probability = options.real("rep_ready", ready);
  flow.llr.probability = options.real("llr_ready", ready);
  flow.ord.probability = options.real("ord_ready", ready);
  flow.rep.hold = static_cast<int>(options.number("rep_hold", 0));
  flow.replay_share = options.real("replay_share", 0.5);
}

// interrupt masks and identifiers of all three blocks, before any traffic
void configure(Bench* bench) {
  bench->apb_write(Block::kEstimator, reg::kIrqMask, static_cast<uint32_t>(draw(bench, 0, 15)));
  bench->apb_write(Block::kEngine, reg::kIrqMask, static_cast<uint32_t>(draw(bench, 0, 15)));
  bench->apb_write(Block::kDetector, reg::kIrqMask, static_cast<uint32_t>(draw(bench, 0, 15)));
  uint32_t id = bench->apb_read(Block::kEstimator, reg::kId);
  bench->check(id == kEstimatorId, "estimator: ID reads " + hex(id));
  id = bench->apb_read(Block::kEngine, reg::kId);
  bench->check(id == kEngineId, "engine: ID reads " + hex(id));
  id = bench->apb_read(Block::kDetector, reg::kId);
  bench->check(id == bench->detector.apb_read(reg::kId, nullptr), "detector: ID reads " + hex(id));
}

void start(Bench* bench, const Options& options) {
  bench->reset(static_cast<int>(options.number("reset_cycles", 6)));
  configure(bench);
  flow_from(bench, options);
}

JobLimits limits_from(const Bench& bench, const Options& options) {
  JobLimits limits;
  nks_dmrs::JobOptions& job = limits.options;
  job.type = static_cast<int>(options.number("type", -1));
  job.duration = static_cast<int>(options.number("duration", -1));
  job.smooth = static_cast<int>(options.number("smooth", -1));
  job.n0_mode = static_cast<int>(options.number("n0_mode", -1));
  job.layers_max = bench.estimator_build.layers;
  job.antennas_max = bench.estimator_build.antennas;
  options.range("layers", &job.layers_min, &job.layers_max);
  options.range("antennas", &job.antennas_min, &job.antennas_max);
  job.count_min = 1;
  job.count_max = 8;
  options.range("count", &job.count_min, &job.count_max);
  options.range("symbols", &limits.symbols_low, &limits.symbols_high);
  options.range("vpb", &limits.vectors_low, &limits.vectors_high);
  return limits;
}

ChainJob new_job(Bench* bench, const JobLimits& limits) {
  // the tag is drawn once the count is known, so that tags of jobs in flight never meet
  ChainJob job = make_job(bench->rng, bench->estimator_build, bench->detector_build.k_max, limits, 0);
  uint8_t tag = bench->next_tag(job.spec.count);
  job.spec.tag = tag;
  job.job_beats[0].data = (job.job_beats[0].data & ~uint64_t{0xFF}) | tag;
  for (nks_dmrs::SampleBeat& beat : job.samples) beat.tag = tag;
  job.note = nks_dmrs::describe(job.spec);
  return job;
}

void report(const Bench& bench, const std::string& name) {
  std::printf("%s: %d jobs, %ld estimator and %ld replayed packets (%ld poisoned), %ld reports, %d vectors "
              "(%ld unmatched), %d LLR beats (%ld error) since the last reset, %ld cycles\n",
              name.c_str(), bench.jobs_started(), bench.estimator_packets, bench.replay_packets,
              bench.poisoned_packets, bench.reports, bench.vectors_sent(), bench.unmatched_vectors,
              bench.beats_received(), bench.error_beats, bench.cycle());
  if (bench.report_mismatches > 0) {
    std::printf("FAIL %s: %ld report beats differ from the estimator's model (estimator)\n", name.c_str(),
                bench.report_mismatches);
  }
}

bool finish(Bench* bench, const std::string& name) {
  bool drained = bench->drain(kCycleCap);
  if (drained) bench->check_registers();
  report(*bench, name);
  return drained;
}

double cycles_per_vector(const std::vector<long>& cycles, int margin, int* intervals) {
  int first = margin;
  int last = static_cast<int>(cycles.size()) - 1 - margin;
  *intervals = std::max(0, last - first);
  if (*intervals == 0) return 0.0;
  return static_cast<double>(cycles[last] - cycles[first]) / *intervals;
}

// Jobs sent ahead with every valid and ready high, one data symbol of 12
// vectors a block; the rate is taken at the LLR port.
void rate_test(Bench* bench, const Options& options) {
  start(bench, options);
  JobLimits limits = limits_from(*bench, options);
  limits.options.count_max = static_cast<int>(options.number("count_max", 60));
  int blocks = static_cast<int>(options.number("blocks", 200));
  int total = 0;
  while (total < blocks) {
    bench->add_job(new_job(bench, limits));
    total += bench->jobs.back().spec.count;
  }
  const std::string name = options.text("figure", "dmrs_chain_cycles_per_vector");
  if (!finish(bench, name)) return;

  int per_block = limits.vectors_high;
  int intervals = 0;
  double at_output = cycles_per_vector(bench->llr_cycles, 4 * per_block, &intervals);
  int input_intervals = 0;
  double at_input = cycles_per_vector(bench->rx_cycles, 4 * per_block, &input_intervals);
  std::printf("%s: %.4f cycles a vector at the LLR port over %d vectors, %.4f at the receive port, "
              "%d jobs of %d blocks\n",
              name.c_str(), at_output, intervals, at_input, static_cast<int>(bench->jobs.size()), total);
  std::printf("figure: %s %.3f\n", name.c_str(), at_output);
  bench->check(intervals >= static_cast<int>(options.number("min_vectors", 2000)),
               name + ": measured over only " + std::to_string(intervals) + " vectors");
  bench->check(at_output < 4.0005, name + ": " + std::to_string(at_output) + " cycles a vector, above 4.000");
  bench->check(bench->poisoned_packets == 0 && bench->error_beats == 0, name + ": poisoned packets or error beats");
}

// random jobs, data symbols replayed, random valid and ready on every host-facing port
void traffic_test(Bench* bench, const Options& options) {
  start(bench, options);
  JobLimits limits = limits_from(*bench, options);
  int count = static_cast<int>(options.number("jobs", 24));
  for (int index = 0; index < count; ++index) bench->add_job(new_job(bench, limits));
  if (!finish(bench, "traffic")) return;
  bench->check(bench->poisoned_packets == 0 && bench->error_beats == 0, "traffic: poisoned packets or error beats");
  if (limits.symbols_high > 1) bench->check(bench->replay_packets > 0, "traffic: no packet was replayed");
}

// Framing faults of the sample packets and header faults of the jobs. Poisoned
// packets must be poisoned by the engine and the detector in turn, and the
// vectors sent for a job with a header fault must leave the engine unmatched.
void faults_test(Bench* bench, const Options& options) {
  start(bench, options);
  JobLimits limits = limits_from(*bench, options);
  int count = static_cast<int>(options.number("jobs", 30));
  double share = options.real("fault_share", 0.5);
  static const SampleFault kSampleFaults[] = {SampleFault::kEarlyLast, SampleFault::kMissingLast,
                                              SampleFault::kTagChange, SampleFault::kSkipped};
  std::map<std::string, int> made;
  for (int index = 0; index < count; ++index) {
    ChainJob job = new_job(bench, limits);
    // the first jobs carry one fault of each kind, the rest at random
    int kind = index < 5 ? index : unit(bench) < share ? draw(bench, 0, 4) : -1;
    if (kind == 4) {
      add_header_fault(&job, bench->estimator_build, bench->rng);
    } else if (kind >= 0) {
      add_sample_fault(&job, kSampleFaults[kind], bench->next_tag(1), bench->rng);
    }
    if (kind >= 0) ++made[kind == 4 ? "header" : fault_text(kSampleFaults[kind])];
    bench->add_job(job);
  }
  // a clean job closes the run, so that a skipped packet is closed and every unmatched vector is sent
  bench->add_job(new_job(bench, limits));
  if (!finish(bench, "faults")) return;

  for (const auto& entry : made) std::printf("faults: %d jobs with %s\n", entry.second, entry.first.c_str());
  std::printf("faults: ERR of the estimator %s, of the engine %s, of the detector %s\n",
              hex(bench->estimator.err).c_str(), hex(bench->engine.err()).c_str(),
              hex(bench->detector.err_bits()).c_str());
  bench->check(bench->poisoned_packets > 0, "faults: no poisoned packet crossed the link");
  bench->check(bench->unmatched_vectors > 0, "faults: no vector of a job with a header fault was sent");
  bench->check(bench->estimator.err == 0xF, "faults: the stimulus did not raise every ERR bit of the estimator");
  bench->check(bench->engine.err() == (nks_qrd::kErrHeader | nks_qrd::kErrUnmatched),
               "faults: the engine's model does not give the header and unmatched bits alone");
  bench->check(bench->detector.err_bits() == (nks_qrd::kErrHeader | nks_qrd::kErrUnmatched),
               "faults: the chained detector model does not give the header and unmatched bits alone");
}

// the estimator's report port held low for long stretches
void report_hold_test(Bench* bench, const Options& options) {
  start(bench, options);
  bench->flow.rep.hold = static_cast<int>(options.number("rep_hold", 3000));
  JobLimits limits = limits_from(*bench, options);
  int count = static_cast<int>(options.number("jobs", 30));
  for (int index = 0; index < count; ++index) bench->add_job(new_job(bench, limits));
  if (!finish(bench, "report_hold")) return;
  std::printf("report_hold: report beats waited at the port in %ld cycles\n", bench->report_stall_cycles);
  bench->check(bench->reports == count, "report_hold: " + std::to_string(bench->reports) + " reports, not " +
                                            std::to_string(count));
}

// all three blocks reset in traffic, then traffic against freshly reset models
void reset_test(Bench* bench, const Options& options) {
  start(bench, options);
  JobLimits limits = limits_from(*bench, options);
  int resets = static_cast<int>(options.number("resets", 4));
  int per_round = static_cast<int>(options.number("jobs", 8));
  for (int round = 0; round <= resets && !bench->broken(); ++round) {
    for (int index = 0; index < per_round; ++index) bench->add_job(new_job(bench, limits));
    if (round == resets) break;
    bench->run(draw(bench, 200, 2500));
    int outstanding = bench->vectors_sent() - bench->beats_received();
    bench->reset(draw(bench, 1, 8));
    bench->check_first_access();
    std::printf("reset: reset %d at cycle %ld with %d LLR beats outstanding\n", round + 1, bench->cycle(),
                outstanding);
    configure(bench);
  }
  finish(bench, "reset");
}

}  // namespace

bool run_test(const std::string& name, Bench* bench, const Options& options) {
  static const std::map<std::string, std::function<void(Bench*, const Options&)>> tests = {
      {"rate", rate_test},
      {"traffic", traffic_test},
      {"faults", faults_test},
      {"report_hold", report_hold_test},
      {"reset", reset_test},
  };
  auto found = tests.find(name);
  if (found == tests.end()) return false;
  found->second(bench, options);
  return true;
}

}  // namespace nks_dmrs_chain
