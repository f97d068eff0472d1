#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "scenarios.h"
#include "stimulus.h"

namespace nks_dmrs_tb {

namespace {

int draw(Bench* bench, int low, int high) { return std::uniform_int_distribution<int>(low, high)(bench->rng); }

bool chance(Bench* bench, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(bench->rng) < probability;
}

void figure(const Bench& bench, const std::string& name, const std::string& value) {
  std::printf("figure: %s_%s %s\n", is_large(bench.build) ? "large" : "small", name.c_str(), value.c_str());
}

std::string fixed3(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.3f", value);
  return text;
}

// flows

void traffic_from(Bench* bench, const Options& options) {
  double valid = options.real("valid", 0.8);
  double ready = options.real("ready", 0.8);
  int valid_burst = static_cast<int>(options.number("valid_burst", 0));
  int ready_burst = static_cast<int>(options.number("ready_burst", 0));
  Traffic& traffic = bench->traffic;
  traffic.job.probability = options.real("job_valid", valid);
  traffic.job.burst = static_cast<int>(options.number("job_burst", valid_burst));
  traffic.smp.probability = options.real("smp_valid", valid);
  traffic.smp.burst = static_cast<int>(options.number("smp_burst", valid_burst));
  traffic.chan.probability = options.real("chan_ready", ready);
  traffic.chan.burst = static_cast<int>(options.number("chan_burst", ready_burst));
  traffic.rep.probability = options.real("rep_ready", ready);
  traffic.rep.burst = static_cast<int>(options.number("rep_burst", ready_burst));
  int low_cap = static_cast<int>(options.number("low_cap", 1000));
  for (Flow* flow : {&traffic.job, &traffic.smp, &traffic.chan, &traffic.rep}) flow->low_cap = low_cap;
  bench->set_watchdog(options.number("watchdog", std::max(5000L, 2L * low_cap + 1000)));
  bench->set_cycle_limit(options.number("cycle_limit", 3000000));
  traffic.idle_random = options.text("idle", "random") != "zero";
}

void set_all(Bench* bench, double valid, double ready) {
  Traffic& traffic = bench->traffic;
  traffic.job.probability = traffic.smp.probability = valid;
  traffic.chan.probability = traffic.rep.probability = ready;
  traffic.job.burst = traffic.smp.burst = traffic.chan.burst = traffic.rep.burst = 0;
}

// plans

nks_dmrs::JobOptions job_options_from(const Options& options) {
  nks_dmrs::JobOptions job;
  job.type = static_cast<int>(options.number("type", -1));
  job.duration = static_cast<int>(options.number("duration", -1));
  job.cdm = static_cast<int>(options.number("cdm", -1));
  job.smooth = static_cast<int>(options.number("smooth", -1));
  job.n0_mode = static_cast<int>(options.number("n0_mode", -1));
  job.start = static_cast<int>(options.number("start", -1));
  job.count_min = 1;
  job.count_max = 12;
  options.range("count", &job.count_min, &job.count_max);
  options.range("layers", &job.layers_min, &job.layers_max);
  options.range("antennas", &job.antennas_min, &job.antennas_max);
  job.spread_groups = options.has("spread");
  return job;
}

// Adds jobs with base tags counting up from a random start, so that the
// queued jobs never share one, and their sample packets in the same order.
class Plan {
 public:
  Plan(Bench* bench, const Options& options)
      : job_options(job_options_from(options)),
        style_name(options.text("style", "mixed")),
        scramble(options.real("scramble", 0.5)),
        bench_(bench),
        tag_(draw(bench, 0, 255)) {}

  nks_dmrs::JobOptions job_options;
  std::string style_name;
  double scramble;

  uint8_t next_tag() {
    tag_ = (tag_ + 1) & 0xFF;
    return static_cast<uint8_t>(tag_);
  }

  nks_dmrs::SampleStyle style() {
    nks_dmrs::SampleStyle style;
    if (style_name == "mixed") return nks_dmrs::random_style(bench_->rng);
    if (style_name == "random") style.kind = nks_dmrs::SampleKind::kRandom;
    if (style_name == "zero") style.kind = nks_dmrs::SampleKind::kZero;
    if (style_name == "full") style.kind = nks_dmrs::SampleKind::kFullScale;
    if (style_name == "extreme") style.kind = nks_dmrs::SampleKind::kExtreme;
    return style;
  }

  nks_dmrs::JobSpec job() {
    nks_dmrs::JobSpec spec = nks_dmrs::random_job(bench_->rng, bench_->build, job_options);
    spec.tag = next_tag();
    return spec;
  }

  int add(const nks_dmrs::JobSpec& spec) { return add(spec, nks_dmrs::sample_packet(spec, style(), bench_->rng)); }

  int add(const nks_dmrs::JobSpec& spec, const std::vector<nks_dmrs::SampleBeat>& beats) {
    JobItem item;
    item.beats = nks_dmrs::job_packet(spec);
    if (chance(bench_, scramble)) nks_dmrs::scramble_reserved(&item.beats, spec.layers, bench_->rng);
    item.note = nks_dmrs::describe(spec);
    int index = static_cast<int>(bench_->schedule.jobs.size());
    bench_->schedule.jobs.push_back(item);
    SampleItem samples;
    samples.beats = beats;
    samples.after = index;
    samples.block_beats = spec.double_symbol ? 24 : 12;
    bench_->schedule.samples.push_back(samples);
    return index;
  }

  // a job with a header fault, whose sample packet is still sent and discarded
  int add_faulty(nks_dmrs::HeaderFault fault) {
    nks_dmrs::JobSpec spec = job();
    JobItem item;
    item.beats = nks_dmrs::job_packet_faulty(spec, fault, bench_->build, bench_->rng);
    item.header_fault = true;
    item.note = nks_dmrs::fault_name(fault);
    int index = static_cast<int>(bench_->schedule.jobs.size());
    bench_->schedule.jobs.push_back(item);
    nks_dmrs::JobSpec sent = spec;
    sent.count = std::min(sent.count, 4);
    SampleItem samples;
    samples.beats = nks_dmrs::sample_packet(sent, style(), bench_->rng);
    samples.after = index;
    samples.clean = false;
    bench_->schedule.samples.push_back(samples);
    return index;
  }

  // sample beats of no waiting job
  void add_orphan(int after, int beats) {
    SampleItem samples;
    samples.beats = nks_dmrs::orphan_packet(static_cast<uint8_t>((tag_ + 128) & 0xFF), beats, bench_->rng);
    samples.after = after;
    samples.clean = false;
    bench_->schedule.samples.push_back(samples);
  }

 private:
  Bench* bench_;
  int tag_;
};

// legal jobs, and a share with one random header fault each
void add_jobs(Bench* bench, Plan* plan, int count, double faults) {
  const std::vector<nks_dmrs::HeaderFault>& all = nks_dmrs::header_faults();
  for (int index = 0; index < count; ++index) {
    if (chance(bench, faults)) {
      plan->add_faulty(all[static_cast<size_t>(draw(bench, 0, static_cast<int>(all.size()) - 1))]);
    } else {
      plan->add(plan->job());
    }
  }
}

void load(Bench* bench, const Scenario& scenario) {
  for (const ScenarioJob& job : scenario.jobs) {
    JobItem item;
    item.beats = job.beats;
    item.header_fault = job.header_fault;
    item.note = job.note;
    bench->schedule.jobs.push_back(item);
  }
  for (const ScenarioSamples& samples : scenario.samples) {
    SampleItem item;
    item.beats = samples.beats;
    item.after = samples.after;
    item.block_beats = samples.block_beats;
    item.clean = samples.clean;
    item.note = samples.note;
    bench->schedule.samples.push_back(item);
  }
}

// running

// background APB traffic while a test runs
struct Background {
  long read_period = 0;
  long mask_period = 0;
  long clear_period = 0;
  long enable_period = 0;
  long count_clear_period = 0;
  int enable_low_max = 300;
};

Background background_from(const Options& options) {
  Background background;
  background.read_period = options.number("apb_reads", 0);
  background.mask_period = options.number("mask_writes", 0);
  background.clear_period = options.number("err_clears", 0);
  background.enable_period = options.number("enable_toggles", 0);
  background.count_clear_period = options.number("count_clears", 0);
  background.enable_low_max = static_cast<int>(options.number("enable_low", 300));
  return background;
}

bool run_traffic(Bench* bench, const Background& background, long limit) {
  static const uint32_t kReadable[] = {reg::kId,       reg::kBuild,      reg::kCtrl,     reg::kStatus,
                                       reg::kErr,      reg::kIrqMask,    reg::kJobCount, reg::kBlockCount,
                                       reg::kSatCount, 0x018,            0x01C,          0x02C,
                                       0x100,          0xFFC};
  long stop = bench->cycle() + limit;
  long enable_at = -1;
  bench->settled = false;
  while (!bench->done() || enable_at >= 0) {
    if (!bench->apb_busy()) {
      if (enable_at >= 0 && bench->cycle() >= enable_at) {
        bench->apb_post_write(reg::kCtrl, 1, 0x1);
        enable_at = -1;
      } else if (enable_at < 0 && background.enable_period > 0 && chance(bench, 1.0 / background.enable_period)) {
        bench->apb_post_write(reg::kCtrl, 0, static_cast<uint8_t>(draw(bench, 0, 15) | 1));
        enable_at = bench->cycle() + draw(bench, 1, background.enable_low_max);
      } else if (background.mask_period > 0 && chance(bench, 1.0 / background.mask_period)) {
        bench->apb_post_write(reg::kIrqMask, static_cast<uint32_t>(bench->rng()), static_cast<uint8_t>(draw(bench, 0, 15)));
      } else if (enable_at < 0 && background.count_clear_period > 0 &&
                 chance(bench, 1.0 / background.count_clear_period)) {
        bench->apb_post_write(reg::kCtrl, 0x3, 0x1);
      } else if (background.clear_period > 0 && chance(bench, 1.0 / background.clear_period)) {
        bench->apb_post_write(reg::kErr, static_cast<uint32_t>(bench->rng()), static_cast<uint8_t>(draw(bench, 0, 15)));
      } else if (background.read_period > 0 && chance(bench, 1.0 / background.read_period)) {
        bench->apb_post_read(kReadable[draw(bench, 0, sizeof kReadable / sizeof kReadable[0] - 1)]);
      }
    }
    bench->step();
    if (bench->stopped()) break;
    if (bench->cycle() >= stop) {
      bench->check(false, "traffic did not finish within " + std::to_string(limit) + " cycles: " +
                              std::to_string(bench->schedule.jobs.size() - bench->jobs_sent()) + " job and " +
                              std::to_string(bench->schedule.samples.size() - bench->samples_sent()) +
                              " sample packets unsent, " + std::to_string(bench->model.channel.size()) +
                              " channel and " + std::to_string(bench->model.report.size()) +
                              " report beats expected");
      break;
    }
  }
  while (bench->apb_busy() && !bench->stopped()) bench->step();
  bench->run(4);
  bench->settled = true;
  return !bench->stopped() && bench->cycle() < stop;
}

// After the traffic: nothing more leaves, every expected beat was seen, and
// ERR, the counters, irq and STATUS agree with the model.
void finish(Bench* bench, bool expect_idle) {
  if (!bench->stopped()) {
    bench->settled = true;
    bench->run(300);
    nks_dmrs::Model& model = bench->model;
    bench->check(model.channel.empty() && model.report.empty(),
                 "the model still expects " + std::to_string(model.channel.size()) + " channel beats and " +
                     std::to_string(model.report.size()) + " report beats");
    bench->check(!bench->outputs_pending(), "the design sent beats that the model does not expect");
    for (uint32_t addr : {reg::kErr, reg::kJobCount, reg::kBlockCount, reg::kSatCount}) bench->apb_read(addr);
    bench->run(4);
    bool expected_irq = (model.err & bench->irq_mask()) != 0;
    if ((bench->irq_mask() & bench->err_uncertain()) == 0) {
      bench->check(bench->irq() == expected_irq, "irq " + std::to_string(bench->irq()) + " with ERR " +
                                                     hex32(model.err) + " and IRQ_MASK " + hex32(bench->irq_mask()));
    }
    if (expect_idle) {
      bool slverr = false;
      uint32_t status = bench->apb_read(reg::kStatus, &slverr, false);
      bench->check(status == kStatusIdle && !slverr, "STATUS reads " + hex32(status) + " once every job is done");
    }
  }
  std::printf("ERR %s, %llu reports, %llu good packets, %llu saturated entries in the model\n",
              hex32(bench->model.err).c_str(), static_cast<unsigned long long>(bench->model.job_count),
              static_cast<unsigned long long>(bench->model.block_count),
              static_cast<unsigned long long>(bench->model.sat_count));
  std::printf("%ld cycles, %ld job beats and %ld sample beats in, %ld channel beats and %ld report beats out, "
              "%ld resets, at most %ld reports owed\n",
              bench->cycle(), bench->job_beats_in, bench->sample_beats_in, bench->channel_beats_out,
              bench->report_beats_out, bench->resets, bench->most_reports_owed);
}

// At full rate with outputs ready every window forms one packet, so the
// packets must leave exactly one window apart after the first.
void measure_rate(Bench* bench, const std::string& name, int blocks) {
  if (!bench->timed) return;
  const std::vector<PacketRecord>& packets = bench->packets;
  bench->check(packets.size() == static_cast<size_t>(blocks) && packets.size() >= 3,
               std::to_string(packets.size()) + " packets of " + std::to_string(blocks) + " seen");
  if (packets.size() < 3) return;
  double per_block = static_cast<double>(packets.back().first_valid - packets.front().first_valid) /
                     static_cast<double>(packets.size() - 1);
  long narrow = 1L << 30;
  long wide = 0;
  size_t first_uneven = 0;
  for (size_t index = 1; index < packets.size(); ++index) {
    long spacing = packets[index].first_valid - packets[index - 1].first_valid;
    if (spacing != kWindow && first_uneven == 0) first_uneven = index;
    narrow = std::min(narrow, spacing);
    wide = std::max(wide, spacing);
  }
  figure(*bench, name, fixed3(per_block));
  std::printf("packet spacing %ld to %ld cycles over %zu packets\n", narrow, wide, packets.size());
  bench->check(per_block <= kWindow, "one block every " + fixed3(per_block) + " cycles, required " +
                                         std::to_string(kWindow));
  if (first_uneven > 0) {
    const PacketRecord& record = packets[first_uneven];
    bench->check(false, "packet " + std::to_string(first_uneven) + " (job " + std::to_string(record.job) + ", block " +
                            std::to_string(record.block) + ") follows the previous one by " +
                            std::to_string(record.first_valid - packets[first_uneven - 1].first_valid) + " cycles");
  }
}

// tests

struct Register {
  uint32_t addr;
  const char* name;
  bool writable;
  uint32_t reset;
};

std::vector<Register> register_table(const Bench& bench) {
  return {
      {reg::kId, "ID", false, kIdValue},
      {reg::kBuild, "BUILD", false, build_value(bench.build)},
      {reg::kCtrl, "CTRL", true, 0x1},
      {reg::kStatus, "STATUS", false, kStatusIdle},
      {reg::kErr, "ERR", true, 0x0},
      {reg::kIrqMask, "IRQ_MASK", true, 0x0},
      {reg::kJobCount, "JOB_COUNT", false, 0x0},
      {reg::kBlockCount, "BLOCK_COUNT", false, 0x0},
      {reg::kSatCount, "SAT_COUNT", false, 0x0},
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

// one fault of each kind between good jobs
void add_every_fault(Bench* bench, Plan* plan) {
  plan->add(plan->job());
  plan->add_faulty(nks_dmrs::HeaderFault::kLayersZero);
  plan->add(plan->job());

  nks_dmrs::JobSpec early = plan->job();
  early.count = std::max(early.count, 2);
  early.start = std::min(early.start, 2474 - early.count);
  std::vector<nks_dmrs::SampleBeat> beats = nks_dmrs::sample_packet(early, plan->style(), bench->rng);
  nks_dmrs::early_last(&beats, static_cast<int>(beats.size()) / 2);
  plan->add(early, beats);
  bench->schedule.samples.back().clean = false;

  int after = plan->add(plan->job());
  plan->add_orphan(after, draw(bench, 1, 30));
  plan->add(plan->job());

  nks_dmrs::JobSpec changed = plan->job();
  changed.count = std::max(changed.count, 2);
  changed.start = std::min(changed.start, 2474 - changed.count);
  beats = nks_dmrs::sample_packet(changed, plan->style(), bench->rng);
  int cut = draw(bench, 1, static_cast<int>(beats.size()) - 1);
  beats.resize(static_cast<size_t>(cut));
  plan->add(changed, beats);
  bench->schedule.samples.back().clean = false;
  plan->add(plan->job());
}

void regs_reset(Bench* bench, const Options& options) {
  traffic_from(bench, options);

  // a read whose access phase spans E0 completes at the edge after it
  ApbResult result = bench->reset_with_access(draw(bench, 2, 9), false, reg::kId, 0, true);
  bench->check(result.edge == bench->release_edge() + 1 && result.rdata == kIdValue && !result.slverr,
               "ID read spanning E0 completed " + std::to_string(result.edge - bench->release_edge()) +
                   " edges after E0 with " + hex32(result.rdata));
  check_reset_values(bench, "after the first reset");

  // unmapped addresses and read-only registers
  std::vector<uint32_t> unmapped = {0x018, 0x01C, 0x02C, 0x030, 0x040, 0x100, 0x7FC, 0x800, 0xFFC};
  for (int count = 0; count < 6; ++count) unmapped.push_back(static_cast<uint32_t>(draw(bench, 0x0B, 0x3FF) * 4));
  for (uint32_t addr : unmapped) {
    bool slverr = false;
    uint32_t value = bench->apb_read(addr, &slverr, false);
    bench->check(value == 0 && slverr, "read of unmapped " + hex32(addr) + " gave " + hex32(value) +
                                           (slverr ? "" : " without pslverr"));
    bench->check(bench->apb_write(addr, static_cast<uint32_t>(bench->rng())),
                 "write to unmapped " + hex32(addr) + " without pslverr");
  }
  for (const Register& entry : register_table(*bench)) {
    if (entry.writable) continue;
    bench->check(bench->apb_write(entry.addr, ~entry.reset, 0xF), std::string("write to read-only ") + entry.name +
                                                                     " without pslverr");
  }
  check_reset_values(bench, "after writes to read-only and unmapped addresses");

  // byte strobes and reserved bits
  for (int round = 0; round < 10; ++round) {
    uint32_t value = static_cast<uint32_t>(bench->rng());
    uint8_t strb = static_cast<uint8_t>(draw(bench, 0, 15));
    uint32_t before = bench->apb_read(reg::kIrqMask);
    bench->apb_write(reg::kIrqMask, value, strb);
    uint32_t after = bench->apb_read(reg::kIrqMask);
    uint32_t expected = (strb & 1) ? value & 0xF : before;
    bench->check(after == expected, "IRQ_MASK reads " + hex32(after) + " after writing " + hex32(value) +
                                        " with pstrb " + std::to_string(strb) + ", expected " + hex32(expected));
  }
  bench->apb_write(reg::kCtrl, 0x0, 0xE);
  bench->check(bench->apb_read(reg::kCtrl) == 1, "CTRL changed by a write without pstrb bit 0");
  bench->apb_write(reg::kIrqMask, 0);

  // every fault kind, then irq and write-one-to-clear per bit
  Plan plan(bench, options);
  add_every_fault(bench, &plan);
  run_traffic(bench, Background(), 400000);
  bench->run(40);
  bench->check(bench->model.err == 0xF, "the faults raised ERR " + hex32(bench->model.err) + " in the model");
  bench->apb_read(reg::kErr);
  for (int bit = 0; bit < 4 && !bench->stopped(); ++bit) {
    bench->apb_write(reg::kIrqMask, 1u << bit);
    bench->run(3);
    bench->check(bench->irq(), "irq low with ERR bit " + std::to_string(bit) + " set and enabled");
    bench->apb_write(reg::kErr, 1u << bit, 0xE);
    bench->apb_read(reg::kErr);
    bench->apb_write(reg::kErr, (1u << bit) | 0xFFFFFFF0u, 0x1);
    bench->apb_read(reg::kErr);
    bench->run(3);
    bench->check(!bench->irq(), "irq high after ERR bit " + std::to_string(bit) + " was cleared");
  }
  bench->apb_write(reg::kIrqMask, 0);

  // counters and their clear
  for (uint32_t addr : {reg::kJobCount, reg::kBlockCount}) {
    bench->check(bench->apb_read(addr) > 0, "counter " + hex32(addr) + " did not count");
  }
  bench->apb_write(reg::kCtrl, 0x3, 0xE);
  bench->apb_read(reg::kJobCount);
  bench->apb_write(reg::kCtrl, 0x3, 0x1);
  for (uint32_t addr : {reg::kJobCount, reg::kBlockCount, reg::kSatCount}) {
    bench->check(bench->apb_read(addr, nullptr, false) == 0, "counter " + hex32(addr) + " not cleared");
  }
  bench->check(bench->apb_read(reg::kCtrl) == 1, "CTRL bit 1 does not read 0, or enable changed");

  // a reset in traffic returns every field, and a write set up at E0 takes effect at once
  plan.add_faulty(nks_dmrs::HeaderFault::kCountZero);
  for (int index = 0; index < 3; ++index) plan.add(plan.job());
  bench->settled = false;
  bench->run(draw(bench, 100, 400));
  bench->apb_write(reg::kIrqMask, 0xA);
  bench->apb_write(reg::kCtrl, 0);
  bench->run(draw(bench, 0, 20));
  bench->traffic.job_limit = bench->jobs_sent();
  bench->settled = true;
  result = bench->reset_with_access(draw(bench, 1, 4), true, reg::kIrqMask, 0x5, false);
  bench->check(result.edge == bench->release_edge() + 1 && !result.slverr,
               "IRQ_MASK write set up at E0 completed " + std::to_string(result.edge - bench->release_edge()) +
                   " edges after E0");
  bench->check(bench->apb_read(reg::kIrqMask) == 0x5, "IRQ_MASK lost the write set up at E0");
  bench->apb_write(reg::kIrqMask, 0);
  check_reset_values(bench, "after a reset with every register changed");
  bench->traffic.job_limit = -1;
  run_traffic(bench, Background(), 400000);
  finish(bench, true);
}

void traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, options);
  add_jobs(bench, &plan, static_cast<int>(options.number("jobs", 40)), options.real("faults", 0.0));
  bench->reset(draw(bench, 1, 5));
  bench->apb_write(reg::kIrqMask, static_cast<uint32_t>(options.number("irq_mask", 0xF)));
  run_traffic(bench, background_from(options), options.number("limit", 2000000));
  finish(bench, true);
}

void scenario(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  std::string name = options.text("scenario", "");
  Scenario made;
  if (!make_scenario(name, bench->build, bench->rng(), &made)) {
    bench->check(false, "no scenario named '" + name + "'");
    return;
  }
  std::printf("scenario %s: %s\n", name.c_str(), scenario_summary(name).c_str());
  if (made.full_rate) set_all(bench, 1.0, 1.0);
  if (made.hold_report && !options.has("rep_ready")) {
    bench->traffic.rep.hold = static_cast<int>(options.number("stretch", 1500));
    bench->set_watchdog(bench->traffic.rep.hold + 2000);
  }
  load(bench, made);
  bench->reset(draw(bench, 1, 5));
  bench->apb_write(reg::kIrqMask, 0xF);
  Background background = background_from(options);
  if (made.full_rate) background.enable_period = 0;
  run_traffic(bench, background, options.number("limit", 3000000));
  if (made.full_rate) {
    int blocks = 0;
    for (const ScenarioJob& job : made.jobs) {
      if (!job.header_fault && job.beats.size() > 1) blocks += static_cast<int>(job.beats[1].data >> 32 & 0x1FF);
    }
    measure_rate(bench, "cycles_per_block_" + name, blocks);
  }
  bench->check((bench->err_raised & made.err) == made.err,
               "the scenario should raise ERR " + hex32(made.err) + ", the model raised " + hex32(bench->err_raised));
  finish(bench, true);
}

// Each output is held low for long stretches. A held report port must stop
// admission at its eight entries rather than lose a report, and admission must
// resume once it is released.
void hold(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  std::string port = options.text("port", "rep");
  int stretch = static_cast<int>(options.number("stretch", 2000));
  for (Flow* flow : {&bench->traffic.chan, &bench->traffic.rep}) flow->low_cap = stretch;
  Flow* held = port == "chan" ? &bench->traffic.chan : &bench->traffic.rep;
  held->hold = stretch;
  bench->set_watchdog(stretch + 2000);

  Plan plan(bench, options);
  if (port == "rep") {
    plan.job_options.count_min = 1;
    plan.job_options.count_max = static_cast<int>(options.number("count_max", 1));
  }
  double faults = options.real("faults", 0.0);
  add_jobs(bench, &plan, static_cast<int>(options.number("jobs", 60)), faults);
  bench->reset(3);
  run_traffic(bench, background_from(options), options.number("limit", 3000000));
  finish(bench, true);
  figure(*bench, "reports_owed_" + port + "_held", std::to_string(bench->most_reports_owed));
  // header-faulted jobs hold report entries without a packet to show it
  if (port == "rep" && faults == 0.0) {
    bench->check(bench->most_reports_owed >= kReportEntries - 1,
                 "the held report port never filled the report entries (at most " +
                     std::to_string(bench->most_reports_owed) + " owed), so the test proves little");
  }
}

// CTRL enable cleared in the middle of a sample packet and set again. Work
// already accepted still leaves while the inputs are closed.
void enable(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, options);
  int count = static_cast<int>(options.number("jobs", 16));
  for (int index = 0; index < count; ++index) plan.add(plan.job());
  bench->reset(3);
  bool drains = plan.job_options.smooth == 0 && plan.job_options.n0_mode != 1;
  int toggles = 0;
  long stop = bench->cycle() + options.number("limit", 2000000);
  bench->settled = false;
  while (!bench->done() && !bench->stopped() && bench->cycle() < stop) {
    bench->step();
    if (!chance(bench, 1.0 / options.number("toggle_period", 400))) continue;

    bench->apb_write(reg::kCtrl, 0, static_cast<uint8_t>(draw(bench, 0, 15) | 1));
    long closed = bench->cycle();
    int low = draw(bench, 1, static_cast<int>(options.number("enable_low", 800)));
    bench->run(low);
    if (drains && low > 600 && bench->traffic.chan.probability >= 1.0 && bench->traffic.rep.probability >= 1.0) {
      bench->check(bench->model.channel.empty() && bench->model.report.empty(),
                   "accepted blocks still held " + std::to_string(bench->cycle() - closed) +
                       " cycles after enable was cleared");
    }
    bench->apb_read(reg::kStatus);
    bench->apb_write(reg::kCtrl, 1, 0x1);
    ++toggles;
  }
  bench->check(bench->cycle() < stop, "traffic did not finish");
  bench->run(4);
  bench->settled = true;
  figure(*bench, "enable_toggles", std::to_string(toggles));
  finish(bench, true);
}

// Resets of random length in mid-traffic, each followed by an APB access and
// stream beats offered in the first cycle after it.
void reset_traffic(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, options);
  add_jobs(bench, &plan, static_cast<int>(options.number("jobs", 60)), options.real("faults", 0.0));
  bench->reset(3);
  int resets = static_cast<int>(options.number("resets", 8));
  long earliest = 1L << 30;
  int gap = static_cast<int>(options.number("reset_gap", 1500));
  Background background = background_from(options);
  for (int index = 0; index < resets && !bench->stopped(); ++index) {
    long at = bench->cycle() + draw(bench, 20, gap);
    bench->settled = false;
    while (bench->cycle() < at && !bench->done() && !bench->stopped()) bench->step();
    bench->settled = true;
    int cycles = draw(bench, 1, 12);
    static const uint32_t kAddresses[] = {reg::kErr, reg::kStatus, reg::kJobCount, reg::kCtrl, reg::kIrqMask};
    uint32_t addr = kAddresses[draw(bench, 0, 4)];
    bool write = addr == reg::kIrqMask;
    bool spanning = chance(bench, 0.5);
    ApbResult result = bench->reset_with_access(cycles, write, addr, 0x9, spanning);
    long e0 = bench->release_edge();
    for (int count = 0; count < 40 && bench->first_job_edge < 0 && !bench->stopped(); ++count) bench->step();
    if (bench->first_job_edge >= 0) earliest = std::min(earliest, bench->first_job_edge - e0);
    bench->check(result.edge == e0 + 1, "APB access around reset completed " + std::to_string(result.edge - e0) +
                                            " edges after E0");
    uint32_t expected = 0;
    if (addr == reg::kStatus) expected = kStatusIdle;
    if (addr == reg::kCtrl) expected = 1;
    if (!write) {
      bench->check(result.rdata == expected && !result.slverr, "read of " + hex32(addr) + " after reset gave " +
                                                                  hex32(result.rdata));
    } else {
      bench->check(bench->apb_read(reg::kIrqMask) == 0x9, "IRQ_MASK write at E0 + 1 was lost");
    }
  }
  run_traffic(bench, background, options.number("limit", 2000000));
  bench->check(bench->resets == resets + 1, "only " + std::to_string(bench->resets - 1) + " resets in traffic");
  if (earliest < (1L << 30)) figure(*bench, "first_job_beat_after_e0", std::to_string(earliest));
  finish(bench, true);
}

// After a reset with the clock stopped: the access set up at E0 completes at
// the edge after it with the reset value, and the counters, ERR, CTRL and
// IRQ_MASK read as reset while traffic starts again.
void stopped_reset_and_check(Bench* bench, const StoppedReset& form, const std::string& name) {
  std::vector<Register> table = register_table(*bench);
  int pick = draw(bench, 0, static_cast<int>(table.size()));
  bool write = pick == static_cast<int>(table.size());
  uint32_t addr = write ? reg::kIrqMask : table[static_cast<size_t>(pick)].addr;
  bench->settled = true;
  ApbResult result = bench->stopped_clock_reset(form, write, addr, 0x9);
  long e0 = bench->release_edge();
  std::printf("%s reset: rst_n %s, rose after %d of %d half periods with the clock low, E0 at edge %ld, %s of %s\n",
              name.c_str(), form.power_up ? "low from time zero" : form.fall_while_high ? "fell with the clock high" : "fell with the clock low",
              std::min(form.release_half, form.low_halves), form.low_halves, e0, write ? "write" : "read",
              hex32(addr).c_str());

  std::string access = (write ? "write to " : "read of ") + hex32(addr) + " set up at E0 after the " + name + " reset";
  bench->check(result.edge == e0 + 1, access + " completed " + std::to_string(result.edge - e0) + " edges after E0");
  bench->check(!result.slverr, access + " gave pslverr");
  if (!write) {
    uint32_t expected = table[static_cast<size_t>(pick)].reset;
    bench->check(result.rdata == expected, access + " gave " + hex32(result.rdata) + ", reset value " + hex32(expected));
  }

  // no job can end this soon after E0, so the counters must still read zero
  const uint64_t counted[] = {bench->model.job_count, bench->model.block_count, bench->model.sat_count};
  const uint32_t counters[] = {reg::kJobCount, reg::kBlockCount, reg::kSatCount};
  for (int index = 0; index < 3; ++index) {
    bench->check(counted[index] == 0, "the model counted before the counters were read after the " + name + " reset");
    uint32_t value = bench->apb_read(counters[index], nullptr, false);
    bench->check(value == 0, hex32(counters[index]) + " reads " + hex32(value) + " after the " + name + " reset");
  }
  uint32_t mask = bench->apb_read(reg::kIrqMask, nullptr, false);
  bench->check(mask == (write ? 0x9u : 0u), "IRQ_MASK reads " + hex32(mask) + " after the " + name + " reset");
  uint32_t ctrl = bench->apb_read(reg::kCtrl, nullptr, false);
  bench->check(ctrl == 1, "CTRL reads " + hex32(ctrl) + " after the " + name + " reset");
  uint32_t err = bench->apb_read(reg::kErr, nullptr, false);
  bench->check(err == 0, "ERR reads " + hex32(err) + " after the " + name + " reset");
}

StoppedReset stopped_form(Bench* bench) {
  StoppedReset form;
  form.fall_while_high = chance(bench, 0.5);
  form.low_halves = 6;
  form.release_half = draw(bench, 1, 6);
  return form;
}

// Resets while the clock is stopped low: rst_n low from time zero until the
// clock first starts (+power_up), and resets in traffic after the outputs have
// drained (+drained) or with beats in flight (+in_flight), in random order.
// Each is followed by an access set up at E0 and traffic against a fresh model.
void stopped_clock_reset(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  Plan plan(bench, options);
  int jobs = static_cast<int>(options.number("jobs", 40));
  add_jobs(bench, &plan, jobs, 0.0);
  int gap = static_cast<int>(options.number("reset_gap", 600));

  if (bench->powered_up()) {
    StoppedReset form;
    form.power_up = true;
    form.low_halves = draw(bench, 2, 12);
    form.release_half = draw(bench, 1, form.low_halves);
    stopped_reset_and_check(bench, form, "power-up");
  } else {
    bench->reset(3);
  }

  std::vector<bool> drained(static_cast<size_t>(options.number("drained", 0)), true);
  drained.resize(drained.size() + static_cast<size_t>(options.number("in_flight", 0)), false);
  std::shuffle(drained.begin(), drained.end(), bench->rng);
  // The job stream is kept no further ahead of the samples than the queue lets
  // the design take, so that the loopback, which has no queue, keeps jobs for
  // the later resets too.
  auto advance = [bench]() {
    bench->traffic.job_limit = bench->samples_sent() + kQueueEntries + 2;
    bench->step();
  };

  for (bool after_drain : drained) {
    if (bench->stopped()) break;
    bench->settled = false;
    long until = bench->cycle() + draw(bench, 50, gap);
    while (!bench->stopped() && !bench->done() && (bench->cycle() < until || bench->reports_out == 0)) advance();

    if (after_drain) {
      bench->traffic.job_limit = bench->jobs_sent();
      long stop = bench->cycle() + 20000;
      while (!bench->stopped() && !bench->drained() && bench->cycle() < stop) bench->step();
      bench->check(bench->drained(), "outputs still owed 20000 cycles after the job stream was held");
      long drained_edge = bench->cycle();
      bench->settled = true;
      bench->apb_write(reg::kIrqMask, static_cast<uint32_t>(draw(bench, 1, 15)));
      if (chance(bench, 0.5)) bench->apb_write(reg::kCtrl, 0);
      bench->check(bench->apb_read(reg::kJobCount) > 0, "no report counted before the reset");
      bench->run(draw(bench, 0, 4));
      bench->traffic.job_limit = -1;
      std::printf("outputs drained %ld cycles before the reset\n", bench->cycle() - drained_edge);
    } else {
      if (chance(bench, 0.5)) bench->apb_write(reg::kIrqMask, static_cast<uint32_t>(draw(bench, 1, 15)));
      long stop = bench->cycle() + 20000;
      int extra = draw(bench, 0, 20);
      while (!bench->stopped() && !bench->done() && bench->cycle() < stop && (!bench->outputs_pending() || extra-- > 0)) {
        advance();
      }
      bench->check(bench->outputs_pending(), "no output beat in flight for the reset");
      std::printf("%zu channel and %zu report beats owed at the reset\n", bench->model.channel.size(),
                  bench->model.report.size());
      bench->traffic.job_limit = -1;
    }
    bench->check(bench->jobs_sent() < jobs, "no job left for the traffic after the reset");
    stopped_reset_and_check(bench, stopped_form(bench), after_drain ? "drained" : "in-flight");
  }

  run_traffic(bench, background_from(options), options.number("limit", 2000000));
  bench->check(bench->resets == static_cast<long>(drained.size()) + 1,
               std::to_string(bench->resets) + " resets, expected " + std::to_string(drained.size() + 1));
  finish(bench, true);
}

// Discarded runs that end at the next packet's first beat rather than at a
// TLAST: the packet of a job with a header fault, and an orphan packet. Jobs
// are let out one at a time, so that the faulty job is alone in the queue and
// its first sample beat is taken in the cycle after its job packet ends.
void discard_cuts(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  bench->traffic.job.probability = bench->traffic.smp.probability = 1.0;
  bench->traffic.job.burst = bench->traffic.smp.burst = 0;
  Plan plan(bench, options);
  std::vector<bool> orphan;
  const std::vector<nks_dmrs::HeaderFault>& faults = nks_dmrs::header_faults();
  int rounds = static_cast<int>(options.number("rounds", 20));
  for (int round = 0; round < rounds; ++round) {
    plan.add(plan.job());

    plan.add_faulty(faults[static_cast<size_t>(draw(bench, 0, static_cast<int>(faults.size()) - 1))]);
    std::vector<nks_dmrs::SampleBeat>& faulty = bench->schedule.samples.back().beats;
    faulty.resize(static_cast<size_t>(draw(bench, 1, static_cast<int>(faulty.size()))));
    faulty.back().last = false;

    int after = plan.add(plan.job());
    plan.add_orphan(after, draw(bench, 1, 30));
    bench->schedule.samples.back().beats.back().last = false;
    orphan.resize(bench->schedule.samples.size(), false);
    orphan.back() = true;
  }
  plan.add(plan.job());
  orphan.resize(bench->schedule.samples.size(), false);

  // A job starts once every sample packet of the jobs before it has been sent.
  // An orphan's first beat waits for a queued job, so it does not hold the next one.
  std::vector<int> gate(bench->schedule.jobs.size(), 0);
  for (size_t job = 0; job < gate.size(); ++job) {
    for (size_t index = 0; index < orphan.size(); ++index) {
      if (!orphan[index] && bench->schedule.samples[index].after < static_cast<int>(job)) {
        gate[job] = static_cast<int>(index) + 1;
      }
    }
  }

  bench->reset(3);
  bench->apb_write(reg::kIrqMask, 0xF);
  bench->settled = false;
  bench->traffic.job_limit = 0;
  long stop = bench->cycle() + options.number("limit", 400000);
  while (!bench->done() && !bench->stopped() && bench->cycle() < stop) {
    size_t next = static_cast<size_t>(bench->jobs_sent());
    if (next < gate.size() && bench->samples_sent() >= gate[next]) bench->traffic.job_limit = static_cast<int>(next) + 1;
    bench->step();
  }
  bench->traffic.job_limit = -1;
  bench->check(bench->cycle() < stop, "traffic did not finish");
  bench->run(4);
  bench->settled = true;
  uint32_t raised = 0x1 | 0x4 | 0x8;
  bench->check((bench->err_raised & raised) == raised,
               "the cuts should raise ERR " + hex32(raised) + ", the model raised " + hex32(bench->err_raised));
  finish(bench, true);
}

// jobs of the counts in +counts (cycled), sent ahead with every valid and ready high
void rate(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  bench->set_watchdog(3000);
  Plan plan(bench, options);
  std::vector<int> counts;
  {
    std::string text = options.text("counts", "1");
    size_t position = 0;
    while (position <= text.size()) {
      size_t comma = text.find(',', position);
      if (comma == std::string::npos) comma = text.size();
      counts.push_back(std::stoi(text.substr(position, comma - position)));
      position = comma + 1;
    }
  }
  int blocks = static_cast<int>(options.number("blocks", 240));
  int total = 0;
  for (size_t index = 0; total < blocks; ++index) {
    int count = counts[index % counts.size()];
    plan.job_options.count_min = plan.job_options.count_max = count;
    plan.add(plan.job());
    total += count;
  }
  bench->reset(4);
  run_traffic(bench, Background(), 40L * total + 20000);
  finish(bench, true);

  std::string sizes = options.text("counts", "1");
  if (sizes.find(',') != std::string::npos) sizes = "mixed";
  measure_rate(bench, "cycles_per_block_" + options.text("duration", "any") + "_symbol_" + sizes, total);
}

// Blocks paced one per window (or at full input rate with +pace=0), outputs
// ready: each packet's first cycle of chan_tvalid against its block's last
// sample beat.
void latency(Bench* bench, const Options& options) {
  set_all(bench, 1.0, 1.0);
  bench->traffic.pace = static_cast<int>(options.number("pace", kWindow));
  bench->set_watchdog(3000);
  Plan plan(bench, options);
  int count = static_cast<int>(options.number("jobs", 24));
  for (int index = 0; index < count; ++index) plan.add(plan.job());
  bench->reset(4);
  run_traffic(bench, Background(), 2000000);
  finish(bench, true);

  const std::vector<PacketRecord>& packets = bench->packets;
  const std::vector<long>& ends = bench->block_last_edges;
  bench->check(packets.size() == ends.size() && !packets.empty(),
               std::to_string(packets.size()) + " packets for " + std::to_string(ends.size()) + " blocks");
  size_t measured = std::min(packets.size(), ends.size());
  if (measured == 0) return;
  long low = 1L << 30;
  long high = -(1L << 30);
  for (size_t index = 0; index < measured; ++index) {
    long value = packets[index].first_valid - ends[index];
    low = std::min(low, value);
    high = std::max(high, value);
  }
  std::string name = bench->traffic.pace > 0 ? "latency_paced" : "latency_full_rate";
  figure(*bench, name, std::to_string(low) + (high != low ? " to " + std::to_string(high) : ""));
  std::printf("latency from the last sample beat to chan_tvalid: %ld to %ld cycles over %zu blocks\n", low, high,
              measured);
  // a slower pace delays a block that waits for its next block, so only one window is fixed
  if (bench->traffic.pace > kWindow) return;
  if (bench->traffic.pace == kWindow) {
    bench->check(low == high, "latency varies from " + std::to_string(low) + " to " + std::to_string(high));
    bench->check(high <= kLatencyLimit, "latency " + std::to_string(high) + " is over " + std::to_string(kLatencyLimit));
    return;
  }

  // at full input rate admissions follow one per window, so packets do too
  long first_latency = packets[0].first_valid - ends[0];
  bench->check(first_latency <= kLatencyLimit, "first block's latency " + std::to_string(first_latency) + " is over " +
                                                   std::to_string(kLatencyLimit));
  int uneven = 0;
  for (size_t index = 1; index < packets.size(); ++index) {
    long spacing = packets[index].first_valid - packets[index - 1].first_valid;
    long arrival = ends[index] - ends[index - 1];
    if (spacing != kWindow && arrival <= kWindow && uneven++ == 0) {
      bench->check(false, "packets " + std::to_string(index - 1) + " and " + std::to_string(index) + " are " +
                              std::to_string(spacing) + " cycles apart, blocks ending " + std::to_string(arrival) +
                              " apart");
    }
  }
}

}  // namespace

bool run_test(const std::string& name, Bench* bench, const Options& options) {
  static const std::map<std::string, std::function<void(Bench*, const Options&)>> tests = {
      {"regs_reset", regs_reset}, {"traffic", traffic}, {"scenario", scenario},     {"hold", hold},
      {"enable", enable},         {"reset", reset_traffic}, {"rate", rate},       {"latency", latency},
      {"discard_cuts", discard_cuts}, {"stopped_clock_reset", stopped_clock_reset},
  };
  auto found = tests.find(name);
  if (found == tests.end()) return false;
  found->second(bench, options);
  return true;
}

}  // namespace nks_dmrs_tb
