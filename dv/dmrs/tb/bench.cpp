#include "bench.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <sstream>
#include <stdexcept>

#ifndef NKS_DMRS_LOOPBACK_ONLY
#include "Vnks_dmrs_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif
#endif

namespace nks_dmrs_tb {

namespace {

constexpr int kMessageLimit = 12;

nks_dmrs::SampleBeat unpack(const Pins& pins) {
  nks_dmrs::SampleBeat beat;
  for (int antenna = 0; antenna < 8; ++antenna) {
    beat.part[2 * antenna] = static_cast<int16_t>(pins.smp_tdata[antenna] & 0xFFFF);
    beat.part[2 * antenna + 1] = static_cast<int16_t>(pins.smp_tdata[antenna] >> 16);
  }
  beat.tag = pins.smp_tuser;
  beat.last = pins.smp_tlast;
  return beat;
}

std::string text_of(const nks_dmrs::Beat& beat) { return hex(beat.data) + (beat.last ? " last" : ""); }

}  // namespace

uint32_t build_value(const nks_dmrs::Build& build) {
  return static_cast<uint32_t>(build.layers) | static_cast<uint32_t>(build.antennas) << 4 |
         static_cast<uint32_t>(kQueueEntries) << 8 | static_cast<uint32_t>(kChannelCredits) << 12 |
         static_cast<uint32_t>(kReportEntries) << 16;
}

bool is_large(const nks_dmrs::Build& build) { return build.layers == nks_dmrs::build_large().layers; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// options

Options::Options(int argc, char** argv) {
  for (int index = 1; index < argc; ++index) {
    std::string word = argv[index];
    if (word.size() < 2 || word[0] != '+' || word.rfind("+verilator+", 0) == 0) continue;
    size_t equals = word.find('=');
    if (equals == std::string::npos) {
      values_[word.substr(1)] = "1";
    } else {
      values_[word.substr(1, equals - 1)] = word.substr(equals + 1);
    }
  }
}

std::string Options::text(const std::string& name, const std::string& fallback) const {
  auto found = values_.find(name);
  return found == values_.end() ? fallback : found->second;
}

long Options::number(const std::string& name, long fallback) const {
  auto found = values_.find(name);
  return found == values_.end() ? fallback : std::stol(found->second, nullptr, 0);
}

double Options::real(const std::string& name, double fallback) const {
  auto found = values_.find(name);
  return found == values_.end() ? fallback : std::stod(found->second);
}

void Options::range(const std::string& name, int* low, int* high) const {
  auto found = values_.find(name);
  if (found == values_.end()) return;
  size_t colon = found->second.find(':');
  *low = std::stoi(found->second.substr(0, colon));
  *high = colon == std::string::npos ? *low : std::stoi(found->second.substr(colon + 1));
}

bool Flow::next(std::mt19937_64* rng) {
  if (hold > 0) {
    if (run <= 0) {
      level = !level;
      run = level ? std::uniform_int_distribution<int>(1, std::max(1, hold / 4))(*rng) : hold;
    }
    --run;
    return level;
  }
  auto chance = [rng](double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(*rng) < probability;
  };
  if (probability >= 1.0) {
    level = true;
  } else if (probability <= 0.0) {
    level = false;
  } else if (burst > 0) {
    if (run <= 0) {
      level = chance(probability);
      run = std::uniform_int_distribution<int>(1, burst)(*rng);
    }
    --run;
    if (low >= low_cap) level = true;
  } else {
    level = low >= low_cap || chance(probability);
  }
  low = level ? 0 : low + 1;
  return level;
}

// bench

Bench::Bench(const nks_dmrs::Build& build_in, std::unique_ptr<Device> device, uint64_t seed, bool power_up)
    : build(build_in), model(build_in), rng(seed), device_(std::move(device)) {
  // start released, so that the first reset has a falling edge to act on
  pins_ = Pins();
  pins_.rst_n = true;
  if (!power_up) {
    eval();
    return;
  }

  // Both simulators take an input's first value as its old value, so a reset
  // low from the first evaluation would reset nothing. rst_n is therefore shown
  // high once at time zero without advancing time, as a four-state simulator
  // sees it fall from unknown.
  device_->settle(&pins_);
  pins_.rst_n = false;
  eval();
  powered_up_ = true;
}

Bench::~Bench() { device_->final(); }

bool Bench::open_trace(const std::string& path) { return device_->open_trace(path); }

void Bench::eval() {
  device_->eval(&pins_);
  device_->dump(static_cast<uint64_t>(cycle_) * 2 + (pins_.clk ? 1 : 0));
}

void Bench::check(bool ok, const std::string& what) {
  if (ok) {
    ++passed_;
    return;
  }
  ++failed_;
  if (messages_++ < kMessageLimit) {
    std::printf("FAIL cycle %ld: %s\n", cycle_, what.c_str());
  } else if (messages_ == kMessageLimit + 1) {
    std::printf("further failures not shown\n");
  }
}

bool Bench::all_sent() const {
  return next_job_ >= static_cast<int>(schedule.jobs.size()) &&
         next_sample_ >= static_cast<int>(schedule.samples.size()) && !job_valid_ && !smp_valid_;
}

bool Bench::outputs_pending() const {
  return !model.channel.empty() || !model.report.empty() || !seen_chan_.empty() || !seen_rep_.empty() ||
         port_chan_beat_ != 0;
}

bool Bench::drained() const {
  bool samples_sent = next_sample_ >= static_cast<int>(schedule.samples.size()) ||
                      schedule.samples[next_sample_].after >= jobs_ended_;
  return next_job_beat_ == 0 && !job_valid_ && next_sample_beat_ == 0 && !smp_valid_ && samples_sent &&
         !outputs_pending();
}

// reset

// Job packets restart at a packet boundary. Jobs that ended before the reset
// were discarded with it, so their sample packets are not sent.
void Bench::restart_streams() {
  next_job_beat_ = 0;
  jobs_ended_ = next_job_;
  job_valid_ = false;
  if (next_sample_beat_ > 0) ++next_sample_;
  while (next_sample_ < static_cast<int>(schedule.samples.size()) && schedule.samples[next_sample_].after < next_job_) {
    ++next_sample_;
  }
  next_sample_beat_ = 0;
  smp_valid_ = false;
  block_end_edge_ = -1;
  quiet_cycles_ = 0;
}

void Bench::enter_reset() {
  pins_.rst_n = false;
  pins_.job_tvalid = false;
  pins_.smp_tvalid = false;
  pins_.psel = false;
  pins_.penable = false;
  eval();
  restart_state();
}

void Bench::restart_state() {
  in_reset_ = true;
  ++resets;
  model.reset();
  packets.clear();
  accepted.clear();
  block_last_edges.clear();
  reports_out = 0;
  good_packets_out = 0;
  saturated_out = 0;
  seen_chan_.clear();
  seen_rep_.clear();
  chan_packet_ = 0;
  chan_beat_ = 0;
  rep_packet_ = 0;
  rep_beat_ = 0;
  port_chan_beat_ = 0;
  mapped_job_ = 0;
  mapped_block_ = 0;
  jobs_out_ = 0;
  good_reports_out_ = 0;
  chan_held_ = Held();
  rep_held_ = Held();
  restart_streams();
  apb_state_ = ApbState::kIdle;
  apb_queued_ = false;
  apb_result_ = ApbResult();
  enable_ = true;
  disable_edge_ = -1;
  enable_edge_ = -100;
  irq_mask_ = 0;
  for (long& edge : err_raised_) edge = -100;
  err_uncertain_ = 0;
  err_early_ = 0;
  early_cleared_ = 0;
  early_item_ = -1;
  for (uint64_t& count : early_counts_) count = 0;
  for (uint64_t& count : count_slack_) count = 0;
  irq_expected_ = 0;
  irq_stable_ = 0;
  first_job_edge = -1;
}

// the ports must ignore whatever is offered in reset
void Bench::offer_noise() {
  pins_.job_tvalid = rng() & 1;
  pins_.job_tdata = rng();
  pins_.job_tlast = rng() & 1;
  pins_.smp_tvalid = rng() & 1;
  pins_.smp_tuser = rng() & 0xFF;
  pins_.smp_tlast = rng() & 1;
  for (uint32_t& word : pins_.smp_tdata) word = static_cast<uint32_t>(rng());
  pins_.chan_tready = rng() & 1;
  pins_.rep_tready = rng() & 1;
}

void Bench::watch_assertions() {
  int errors = device_->new_errors();
  if (errors > 0) check(false, "design assertion failed (" + std::to_string(errors) + ")");
}

void Bench::start_reset(int cycles, bool apb_setup) {
  enter_reset();
  for (int count = 0; count < cycles; ++count) {
    offer_noise();
    if (apb_setup && count == cycles - 1) {
      // the setup phase ends at the last edge in reset, so the access phase spans E0
      apb_state_ = ApbState::kSetup;
      pins_.psel = true;
      pins_.penable = false;
      pins_.pwrite = apb_write_;
      pins_.paddr = apb_addr_;
      pins_.pwdata = apb_data_;
      pins_.pstrb = apb_strb_;
      pins_.pprot = rng() & 7;
    }
    pins_.clk = false;
    eval();
    sample_and_clock();
  }
  pins_.job_tvalid = false;
  pins_.smp_tvalid = false;
}

void Bench::reset(int cycles) {
  start_reset(cycles, false);
  // release between edges, as a synchronizer would
  pins_.rst_n = true;
  eval();
  release_cycle_ = cycle_;
  drive();
}

ApbResult Bench::reset_with_access(int cycles, bool write, uint32_t addr, uint32_t data, bool spanning) {
  apb_write_ = write;
  apb_addr_ = addr & 0xFFC;
  apb_data_ = data;
  apb_strb_ = write ? 0xF : 0;
  start_reset(cycles, spanning);
  pins_.rst_n = true;
  eval();
  return access_after_release(!spanning);
}

ApbResult Bench::stopped_clock_reset(const StoppedReset& form, bool write, uint32_t addr, uint32_t data) {
  apb_write_ = write;
  apb_addr_ = addr & 0xFFC;
  apb_data_ = data;
  apb_strb_ = write ? 0xF : 0;
  if (form.power_up) {
    check(powered_up_ && cycle_ == 0 && !pins_.rst_n, "a power-up reset after the clock has started");
    restart_state();
  } else {
    if (!form.fall_while_high) {
      pins_.clk = false;
      eval();
    }
    enter_reset();
  }

  // the clock stays low, so each half period is one evaluation
  pins_.clk = false;
  for (int half = 0; half < form.low_halves; ++half) {
    offer_noise();
    if (half >= form.release_half) pins_.rst_n = true;
    eval();
    watch_assertions();
    if (!pins_.rst_n) check_levels(false, false);
  }
  if (!pins_.rst_n) {
    pins_.rst_n = true;
    eval();
  }
  pins_.job_tvalid = false;
  pins_.smp_tvalid = false;
  return access_after_release(true);
}

// The access is set up at once, so that its setup phase ends at E0, or was
// set up in reset already.
ApbResult Bench::access_after_release(bool queued) {
  apb_against_model_ = false;
  if (queued) apb_queued_ = true;
  release_cycle_ = cycle_;
  drive();
  for (int count = 0; count < 4 && !apb_result_.done; ++count) step();
  apb_against_model_ = true;
  check(apb_result_.done, "APB access started around reset never completed");
  ApbResult result = apb_result_;
  apb_result_ = ApbResult();
  return result;
}

// clocking

void Bench::step() {
  pins_.clk = false;
  eval();
  sample_and_clock();
  drive();
}

void Bench::run(long cycles) {
  for (long count = 0; count < cycles && !stopped_; ++count) step();
}

void Bench::check_levels(bool running, bool e0) {
  if (!running) {
    if (pins_.job_tready || pins_.smp_tready || pins_.chan_tvalid || pins_.rep_tvalid || pins_.pready) {
      check(false, "a ready, an output TVALID or pready is high during reset");
    }
    return;
  }
  if (e0) {
    if (pins_.pready) check(false, "pready high before E0");
    if (pins_.chan_tvalid || pins_.rep_tvalid) check(false, "an output TVALID is high at E0");
  } else if (!pins_.pready) {
    check(false, "pready low after E0");
  }
  if (!enable_ && cycle_ > disable_edge_ && (pins_.job_tready || pins_.smp_tready)) {
    check(false, "a stream ready is high after enable was cleared");
  }

  // A beat inside a block of a clean packet is never stalled. The level of
  // smp_tready while smp_tvalid is low is not judged.
  if (!e0 && pins_.smp_tvalid && enable_ && cycle_ > enable_edge_ + 3 && next_sample_ < static_cast<int>(schedule.samples.size())) {
    const SampleItem& item = schedule.samples[next_sample_];
    if (item.clean && next_sample_beat_ % item.block_beats != 0 && !pins_.smp_tready &&
        smp_ready_low_mid_block++ == 0) {
      check(false, "smp_tready low inside a block, at beat " + std::to_string(next_sample_beat_) + " of sample packet " +
                       std::to_string(next_sample_) + " (tag " + std::to_string(item.beats[0].tag) + "), smp_tvalid " +
                       std::to_string(pins_.smp_tvalid));
    }
  }
}

void Bench::check_irq(bool running) {
  if (!running) return;
  uint32_t expected = model.err & irq_mask_;
  if (expected == irq_expected_) {
    ++irq_stable_;
  } else {
    irq_expected_ = expected;
    irq_stable_ = 0;
  }
  // the sticky bits may trail the handshake by two cycles, and irq follows them
  if ((irq_mask_ & (err_uncertain_ | err_early_)) != 0 || irq_stable_ < 4) return;
  if (pins_.irq != (expected != 0)) {
    check(false, "irq " + std::to_string(pins_.irq) + " with ERR " + hex32(model.err) + " and IRQ_MASK " +
                     hex32(irq_mask_) + " for four cycles");
    irq_stable_ = -1000000;
  }
}

void Bench::sample_and_clock() {
  bool running = pins_.rst_n;
  bool e0 = running && in_reset_;
  check_levels(running, e0);
  check_irq(running);

  bool job_fire = running && pins_.job_tvalid && pins_.job_tready;
  bool smp_fire = running && pins_.smp_tvalid && pins_.smp_tready;
  bool chan_fire = running && pins_.chan_tvalid && pins_.chan_tready;
  bool rep_fire = running && pins_.rep_tvalid && pins_.rep_tready;
  bool apb_fire = running && pins_.psel && pins_.penable && pins_.pready;
  if (e0 && (job_fire || smp_fire)) check(false, "stream transfer at E0");

  // outputs hold TVALID and data until the transfer
  Held chan_now{running && pins_.chan_tvalid, pins_.chan_tdata, pins_.chan_tlast};
  Held rep_now{running && pins_.rep_tvalid, pins_.rep_tdata, pins_.rep_tlast};
  auto same = [](const Held& a, const Held& b) { return a.valid == b.valid && a.data == b.data && a.last == b.last; };
  if (running && chan_held_.valid && !same(chan_held_, chan_now)) {
    check(false, "channel beat dropped or changed while stalled");
  }
  if (running && rep_held_.valid && !same(rep_held_, rep_now)) check(false, "report beat dropped or changed while stalled");
  chan_held_ = chan_now;
  chan_held_.valid = chan_now.valid && !chan_fire;
  rep_held_ = rep_now;
  rep_held_.valid = rep_now.valid && !rep_fire;

  // first cycle of each channel packet at the port
  if (chan_now.valid && port_chan_beat_ == 0 && (packets.empty() || packets.back().first_out >= 0)) {
    packets.emplace_back();
    packets.back().first_valid = cycle_;
    name_packet(&packets.back(), static_cast<uint8_t>(pins_.chan_tdata & 0xFF));
  }

  uint32_t prdata = pins_.prdata;
  bool pslverr = pins_.pslverr;

  pins_.clk = true;
  eval();
  int errors = device_->new_errors();
  if (errors > 0) check(false, "design assertion failed (" + std::to_string(errors) + ")");

  bool smp_wait = running && pins_.smp_tvalid && !pins_.smp_tready;
  if (verbose && (job_fire || smp_fire || chan_fire || rep_fire || apb_fire || smp_wait)) {
    std::printf("edge %ld:%s%s%s%s%s%s\n", cycle_, smp_wait ? " smp waits" : "", job_fire ? (" job " + hex(pins_.job_tdata)).c_str() : "",
                smp_fire ? (" smp tag " + std::to_string(pins_.smp_tuser)).c_str() : "",
                chan_fire ? (" chan " + hex(chan_now.data)).c_str() : "",
                rep_fire ? (" rep " + hex(rep_now.data)).c_str() : "", apb_fire ? " apb" : "");
  }

  feed(smp_fire, job_fire);
  if (chan_fire) on_channel(chan_now.data, chan_now.last);
  if (rep_fire) on_report(rep_now.data, rep_now.last);
  if (apb_fire) on_apb(prdata, pslverr);
  match_outputs();

  // watchdog
  bool waiting = !all_sent() || outputs_pending();
  if (running && waiting && !(job_fire || smp_fire || chan_fire || rep_fire)) {
    if (++quiet_cycles_ == watchdog_limit_) {
      check(false, "watchdog: no stream transfer for " + std::to_string(watchdog_limit_) + " cycles, with " +
                       std::to_string(schedule.jobs.size() - next_job_) + " job packets and " +
                       std::to_string(schedule.samples.size() - next_sample_) + " sample packets unsent, " +
                       std::to_string(model.channel.size()) + " channel and " + std::to_string(model.report.size()) +
                       " report beats expected (job " + std::to_string(job_valid_) + "/" +
                       std::to_string(pins_.job_tready) + ", smp " + std::to_string(smp_valid_) + "/" +
                       std::to_string(pins_.smp_tready) + ", enable " + std::to_string(enable_) + ")");
      stopped_ = true;
    }
  } else {
    quiet_cycles_ = 0;
  }
  if (cycle_ == cycle_limit_) {
    check(false, "total cycle limit reached");
    stopped_ = true;
  }

  if (e0) in_reset_ = false;
  if (!running) in_reset_ = true;
  ++cycle_;
}

// handshakes

// Each call into the model starts from a clear ERR, so that a fault raised
// again on a bit that is already set is seen and dated too.
void Bench::feed(bool sample_fire, bool job_fire) {
  auto call = [this](const std::function<void()>& action, const std::string& what) {
    uint32_t before = model.err;
    model.err = 0;
    try {
      action();
    } catch (const std::exception& error) {
      check(false, what + " refused by the model: " + error.what());
    }
    uint32_t raised = model.err & 0xF;
    model.err |= before;
    err_raised |= raised;
    for (int bit = 0; bit < 4; ++bit) {
      if (!(raised >> bit & 1)) continue;
      err_raised_[bit] = cycle_;
      if (!(early_cleared_ >> bit & 1)) err_uncertain_ &= ~(1u << bit);
    }
  };

  if (sample_fire && next_sample_ < static_cast<int>(schedule.samples.size())) {
    SampleItem& item = schedule.samples[next_sample_];
    const nks_dmrs::SampleBeat& beat = item.beats[next_sample_beat_];
    call([&] { model.sample_beat(beat); }, "sample beat " + std::to_string(next_sample_beat_));
    err_early_ = 0;
    early_cleared_ = 0;
    for (uint64_t& count : early_counts_) count = 0;
    ++sample_beats_in;
    if ((next_sample_beat_ + 1) % item.block_beats == 0) block_end_edge_ = cycle_;
    if (item.clean && (next_sample_beat_ + 1) % item.block_beats == 0) block_last_edges.push_back(cycle_);
    smp_valid_ = false;
    if (++next_sample_beat_ == static_cast<int>(item.beats.size())) {
      ++next_sample_;
      next_sample_beat_ = 0;
    }
  } else if (sample_fire) {
    check(false, "sample beat taken while none was offered");
  }

  if (job_fire && next_job_ < static_cast<int>(schedule.jobs.size())) {
    JobItem& item = schedule.jobs[next_job_];
    const nks_dmrs::Beat& beat = item.beats[next_job_beat_];
    call([&] { model.job_beat(beat); }, "job beat " + std::to_string(next_job_beat_));
    ++job_beats_in;
    if (first_job_edge < 0) first_job_edge = cycle_;
    job_valid_ = false;
    if (++next_job_beat_ == static_cast<int>(item.beats.size())) {
      AcceptedJob job;
      job.tag = static_cast<uint8_t>(item.beats[0].data & 0xFF);
      job.count = item.beats.size() > 1 ? static_cast<int>(item.beats[1].data >> 32 & 0x1FF) : 0;
      job.header_fault = item.header_fault;
      accepted.push_back(job);
      ++next_job_;
      next_job_beat_ = 0;
      jobs_ended_ = next_job_;
    }
  } else if (job_fire) {
    check(false, "job beat taken while none was offered");
  }
}

// A first beat that closes older jobs holds smp_tready low while they are
// closed, so their framing fault may show before its handshake. The beat is
// tried on a copy of the model to learn which bits it will raise.
void Bench::foresee(const nks_dmrs::SampleBeat& beat) {
  nks_dmrs::Model trial = model;
  trial.err = 0;
  try {
    trial.sample_beat(beat);
  } catch (const std::exception&) {
    trial.err = 0;
  }
  err_early_ = trial.err & 0xF;
  early_counts_[0] = trial.job_count;
  early_counts_[1] = trial.block_count;
  early_counts_[2] = trial.sat_count;
}

void Bench::name_packet(PacketRecord* record, uint8_t tag) {
  while (mapped_job_ < accepted.size() &&
         (accepted[mapped_job_].header_fault || mapped_block_ >= accepted[mapped_job_].count)) {
    ++mapped_job_;
    mapped_block_ = 0;
  }
  if (mapped_job_ >= accepted.size()) return;
  record->job = static_cast<int>(mapped_job_);
  record->block = mapped_block_++;
  (void)tag;
  if (record->block == 0) ++jobs_out_;
}

std::string Bench::packet_name(size_t index) const {
  std::string name = "channel packet " + std::to_string(index);
  if (index < packets.size() && packets[index].job >= 0) {
    const PacketRecord& record = packets[index];
    name += " (job " + std::to_string(record.job) + " with base tag " +
            std::to_string(accepted[static_cast<size_t>(record.job)].tag) + ", block " + std::to_string(record.block) +
            ")";
  }
  return name;
}

void Bench::on_channel(uint64_t data, bool last) {
  seen_chan_.push_back({{data, last}, cycle_});
  ++channel_beats_out;
  if (!packets.empty()) {
    PacketRecord& record = packets.back();
    if (port_chan_beat_ == 0) record.first_out = cycle_;
  }
  port_chan_beat_ = last ? 0 : port_chan_beat_ + 1;
}

void Bench::on_report(uint64_t data, bool last) {
  seen_rep_.push_back({{data, last}, cycle_});
  ++report_beats_out;
}

// Beats the design sends ahead of the model wait here, so that a model that
// forms a packet only when its job ends is still compared beat for beat.
void Bench::match_outputs() {
  while (!mismatch_ && !seen_chan_.empty() && !model.channel.empty()) {
    Seen seen = seen_chan_.front();
    nks_dmrs::Beat expected = model.channel.front();
    seen_chan_.pop_front();
    model.channel.pop_front();
    bool same = seen.beat.data == expected.data && seen.beat.last == expected.last;
    if (!same) {
      std::printf("mismatch on %s, tag %d, beat %d at edge %ld\n  expected %s\n  seen     %s\n",
                  packet_name(chan_packet_).c_str(), chan_beat_ == 0 ? static_cast<int>(expected.data & 0xFF) : chan_tag_,
                  chan_beat_, seen.edge,
                  text_of(expected).c_str(), text_of(seen.beat).c_str());
      check(false, packet_name(chan_packet_) + " beat " + std::to_string(chan_beat_) + " differs from the model");
      mismatch_ = true;
      stopped_ = true;
      return;
    }
    if (chan_beat_ == 0) {
      chan_tag_ = static_cast<int>(expected.data & 0xFF);
      if ((expected.data >> 8 & 7) != 0) ++good_packets_out;
    }
    ++chan_beat_;
    if (expected.last) {
      ++chan_packet_;
      chan_beat_ = 0;
    }
  }
  while (!mismatch_ && !seen_rep_.empty() && !model.report.empty()) {
    Seen seen = seen_rep_.front();
    nks_dmrs::Beat expected = model.report.front();
    seen_rep_.pop_front();
    model.report.pop_front();
    bool same = seen.beat.data == expected.data && seen.beat.last == expected.last;
    if (!same) {
      std::printf("mismatch on report %d (base tag %d), beat %d at edge %ld\n  expected %s\n  seen     %s\n", rep_packet_,
                  rep_beat_ == 0 ? static_cast<int>(expected.data & 0xFF) : -1, rep_beat_, seen.edge,
                  text_of(expected).c_str(), text_of(seen.beat).c_str());
      check(false, "report " + std::to_string(rep_packet_) + " beat " + std::to_string(rep_beat_) +
                       " differs from the model");
      mismatch_ = true;
      stopped_ = true;
      return;
    }
    if (rep_beat_ == 0) {
      saturated_out += static_cast<long>(expected.data >> 32 & 0xFFFF);
      rep_header_fault_ = (expected.data & nks_dmrs::kReportHeader) != 0;
    }
    ++rep_beat_;
    if (expected.last) {
      ++rep_packet_;
      rep_beat_ = 0;
      ++reports_out;
      if (!rep_header_fault_) ++good_reports_out_;
    }
  }

  // a job's first block takes a report entry, which is free again once its report has left
  long owed = jobs_out_ - good_reports_out_;
  most_reports_owed = std::max(most_reports_owed, owed);
  if (owed > kReportEntries) {
    check(false, std::to_string(owed) + " jobs have sent packets while their reports have not left, with " +
                     std::to_string(kReportEntries) + " report entries");
    jobs_out_ = good_reports_out_ + kReportEntries;
  }
}

// apb

bool Bench::expected_read(uint32_t addr, uint32_t* value, bool* slverr, bool* exact) const {
  *slverr = false;
  *exact = true;
  switch (addr & 0xFFC) {
    case reg::kId:
      *value = kIdValue;
      return true;
    case reg::kBuild:
      *value = build_value(build);
      return true;
    case reg::kCtrl:
      *value = enable_ ? 1 : 0;
      return true;
    case reg::kStatus:
      *exact = false;
      return false;
    case reg::kErr:
      *value = model.err & 0xF;
      *exact = settled && err_uncertain_ == 0 && err_early_ == 0;
      return true;
    case reg::kIrqMask:
      *value = irq_mask_;
      return true;
    case reg::kJobCount:
      *value = static_cast<uint32_t>(std::min<uint64_t>(model.job_count, 0xFFFFFFFFu));
      *exact = settled && count_slack_[0] == 0;
      return true;
    case reg::kBlockCount:
      *value = static_cast<uint32_t>(std::min<uint64_t>(model.block_count, 0xFFFFFFFFu));
      *exact = settled && count_slack_[1] == 0;
      return true;
    case reg::kSatCount:
      *value = static_cast<uint32_t>(std::min<uint64_t>(model.sat_count, 0xFFFFFFFFu));
      *exact = settled && count_slack_[2] == 0;
      return true;
    default:
      *value = 0;
      *slverr = true;
      return true;
  }
}

// A read in traffic is checked against what must already hold: sticky bits
// raised two cycles before, counters between what has left and what the model
// has formed, and STATUS fields within their ranges.
void Bench::check_read(uint32_t addr, uint32_t value, bool slverr) {
  uint32_t expected = 0;
  bool error = false;
  bool exact = true;
  bool known = expected_read(addr, &expected, &error, &exact);
  std::string where = "read of " + hex32(addr) + " gave " + hex32(value) + (slverr ? " with pslverr" : "");
  if (known && exact) {
    check(value == expected && slverr == error, where + ", expected " + hex32(expected) + (error ? " with pslverr" : ""));
    return;
  }
  check(!slverr, where);
  switch (addr & 0xFFC) {
    case reg::kStatus: {
      uint32_t queued = value & 7;
      uint32_t credits = value >> 8 & 0xF;
      uint32_t reports = value >> 16 & 0xF;
      bool reserved = (value & ~0x010F0F07u) == 0;
      check(queued <= kQueueEntries && credits <= kChannelCredits && reports <= kReportEntries && reserved,
            "STATUS reads " + hex32(value) + ", a field out of range");
      break;
    }
    case reg::kErr:
      for (int bit = 0; bit < 4; ++bit) {
        uint32_t mask = 1u << bit;
        if (err_uncertain_ & mask) continue;
        bool set = value & mask;
        if (model.err & mask) {
          if (err_raised_[bit] <= cycle_ - 2 && !set) {
            check(false, "ERR bit " + std::to_string(bit) + " clear two cycles after its fault, " + where);
          }
        } else if (set && !(err_early_ & mask)) {
          check(false, "ERR bit " + std::to_string(bit) + " set with no fault behind it, " + where);
        }
      }
      check((value & ~0xFu) == 0, "ERR reserved bits set, " + where);
      break;
    case reg::kJobCount:
    case reg::kBlockCount:
    case reg::kSatCount: {
      int index = static_cast<int>((addr & 0xFFC) - reg::kJobCount) / 4;
      long out = index == 0 ? reports_out : index == 1 ? good_packets_out : saturated_out;
      long low = std::max(0L, out - static_cast<long>(count_slack_[index]));
      uint64_t high = std::max<uint64_t>(expected, std::min<uint64_t>(early_counts_[index], 0xFFFFFFFFu));
      high = std::min<uint64_t>(high + count_slack_[index], 0xFFFFFFFFu);
      check(value >= static_cast<uint64_t>(low) && value <= high,
            where + ", outside " + std::to_string(low) + " to " + std::to_string(high));
      break;
    }
    default:
      break;
  }
}

void Bench::on_apb(uint32_t prdata, bool pslverr) {
  uint32_t addr = apb_addr_ & 0xFFC;
  if (apb_write_) {
    bool writable = addr == reg::kCtrl || addr == reg::kErr || addr == reg::kIrqMask;
    check(pslverr == !writable, "pslverr " + std::to_string(pslverr) + " on a write of " + hex32(apb_data_) + " to " +
                                    hex32(addr));
    if (writable && (apb_strb_ & 1)) {
      if (addr == reg::kCtrl) {
        bool enable = apb_data_ & 1;
        if (enable_ && !enable) disable_edge_ = cycle_;
        if (!enable_ && enable) enable_edge_ = cycle_;
        enable_ = enable;
        if (apb_data_ & 2) {
          uint64_t packets = (model.channel.size() + nks_dmrs::channel_beats(build) - 1) /
                             nks_dmrs::channel_beats(build);
          count_slack_[0] = (model.report.size() + nks_dmrs::report_beats(build) - 1) / nks_dmrs::report_beats(build);
          count_slack_[1] = packets;
          count_slack_[2] = packets * 2 * (nks_dmrs::channel_beats(build) - 3);
          model.job_count = 0;
          model.block_count = 0;
          model.sat_count = 0;
          reports_out = 0;
          good_packets_out = 0;
          saturated_out = 0;
        }
      } else if (addr == reg::kErr) {
        for (int bit = 0; bit < 4; ++bit) {
          uint32_t mask = 1u << bit;
          if (!(apb_data_ & mask)) continue;
          // a fault shown up to two cycles before may reach the bit after the clear
          if (err_raised_[bit] >= cycle_ - 2 || (err_early_ & mask)) {
            err_uncertain_ |= mask;
            if (err_early_ & mask) early_cleared_ |= mask;
          } else {
            model.err &= ~mask;
            err_uncertain_ &= ~mask;
          }
        }
      } else {
        irq_mask_ = apb_data_ & 0xF;
      }
    }
  } else if (apb_against_model_) {
    check_read(addr, prdata, pslverr);
  }
  apb_result_.done = true;
  apb_result_.edge = cycle_;
  apb_result_.rdata = prdata;
  apb_result_.slverr = pslverr;
  apb_state_ = ApbState::kIdle;
}

uint32_t Bench::apb_read(uint32_t addr, bool* slverr, bool against_model) {
  apb_post_read(addr);
  apb_against_model_ = against_model;
  for (int count = 0; !apb_result_.done; ++count) {
    if (count > 64 || stopped_) {
      check(false, "APB read of " + hex32(addr) + " never completed");
      apb_against_model_ = true;
      return 0;
    }
    step();
  }
  apb_against_model_ = true;
  if (slverr) *slverr = apb_result_.slverr;
  uint32_t value = apb_result_.rdata;
  apb_result_ = ApbResult();
  return value;
}

bool Bench::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_post_write(addr, data, strb);
  for (int count = 0; !apb_result_.done; ++count) {
    if (count > 64 || stopped_) {
      check(false, "APB write to " + hex32(addr) + " never completed");
      return true;
    }
    step();
  }
  bool slverr = apb_result_.slverr;
  apb_result_ = ApbResult();
  return slverr;
}

void Bench::apb_post_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_queued_ = true;
  apb_write_ = true;
  apb_addr_ = addr;
  apb_data_ = data;
  apb_strb_ = strb;
  apb_result_ = ApbResult();
}

void Bench::apb_post_read(uint32_t addr) {
  apb_queued_ = true;
  apb_write_ = false;
  apb_addr_ = addr;
  apb_strb_ = 0;
  apb_result_ = ApbResult();
}

// drivers

void Bench::drive() {
  if (!pins_.rst_n) {
    pins_.job_tvalid = false;
    pins_.smp_tvalid = false;
    return;
  }
  drive_inputs();
  drive_outputs();
  drive_apb();
}

void Bench::drive_inputs() {
  int job_count = static_cast<int>(schedule.jobs.size());
  int sample_count = static_cast<int>(schedule.samples.size());

  if (!job_valid_ && next_job_ < job_count) {
    bool allowed = traffic.job_limit < 0 || next_job_ < traffic.job_limit || next_job_beat_ > 0;
    if (allowed && traffic.job.next(&rng)) job_valid_ = true;
  }

  // a sample packet starts only after its job packet ended at an earlier edge
  if (!smp_valid_ && next_sample_ < sample_count) {
    const SampleItem& item = schedule.samples[next_sample_];
    bool allowed = true;
    if (next_sample_beat_ == 0) {
      allowed = item.after < jobs_ended_;
    }
    if (traffic.pace > 0 && next_sample_beat_ % item.block_beats == 0 && block_end_edge_ >= 0 &&
        cycle_ + item.block_beats - 1 - block_end_edge_ < traffic.pace) {
      allowed = false;
    }
    if (allowed && traffic.smp.next(&rng)) smp_valid_ = true;
    if (smp_valid_ && next_sample_beat_ == 0 && early_item_ != next_sample_) {
      early_item_ = next_sample_;
      foresee(item.beats[0]);
    }
  }

  pins_.job_tvalid = job_valid_;
  if (job_valid_) {
    const nks_dmrs::Beat& beat = schedule.jobs[next_job_].beats[next_job_beat_];
    pins_.job_tdata = beat.data;
    pins_.job_tlast = beat.last;
  } else {
    pins_.job_tdata = traffic.idle_random ? rng() : 0;
    pins_.job_tlast = traffic.idle_random && (rng() & 1);
  }

  pins_.smp_tvalid = smp_valid_;
  if (smp_valid_) {
    const nks_dmrs::SampleBeat& beat = schedule.samples[next_sample_].beats[next_sample_beat_];
    std::array<uint32_t, 8> words = nks_dmrs::pack(beat);
    for (int word = 0; word < 8; ++word) pins_.smp_tdata[word] = words[word];
    pins_.smp_tuser = beat.tag;
    pins_.smp_tlast = beat.last;
  } else {
    for (uint32_t& word : pins_.smp_tdata) word = traffic.idle_random ? static_cast<uint32_t>(rng()) : 0;
    pins_.smp_tuser = traffic.idle_random ? rng() & 0xFF : 0;
    pins_.smp_tlast = traffic.idle_random && (rng() & 1);
  }
}

void Bench::drive_outputs() {
  pins_.chan_tready = traffic.chan.next(&rng);
  pins_.rep_tready = traffic.rep.next(&rng);
}

void Bench::drive_apb() {
  if (apb_state_ == ApbState::kIdle && apb_queued_) {
    apb_queued_ = false;
    apb_state_ = ApbState::kSetup;
    pins_.psel = true;
    pins_.penable = false;
    pins_.pwrite = apb_write_;
    pins_.paddr = (apb_addr_ & 0xFFC) | (rng() & 3);
    pins_.pwdata = apb_write_ ? apb_data_ : static_cast<uint32_t>(rng());
    pins_.pstrb = apb_write_ ? apb_strb_ : 0;
    pins_.pprot = rng() & 7;
  } else if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
    pins_.penable = true;
  } else if (apb_state_ == ApbState::kIdle) {
    pins_.psel = false;
    pins_.penable = false;
    pins_.paddr = rng() & 0xFFF;
    pins_.pwrite = rng() & 1;
    pins_.pwdata = static_cast<uint32_t>(rng());
    pins_.pstrb = rng() & 0xF;
  }
}

// loopback

namespace {

// A port-level stand-in built on a second model, with random readies and
// output delays. It lets the bench be checked before the design builds, and
// fault_beat flips one channel bit to show that a difference is caught.
class Loopback : public Device {
 public:
  Loopback(const nks_dmrs::Build& build, uint64_t seed, long fault_beat)
      : build_(build), model_(build), rng_(seed ^ 0x5EED), fault_beat_(fault_beat) {}

  void eval(Pins* pins) override {
    if (!pins->rst_n) {
      clear(pins);
      last_clk_ = pins->clk;
      return;
    }
    if (pins->clk && !last_clk_) edge(pins);
    last_clk_ = pins->clk;
    read_mux(pins);
  }

 private:
  void clear(Pins* pins) {
    model_.reset();
    started_ = false;
    enable_ = true;
    irq_mask_ = 0;
    chan_.clear();
    rep_.clear();
    pins->job_tready = pins->smp_tready = false;
    pins->chan_tvalid = pins->rep_tvalid = false;
    pins->pready = pins->pslverr = false;
    pins->prdata = 0;
    pins->irq = false;
  }

  void edge(Pins* pins) {
    bool job_fire = pins->job_tvalid && pins->job_tready;
    bool smp_fire = pins->smp_tvalid && pins->smp_tready;
    bool chan_fire = pins->chan_tvalid && pins->chan_tready;
    bool rep_fire = pins->rep_tvalid && pins->rep_tready;
    bool apb_fire = pins->psel && pins->penable && pins->pready;
    if (smp_fire) model_.sample_beat(unpack(*pins));
    if (job_fire) model_.job_beat({pins->job_tdata, pins->job_tlast});
    if (apb_fire && pins->pwrite) write(pins);

    for (const nks_dmrs::Beat& beat : model_.channel) chan_.push_back(beat);
    model_.channel.clear();
    for (const nks_dmrs::Beat& beat : model_.report) rep_.push_back(beat);
    model_.report.clear();
    if (chan_fire) {
      chan_.pop_front();
      pins->chan_tvalid = false;
    }
    if (rep_fire) {
      rep_.pop_front();
      pins->rep_tvalid = false;
    }
    if (!pins->chan_tvalid && !chan_.empty() && rng_() % 4 != 0) {
      pins->chan_tvalid = true;
      if (chan_beats_++ == fault_beat_) chan_.front().data ^= 1;
    }
    if (pins->chan_tvalid) {
      pins->chan_tdata = chan_.front().data;
      pins->chan_tlast = chan_.front().last;
    }
    if (!pins->rep_tvalid && !rep_.empty() && rng_() % 4 != 0) pins->rep_tvalid = true;
    if (pins->rep_tvalid) {
      pins->rep_tdata = rep_.front().data;
      pins->rep_tlast = rep_.front().last;
    }
    // a packet's first beat waits for a job and for a free report entry, and
    // no other beat waits
    int reports = static_cast<int>(rep_.size()) / nks_dmrs::report_beats(build_);
    bool first = !model_.in_packet();
    pins->job_tready = started_ && enable_ && rng_() % 3 != 0;
    pins->smp_tready = started_ && enable_ &&
                       (!first || (model_.waiting_jobs() > 0 && reports < kReportEntries - 1 && rng_() % 3 != 0));
    pins->pready = true;
    pins->irq = (model_.err & irq_mask_) != 0;
    started_ = true;
  }

  void write(Pins* pins) {
    uint32_t addr = pins->paddr & 0xFFC;
    if (!(pins->pstrb & 1)) return;
    if (addr == reg::kCtrl) {
      enable_ = pins->pwdata & 1;
      if (pins->pwdata & 2) model_.job_count = model_.block_count = model_.sat_count = 0;
    } else if (addr == reg::kErr) {
      model_.err &= ~(pins->pwdata & 0xF);
    } else if (addr == reg::kIrqMask) {
      irq_mask_ = pins->pwdata & 0xF;
    }
  }

  void read_mux(Pins* pins) {
    uint32_t addr = pins->paddr & 0xFFC;
    bool writable = addr == reg::kCtrl || addr == reg::kErr || addr == reg::kIrqMask;
    uint32_t value = 0;
    bool mapped = true;
    bool busy = !chan_.empty() || !rep_.empty() || pins->chan_tvalid || pins->rep_tvalid;
    switch (addr) {
      case reg::kId: value = kIdValue; break;
      case reg::kBuild: value = build_value(build_); break;
      case reg::kCtrl: value = enable_ ? 1 : 0; break;
      case reg::kStatus: value = busy ? kStatusIdle | 1u << 24 : kStatusIdle; break;
      case reg::kErr: value = model_.err & 0xF; break;
      case reg::kIrqMask: value = irq_mask_; break;
      case reg::kJobCount: value = static_cast<uint32_t>(model_.job_count); break;
      case reg::kBlockCount: value = static_cast<uint32_t>(model_.block_count); break;
      case reg::kSatCount: value = static_cast<uint32_t>(model_.sat_count); break;
      default: mapped = false; break;
    }
    pins->prdata = pins->pwrite ? 0 : value;
    pins->pslverr = !mapped || (pins->pwrite && !writable);
  }

  nks_dmrs::Build build_;
  nks_dmrs::Model model_;
  std::mt19937_64 rng_;
  long fault_beat_;
  long chan_beats_ = 0;
  bool last_clk_ = false;
  bool started_ = false;
  bool enable_ = true;
  uint32_t irq_mask_ = 0;
  std::deque<nks_dmrs::Beat> chan_;
  std::deque<nks_dmrs::Beat> rep_;
};

}  // namespace

std::unique_ptr<Device> make_loopback(const nks_dmrs::Build& build, uint64_t seed, long fault_beat) {
  return std::unique_ptr<Device>(new Loopback(build, seed, fault_beat));
}

#ifndef NKS_DMRS_LOOPBACK_ONLY

namespace {

class Rtl : public Device {
 public:
  explicit Rtl(VerilatedContext* context) : context_(context), top_(new Vnks_dmrs_top(context)) {}

  void eval(Pins* pins) override {
    settle(pins);
    context_->timeInc(1);
  }

  void settle(Pins* pins) override {
    top_->clk = pins->clk;
    top_->rst_n = pins->rst_n;
    top_->psel = pins->psel;
    top_->penable = pins->penable;
    top_->pwrite = pins->pwrite;
    top_->paddr = pins->paddr & 0xFFF;
    top_->pwdata = pins->pwdata;
    top_->pstrb = pins->pstrb & 0xF;
    top_->pprot = pins->pprot & 7;
    top_->job_tvalid = pins->job_tvalid;
    top_->job_tdata = pins->job_tdata;
    top_->job_tlast = pins->job_tlast;
    top_->smp_tvalid = pins->smp_tvalid;
    for (int word = 0; word < 8; ++word) top_->smp_tdata[word] = pins->smp_tdata[word];
    top_->smp_tuser = pins->smp_tuser;
    top_->smp_tlast = pins->smp_tlast;
    top_->chan_tready = pins->chan_tready;
    top_->rep_tready = pins->rep_tready;
    top_->eval();
    pins->prdata = top_->prdata;
    pins->pready = top_->pready;
    pins->pslverr = top_->pslverr;
    pins->job_tready = top_->job_tready;
    pins->smp_tready = top_->smp_tready;
    pins->chan_tvalid = top_->chan_tvalid;
    pins->chan_tdata = top_->chan_tdata;
    pins->chan_tlast = top_->chan_tlast;
    pins->rep_tvalid = top_->rep_tvalid;
    pins->rep_tdata = top_->rep_tdata;
    pins->rep_tlast = top_->rep_tlast;
    pins->irq = top_->irq;
  }

  void final() override {
    top_->final();
#if VM_TRACE
    if (trace_) trace_->close();
#endif
  }

  int new_errors() override {
    int count = static_cast<int>(context_->errorCount());
    bool got = context_->gotError();
    if (!got && count <= errors_) return 0;
    int fresh = std::max(1, count - errors_);
    context_->gotError(false);
    errors_ = count;
    return fresh;
  }

  bool open_trace(const std::string& path) override {
#if VM_TRACE
    context_->traceEverOn(true);
    trace_.reset(new VerilatedVcdC);
    top_->trace(trace_.get(), 99);
    trace_->open(path.c_str());
    return true;
#else
    (void)path;
    return false;
#endif
  }

  void dump(uint64_t time) override {
#if VM_TRACE
    if (trace_) trace_->dump(time);
#else
    (void)time;
#endif
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vnks_dmrs_top> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  int errors_ = 0;
};

}  // namespace

std::unique_ptr<Device> make_rtl(VerilatedContext* context) { return std::unique_ptr<Device>(new Rtl(context)); }

#endif

}  // namespace nks_dmrs_tb
