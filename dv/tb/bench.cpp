#include "bench.h"

#include <algorithm>
#include <bitset>
#include <cstdio>
#include <sstream>

#include "Vnks_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#else
class VerilatedVcdC {};
#endif

namespace nks_tb {

namespace {

constexpr int kMessageLimit = 12;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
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

std::vector<int> Options::list(const std::string& name, const std::vector<int>& fallback) const {
  auto found = values_.find(name);
  if (found == values_.end()) return fallback;
  std::vector<int> out;
  std::stringstream words(found->second);
  std::string item;
  while (std::getline(words, item, ',')) out.push_back(std::stoi(item));
  return out;
}

void Options::range(const std::string& name, int* low, int* high) const {
  auto found = values_.find(name);
  if (found == values_.end()) return;
  size_t colon = found->second.find(':');
  *low = std::stoi(found->second.substr(0, colon));
  *high = colon == std::string::npos ? *low : std::stoi(found->second.substr(colon + 1));
}

Bench::Bench(const nks::Build& build_in, VerilatedContext* context, uint64_t seed)
    : build(build_in), model(build_in), rng(seed), top_(new Vnks_top(context)), context_(context) {
  // start released, so that the first reset has a falling edge to act on
  top_->clk = 0;
  top_->rst_n = 1;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  top_->ctx_tvalid = 0;
  top_->ctx_tlast = 0;
  top_->ctx_tdata = 0;
  top_->vec_tvalid = 0;
  top_->vec_tlast = 0;
  top_->vec_tuser = 0;
  for (int word = 0; word < 4; ++word) top_->vec_tdata[word] = 0;
  top_->llr_tready = 0;
  top_->eval();
}

Bench::~Bench() {
  top_->final();
#if VM_TRACE
  if (trace_) trace_->close();
#endif
}

bool Bench::open_trace(const std::string& path) {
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

void Bench::settle_eval() {
  top_->eval();
  context_->timeInc(1);
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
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

void Bench::note(const std::string& what) { std::printf("note: %s\n", what.c_str()); }

bool Bench::all_sent() const {
  return next_context_ >= static_cast<int>(scenario.contexts.size()) &&
         next_vector_ >= static_cast<int>(scenario.vectors.size());
}

bool Bench::idle() const { return all_sent() && in_flight_.empty() && !apb_busy(); }

void Bench::restart_streams() {
  next_context_ = contexts_done_;
  next_beat_ = 0;
  ctx_valid_ = false;
  ctx_fired_ = false;
  ctx_pause_left_ = 0;
  ctx_delay_left_ = -1;
  vec_fired_ = false;
  next_vector_ = std::max(next_vector_, scenario.first_vector(contexts_done_));
  vec_valid_ = false;
  in_flight_.clear();
  valid_seen_for_ = -1;
  held_valid_ = false;
  quiet_cycles_ = 0;
}

void Bench::reset(int cycles, int e0_read_addr) { start_reset(cycles, e0_read_addr, false, 0); }

void Bench::reset_with_write(int cycles, uint32_t addr, uint32_t data) {
  start_reset(cycles, static_cast<int>(addr), true, data);
}

bool Bench::irq() const { return sampled_irq_; }
bool Bench::ctx_ready() const { return sampled_ctx_ready_; }
bool Bench::vec_ready() const { return sampled_vec_ready_; }
bool Bench::vec_valid() const { return sampled_vec_valid_; }
bool Bench::llr_valid() const { return sampled_llr_valid_; }

void Bench::enter_reset() {
  top_->rst_n = 0;
  top_->ctx_tvalid = 0;
  top_->vec_tvalid = 0;
  top_->psel = 0;
  top_->penable = 0;
  in_reset_ = true;
  model.reset();
  discarded_ += static_cast<int>(in_flight_.size());
  restart_streams();
  apb_state_ = ApbState::kIdle;
  apb_queued_ = false;
  apb_done_ = false;
  enable_ = true;
  disable_cycle_ = -1;
  e0_read_done = false;
  e0_stream_transfer = false;
  e1_context_transfer = false;
  e1_vector_transfer = false;
  apb_against_model_ = true;
  violations_seen_ = model.violations().size();
}

void Bench::check_reset_levels(const std::string& when) {
  if (top_->ctx_tready || top_->vec_tready || top_->llr_tvalid || top_->pready) {
    check(false, "a ready, llr_tvalid or pready is high " + when);
  }
}

void Bench::start_reset(int cycles, int e0_addr, bool e0_write, uint32_t e0_data) {
  enter_reset();
  top_->eval();

  for (int count = 0; count < cycles; ++count) {
    if (count == cycles - 1 && e0_addr >= 0) {
      apb_write_ = e0_write;
      apb_addr_ = static_cast<uint32_t>(e0_addr);
      apb_data_ = e0_data;
      apb_strb_ = 0xF;
      apb_state_ = ApbState::kSetup;
      top_->psel = 1;
      top_->penable = 0;
      top_->pwrite = e0_write;
      top_->paddr = apb_addr_;
      top_->pwdata = e0_data;
      top_->pstrb = e0_write ? 0xF : 0;
      top_->pprot = static_cast<uint8_t>(rng() & 7);
    }
    top_->llr_tready = rng() & 1;
    top_->clk = 0;
    settle_eval();
    sample_and_clock();
  }

  // release between edges, as a synchronizer would
  top_->rst_n = 1;
  release_cycle_ = cycle_;
  drive();
  step();
  // pready rises at E0, so an access set up in reset waits one cycle and completes at the next edge
  if (e0_addr >= 0) {
    if (apb_done_) check(false, "APB access completed at the first edge after reset, while pready was low");
    // the streams can take their first beat at the same edge, which the model applies before the
    // read, so the tests check this read against the reset values instead
    apb_against_model_ = false;
    step();
    apb_against_model_ = true;
    e0_read_done = apb_done_;
    e0_read_data = apb_rdata_;
    apb_done_ = false;
  }
}

void Bench::reset_clock_stopped(int periods, bool fall_with_clock_high, int e0_addr, bool e0_write,
                                uint32_t e0_data) {
  // at power-up rst_n falls at time zero, after the constructor's evaluation and before any edge
  bool power_up = cycle_ == 0 && context_->time() == 0;
  if (!power_up && !fall_with_clock_high) {
    top_->clk = 0;
    settle_eval();
  }
  enter_reset();
  settle_eval();
  if (top_->clk) {
    top_->clk = 0;
    settle_eval();
  }
  for (int unit = 0; unit < 2 * periods; ++unit) {
    check_reset_levels("while the clock is stopped in reset");
    settle_eval();
  }
  check_reset_levels("while the clock is stopped in reset");

  top_->rst_n = 1;
  settle_eval();
  if (top_->pready) check(false, "pready high between the release and E0");

  // setup phase at E0, access phase completing at the edge after it
  release_cycle_ = cycle_;
  if (e0_addr >= 0) {
    apb_queued_ = true;
    apb_write_ = e0_write;
    apb_addr_ = static_cast<uint32_t>(e0_addr) & 0xFFC;
    apb_data_ = e0_data;
    apb_strb_ = 0xF;
    apb_done_ = false;
  }
  drive();
  step();
  e0_cycle = cycle_ - 1;
  e0_time = context_->time() - 1;
  if (e0_addr >= 0) {
    if (apb_done_) check(false, "APB access completed at E0");
    apb_against_model_ = false;
    step();
    apb_against_model_ = true;
    e0_read_done = apb_done_;
    e0_read_data = apb_rdata_;
    apb_done_ = false;
  }
}

void Bench::step() {
  top_->clk = 0;
  settle_eval();
  sample_and_clock();
  drive();
}

void Bench::run(long cycles) {
  for (long count = 0; count < cycles; ++count) step();
}

void Bench::settle(int cycles) { run(cycles); }

bool Bench::drain(long limit) {
  long stop = cycle_ + limit;
  while (!(all_sent() && in_flight_.empty())) {
    step();
    if (hung_) return false;
    if (cycle_ >= stop || cycle_ >= cycle_limit_) {
      check(false, "cycle limit reached with " + std::to_string(in_flight_.size()) + " vectors outstanding and " +
                       std::to_string(scenario.vectors.size() - next_vector_) + " unsent");
      hung_ = true;
      return false;
    }
  }
  return true;
}

void Bench::sample_and_clock() {
  bool running = top_->rst_n;
  bool e0 = running && in_reset_;

  // levels during reset
  if (!running) {
    if (top_->ctx_tready || top_->vec_tready || top_->llr_tvalid || top_->pready) {
      check(false, "a ready, llr_tvalid or pready is high during reset");
    }
  } else if (!top_->pready && !e0) {
    check(false, "pready low after the first edge after reset");
  }
  if (irq_quiet_ && running && top_->irq) check(false, "irq raised with no fault");
  if (running && !enable_ && cycle_ > disable_cycle_ && (top_->ctx_tready || top_->vec_tready)) {
    check(false, "stream ready high after enable was cleared");
  }

  bool ctx_fire = running && top_->ctx_tvalid && top_->ctx_tready;
  bool vec_fire = running && top_->vec_tvalid && top_->vec_tready;
  bool llr_fire = running && top_->llr_tvalid && top_->llr_tready;
  bool llr_valid_seen = running && top_->llr_tvalid;
  bool llr_ready_seen = running && top_->llr_tready;
  bool apb_fire = running && top_->psel && top_->penable && top_->pready;
  sampled_irq_ = top_->irq;
  sampled_ctx_ready_ = top_->ctx_tready;
  sampled_vec_ready_ = top_->vec_tready;
  sampled_vec_valid_ = top_->vec_tvalid;
  sampled_llr_valid_ = top_->llr_tvalid;
  if (running && cycle_ == release_cycle_ + 1) {
    e1_context_transfer = ctx_fire;
    e1_vector_transfer = vec_fire;
  }
  if (e0 && (ctx_fire || vec_fire)) {
    e0_stream_transfer = true;
    check(false, "stream transfer at the first edge after reset");
  }

  // output stability while stalled
  uint64_t words[4];
  for (int index = 0; index < 4; ++index) {
    words[index] = static_cast<uint64_t>(top_->llr_tdata[2 * index]) |
                   (static_cast<uint64_t>(top_->llr_tdata[2 * index + 1]) << 32);
  }
  uint64_t user = static_cast<uint64_t>(top_->llr_tuser) & ((1ull << 48) - 1);
  bool last = top_->llr_tlast;
  if (running && held_valid_) {
    bool same = top_->llr_tvalid && user == held_user_ && last == held_last_;
    for (int index = 0; index < 4; ++index) same = same && words[index] == held_words_[index];
    if (!same) check(false, "LLR beat dropped or changed before it was accepted");
  }
  held_valid_ = running && top_->llr_tvalid && !llr_fire;
  std::copy(words, words + 4, held_words_);
  held_user_ = user;
  held_last_ = last;

  // latency to first TVALID
  if (running && top_->llr_tvalid && !in_flight_.empty() && valid_seen_for_ != in_flight_.front()) {
    int index = in_flight_.front();
    valid_seen_for_ = index;
    if (qualified_[index]) latencies.push_back(static_cast<int>(cycle_ - handshake_cycles[index]));
    valid_cycles.resize(scenario.vectors.size(), -1);
    valid_cycles[index] = cycle_;
  }
  if (running && top_->ctx_tvalid && !top_->ctx_tready && next_beat_ == 0) ++header_waits;

  uint64_t ctx_data = top_->ctx_tdata;
  bool ctx_last = top_->ctx_tlast;
  uint32_t prdata = top_->prdata;
  bool pslverr = top_->pslverr;

  top_->clk = 1;
  settle_eval();
  // The first failed assertion also raises the finish flag, which silences every later one, so both
  // flags are cleared to count each failure.
  if (context_->gotError()) {
    check(false, "design assertion failed");
    context_->gotError(false);
    context_->gotFinish(false);
  }

  // stream handshakes first, then the output, then APB
  if (verbose && (ctx_fire || vec_fire || llr_fire || apb_fire)) {
    std::printf("cycle %ld:%s%s%s%s\n", cycle_, ctx_fire ? (" context " + hex(ctx_data) + (ctx_last ? " last" : "")).c_str() : "",
                vec_fire ? (" vector " + std::to_string(next_vector_)).c_str() : "", llr_fire ? " beat" : "",
                apb_fire ? (" apb " + hex(apb_addr_)).c_str() : "");
  }
  // slot states before this edge
  if (vector_ready_rule_ && running && sampled_vec_ready_) {
    // the model keeps a slot closed while loading as kClosed
    bool open = false;
    for (int slot = 0; slot < nks::kSlots; ++slot) {
      nks::Model::SlotState state = model.slot_state(slot);
      open = open || state == nks::Model::SlotState::kLoading || state == nks::Model::SlotState::kOpen;
    }
    if (!open && vector_ready_faults_++ == 0) check(false, "vec_tready high while no slot is open");
  }
  if (running && sampled_vec_valid_ && !sampled_vec_ready_) {
    bool open = false;
    for (int slot = 0; slot < nks::kSlots; ++slot) {
      nks::Model::SlotState state = model.slot_state(slot);
      open = open || state == nks::Model::SlotState::kLoading || state == nks::Model::SlotState::kOpen;
    }
    if (!open) ++vector_port_waits;
  }

  // A vector binds on the slot states at the start of its cycle, so it goes to
  // the model ahead of a context beat taken at the same edge.
  if (vec_fire) {
    vec_fired_ = true;
    const VectorItem& vector = scenario.vectors[next_vector_];
    model.vector_beat(vector.z, vector.tag, vector.last);
    handshake_cycles.resize(scenario.vectors.size(), -1);
    qualified_.resize(scenario.vectors.size(), false);
    handshake_cycles[next_vector_] = cycle_;
    long opened = context_done_cycle.size() > static_cast<size_t>(vector.context)
                      ? context_done_cycle[vector.context]
                      : -1;
    qualified_[next_vector_] = in_flight_.empty() && opened >= 0 && cycle_ - opened >= 9;
    in_flight_.push_back(next_vector_);
    ++handshakes_;
  }
  if (ctx_fire) {
    ctx_fired_ = true;
    model.context_beat(ctx_data, ctx_last);
    const ContextItem& item = scenario.contexts[next_context_];
    if (next_beat_ == 0) {
      context_first_cycle.resize(scenario.contexts.size(), -1);
      context_first_cycle[next_context_] = cycle_;
    }
    bool expected_last = next_beat_ == static_cast<int>(item.beats.size()) - 1;
    if (expected_last) {
      ++contexts_done_;
      if (next_vector_ < static_cast<int>(scenario.vectors.size())) {
        most_ahead_ = std::max(most_ahead_, contexts_done_ - scenario.vectors[next_vector_].context);
      }
      context_done_cycle.resize(scenario.contexts.size(), -1);
      context_done_cycle[next_context_] = cycle_;
    }
  }
  if (llr_fire) {
    if (in_flight_.empty()) {
      check(false, "LLR beat with no vector outstanding");
    } else {
      int index = in_flight_.front();
      in_flight_.pop_front();
      compare_beat(index);
      ++received_;
    }
  }
  if (apb_fire) {
    bool model_error = false;
    if (apb_write_) {
      model.apb_write(apb_addr_, apb_data_, apb_strb_, &model_error);
      check(pslverr == model_error, "pslverr " + std::to_string(pslverr) + " on write of " + hex(apb_data_) +
                                        " to " + hex(apb_addr_) + ", model " + std::to_string(model_error));
      if (model.enabled() != enable_) {
        enable_ = model.enabled();
        disable_cycle_ = cycle_;
      }
    } else if (apb_against_model_) {
      uint32_t expected = model.apb_read(apb_addr_, &model_error);
      check(prdata == expected && pslverr == model_error,
            "read of " + hex(apb_addr_) + " gave " + hex(prdata) + " pslverr " + std::to_string(pslverr) +
                ", model " + hex(expected) + " pslverr " + std::to_string(model_error));
    }
    apb_done_ = true;
    apb_rdata_ = prdata;
    apb_slverr_ = pslverr;
    apb_state_ = ApbState::kIdle;
  }
  if (model.violations().size() > violations_seen_) {
    for (size_t index = violations_seen_; index < model.violations().size(); ++index) {
      check(false, "model: " + model.violations()[index]);
    }
    violations_seen_ = model.violations().size();
  }

  // watchdog
  if (!in_flight_.empty() && !llr_fire) {
    quiet_valid_ += llr_valid_seen;
    quiet_ready_ += llr_ready_seen;
    if (++quiet_cycles_ == watchdog_limit_) {
      check(false, "watchdog: no LLR beat for " + std::to_string(watchdog_limit_) + " cycles with " +
                       std::to_string(in_flight_.size()) + " vectors outstanding (llr_tvalid high in " +
                       std::to_string(quiet_valid_) + " of them, llr_tready in " + std::to_string(quiet_ready_) +
                       ")");
      hung_ = true;
    }
  } else {
    quiet_cycles_ = 0;
    quiet_valid_ = 0;
    quiet_ready_ = 0;
  }
  if (cycle_ == cycle_limit_) {
    check(false, "total cycle limit reached");
    hung_ = true;
  }

  if (e0) in_reset_ = false;
  if (!running) in_reset_ = true;
  ++cycle_;
}

void Bench::drive() {
  auto chance = [this](double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
  };

  if (!top_->rst_n) {
    top_->ctx_tvalid = 0;
    top_->vec_tvalid = 0;
    return;
  }

  // context stream
  if (ctx_fired_) {
    ctx_valid_ = false;
    ctx_delay_left_ = -1;
    if (++next_beat_ == static_cast<int>(scenario.contexts[next_context_].beats.size())) {
      ++next_context_;
      next_beat_ = 0;
    }
  }
  if (!ctx_valid_ && traffic.contexts_enabled && next_context_ < static_cast<int>(scenario.contexts.size())) {
    bool allowed = traffic.context_limit < 0 || next_context_ < traffic.context_limit || next_beat_ > 0;
    if (traffic.serial_host && next_beat_ == 0) {
      allowed = allowed && next_vector_ >= scenario.first_vector(next_context_);
    }
    const ContextItem& item = scenario.contexts[next_context_];
    if (item.after_vectors >= 0 && next_beat_ == 0) allowed = allowed && handshakes_ >= item.after_vectors;
    if (item.at_vector_edge && next_beat_ == 0) allowed = false;
    if (item.delay > 0 && next_beat_ == 0) {
      if (ctx_delay_left_ < 0 && allowed) ctx_delay_left_ = item.delay;
      if (ctx_delay_left_ > 0) {
        --ctx_delay_left_;
        allowed = false;
      }
    }
    if (traffic.ctx_pause > 0) {
      if (ctx_pause_left_ > 0) {
        --ctx_pause_left_;
        allowed = false;
      } else if (chance(0.02)) {
        ctx_pause_left_ = std::uniform_int_distribution<int>(1, traffic.ctx_pause)(rng);
      }
    }
    if (allowed && chance(traffic.ctx_valid)) ctx_valid_ = true;
  }
  top_->ctx_tvalid = ctx_valid_;
  if (ctx_valid_) {
    const ContextItem& item = scenario.contexts[next_context_];
    top_->ctx_tdata = item.beats[next_beat_];
    top_->ctx_tlast = item.last.empty() ? next_beat_ == static_cast<int>(item.beats.size()) - 1
                                        : static_cast<bool>(item.last[next_beat_]);
  } else {
    top_->ctx_tdata = rng();
    top_->ctx_tlast = rng() & 1;
  }

  // vector stream, each vector only after its whole context
  if (vec_fired_) {
    vec_valid_ = false;
    ++next_vector_;
  }
  bool vector_ready = false;
  if (next_vector_ < static_cast<int>(scenario.vectors.size())) {
    const VectorItem& vector = scenario.vectors[next_vector_];
    vector_ready = contexts_done_ > vector.context;
    if (vector.after_beats >= 0 && next_context_ == vector.context) vector_ready = next_beat_ >= vector.after_beats;
    if (traffic.vector_limit >= 0 && next_vector_ >= traffic.vector_limit) vector_ready = false;
  }
  if (!vec_valid_ && vector_ready && (!traffic.sparse || in_flight_.empty()) && chance(traffic.vec_valid)) {
    vec_valid_ = true;
  }
  top_->vec_tvalid = vec_valid_;
  if (vec_valid_) {
    const VectorItem& vector = scenario.vectors[next_vector_];
    for (int word = 0; word < 4; ++word) {
      top_->vec_tdata[word] = static_cast<uint16_t>(vector.z[2 * word]) |
                              (static_cast<uint32_t>(static_cast<uint16_t>(vector.z[2 * word + 1])) << 16);
    }
    top_->vec_tuser = vector.tag;
    top_->vec_tlast = vector.last;
  } else {
    for (int word = 0; word < 4; ++word) top_->vec_tdata[word] = static_cast<uint32_t>(rng());
    top_->vec_tuser = rng() & 0xFF;
    top_->vec_tlast = rng() & 1;
  }

  // a header held for the edge of a vector handshake
  if (!ctx_valid_ && vec_valid_ && next_context_ < static_cast<int>(scenario.contexts.size()) && next_beat_ == 0) {
    const ContextItem& item = scenario.contexts[next_context_];
    bool allowed = traffic.context_limit < 0 || next_context_ < traffic.context_limit;
    if (item.at_vector_edge && allowed && handshakes_ >= item.after_vectors) {
      top_->eval();
      if (top_->vec_tready) {
        ctx_valid_ = true;
        top_->ctx_tvalid = 1;
        top_->ctx_tdata = item.beats[0];
        top_->ctx_tlast = item.last.empty() ? item.beats.size() == 1 : static_cast<bool>(item.last[0]);
      }
    }
  }
  ctx_fired_ = false;
  vec_fired_ = false;

  // output ready
  if (traffic.ready_burst > 0) {
    // long chains of low runs would trip the watchdog, so a run after 1,000 low cycles is high
    if (ready_run_ <= 0) {
      llr_ready_ = ready_low_ >= 1000 || chance(traffic.llr_ready);
      ready_run_ = std::uniform_int_distribution<int>(1, traffic.ready_burst)(rng);
    }
    --ready_run_;
    ready_low_ = llr_ready_ ? 0 : ready_low_ + 1;
  } else {
    llr_ready_ = chance(traffic.llr_ready);
  }
  top_->llr_tready = llr_ready_;

  // apb
  if (apb_state_ == ApbState::kIdle && apb_queued_) {
    apb_queued_ = false;
    apb_state_ = ApbState::kSetup;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = apb_write_;
    top_->paddr = apb_addr_ | (rng() & 3);
    top_->pwdata = apb_write_ ? apb_data_ : static_cast<uint32_t>(rng());
    top_->pstrb = apb_write_ ? apb_strb_ : 0;
    top_->pprot = static_cast<uint8_t>(rng() & 7);
  } else if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
    top_->penable = 1;
  } else if (apb_state_ == ApbState::kIdle) {
    top_->psel = 0;
    top_->penable = 0;
    top_->paddr = rng() & 0xFFF;
    top_->pwrite = rng() & 1;
    top_->pwdata = static_cast<uint32_t>(rng());
  }
}

void Bench::compare_beat(int index) {
  const VectorItem& vector = scenario.vectors[index];
  const ContextItem& item = scenario.contexts[vector.context];
  // the edge has passed, so use the values sampled before it
  nks::OutBeat seen = {};
  for (int word = 0; word < 4; ++word) seen.data.w[word] = held_words_[word];
  seen.user = held_user_;
  seen.last = held_last_;

  nks::OutBeat expected = {};
  if (!model.pop(&expected)) {
    check(false, "vector " + std::to_string(index) + ": beat with none expected by the model");
    return;
  }
  bool same = seen == expected;
  if (!same && messages_ < kMessageLimit) {
    std::printf("mismatch on vector %d (context %d)\n  %s\n  %s\n  expected %s\n  seen     %s\n", index,
                vector.context, describe(item.fields, build).c_str(), describe(vector).c_str(),
                nks::to_string(expected).c_str(), nks::to_string(seen).c_str());
  }
  check(same, "vector " + std::to_string(index) + " differs from the model");
  if (beats.size() <= static_cast<size_t>(index)) beats.resize(index + 1, nks::OutBeat{});
  beats[index] = seen;
  if (dump) {
    std::fprintf(dump, "beat %d %012llx %016llx %016llx %016llx %016llx\n", index,
                 static_cast<unsigned long long>(seen.user), static_cast<unsigned long long>(seen.data.w[0]),
                 static_cast<unsigned long long>(seen.data.w[1]), static_cast<unsigned long long>(seen.data.w[2]),
                 static_cast<unsigned long long>(seen.data.w[3]));
  }

  // order and format, from the specification alone
  uint8_t tag = static_cast<uint8_t>(seen.user >> nks::tuser::kTag);
  check(tag == vector.tag && seen.last == vector.last,
        "vector " + std::to_string(index) + ": tag " + std::to_string(tag) + " last " + std::to_string(seen.last) +
            ", sent tag " + std::to_string(vector.tag) + " last " + std::to_string(vector.last));
  bool error = seen.user & nks::tuser::kError;
  bool format = (seen.user >> 43) == 0;
  const nks::ContextFields& fields = item.fields;
  for (int byte = 0; byte < 32; ++byte) {
    int layer = byte / 8;
    int bit = byte % 8;
    bool used = !error && layer < fields.layers && bit < 2 * fields.mod[layer];
    int llr = seen.data.byte(byte);
    bool hard = (seen.user >> byte) & 1;
    if (!used) {
      format = format && llr == 0 && !hard;
    } else {
      format = format && hard == (llr < 0) && llr != 0 && std::abs(llr) <= fields.clip;
    }
  }
  if (error) format = format && !(seen.user & (nks::tuser::kFallback | nks::tuser::kSaturated));
  check(format, "vector " + std::to_string(index) + ": LLR bytes, hard bits or flags break the beat format");

  if (seen.user & nks::tuser::kFallback) ++fallbacks;
  if (seen.user & nks::tuser::kSaturated) ++saturated;
  if (error) ++errors;
  if (vector.has_sent && !error) {
    uint32_t mask = 0;
    uint32_t bits = 0;
    sent_bits(fields, vector.sent, &mask, &bits);
    uint32_t hard = static_cast<uint32_t>(seen.user);
    bit_errors += std::bitset<32>((hard ^ bits) & mask).count();
    bits_checked += std::bitset<32>(mask).count();
  }
}

uint32_t Bench::apb_read(uint32_t addr, bool* slverr, bool against_model) {
  apb_against_model_ = against_model;
  apb_queued_ = true;
  apb_write_ = false;
  apb_addr_ = addr & 0xFFC;
  apb_done_ = false;
  for (int count = 0; !apb_done_; ++count) {
    if (count > 64) {
      check(false, "APB read of " + hex(addr) + " never completed");
      return 0;
    }
    step();
  }
  apb_done_ = false;
  apb_against_model_ = true;
  if (slverr) *slverr = apb_slverr_;
  return apb_rdata_;
}

bool Bench::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_post_write(addr, data, strb);
  for (int count = 0; !apb_done_; ++count) {
    if (count > 64) {
      check(false, "APB write to " + hex(addr) + " never completed");
      return true;
    }
    step();
  }
  apb_done_ = false;
  return apb_slverr_;
}

void Bench::apb_post_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_queued_ = true;
  apb_write_ = true;
  apb_addr_ = addr & 0xFFC;
  apb_data_ = data;
  apb_strb_ = strb;
  apb_done_ = false;
}

void Bench::report_stats(const std::string& name) const {
  std::printf("%s: %d vectors sent, %d beats received, %d discarded by reset, %ld fallback, %ld saturated, "
              "%ld error, %ld cycles\n",
              name.c_str(), handshakes_, received_, discarded_, fallbacks, saturated, errors, cycle_);
  std::printf("%s: up to %d contexts loaded ahead of the vector stream\n", name.c_str(), most_ahead_);
  if (vector_ready_faults_ > 0) {
    std::printf("%s: vec_tready high in %ld cycles while no slot was open\n", name.c_str(),
                vector_ready_faults_);
  }
  if (!latencies.empty()) {
    auto span = std::minmax_element(latencies.begin(), latencies.end());
    std::printf("%s: latency %d to %d cycles over %zu unhindered vectors\n", name.c_str(), *span.first,
                *span.second, latencies.size());
  }
  if (bits_checked > 0) {
    std::printf("%s: %ld of %ld hard bits differ from the sent bits (%.3g)\n", name.c_str(), bit_errors,
                bits_checked, static_cast<double>(bit_errors) / bits_checked);
  }
}

}  // namespace nks_tb
