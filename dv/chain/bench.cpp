#include "bench.h"

#include <algorithm>
#include <bitset>
#include <cstdio>

#include "Vnks_chain_tb.h"
#include "verilated.h"

namespace nks_chain {

namespace {

constexpr int kMessageLimit = 16;
constexpr uint64_t kUserMask = (1ull << 48) - 1;

#ifdef NKS_BUILD_SMALL
const nks_qrd::Build kEngineBuild = nks_qrd::build_small();
const nks::Build kDetectorBuild = nks::Build::small();
#else
const nks_qrd::Build kEngineBuild = nks_qrd::build_large();
const nks::Build kDetectorBuild = nks::Build::large();
#endif

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

void unpack_z(const uint64_t data[2], int16_t z[8]) {
  for (int j = 0; j < 8; ++j) z[j] = static_cast<int16_t>(data[j / 4] >> (16 * (j % 4)));
}

}  // namespace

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

Bench::Bench(VerilatedContext* context, uint64_t seed)
    : engine_build(kEngineBuild),
      detector_build(kDetectorBuild),
      engine(kEngineBuild),
      detector(kDetectorBuild),
      observed(kDetectorBuild),
      rng(seed),
      top_(new Vnks_chain_tb(context)),
      context_(context) {
  Vnks_chain_tb& t = *top_;
  engine_apb_ = ApbMaster{&t.qrd_psel,   &t.qrd_penable, &t.qrd_pwrite, &t.qrd_paddr,  &t.qrd_pwdata,
                          &t.qrd_pstrb,  &t.qrd_pprot,   &t.qrd_prdata, &t.qrd_pready, &t.qrd_pslverr};
  detector_apb_ = ApbMaster{&t.det_psel,  &t.det_penable, &t.det_pwrite, &t.det_paddr,  &t.det_pwdata,
                            &t.det_pstrb, &t.det_pprot,   &t.det_prdata, &t.det_pready, &t.det_pslverr};

  // start released, so that the first reset has a falling edge to act on
  t.clk = 0;
  t.rst_n = 1;
  for (ApbMaster* apb : {&engine_apb_, &detector_apb_}) {
    *apb->psel = 0;
    *apb->penable = 0;
    *apb->pwrite = 0;
    *apb->paddr = 0;
    *apb->pwdata = 0;
    *apb->pstrb = 0;
    *apb->pprot = 0;
  }
  t.chan_tvalid = 0;
  t.chan_tlast = 0;
  t.chan_tdata = 0;
  t.rx_tvalid = 0;
  t.rx_tlast = 0;
  t.rx_tuser = 0;
  for (int word = 0; word < 8; ++word) t.rx_tdata[word] = 0;
  t.llr_tready = 0;
  t.ord_tready = 0;
  t.eval();
}

Bench::~Bench() { top_->final(); }

int Bench::add_context(const nks_qrd::ContextInput& input, int count, VectorStyle style) {
  int index = static_cast<int>(packets.size());
  packets.push_back(make_packet(engine_build, input, &rng));
  for (int number = 0; number < count; ++number) {
    Vector vector = make_vector(engine_build, input, style, &rng);
    vector.last = number == count - 1;
    vector.packet = index;
    vectors.push_back(vector);
  }
  return index;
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

void Bench::settle_eval() {
  top_->eval();
  context_->timeInc(1);
}

bool Bench::all_sent() const {
  return packet_cursor_ >= static_cast<int>(packets.size()) && vector_cursor_ >= static_cast<int>(vectors.size());
}

bool Bench::settled() const {
  return all_sent() && llr_count_ == rx_count_ && expected_.empty() && pending_llr_.empty() && link_ctx_expect_.empty() &&
         link_vec_expect_.empty() && ord_expect_.empty() && engine.vectors_pending() == 0 &&
         engine_apb_.state == ApbMaster::State::kIdle && detector_apb_.state == ApbMaster::State::kIdle;
}

void Bench::restart_streams() {
  chan_valid_ = false;
  chan_fired_ = false;
  beat_cursor_ = 0;
  while (packet_cursor_ < static_cast<int>(packets.size()) && packets[packet_cursor_].discarded) ++packet_cursor_;
  rx_valid_ = false;
  rx_fired_ = false;
  while (vector_cursor_ < static_cast<int>(vectors.size()) && vectors[vector_cursor_].packet < packet_cursor_) {
    ++vector_cursor_;
  }
}

void Bench::reset(int cycles, bool e0_reads) {
  if (score_hard) score_hard_decisions();
  Vnks_chain_tb& t = *top_;
  t.rst_n = 0;
  t.chan_tvalid = 0;
  t.rx_tvalid = 0;
  for (ApbMaster* apb : {&engine_apb_, &detector_apb_}) {
    *apb->psel = 0;
    *apb->penable = 0;
    apb->state = ApbMaster::State::kIdle;
    apb->queued = false;
    apb->done = false;
  }
  t.eval();
  in_reset_ = true;

  engine.reset();
  detector.reset();
  observed.reset();
  engine_irq_mask_ = 0;
  rx_items_.clear();
  rx_bindings_.clear();
  rx_count_ = 0;
  llr_count_ = 0;
  ord_count_ = 0;
  llr_context_shown_ = -1;
  llr_held_ = false;
  ord_held_ = false;
  ord_wait_run_ = 0;
  link_ctx_expect_.clear();
  link_vec_expect_.clear();
  ord_expect_.clear();
  link_ctx_beats_ = 0;
  link_packets_started_ = 0;
  link_packets_done_ = 0;
  link_in_packet_ = false;
  link_vec_count_ = 0;
  unmatched_pending_.clear();
  feed_packets_.clear();
  feed_partial_.clear();
  feed_vectors_.clear();
  packets_fed_ = 0;
  vectors_fed_ = 0;
  fed_meta_.clear();
  expected_.clear();
  observed_expected_.clear();
  pending_llr_.clear();
  rx_cycles.clear();
  llr_cycles.clear();
  chan_first_cycles.clear();
  link_ctx_first_cycles.clear();
  order_beats.clear();
  received.clear();
  quiet_cycles_ = 0;
  restart_streams();

  for (int count = 0; count < cycles; ++count) {
    // reads set up in the last cycle of reset, so that their access phase spans E0
    if (e0_reads && count == cycles - 1) {
      for (ApbMaster* apb : {&engine_apb_, &detector_apb_}) {
        apb->write = false;
        apb->addr = reg::kId;
        apb->compare = false;
        apb->state = ApbMaster::State::kSetup;
        *apb->psel = 1;
        *apb->penable = 0;
        *apb->pwrite = 0;
        *apb->paddr = reg::kId;
        *apb->pstrb = 0;
      }
    }
    t.llr_tready = rng() & 1;
    t.ord_tready = rng() & 1;
    t.clk = 0;
    settle_eval();
    sample_and_clock();
  }

  // release between edges, as a synchronizer would
  t.rst_n = 1;
  release_cycle_ = cycle_;
  drive();

  if (e0_reads) {
    for (int count = 0; count < 8 && !(engine_apb_.done && detector_apb_.done); ++count) step();
    for (ApbMaster* apb : {&engine_apb_, &detector_apb_}) {
      bool engine_side = apb == &engine_apb_;
      uint32_t id = engine_side ? kEngineId : detector.apb_read(reg::kId, nullptr);
      std::string name = engine_side ? "engine" : "detector";
      check(apb->done && apb->rdata == id && !apb->slverr,
            name + ": ID read across the first edge after reset gave " + hex(apb->rdata) + ", expected " + hex(id));
      check(apb->done && apb->done_cycle == release_cycle_ + 1,
            name + ": an APB access whose access phase spans the first edge after reset completed " +
                std::to_string(apb->done_cycle - release_cycle_) + " edges after it, not at the next one");
      apb->done = false;
      apb->compare = true;
    }
  }
}

void Bench::step() {
  top_->clk = 0;
  settle_eval();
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
      check(false, "drain limit reached: " + std::to_string(packets.size() - packet_cursor_) + " packets and " +
                       std::to_string(vectors.size() - vector_cursor_) + " vectors unsent, " +
                       std::to_string(rx_count_ - llr_count_) + " LLR beats, " +
                       std::to_string(link_ctx_expect_.size()) + " link context beats, " +
                       std::to_string(link_vec_expect_.size()) + " link vectors and " +
                       std::to_string(ord_expect_.size()) + " order beats outstanding");
      broken_ = true;
      return false;
    }
  }
  return true;
}

bool Bench::level(double probability, int* run, int* low_run, bool current) {
  auto chance = [this](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  bool value = current;
  if (flow.burst <= 0) {
    value = chance(probability);
  } else if (*run <= 0) {
    // a run after 1,000 low cycles is high, so that the watchdog sees no false hang
    value = *low_run >= 1000 || chance(probability);
    *run = std::uniform_int_distribution<int>(1, flow.burst)(rng);
  }
  if (flow.burst > 0) --*run;
  *low_run = value ? 0 : *low_run + 1;
  return value;
}

void Bench::drive_apb(ApbMaster* apb) {
  if (apb->state == ApbMaster::State::kIdle && apb->queued) {
    apb->queued = false;
    apb->state = ApbMaster::State::kSetup;
    *apb->psel = 1;
    *apb->penable = 0;
    *apb->pwrite = apb->write;
    *apb->paddr = static_cast<uint16_t>(apb->addr | (rng() & 3));
    *apb->pwdata = apb->write ? apb->data : static_cast<uint32_t>(rng());
    *apb->pstrb = apb->write ? apb->strb : 0;
    *apb->pprot = static_cast<uint8_t>(rng() & 7);
  } else if (apb->state == ApbMaster::State::kSetup) {
    apb->state = ApbMaster::State::kAccess;
    *apb->penable = 1;
  } else if (apb->state == ApbMaster::State::kIdle) {
    *apb->psel = 0;
    *apb->penable = 0;
    *apb->paddr = static_cast<uint16_t>(rng() & 0xFFF);
    *apb->pwrite = rng() & 1;
    *apb->pwdata = static_cast<uint32_t>(rng());
  }
}

void Bench::drive() {
  Vnks_chain_tb& t = *top_;
  if (!t.rst_n) {
    t.chan_tvalid = 0;
    t.rx_tvalid = 0;
    return;
  }

  // channel stream
  if (chan_fired_) {
    chan_valid_ = false;
    chan_fired_ = false;
    if (++beat_cursor_ == static_cast<int>(packets[packet_cursor_].beats.size())) {
      ++packet_cursor_;
      beat_cursor_ = 0;
    }
  }
  const int packet_count = static_cast<int>(packets.size());
  if (!chan_valid_ && flow.contexts_enabled && packet_cursor_ < packet_count) {
    const Packet& packet = packets[packet_cursor_];
    bool allowed = true;
    if (beat_cursor_ == 0) {
      if (packet.after_vectors >= 0 && rx_count_ < packet.after_vectors) allowed = false;
      if (packet.paired) allowed = false;
    }
    if (allowed && level(flow.chan_valid, &chan_run_, &chan_low_, false)) chan_valid_ = true;
  }
  t.chan_tvalid = chan_valid_;
  if (chan_valid_) {
    t.chan_tdata = packets[packet_cursor_].beats[beat_cursor_];
    t.chan_tlast = packets[packet_cursor_].last[beat_cursor_];
  } else {
    t.chan_tdata = rng();
    t.chan_tlast = rng() & 1;
  }

  // receive stream, each vector once its packet is in
  if (rx_fired_) {
    rx_valid_ = false;
    rx_fired_ = false;
    ++vector_cursor_;
  }
  const int vector_count = static_cast<int>(vectors.size());
  bool offer = false;
  if (vector_cursor_ < vector_count) {
    const Vector& vector = vectors[vector_cursor_];
    offer = (vector.packet < 0 || packet_cursor_ > vector.packet) && !vector.paired;
  }
  if (!rx_valid_ && offer && level(flow.rx_valid, &rx_run_, &rx_low_, false)) rx_valid_ = true;
  auto put_vector = [&t](const Vector& vector) {
    for (int word = 0; word < 4; ++word) {
      t.rx_tdata[2 * word] = static_cast<uint32_t>(vector.data[word]);
      t.rx_tdata[2 * word + 1] = static_cast<uint32_t>(vector.data[word] >> 32);
    }
    t.rx_tuser = vector.tag;
    t.rx_tlast = vector.last;
  };
  t.rx_tvalid = rx_valid_;
  if (rx_valid_) {
    put_vector(vectors[vector_cursor_]);
  } else {
    for (int word = 0; word < 8; ++word) t.rx_tdata[word] = static_cast<uint32_t>(rng());
    t.rx_tuser = rng() & 0xFF;
    t.rx_tlast = rng() & 1;
  }

  // A paired first beat and vector are offered only in a cycle where both
  // readies are high. Retracting them otherwise is safe, because no edge sees it.
  if (!chan_valid_ && !rx_valid_ && flow.contexts_enabled && packet_cursor_ < packet_count && beat_cursor_ == 0 &&
      packets[packet_cursor_].paired && vector_cursor_ < vector_count && vectors[vector_cursor_].paired) {
    const Packet& packet = packets[packet_cursor_];
    const Vector& vector = vectors[vector_cursor_];
    bool ready = (vector.packet < 0 || packet_cursor_ > vector.packet) &&
                 (packet.after_vectors < 0 || rx_count_ >= packet.after_vectors);
    if (ready) {
      t.chan_tvalid = 1;
      t.chan_tdata = packet.beats[0];
      t.chan_tlast = packet.last[0];
      t.rx_tvalid = 1;
      put_vector(vector);
      t.eval();
      if (t.chan_tready && t.rx_tready) {
        chan_valid_ = true;
        rx_valid_ = true;
      } else {
        t.chan_tvalid = 0;
        t.rx_tvalid = 0;
      }
    }
  }

  // outputs
  llr_ready_ = level(flow.llr_ready, &llr_run_, &llr_low_, llr_ready_);
  t.llr_tready = llr_ready_;
  if (flow.order_consumer) {
    bool finished = vector_cursor_ >= vector_count && packet_cursor_ >= packet_count && llr_count_ == rx_count_;
    ord_ready_ = llr_context_shown_ >= ord_count_ || finished;
  } else {
    ord_ready_ = level(flow.ord_ready, &ord_run_, &ord_low_, ord_ready_);
  }
  t.ord_tready = ord_ready_;

  drive_apb(&engine_apb_);
  drive_apb(&detector_apb_);
}

void Bench::sample_and_clock() {
  Vnks_chain_tb& t = *top_;
  bool running = t.rst_n;
  bool e0 = running && in_reset_;

  // levels during reset
  if (!running) {
    if (t.chan_tready || t.rx_tready || t.llr_tvalid || t.ord_tvalid || t.qrd_pready || t.det_pready) {
      check(false, "an outer ready, TVALID or pready is high during reset");
    }
    if (t.link_ctx_tvalid || t.link_vec_tvalid || t.link_ctx_tready || t.link_vec_tready) {
      check(false, "a link TVALID or TREADY is high during reset");
    }
  } else if (!e0 && (!t.qrd_pready || !t.det_pready)) {
    check(false, "pready low after the first edge after reset");
  }

  bool chan_fire = running && t.chan_tvalid && t.chan_tready;
  bool rx_fire = running && t.rx_tvalid && t.rx_tready;
  bool llr_fire = running && t.llr_tvalid && t.llr_tready;
  bool ord_fire = running && t.ord_tvalid && t.ord_tready;
  bool link_ctx_fire = running && t.link_ctx_tvalid && t.link_ctx_tready;
  bool link_vec_fire = running && t.link_vec_tvalid && t.link_vec_tready;
  bool engine_apb_fire = running && t.qrd_psel && t.qrd_penable && t.qrd_pready;
  bool detector_apb_fire = running && t.det_psel && t.det_penable && t.det_pready;
  sampled_link_vec_stall_ = running && t.link_vec_tvalid && !t.link_vec_tready;
  link_stall_run_ = sampled_link_vec_stall_ ? link_stall_run_ + 1 : 0;

  if (e0 && (chan_fire || rx_fire)) check(false, "stream transfer at the first edge after reset");
  if (e0 && (engine_apb_fire || detector_apb_fire)) check(false, "APB transfer at the first edge after reset");

  // values before the edge
  uint64_t chan_data = t.chan_tdata;
  bool chan_last = t.chan_tlast;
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
  uint32_t engine_prdata = t.qrd_prdata;
  bool engine_pslverr = t.qrd_pslverr;
  uint32_t detector_prdata = t.det_prdata;
  bool detector_pslverr = t.det_pslverr;

  // outputs hold until taken
  if (running && llr_held_ && !(t.llr_tvalid && llr == llr_last_)) {
    check(false, "LLR beat dropped or changed before it was accepted");
  }
  llr_held_ = running && t.llr_tvalid && !llr_fire;
  llr_last_ = llr;
  if (running && ord_held_ && !(t.ord_tvalid && ord_data == ord_last_)) {
    check(false, "order beat dropped or changed before it was accepted");
  }
  ord_held_ = running && t.ord_tvalid && !ord_fire;
  ord_last_ = ord_data;
  if (ord_held_) {
    ++order_wait_cycles;
    order_wait_max = std::max(order_wait_max, ++ord_wait_run_);
  } else {
    ord_wait_run_ = 0;
  }

  // the context of the beat shown at the LLR port, as the engine's model bound its vector, for the order consumer
  if (running && t.llr_tvalid && llr_count_ < static_cast<int>(rx_bindings_.size()) &&
      !rx_bindings_[llr_count_].unmatched) {
    llr_context_shown_ = std::max(llr_context_shown_, static_cast<long>(rx_bindings_[llr_count_].context));
  }

  t.clk = 1;
  settle_eval();
  if (context_->gotError()) {
    check(false, "design assertion failed");
    context_->gotError(false);
  }

  if (verbose && (chan_fire || rx_fire || llr_fire || ord_fire || link_ctx_fire || link_vec_fire)) {
    std::printf("cycle %ld:%s%s%s%s%s%s\n", cycle_, chan_fire ? (" chan " + hex(chan_data)).c_str() : "",
                rx_fire ? (" rx " + std::to_string(rx_tag) + (rx_last ? "L" : "")).c_str() : "",
                link_ctx_fire ? (" link-ctx " + hex(link_ctx.data) + (link_ctx.last ? "L" : "")).c_str() : "",
                link_vec_fire ? (" link-vec " + std::to_string(link_vec.tag) + (link_vec.last ? "L" : "")).c_str()
                              : "",
                llr_fire ? (" llr " + hex(llr.user)).c_str() : "", ord_fire ? (" ord " + hex(ord_data)).c_str() : "");
  }

  // engine inputs, the vector ahead of a channel beat of the same edge
  if (rx_fire) {
    rx_fired_ = true;
    uint64_t seen_before = engine.contexts_seen();
    nks_qrd::Binding binding = {true, 0, false};
    try {
      binding = engine.rx_beat(rx_data, rx_tag, rx_last);
    } catch (const nks_qrd::ProtocolError& error) {
      check(false, std::string("engine accepted a vector against its rules: ") + error.what());
      broken_ = true;
    }
    if (binding.unmatched) unmatched_pending_.push_back({rx_count_, seen_before});
    rx_bindings_.push_back(binding);
    rx_items_.push_back(vector_cursor_);
    rx_cycles.push_back(cycle_);
    ++rx_count_;
  }
  if (chan_fire) {
    chan_fired_ = true;
    uint64_t seen_before = engine.contexts_seen();
    try {
      engine.channel_beat(chan_data, chan_last);
    } catch (const nks_qrd::ProtocolError& error) {
      check(false, std::string("engine accepted a channel beat against its rules: ") + error.what());
      broken_ = true;
    }
    if (engine.contexts_seen() > seen_before) chan_first_cycles.push_back(cycle_);
  }
  if (engine_apb_fire) {
    engine_apb_.rdata = engine_prdata;
    engine_apb_.slverr = engine_pslverr;
    apb_engine_event(engine_apb_);
  }
  collect_engine_outputs();

  // detector side of the link, the vector ahead of a context beat of the same edge
  if (link_vec_fire) {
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
    if (index < static_cast<int>(rx_bindings_.size()) && !rx_bindings_[index].unmatched) {
      uint64_t bound = rx_bindings_[index].context;
      check(static_cast<uint64_t>(link_packets_done_) > bound,
            "link: vector " + std::to_string(index) + " left before the last beat of its context " +
                std::to_string(bound) + " (engine)");
    }
    if (!unmatched_pending_.empty() && unmatched_pending_.front().first == index) unmatched_pending_.pop_front();
    int16_t z[8];
    unpack_z(link_vec.data, z);
    observed.vector_beat(z, link_vec.tag, link_vec.last);
  }
  if (link_ctx_fire) {
    if (!link_in_packet_) {
      int sequence = link_packets_started_++;
      link_ctx_first_cycles.push_back(cycle_);
      if (!unmatched_pending_.empty() && unmatched_pending_.front().second <= static_cast<uint64_t>(sequence)) {
        check(false, "link: context " + std::to_string(sequence) + " left ahead of unmatched vector " +
                         std::to_string(unmatched_pending_.front().first) + ", whose handshake was not later (engine)");
      }
      link_in_packet_ = true;
    }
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
    if (link_ctx.last) {
      link_in_packet_ = false;
      ++link_packets_done_;
    }
    observed.context_beat(link_ctx.data, link_ctx.last);
  }
  if (detector_apb_fire) {
    detector_apb_.rdata = detector_prdata;
    detector_apb_.slverr = detector_pslverr;
    apb_detector_event(detector_apb_);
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
    order_beats.push_back(ord_data);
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

  // watchdog, while outputs are owed and the LLR port is not held on purpose
  bool moved = chan_fire || rx_fire || llr_fire || ord_fire || link_ctx_fire || link_vec_fire;
  bool owed = !all_sent() || llr_count_ < rx_count_ || !link_ctx_expect_.empty() || !ord_expect_.empty();
  if (running && owed && !moved && flow.llr_ready > 0.0) {
    if (++quiet_cycles_ == watchdog_limit_) {
      check(false, "watchdog: no transfer on any port for " + std::to_string(watchdog_limit_) + " cycles with " +
                       std::to_string(rx_count_ - llr_count_) + " LLR beats, " +
                       std::to_string(link_ctx_expect_.size()) + " link context beats and " +
                       std::to_string(ord_expect_.size()) + " order beats owed, " +
                       std::to_string(packets.size() - packet_cursor_) + " packets and " +
                       std::to_string(vectors.size() - vector_cursor_) + " vectors unsent");
      broken_ = true;
    }
  } else {
    quiet_cycles_ = 0;
  }

  if (e0) in_reset_ = false;
  if (!running) in_reset_ = true;
  ++cycle_;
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
// one. The engine's output rules promise that the detector binds every vector as
// it would in this order, whatever the timing on the link.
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
    meta.context = vector.context;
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

void Bench::flush_contexts() {
  if (engine.vectors_pending() != 0 || !feed_vectors_.empty()) return;
  while (!feed_packets_.empty()) {
    for (const nks_qrd::CtxBeat& beat : feed_packets_.front()) detector.context_beat(beat.data, beat.last);
    feed_packets_.pop_front();
    ++packets_fed_;
  }
  feed_detector();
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
  if (!same && messages_ < kMessageLimit) {
    std::string context = expected.unmatched ? "unmatched" : "context " + std::to_string(expected.context);
    std::printf("mismatch on LLR beat %d (vector item %d, %s)\n", index, expected.item, context.c_str());
    if (expected.item >= 0 && expected.item < static_cast<int>(vectors.size()) && vectors[expected.item].packet >= 0) {
      std::printf("  packet %s\n", describe(packets[vectors[expected.item].packet].input).c_str());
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

  if (expected.item >= 0 && expected.item < static_cast<int>(vectors.size())) {
    const Vector& vector = vectors[expected.item];
    uint8_t tag = static_cast<uint8_t>(seen.user >> nks::tuser::kTag);
    check(tag == vector.tag && seen.last == vector.last,
          "LLR beat " + std::to_string(index) + " carries tag " + std::to_string(tag) + " and TLAST " +
              std::to_string(seen.last) + ", its vector " + std::to_string(vector.tag) + " and " +
              std::to_string(vector.last));
  }
  if (seen.user & nks::tuser::kError) ++error_beats;
  if (seen.user & nks::tuser::kFallback) ++fallback_beats;
  if (seen.user & nks::tuser::kSaturated) ++saturated_beats;
  received.push_back(Received{seen, expected.context, expected.unmatched, expected.item});
}

void Bench::apb_engine_event(const ApbMaster& apb) {
  ApbMaster& master = engine_apb_;
  uint32_t addr = apb.addr & 0xFFC;
  if (apb.write) {
    bool writable = addr == reg::kCtrl || addr == reg::kErr || addr == reg::kIrqMask || addr == reg::kLlrFrac;
    check(apb.slverr == !writable, "engine: pslverr " + std::to_string(apb.slverr) + " on a write to " + hex(addr));
    uint32_t mask = strobe_mask(apb.strb);
    if (writable) {
      if (addr == reg::kCtrl && (apb.data & mask & 2)) engine.clear_counters();
      if (addr == reg::kErr) engine.clear_err(apb.data & mask & 0xF);
      if (addr == reg::kIrqMask) engine_irq_mask_ = ((engine_irq_mask_ & ~mask) | (apb.data & mask)) & 0xF;
      if (addr == reg::kLlrFrac && (mask & 0xF)) engine.set_llr_frac(apb.data & 0xF);
    }
  } else if (apb.compare) {
    bool known = true;
    uint32_t expected = 0;
    switch (addr) {
      case reg::kId:
        expected = kEngineId;
        break;
      case reg::kErr:
        expected = engine.err();
        break;
      case reg::kIrqMask:
        expected = engine_irq_mask_;
        break;
      case reg::kLlrFrac:
        expected = engine.llr_frac();
        break;
      case reg::kRankCount:
        expected = engine.rank_count();
        break;
      case reg::kZsatCount:
        expected = engine.zsat_count();
        break;
      case reg::kClampCount:
        expected = engine.clamp_count();
        break;
      default:
        known = false;
        break;
    }
    if (known) {
      check(apb.rdata == expected && !apb.slverr, "engine: read of " + hex(addr) + " gave " + hex(apb.rdata) +
                                                      ", the engine's model " + hex(expected));
    }
  }
  master.done = true;
  master.done_cycle = cycle_;
  master.state = ApbMaster::State::kIdle;
}

void Bench::apb_detector_event(const ApbMaster& apb) {
  ApbMaster& master = detector_apb_;
  uint32_t addr = apb.addr & 0xFFC;
  bool error = false;
  if (apb.write) {
    detector.apb_write(addr, apb.data, apb.strb, &error);
    observed.apb_write(addr, apb.data, apb.strb, nullptr);
    check(apb.slverr == error, "detector: pslverr " + std::to_string(apb.slverr) + " on a write to " + hex(addr));
  } else if (apb.compare && addr != reg::kStatus) {
    uint32_t expected = detector.apb_read(addr, &error);
    check(apb.rdata == expected && apb.slverr == error, "detector: read of " + hex(addr) + " gave " +
                                                            hex(apb.rdata) + ", the chained model " + hex(expected));
  }
  master.done = true;
  master.done_cycle = cycle_;
  master.state = ApbMaster::State::kIdle;
}

bool Bench::run_apb(ApbMaster* apb) {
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

uint32_t Bench::apb_read(Block block, uint32_t addr, bool compare, bool* slverr) {
  ApbMaster* apb = block == Block::kEngine ? &engine_apb_ : &detector_apb_;
  apb->queued = true;
  apb->write = false;
  apb->addr = addr & 0xFFC;
  apb->compare = compare;
  apb->done = false;
  run_apb(apb);
  apb->compare = true;
  if (slverr) *slverr = apb->slverr;
  return apb->rdata;
}

bool Bench::apb_write(Block block, uint32_t addr, uint32_t data, uint8_t strb) {
  ApbMaster* apb = block == Block::kEngine ? &engine_apb_ : &detector_apb_;
  apb->queued = true;
  apb->write = true;
  apb->addr = addr & 0xFFC;
  apb->data = data;
  apb->strb = strb;
  apb->done = false;
  run_apb(apb);
  return apb->slverr;
}

bool Bench::apb_post_write(Block block, uint32_t addr, uint32_t data) {
  ApbMaster* apb = block == Block::kEngine ? &engine_apb_ : &detector_apb_;
  if (apb->queued || apb->state != ApbMaster::State::kIdle) return false;
  apb->queued = true;
  apb->write = true;
  apb->addr = addr & 0xFFC;
  apb->data = data;
  apb->strb = 0xF;
  apb->done = false;
  return true;
}

void Bench::check_registers() {
  flush_contexts();
  uint32_t engine_err = apb_read(Block::kEngine, reg::kErr, false);
  check(engine_err == engine.err(),
        "engine: ERR reads " + hex(engine_err) + ", the engine's model " + hex(engine.err()) + " (engine)");
  uint32_t detector_err = apb_read(Block::kDetector, reg::kErr, false);
  check(detector_err == detector.err_bits(), "detector: ERR reads " + hex(detector_err) + ", the chained model " +
                                                 hex(detector.err_bits()) + ", the model fed from the link " +
                                                 hex(observed.err_bits()));
  for (uint32_t addr : {reg::kRankCount, reg::kZsatCount, reg::kClampCount, reg::kLlrFrac}) {
    apb_read(Block::kEngine, addr, true);
  }
  run(2);
  bool engine_irq = (engine.err() & engine_irq_mask_) != 0;
  check(static_cast<bool>(top_->qrd_irq) == engine_irq, "engine: irq is " + std::to_string(top_->qrd_irq) +
                                                            " with ERR " + hex(engine.err()) + " and IRQ_MASK " +
                                                            hex(engine_irq_mask_));
  check(static_cast<bool>(top_->det_irq) == detector.irq(),
        "detector: irq is " + std::to_string(top_->det_irq) + ", the chained model " + std::to_string(detector.irq()));
}

void Bench::clear_errors() {
  apb_write(Block::kEngine, reg::kErr, 0xF);
  apb_write(Block::kDetector, reg::kErr, 0xF);
}

void Bench::score_hard_decisions() {
  for (const Received& beat : received) {
    if (beat.unmatched || beat.item < 0 || beat.item >= static_cast<int>(vectors.size())) continue;
    const Vector& vector = vectors[beat.item];
    if (!vector.has_symbols || vector.packet < 0 || (beat.beat.user & nks::tuser::kError)) continue;
    if (beat.context >= order_beats.size()) {
      check(false, "no order beat for context " + std::to_string(beat.context) + " to score its hard decisions");
      continue;
    }
    const nks_qrd::ContextInput& input = packets[vector.packet].input;
    uint16_t order = order_beats[beat.context];
    check((order & 0xFF) == input.tag, "order beat of context " + std::to_string(beat.context) + " has tag " +
                                           std::to_string(order & 0xFF) + ", its packet " +
                                           std::to_string(input.tag));
    for (int position = 0; position < input.layers; ++position) {
      int layer = (order >> (8 + 2 * position)) & 3;
      uint32_t mask = 0;
      uint32_t bits = layer_bits(input.mods[layer], vector.symbols[layer], &mask);
      uint32_t hard = static_cast<uint32_t>(beat.beat.user >> (8 * position)) & 0xFF;
      bit_errors += std::bitset<32>((hard ^ bits) & mask).count();
      bits_checked += std::bitset<32>(mask).count();
    }
    ++vectors_scored;
  }
  received.clear();
}

}  // namespace nks_chain
