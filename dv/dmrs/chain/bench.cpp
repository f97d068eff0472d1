#include "bench.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>

#include "Vnks_dmrs_chain_tb.h"
#include "verilated.h"

namespace nks_dmrs_chain {

namespace {

constexpr int kMessageLimit = 16;
constexpr long kReportMessages = 4;
constexpr uint64_t kUserMask = (1ull << 48) - 1;

#ifdef NKS_BUILD_SMALL
const nks_dmrs::Build kEstimatorBuild = nks_dmrs::build_small();
const nks_qrd::Build kEngineBuild = nks_qrd::build_small();
const nks::Build kDetectorBuild = nks::Build::small();
#else
const nks_dmrs::Build kEstimatorBuild = nks_dmrs::build_large();
const nks_qrd::Build kEngineBuild = nks_qrd::build_large();
const nks::Build kDetectorBuild = nks::Build::large();
#endif

void unpack_z(const uint64_t data[2], int16_t z[8]) {
  for (int j = 0; j < 8; ++j) z[j] = static_cast<int16_t>(data[j / 4] >> (16 * (j % 4)));
}

std::string text_of(const nks_dmrs::Beat& beat) { return hex(beat.data) + (beat.last ? " last" : ""); }

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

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

bool Level::next(std::mt19937_64* rng) {
  if (hold > 0) {
    if (run <= 0) {
      value = !value;
      run = value ? std::uniform_int_distribution<int>(1, std::max(1, hold / 4))(*rng) : hold;
    }
    --run;
    return value;
  }
  auto chance = [rng](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(*rng) < p; };
  if (probability >= 1.0) {
    value = true;
  } else if (probability <= 0.0) {
    value = false;
  } else if (burst > 0) {
    if (run <= 0) {
      value = chance(probability);
      run = std::uniform_int_distribution<int>(1, burst)(*rng);
    }
    --run;
  } else {
    value = chance(probability);
  }
  // a level low for 1,000 cycles goes high, so that the watchdog sees no false hang
  if (low >= 1000) value = true;
  low = value ? 0 : low + 1;
  return value;
}

Bench::Bench(VerilatedContext* context, uint64_t seed)
    : estimator_build(kEstimatorBuild),
      engine_build(kEngineBuild),
      detector_build(kDetectorBuild),
      estimator(kEstimatorBuild),
      engine(kEngineBuild),
      detector(kDetectorBuild),
      observed(kDetectorBuild),
      rng(seed),
      top_(new Vnks_dmrs_chain_tb(context)),
      context_(context) {
  Vnks_dmrs_chain_tb& t = *top_;
  estimator_apb_ = ApbPort{&t.dmrs_psel,  &t.dmrs_penable, &t.dmrs_pwrite, &t.dmrs_paddr,  &t.dmrs_pwdata,
                           &t.dmrs_pstrb, &t.dmrs_pprot,   &t.dmrs_prdata, &t.dmrs_pready, &t.dmrs_pslverr};
  engine_apb_ = ApbPort{&t.qrd_psel,  &t.qrd_penable, &t.qrd_pwrite, &t.qrd_paddr,  &t.qrd_pwdata,
                        &t.qrd_pstrb, &t.qrd_pprot,   &t.qrd_prdata, &t.qrd_pready, &t.qrd_pslverr};
  detector_apb_ = ApbPort{&t.det_psel,  &t.det_penable, &t.det_pwrite, &t.det_paddr,  &t.det_pwdata,
                          &t.det_pstrb, &t.det_pprot,   &t.det_prdata, &t.det_pready, &t.det_pslverr};
  tag_counter_ = static_cast<int>(rng() & 0xFF);

  // start released, so that the first reset has a falling edge to act on
  t.clk = 0;
  t.rst_n = 1;
  for (ApbPort* apb : {&estimator_apb_, &engine_apb_, &detector_apb_}) {
    *apb->psel = 0;
    *apb->penable = 0;
    *apb->pwrite = 0;
    *apb->paddr = 0;
    *apb->pwdata = 0;
    *apb->pstrb = 0;
    *apb->pprot = 0;
  }
  t.job_tvalid = 0;
  t.smp_tvalid = 0;
  t.replay_select = 0;
  t.replay_tvalid = 0;
  t.rx_tvalid = 0;
  t.rep_tready = 0;
  t.llr_tready = 0;
  t.ord_tready = 0;
  t.eval();
}

Bench::~Bench() { top_->final(); }

uint8_t Bench::next_tag(int count) {
  uint8_t tag = static_cast<uint8_t>(tag_counter_);
  tag_counter_ = (tag_counter_ + std::max(count, 1)) & 0xFF;
  return tag;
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

ApbPort* Bench::port(Block block) {
  return block == Block::kEstimator ? &estimator_apb_ : block == Block::kEngine ? &engine_apb_ : &detector_apb_;
}

bool Bench::all_sent() const {
  return job_cursor_ >= static_cast<int>(jobs.size()) && sample_cursor_ >= static_cast<int>(jobs.size()) &&
         replays_.empty() && rx_queue_.empty();
}

bool Bench::settled() const {
  return all_sent() && estimator.channel.empty() && estimator.report.empty() && estimator_seen_.empty() &&
         report_seen_.empty() && !link_open_ && llr_count_ == rx_count_ && expected_.empty() &&
         pending_llr_.empty() && link_ctx_expect_.empty() && link_vec_expect_.empty() && ord_expect_.empty() &&
         engine.vectors_pending() == 0;
}

void Bench::reset(int cycles) {
  Vnks_dmrs_chain_tb& t = *top_;
  t.rst_n = 0;
  t.job_tvalid = 0;
  t.smp_tvalid = 0;
  t.replay_tvalid = 0;
  t.rx_tvalid = 0;
  for (ApbPort* apb : {&estimator_apb_, &engine_apb_, &detector_apb_}) {
    *apb->psel = 0;
    *apb->penable = 0;
    apb->state = ApbPort::State::kIdle;
    apb->queued = false;
    apb->done = false;
  }
  t.eval();
  in_reset_ = true;

  estimator.reset();
  engine.reset();
  detector.reset();
  observed.reset();
  for (uint32_t& mask : irq_mask_) mask = 0;

  // the plan restarts after every item it had begun
  int start = std::max(job_cursor_ + (job_beat_ > 0 ? 1 : 0), sample_cursor_ + (sample_beat_ > 0 ? 1 : 0));
  start = std::min(start, static_cast<int>(jobs.size()));
  jobs.resize(start);
  job_cursor_ = start;
  job_beat_ = 0;
  job_valid_ = false;
  sample_cursor_ = start;
  sample_beat_ = 0;
  smp_valid_ = false;
  job_end_cycle_.assign(start, -1);
  packet_job_ = start;
  report_job_ = start;
  packet_block_ = 0;
  header_faults_queued_ = start;

  estimator_seen_.clear();
  report_seen_.clear();
  estimator_held_ = false;
  report_held_ = false;
  route_ = false;
  link_open_ = false;
  link_route_ = false;
  link_beats_.clear();
  link_stalled_ = false;
  replays_.clear();
  replay_beat_ = 0;
  replay_valid_ = false;
  captured_.clear();
  rx_queue_.clear();
  rx_valid_ = false;
  rx_count_ = 0;
  rx_items_.clear();
  link_ctx_expect_.clear();
  link_vec_expect_.clear();
  ord_expect_.clear();
  link_ctx_beats_ = 0;
  link_vec_count_ = 0;
  ord_count_ = 0;
  feed_packets_.clear();
  feed_partial_.clear();
  feed_vectors_.clear();
  packets_fed_ = 0;
  vectors_fed_ = 0;
  fed_meta_.clear();
  expected_.clear();
  observed_expected_.clear();
  pending_llr_.clear();
  llr_count_ = 0;
  llr_held_ = false;
  ord_held_ = false;
  quiet_cycles_ = 0;
  detector_violations_ = 0;
  observed_violations_ = 0;

  rx_cycles.clear();
  llr_cycles.clear();
  contexts.clear();
  sent.clear();
  received.clear();
  reports = 0;
  estimator_packets = 0;
  replay_packets = 0;
  poisoned_packets = 0;
  unmatched_vectors = 0;
  error_beats = 0;
  report_mismatches = 0;

  for (int count = 0; count < cycles; ++count) {
    t.rep_tready = rng() & 1;
    t.llr_tready = rng() & 1;
    t.ord_tready = rng() & 1;
    t.replay_select = rng() & 1;
    t.clk = 0;
    t.eval();
    context_->timeInc(1);
    sample_and_clock();
  }

  // release between edges, as a synchronizer would
  t.rst_n = 1;
  release_cycle_ = cycle_;
  drive();
}

void Bench::check_first_access() {
  for (ApbPort* apb : {&estimator_apb_, &engine_apb_, &detector_apb_}) {
    apb->write = false;
    apb->addr = reg::kId;
    apb->state = ApbPort::State::kSetup;
    apb->done = false;
    *apb->psel = 1;
    *apb->penable = 0;
    *apb->pwrite = 0;
    *apb->paddr = reg::kId;
    *apb->pstrb = 0;
  }
  top_->eval();
  for (int count = 0; count < 6; ++count) step();
  const char* names[3] = {"estimator", "engine", "detector"};
  int index = 0;
  for (ApbPort* apb : {&estimator_apb_, &engine_apb_, &detector_apb_}) {
    check(apb->done && apb->done_cycle == release_cycle_ + 1,
          std::string(names[index]) + ": an ID read set up at the first edge after reset completed " +
              std::to_string(apb->done_cycle - release_cycle_) + " edges after it, not at the next one");
    apb->done = false;
    ++index;
  }
}

void Bench::step() {
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  sample_and_clock();
  drive();
}

void Bench::run(long cycles) {
  for (long count = 0; count < cycles && !broken_; ++count) step();
}

bool Bench::drain(long limit) {
  long stop = cycle_ + limit;
  while (!settled()) {
    step();
    if (broken_) return false;
    if (cycle_ >= stop) {
      check(false, "drain limit reached: " + std::to_string(jobs.size() - job_cursor_) + " jobs unsent, " +
                       std::to_string(rx_queue_.size()) + " vectors and " + std::to_string(replays_.size()) +
                       " replays waiting, " + std::to_string(rx_count_ - llr_count_) + " LLR beats and " +
                       std::to_string(estimator.channel.size()) + " channel beats of the estimator owed");
      broken_ = true;
      return false;
    }
  }
  return true;
}

void Bench::drive_apb(ApbPort* apb) {
  if (apb->state == ApbPort::State::kIdle && apb->queued) {
    apb->queued = false;
    apb->state = ApbPort::State::kSetup;
    *apb->psel = 1;
    *apb->penable = 0;
    *apb->pwrite = apb->write;
    *apb->paddr = static_cast<uint16_t>(apb->addr | (rng() & 3));
    *apb->pwdata = apb->write ? apb->data : static_cast<uint32_t>(rng());
    *apb->pstrb = apb->write ? 0xF : 0;
    *apb->pprot = static_cast<uint8_t>(rng() & 7);
  } else if (apb->state == ApbPort::State::kSetup) {
    apb->state = ApbPort::State::kAccess;
    *apb->penable = 1;
  } else if (apb->state == ApbPort::State::kIdle) {
    *apb->psel = 0;
    *apb->penable = 0;
    *apb->paddr = static_cast<uint16_t>(rng() & 0xFFF);
    *apb->pwdata = static_cast<uint32_t>(rng());
  }
}

// The route may change only between packets, and not while a first beat waits
// at the engine. A waiting replay goes ahead when the estimator has nothing to
// offer, and otherwise at random.
void Bench::choose_route() {
  if (link_open_ || link_stalled_) return;
  if (replays_.empty()) {
    if (!replay_valid_) route_ = false;
    return;
  }
  if (route_) return;
  if (!top_->est_chan_tvalid ||
      std::uniform_real_distribution<double>(0.0, 1.0)(rng) < flow.replay_share) {
    route_ = true;
  }
}

void Bench::drive() {
  Vnks_dmrs_chain_tb& t = *top_;
  if (!t.rst_n) {
    t.job_tvalid = 0;
    t.smp_tvalid = 0;
    t.replay_tvalid = 0;
    t.rx_tvalid = 0;
    return;
  }
  const int job_count = static_cast<int>(jobs.size());

  // job stream
  if (!job_valid_ && job_cursor_ < job_count && flow.job.next(&rng)) job_valid_ = true;
  t.job_tvalid = job_valid_;
  if (job_valid_) {
    t.job_tdata = jobs[job_cursor_].job_beats[job_beat_].data;
    t.job_tlast = jobs[job_cursor_].job_beats[job_beat_].last;
  } else {
    t.job_tdata = rng();
    t.job_tlast = rng() & 1;
  }

  // sample stream, each packet once its job packet has ended at an earlier edge
  while (sample_cursor_ < job_count && sample_cursor_ < job_cursor_ && jobs[sample_cursor_].samples.empty()) {
    ++sample_cursor_;
  }
  bool offer = sample_cursor_ < job_cursor_ && job_end_cycle_[sample_cursor_] < cycle_;
  if (!smp_valid_ && offer && flow.smp.next(&rng)) smp_valid_ = true;
  t.smp_tvalid = smp_valid_;
  if (smp_valid_) {
    const nks_dmrs::SampleBeat& beat = jobs[sample_cursor_].samples[sample_beat_];
    std::array<uint32_t, 8> words = nks_dmrs::pack(beat);
    for (int word = 0; word < 8; ++word) t.smp_tdata[word] = words[word];
    t.smp_tuser = beat.tag;
    t.smp_tlast = beat.last;
  } else {
    for (int word = 0; word < 8; ++word) t.smp_tdata[word] = static_cast<uint32_t>(rng());
    t.smp_tuser = rng() & 0xFF;
    t.smp_tlast = rng() & 1;
  }

  // replays through the channel multiplexer
  choose_route();
  t.replay_select = route_;
  if (!replay_valid_ && route_ && !replays_.empty() && flow.replay.next(&rng)) replay_valid_ = true;
  t.replay_tvalid = replay_valid_;
  if (replay_valid_) {
    const Replay& replay = replays_.front();
    t.replay_tdata = replay.beats[replay_beat_];
    t.replay_tlast = replay_beat_ + 1 == static_cast<int>(replay.beats.size());
  } else {
    t.replay_tdata = rng();
    t.replay_tlast = rng() & 1;
  }

  // receive stream
  if (!rx_valid_ && !rx_queue_.empty() && flow.rx.next(&rng)) rx_valid_ = true;
  t.rx_tvalid = rx_valid_;
  if (rx_valid_) {
    const nks_chain::Vector& vector = sent[rx_queue_.front()].vector;
    for (int word = 0; word < 4; ++word) {
      t.rx_tdata[2 * word] = static_cast<uint32_t>(vector.data[word]);
      t.rx_tdata[2 * word + 1] = static_cast<uint32_t>(vector.data[word] >> 32);
    }
    t.rx_tuser = vector.tag;
    t.rx_tlast = vector.last;
  } else {
    for (int word = 0; word < 8; ++word) t.rx_tdata[word] = static_cast<uint32_t>(rng());
    t.rx_tuser = rng() & 0xFF;
    t.rx_tlast = rng() & 1;
  }

  // outputs
  t.rep_tready = flow.rep.next(&rng);
  t.llr_tready = flow.llr.next(&rng);
  t.ord_tready = flow.ord.next(&rng);

  drive_apb(&estimator_apb_);
  drive_apb(&engine_apb_);
  drive_apb(&detector_apb_);
}

void Bench::sample_and_clock() {
  Vnks_dmrs_chain_tb& t = *top_;
  bool running = t.rst_n;
  bool e0 = running && in_reset_;

  // levels during reset and after it
  if (!running) {
    if (t.job_tready || t.smp_tready || t.rep_tvalid || t.rx_tready || t.llr_tvalid || t.ord_tvalid ||
        t.dmrs_pready || t.qrd_pready || t.det_pready) {
      check(false, "an outer ready, TVALID or pready is high during reset");
    }
    if (t.est_chan_tvalid || t.link_chan_tready || t.link_ctx_tvalid || t.link_ctx_tready || t.link_vec_tvalid ||
        t.link_vec_tready) {
      check(false, "a link TVALID or TREADY is high during reset");
    }
  } else if (!e0 && (!t.dmrs_pready || !t.qrd_pready || !t.det_pready)) {
    check(false, "pready low after the first edge after reset");
  }

  bool job_fire = running && t.job_tvalid && t.job_tready;
  bool smp_fire = running && t.smp_tvalid && t.smp_tready;
  bool rep_fire = running && t.rep_tvalid && t.rep_tready;
  bool est_fire = running && t.est_chan_tvalid && t.est_chan_tready;
  bool replay_fire = running && t.replay_tvalid && t.replay_tready;
  bool chan_fire = running && t.link_chan_tvalid && t.link_chan_tready;
  bool rx_fire = running && t.rx_tvalid && t.rx_tready;
  bool ctx_fire = running && t.link_ctx_tvalid && t.link_ctx_tready;
  bool vec_fire = running && t.link_vec_tvalid && t.link_vec_tready;
  bool llr_fire = running && t.llr_tvalid && t.llr_tready;
  bool ord_fire = running && t.ord_tvalid && t.ord_tready;
  bool apb_fire[3];
  ApbPort* ports[3] = {&estimator_apb_, &engine_apb_, &detector_apb_};
  for (int index = 0; index < 3; ++index) {
    apb_fire[index] = running && *ports[index]->psel && *ports[index]->penable && *ports[index]->pready;
  }

  if (e0 && (job_fire || smp_fire || rx_fire || chan_fire)) check(false, "stream transfer at the first edge after reset");
  if (e0 && (apb_fire[0] || apb_fire[1] || apb_fire[2])) check(false, "APB transfer at the first edge after reset");

  // values before the edge
  nks_dmrs::Beat est = {t.est_chan_tdata, static_cast<bool>(t.est_chan_tlast)};
  nks_dmrs::Beat rep = {t.rep_tdata, static_cast<bool>(t.rep_tlast)};
  uint64_t chan_data = t.link_chan_tdata;
  bool chan_last = t.link_chan_tlast;
  bool chan_route = t.link_chan_route;
  uint64_t rx_data[4];
  for (int word = 0; word < 4; ++word) {
    rx_data[word] = static_cast<uint64_t>(t.rx_tdata[2 * word]) | static_cast<uint64_t>(t.rx_tdata[2 * word + 1]) << 32;
  }
  uint8_t rx_tag = t.rx_tuser;
  bool rx_last = t.rx_tlast;
  nks::OutBeat llr = {};
  for (int word = 0; word < 4; ++word) {
    llr.data.w[word] =
        static_cast<uint64_t>(t.llr_tdata[2 * word]) | static_cast<uint64_t>(t.llr_tdata[2 * word + 1]) << 32;
  }
  llr.user = static_cast<uint64_t>(t.llr_tuser) & kUserMask;
  llr.last = t.llr_tlast;
  uint16_t ord_data = t.ord_tdata;
  nks_qrd::CtxBeat link_ctx = {t.link_ctx_tdata, static_cast<bool>(t.link_ctx_tlast)};
  nks_qrd::VecBeat link_vec = {};
  for (int word = 0; word < 2; ++word) {
    link_vec.data[word] =
        static_cast<uint64_t>(t.link_vec_tdata[2 * word]) | static_cast<uint64_t>(t.link_vec_tdata[2 * word + 1]) << 32;
  }
  link_vec.tag = t.link_vec_tuser;
  link_vec.last = t.link_vec_tlast;
  uint32_t prdata[3];
  bool pslverr[3];
  for (int index = 0; index < 3; ++index) {
    prdata[index] = *ports[index]->prdata;
    pslverr[index] = *ports[index]->pslverr;
  }

  // stream rules on the estimator's port, the engine's channel port and the outputs
  if (running && estimator_held_ && !(t.est_chan_tvalid && est.data == estimator_last_.data &&
                                      est.last == estimator_last_.last)) {
    check(false, "link: the estimator dropped or changed a channel beat before it was taken (estimator)");
  }
  estimator_held_ = running && t.est_chan_tvalid && !est_fire;
  estimator_last_ = est;
  if (running && link_stalled_ && !(t.link_chan_tvalid && chan_route == link_last_route_ &&
                                     chan_data == link_last_data_ && chan_last == link_last_last_)) {
    check(false, "link: a stalled channel beat was withdrawn or changed at the engine's port");
  }
  link_stalled_ = running && t.link_chan_tvalid && !chan_fire;
  link_last_data_ = chan_data;
  link_last_last_ = chan_last;
  link_last_route_ = chan_route;
  if (running && link_open_ && chan_route != link_route_) {
    check(false, "link: the channel route changed inside a packet");
  }
  if (running && report_held_ && !(t.rep_tvalid && rep.data == report_last_.data && rep.last == report_last_.last)) {
    check(false, "report beat dropped or changed before it was accepted (estimator)");
  }
  report_held_ = running && t.rep_tvalid && !rep_fire;
  report_last_ = rep;
  if (report_held_) ++report_stall_cycles;
  if (running && llr_held_ && !(t.llr_tvalid && llr == llr_last_)) {
    check(false, "LLR beat dropped or changed before it was accepted (detector)");
  }
  llr_held_ = running && t.llr_tvalid && !llr_fire;
  llr_last_ = llr;
  if (running && ord_held_ && !(t.ord_tvalid && ord_data == ord_last_)) {
    check(false, "order beat dropped or changed before it was accepted (engine)");
  }
  ord_held_ = running && t.ord_tvalid && !ord_fire;
  ord_last_ = ord_data;

  t.clk = 1;
  t.eval();
  context_->timeInc(1);
  if (context_->gotError()) {
    check(false, "design assertion failed");
    context_->gotError(false);
  }

  if (verbose && (job_fire || smp_fire || est_fire || chan_fire || rx_fire || ctx_fire || vec_fire || llr_fire ||
                  rep_fire)) {
    std::printf("cycle %ld:%s%s%s%s%s%s%s%s\n", cycle_, job_fire ? " job" : "", smp_fire ? " smp" : "",
                est_fire ? (" est " + text_of(est)).c_str() : "",
                chan_fire ? (std::string(chan_route ? " replay " : " chan ") + hex(chan_data)).c_str() : "",
                rx_fire ? (" rx " + std::to_string(rx_tag) + (rx_last ? "L" : "")).c_str() : "",
                ctx_fire ? (" ctx " + hex(link_ctx.data) + (link_ctx.last ? "L" : "")).c_str() : "",
                vec_fire ? (" vec " + std::to_string(link_vec.tag) + (link_vec.last ? "L" : "")).c_str() : "",
                llr_fire ? (" llr " + hex(llr.user)).c_str() : "");
  }

  // estimator inputs, sample beats ahead of job beats of the same edge
  on_job_and_samples(job_fire, smp_fire);
  uint64_t chan_fed = chan_data;
  if (est_fire) chan_fed = on_estimator(est.data, est.last);
  if (rep_fire) on_report(rep.data, rep.last);
  match_estimator();

  // engine inputs, the vector ahead of a channel beat of the same edge
  if (rx_fire) {
    rx_valid_ = false;
    int item = rx_queue_.front();
    rx_queue_.pop_front();
    nks_qrd::Binding binding = {true, 0, false};
    try {
      binding = engine.rx_beat(rx_data, rx_tag, rx_last);
    } catch (const nks_qrd::ProtocolError& error) {
      check(false, std::string("engine accepted a vector against its rules: ") + error.what() + " (engine)");
      broken_ = true;
    }
    const Sent& vector = sent[item];
    if (vector.context < 0) {
      check(binding.unmatched, "vector " + std::to_string(item) + " of the job with a header fault was bound");
      ++unmatched_vectors;
    } else {
      check(!binding.unmatched && binding.context == static_cast<uint64_t>(vector.context),
            "vector " + std::to_string(item) + " was not bound to link context " + std::to_string(vector.context));
    }
    rx_items_.push_back(item);
    rx_cycles.push_back(cycle_);
    ++rx_count_;
  }
  if (replay_fire) {
    replay_valid_ = false;
    ++replay_beat_;
  }
  if (chan_fire) {
    if (chan_route != route_) check(false, "link: the channel route differs from the select of the harness");
    on_link_channel(chan_fed, chan_last, chan_route);
  } else if (est_fire || replay_fire) {
    check(false, "link: a transfer on one side of the channel multiplexer only");
  }
  for (int index = 0; index < 3; ++index) {
    if (!apb_fire[index]) continue;
    ports[index]->rdata = prdata[index];
    ports[index]->slverr = pslverr[index];
    apb_event(static_cast<Block>(index), *ports[index]);
  }
  collect_engine_outputs();

  // detector side of the link, the vector ahead of a context beat of the same edge
  if (vec_fire) {
    int index = link_vec_count_++;
    if (link_vec_expect_.empty()) {
      check(false, "link: vector " + std::to_string(index) + " with none expected by the engine's model (engine)");
    } else {
      const nks_qrd::VecBeat& expected = link_vec_expect_.front();
      check(link_vec == expected, "link: vector " + std::to_string(index) + " differs from the engine's model " +
                                      "(engine)\n  expected " + nks_qrd::to_string(expected) + "\n  seen     " +
                                      nks_qrd::to_string(link_vec));
      link_vec_expect_.pop_front();
    }
    int16_t z[8];
    unpack_z(link_vec.data, z);
    observed.vector_beat(z, link_vec.tag, link_vec.last);
  }
  if (ctx_fire) {
    if (link_ctx_expect_.empty()) {
      check(false, "link: context beat with none expected by the engine's model (engine)");
    } else {
      const nks_qrd::CtxBeat& expected = link_ctx_expect_.front();
      check(link_ctx == expected, "link: context beat " + std::to_string(link_ctx_beats_) +
                                      " differs from the engine's model (engine): expected " +
                                      nks_qrd::to_string(expected) + ", seen " + nks_qrd::to_string(link_ctx));
      link_ctx_expect_.pop_front();
    }
    ++link_ctx_beats_;
    observed.context_beat(link_ctx.data, link_ctx.last);
  }

  feed_detector();

  // outer outputs
  if (llr_fire) {
    llr_cycles.push_back(cycle_);
    if (llr_count_ >= rx_count_) check(false, "LLR beat " + std::to_string(llr_count_) + " with no vector outstanding");
    pending_llr_.push_back({llr, llr_count_});
    ++llr_count_;
  }
  compare_pending();
  if (ord_fire) {
    if (ord_expect_.empty()) {
      check(false, "order beat " + std::to_string(ord_count_) + " with none expected by the engine's model (engine)");
    } else {
      check(ord_data == ord_expect_.front().data, "order beat " + std::to_string(ord_count_) + " is " +
                                                      hex(ord_data) + ", the engine's model gives " +
                                                      hex(ord_expect_.front().data) + " (engine)");
      ord_expect_.pop_front();
    }
    ++ord_count_;
  }

  // watchdog, while anything is owed
  bool moved = job_fire || smp_fire || rep_fire || chan_fire || rx_fire || ctx_fire || vec_fire || llr_fire || ord_fire;
  if (running && !moved && !settled()) {
    if (++quiet_cycles_ == watchdog_limit_) {
      check(false, "watchdog: no transfer on any port for " + std::to_string(watchdog_limit_) + " cycles with " +
                       std::to_string(rx_count_ - llr_count_) + " LLR beats, " +
                       std::to_string(estimator.channel.size()) + " estimator channel beats, " +
                       std::to_string(rx_queue_.size()) + " vectors and " + std::to_string(replays_.size()) +
                       " replays owed, " + std::to_string(jobs.size() - job_cursor_) + " jobs unsent");
      broken_ = true;
    }
  } else {
    quiet_cycles_ = 0;
  }

  if (e0) in_reset_ = false;
  if (!running) in_reset_ = true;
  ++cycle_;
}

void Bench::on_job_and_samples(bool job_fire, bool smp_fire) {
  auto call = [this](const std::function<void()>& action, const std::string& what) {
    try {
      action();
    } catch (const std::exception& error) {
      check(false, what + " refused by the estimator's model: " + error.what() + " (estimator)");
      broken_ = true;
    }
  };
  if (smp_fire) {
    ChainJob& job = jobs[sample_cursor_];
    const nks_dmrs::SampleBeat& beat = job.samples[sample_beat_];
    call([&] { estimator.sample_beat(beat); }, "sample beat " + std::to_string(sample_beat_));
    smp_valid_ = false;
    if (++sample_beat_ == static_cast<int>(job.samples.size())) {
      ++sample_cursor_;
      sample_beat_ = 0;
    }
  }
  if (job_fire) {
    ChainJob& job = jobs[job_cursor_];
    call([&] { estimator.job_beat(job.job_beats[job_beat_]); }, "job beat " + std::to_string(job_beat_));
    job_valid_ = false;
    if (++job_beat_ == static_cast<int>(job.job_beats.size())) {
      job_end_cycle_.push_back(cycle_);
      ++job_cursor_;
      job_beat_ = 0;
    }
  }
}

// A closed job's poisoned packets may leave before the beat that closes it is
// taken, so a beat seen ahead of the model waits for it. The engine's model
// takes the estimator's model beat wherever it is already known.
uint64_t Bench::on_estimator(uint64_t data, bool last) {
  nks_dmrs::Beat seen = {data, last};
  if (!estimator_seen_.empty() || estimator.channel.empty()) {
    estimator_seen_.push_back(seen);
    return data;
  }
  nks_dmrs::Beat expected = estimator.channel.front();
  estimator.channel.pop_front();
  check(seen.data == expected.data && seen.last == expected.last,
        "link: channel beat " + std::to_string(estimator_beats_) + " of the estimator is " + text_of(seen) +
            ", its model gives " + text_of(expected) + " (estimator)");
  ++estimator_beats_;
  return expected.data;
}

void Bench::on_report(uint64_t data, bool last) { report_seen_.push_back(nks_dmrs::Beat{data, last}); }

void Bench::match_estimator() {
  while (!estimator_seen_.empty() && !estimator.channel.empty()) {
    const nks_dmrs::Beat& seen = estimator_seen_.front();
    const nks_dmrs::Beat& expected = estimator.channel.front();
    check(seen.data == expected.data && seen.last == expected.last,
          "link: channel beat " + std::to_string(estimator_beats_) + " of the estimator is " + text_of(seen) +
              ", its model gives " + text_of(expected) + " (estimator)");
    estimator_seen_.pop_front();
    estimator.channel.pop_front();
    ++estimator_beats_;
  }
  while (!report_seen_.empty() && !estimator.report.empty()) {
    const nks_dmrs::Beat& seen = report_seen_.front();
    const nks_dmrs::Beat& expected = estimator.report.front();
    // report differences are counted apart and only the first few are shown, so
    // that they leave room for the messages of other checks
    bool same = seen.data == expected.data && seen.last == expected.last;
    if (!same && ++report_mismatches <= kReportMessages) {
      std::string job = report_job_ < static_cast<int>(jobs.size()) ? jobs[report_job_].note : "no job";
      std::printf("report beat %ld is %s, the estimator's model gives %s (estimator, job %d: %s)\n", report_beats_,
                  text_of(seen).c_str(), text_of(expected).c_str(), report_job_, job.c_str());
    }
    if (same) {
      ++passed_;
    } else {
      ++failed_;
    }
    if (seen.last) {
      ++reports;
      ++report_job_;
    }
    report_seen_.pop_front();
    estimator.report.pop_front();
    ++report_beats_;
  }
}

void Bench::on_link_channel(uint64_t data, bool last, bool replay) {
  if (!link_open_) link_route_ = replay;
  try {
    engine.channel_beat(data, last);
  } catch (const nks_qrd::ProtocolError& error) {
    check(false, std::string("engine accepted a channel beat against its rules: ") + error.what() + " (engine)");
    broken_ = true;
  }
  link_beats_.push_back(data);
  link_open_ = !last;
  if (!last) return;

  LinkContext context;
  context.replay = replay;
  context.beats = link_beats_;
  context.tag = static_cast<uint8_t>(link_beats_[0] & 0xFF);
  context.poisoned = (link_beats_[0] >> 8 & 7) == 0;
  link_beats_.clear();
  if (replay) {
    const Replay& item = replays_.front();
    context.job = item.job;
    context.block = item.block;
    context.symbol = item.symbol;
    check(replay_beat_ == static_cast<int>(item.beats.size()), "link: a replay packet ended at the wrong beat");
    replays_.pop_front();
    replay_beat_ = 0;
    ++replay_packets;
  } else {
    while (packet_job_ < static_cast<int>(jobs.size()) &&
           (jobs[packet_job_].header_fault || packet_block_ >= jobs[packet_job_].spec.count)) {
      ++packet_job_;
      packet_block_ = 0;
    }
    context.job = packet_job_;
    context.block = packet_block_++;
    ++estimator_packets;
    if (context.job < static_cast<int>(jobs.size())) {
      const ChainJob& job = jobs[context.job];
      uint8_t tag = static_cast<uint8_t>(job.spec.tag + context.block);
      check(context.tag == tag, "link: estimator packet of job " + std::to_string(context.job) + " block " +
                                    std::to_string(context.block) + " has tag " + std::to_string(context.tag) +
                                    ", not " + std::to_string(tag) + " (estimator)");
      bool good = context.block < complete_blocks(job);
      check(context.poisoned != good, "link: block " + std::to_string(context.block) + " of job " +
                                          std::to_string(context.job) + " (" + job.note + ") left " +
                                          (context.poisoned ? "poisoned" : "good") + " (estimator)");
    } else {
      check(false, "link: an estimator packet beyond the jobs sent (estimator)");
    }
  }
  if (context.poisoned) ++poisoned_packets;
  context_done(context);
}

void Bench::context_done(LinkContext context) {
  int index = static_cast<int>(contexts.size());
  contexts.push_back(context);
  if (context.job < 0 || context.job >= static_cast<int>(jobs.size())) return;
  const ChainJob& job = jobs[context.job];

  // vectors of jobs with a header fault go ahead of the next job's first, while its context is open
  if (!context.replay && context.block == 0) queue_header_faults(context.job);
  queue_vectors(index, context.job, context.tag, job.vectors, read_channel(engine_build, context.beats));

  if (context.replay) return;
  std::vector<std::vector<uint64_t>>& captured = captured_[context.job];
  captured.push_back(context.beats);
  if (static_cast<int>(captured.size()) < job.spec.count) return;
  for (int symbol = 1; symbol < job.symbols; ++symbol) {
    for (int block = 0; block < job.spec.count; ++block) {
      Replay replay;
      replay.beats = with_tag(captured[block], next_tag(1));
      replay.job = context.job;
      replay.block = block;
      replay.symbol = symbol;
      replays_.push_back(replay);
    }
  }
  captured_.erase(context.job);
}

void Bench::queue_vectors(int context, int job, uint8_t tag, int count, const nks_qrd::ContextInput& input) {
  for (int number = 0; number < count; ++number) {
    Sent item;
    item.vector = nks_chain::make_vector(engine_build, input, nks_chain::VectorStyle::kMixed, &rng);
    item.vector.tag = tag;
    item.vector.last = number == count - 1;
    item.context = context;
    item.job = job;
    rx_queue_.push_back(static_cast<int>(sent.size()));
    sent.push_back(item);
  }
}

void Bench::queue_header_faults(int before_job) {
  for (int index = header_faults_queued_; index < before_job; ++index) {
    const ChainJob& job = jobs[index];
    if (!job.header_fault) continue;
    for (int block = 0; block < job.spec.count; ++block) {
      for (int number = 0; number < job.vectors; ++number) {
        Sent item;
        item.vector = nks_chain::random_vector(static_cast<uint8_t>(job.spec.tag + block), number == job.vectors - 1,
                                               &rng);
        item.job = index;
        rx_queue_.push_back(static_cast<int>(sent.size()));
        sent.push_back(item);
      }
    }
  }
  header_faults_queued_ = std::max(header_faults_queued_, before_job);
}

void Bench::collect_engine_outputs() {
  while (!engine.ctx.empty()) {
    const nks_qrd::CtxBeat& beat = engine.ctx.front();
    link_ctx_expect_.push_back(beat);
    feed_partial_.push_back(beat);
    if (beat.last) {
      feed_packets_.push_back(feed_partial_);
      feed_partial_.clear();
    }
    engine.ctx.pop_front();
  }
  while (!engine.vec.empty()) {
    link_vec_expect_.push_back(engine.vec.front());
    feed_vectors_.push_back(engine.vec.front());
    engine.vec.pop_front();
  }
  while (!engine.ord.empty()) {
    ord_expect_.push_back(engine.ord.front());
    engine.ord.pop_front();
  }
  engine.traces.clear();
}

// The chained detector model takes every vector once the packets of all
// contexts that the engine had seen before its handshake are in, and no later
// one, which is the order that the engine's output rules promise.
void Bench::feed_detector() {
  while (!feed_vectors_.empty()) {
    const nks_qrd::VecBeat& vector = feed_vectors_.front();
    while (packets_fed_ < vector.seen && !feed_packets_.empty()) {
      for (const nks_qrd::CtxBeat& beat : feed_packets_.front()) detector.context_beat(beat.data, beat.last);
      feed_packets_.pop_front();
      ++packets_fed_;
    }
    if (packets_fed_ < vector.seen) break;
    int16_t z[8];
    unpack_z(vector.data, z);
    detector.vector_beat(z, vector.tag, vector.last);
    Expected meta;
    meta.unmatched = vector.unmatched;
    meta.item = vectors_fed_ < static_cast<int>(rx_items_.size()) ? rx_items_[vectors_fed_] : -1;
    ++vectors_fed_;
    fed_meta_.push_back(meta);
    feed_vectors_.pop_front();
  }

  nks::OutBeat beat;
  while (!fed_meta_.empty() && detector.pop(&beat)) {
    Expected expected = fed_meta_.front();
    fed_meta_.pop_front();
    expected.beat = beat;
    expected_.push_back(expected);
  }
  while (observed.pop(&beat)) observed_expected_.push_back(beat);

  for (; detector_violations_ < detector.violations().size(); ++detector_violations_) {
    check(false, "chained detector model: " + detector.violations()[detector_violations_] + " (engine)");
  }
  for (; observed_violations_ < observed.violations().size(); ++observed_violations_) {
    check(false, "detector, as its model sees the link: " + observed.violations()[observed_violations_] +
                     " (detector)");
  }
}

void Bench::compare_pending() {
  while (!pending_llr_.empty() && !expected_.empty()) {
    compare_llr(pending_llr_.front().first, pending_llr_.front().second);
    pending_llr_.pop_front();
  }
}

void Bench::compare_llr(const nks::OutBeat& seen, int index) {
  Expected expected = expected_.front();
  expected_.pop_front();
  bool have_observed = !observed_expected_.empty();
  nks::OutBeat from_link = {};
  if (have_observed) {
    from_link = observed_expected_.front();
    observed_expected_.pop_front();
  }

  bool same = seen == expected.beat;
  const Sent* item = expected.item >= 0 && expected.item < static_cast<int>(sent.size()) ? &sent[expected.item] : nullptr;
  if (!same && messages_ < kMessageLimit) {
    std::printf("mismatch on LLR beat %d (vector item %d, %s)\n", index, expected.item,
                expected.unmatched ? "unmatched" : "bound");
    if (item && item->job >= 0) std::printf("  job %d: %s\n", item->job, jobs[item->job].note.c_str());
    if (item && item->context >= 0) {
      const LinkContext& context = contexts[item->context];
      std::printf("  link context %d, block %d, data symbol %d, %s\n", item->context, context.block, context.symbol,
                  nks_chain::describe(read_channel(engine_build, context.beats)).c_str());
    }
    std::printf("  expected %s\n  seen     %s\n", nks::to_string(expected.beat).c_str(), nks::to_string(seen).c_str());
    if (have_observed && from_link == seen) {
      std::printf("  the detector's model fed from the link gives the beat seen, so the engine's output is at fault\n");
    } else if (have_observed) {
      std::printf("  the detector's model fed from the link gives %s, so the detector is at fault\n",
                  nks::to_string(from_link).c_str());
    }
  }
  check(same, "LLR beat " + std::to_string(index) + " differs from the chained models");

  if (item) {
    uint8_t tag = static_cast<uint8_t>(seen.user >> nks::tuser::kTag);
    check(tag == item->vector.tag && seen.last == item->vector.last,
          "LLR beat " + std::to_string(index) + " carries tag " + std::to_string(tag) + " and TLAST " +
              std::to_string(seen.last) + ", its vector " + std::to_string(item->vector.tag) + " and " +
              std::to_string(item->vector.last));
    bool poisoned = item->context < 0 || contexts[item->context].poisoned;
    check(static_cast<bool>(seen.user & nks::tuser::kError) == poisoned,
          "LLR beat " + std::to_string(index) + (poisoned ? " of a poisoned or unmatched vector has no error flag"
                                                          : " of a good context has the error flag"));
  }
  if (seen.user & nks::tuser::kError) ++error_beats;
  received.push_back(Received{seen, expected.unmatched, expected.item});
}

void Bench::apb_event(Block block, const ApbPort& apb) {
  ApbPort& master = *port(block);
  uint32_t addr = apb.addr & 0xFFC;
  int index = static_cast<int>(block);
  if (apb.write) {
    check(!apb.slverr, "pslverr on a write to " + hex(addr));
    if (addr == reg::kIrqMask) irq_mask_[index] = apb.data & 0xF;
    if (addr == reg::kErr) {
      if (block == Block::kEstimator) estimator.err &= ~(apb.data & 0xF);
      if (block == Block::kEngine) engine.clear_err(apb.data & 0xF);
    }
    if (block == Block::kDetector) {
      bool error = false;
      detector.apb_write(addr, apb.data, 0xF, &error);
      observed.apb_write(addr, apb.data, 0xF, nullptr);
    }
  }
  master.done = true;
  master.done_cycle = cycle_;
  master.state = ApbPort::State::kIdle;
}

bool Bench::run_apb(ApbPort* apb) {
  for (int count = 0; !apb->done; ++count) {
    if (count > 64 || broken_) {
      check(false, "APB access to " + hex(apb->addr) + " never completed");
      return false;
    }
    step();
  }
  apb->done = false;
  return true;
}

uint32_t Bench::apb_read(Block block, uint32_t addr, bool* slverr) {
  ApbPort* apb = port(block);
  apb->queued = true;
  apb->write = false;
  apb->addr = addr & 0xFFC;
  apb->done = false;
  run_apb(apb);
  if (slverr) *slverr = apb->slverr;
  return apb->rdata;
}

bool Bench::apb_write(Block block, uint32_t addr, uint32_t data) {
  ApbPort* apb = port(block);
  apb->queued = true;
  apb->write = true;
  apb->addr = addr & 0xFFC;
  apb->data = data;
  apb->done = false;
  run_apb(apb);
  return apb->slverr;
}

void Bench::check_registers() {
  // contexts that no vector needed go into the chained detector model now
  if (engine.vectors_pending() == 0 && feed_vectors_.empty()) {
    while (!feed_packets_.empty()) {
      for (const nks_qrd::CtxBeat& beat : feed_packets_.front()) detector.context_beat(beat.data, beat.last);
      feed_packets_.pop_front();
      ++packets_fed_;
    }
    feed_detector();
  }
  run(300);

  uint32_t value = apb_read(Block::kEstimator, reg::kErr);
  check(value == (estimator.err & 0xF), "estimator: ERR reads " + hex(value) + ", its model " + hex(estimator.err));
  value = apb_read(Block::kEstimator, reg::kJobCount);
  check(value == static_cast<uint32_t>(estimator.job_count),
        "estimator: JOB_COUNT reads " + hex(value) + ", its model " + hex(estimator.job_count));
  value = apb_read(Block::kEstimator, reg::kBlockCount);
  check(value == static_cast<uint32_t>(estimator.block_count),
        "estimator: BLOCK_COUNT reads " + hex(value) + ", its model " + hex(estimator.block_count));
  value = apb_read(Block::kEstimator, reg::kSatCount);
  check(value == static_cast<uint32_t>(estimator.sat_count),
        "estimator: SAT_COUNT reads " + hex(value) + ", its model " + hex(estimator.sat_count));

  value = apb_read(Block::kEngine, reg::kErr);
  check(value == engine.err(), "engine: ERR reads " + hex(value) + ", its model " + hex(engine.err()));
  value = apb_read(Block::kEngine, reg::kRankCount);
  check(value == engine.rank_count(), "engine: RANK_COUNT reads " + hex(value) + ", its model " + hex(engine.rank_count()));
  value = apb_read(Block::kEngine, reg::kZsatCount);
  check(value == engine.zsat_count(), "engine: ZSAT_COUNT reads " + hex(value) + ", its model " + hex(engine.zsat_count()));
  value = apb_read(Block::kEngine, reg::kClampCount);
  check(value == engine.clamp_count(),
        "engine: CLAMP_COUNT reads " + hex(value) + ", its model " + hex(engine.clamp_count()));

  value = apb_read(Block::kDetector, reg::kErr);
  check(value == detector.err_bits(), "detector: ERR reads " + hex(value) + ", the chained model " +
                                          hex(detector.err_bits()) + ", the model fed from the link " +
                                          hex(observed.err_bits()));
  run(2);
  bool estimator_irq = (estimator.err & irq_mask_[0]) != 0;
  bool engine_irq = (engine.err() & irq_mask_[1]) != 0;
  check(static_cast<bool>(top_->dmrs_irq) == estimator_irq, "estimator: irq is " + std::to_string(top_->dmrs_irq));
  check(static_cast<bool>(top_->qrd_irq) == engine_irq, "engine: irq is " + std::to_string(top_->qrd_irq));
  check(static_cast<bool>(top_->det_irq) == detector.irq(), "detector: irq is " + std::to_string(top_->det_irq));
}

}  // namespace nks_dmrs_chain
