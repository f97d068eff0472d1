#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vnks_qrd_top.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#else
class VerilatedVcdC {};
#endif

namespace nks_qrd_tb {

namespace {

constexpr int kMessageLimit = 12;
// a context or vector counts for the latency figures only when the previous
// outputs left this many cycles before it arrived
constexpr long kContextGap = 60;
constexpr long kVectorGap = 8;

uint32_t build_value(const nks_qrd::Build& build) {
  return static_cast<uint32_t>(build.layers) | static_cast<uint32_t>(build.antennas) << 4 |
         static_cast<uint32_t>(nks_qrd::kSlots) << 8 | 64u << 12 | 16u << 20;
}

std::string text_of(const nks_qrd::CtxBeat& beat) {
  return hex(beat.data) + (beat.last ? " last" : "");
}

std::string text_of(const uint64_t data[2], uint8_t tag, bool last) {
  char text[80];
  std::snprintf(text, sizeof text, "%016llx_%016llx tag %d%s", static_cast<unsigned long long>(data[1]),
                static_cast<unsigned long long>(data[0]), tag, last ? " last" : "");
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

bool Flow::next(std::mt19937_64* rng) {
  auto chance = [rng](double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(*rng) < probability;
  };
  if (probability >= 1.0) {
    level = true;
  } else if (probability <= 0.0) {
    level = false;
  } else if (burst > 0) {
    if (run <= 0) {
      level = low >= kLowCap || chance(probability);
      run = std::uniform_int_distribution<int>(1, burst)(*rng);
    }
    --run;
  } else {
    level = low >= kLowCap || chance(probability);
  }
  low = level ? 0 : low + 1;
  return level;
}

Bench::Bench(const nks_qrd::Build& build_in, VerilatedContext* context, uint64_t seed)
    : build(build_in), model(build_in), rng(seed), top_(new Vnks_qrd_top(context)), context_(context) {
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
  top_->chan_tvalid = 0;
  top_->chan_tdata = 0;
  top_->chan_tlast = 0;
  top_->rx_tvalid = 0;
  for (int word = 0; word < 8; ++word) top_->rx_tdata[word] = 0;
  top_->rx_tuser = 0;
  top_->rx_tlast = 0;
  top_->ctx_tready = 0;
  top_->vec_tready = 0;
  top_->ord_tready = 0;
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
  return next_packet_ >= static_cast<int>(scenario.packets.size()) &&
         next_vector_ >= static_cast<int>(scenario.vectors.size()) && !chan_valid_ && !rx_valid_;
}

bool Bench::outputs_pending() const {
  return !model.ctx.empty() || !model.vec.empty() || !model.ord.empty() || model.vectors_pending() > 0 ||
         vec_out_ < vectors.size() || ctx_packets_out_ < contexts.size() || ord_out_ < contexts.size();
}

// reset

// The upstream restarts at a context boundary: the packet of the next vector
// is sent again, so that no vector is left without its context.
void Bench::restart_streams() {
  if (next_vector_ < static_cast<int>(scenario.vectors.size())) {
    int packet = scenario.vectors[next_vector_].packet;
    if (packet >= 0 && packet < packets_sent_) packets_sent_ = packet;
  }
  next_packet_ = packets_sent_;
  next_beat_ = 0;
  chan_valid_ = false;
  delay_left_ = -1;
  next_vector_ = std::max(next_vector_, scenario.first_vector(packets_sent_));
  rx_valid_ = false;
  pair_valid_ = false;
  quiet_cycles_ = 0;
}

void Bench::clear_for_reset() {
  in_reset_ = true;
  ++resets;
  model.reset();
  contexts.clear();
  vectors.clear();
  unmatched_.clear();
  ctx_packets_out_ = 0;
  ctx_beat_out_ = 0;
  vec_out_ = 0;
  ord_out_ = 0;
  ord_wait_ = 0;
  frame_beats_ = 0;
  frame_discard_ = false;
  ctx_held_ = Held();
  vec_held_ = Held();
  ord_held_ = Held();
  restart_streams();
  apb_state_ = ApbState::kIdle;
  apb_queued_ = false;
  apb_result_ = ApbResult();
  enable_ = true;
  disable_edge_ = -1;
  enable_edge_ = -1;
  irq_mask_ = 0;
  irq_allowed_before_ = 0;
  first_channel_edge = -1;
  first_rx_edge = -1;
}

// the ports must ignore whatever the upstream offers in reset
void Bench::scramble_inputs() {
  top_->chan_tvalid = rng() & 1;
  top_->chan_tdata = rng();
  top_->chan_tlast = rng() & 1;
  top_->rx_tvalid = rng() & 1;
  top_->rx_tuser = rng() & 0xFF;
  top_->ctx_tready = rng() & 1;
  top_->vec_tready = rng() & 1;
  top_->ord_tready = rng() & 1;
}

void Bench::start_reset(int cycles, bool apb_setup) {
  top_->rst_n = 0;
  top_->chan_tvalid = 0;
  top_->rx_tvalid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
  clear_for_reset();

  for (int count = 0; count < cycles; ++count) {
    scramble_inputs();
    if (apb_setup && count == cycles - 1) {
      // the setup phase ends at the last edge in reset, so the access phase spans E0
      apb_state_ = ApbState::kSetup;
      top_->psel = 1;
      top_->penable = 0;
      top_->pwrite = apb_write_;
      top_->paddr = apb_addr_;
      top_->pwdata = apb_data_;
      top_->pstrb = apb_strb_;
      top_->pprot = rng() & 7;
    }
    top_->clk = 0;
    settle_eval();
    sample_and_clock();
  }
  top_->chan_tvalid = 0;
  top_->rx_tvalid = 0;
}

void Bench::reset(int cycles) {
  start_reset(cycles, false);
  // release between edges, as a synchronizer would
  top_->rst_n = 1;
  top_->eval();
  release_cycle_ = cycle_;
  drive();
}

ApbResult Bench::reset_with_access(int cycles, bool write, uint32_t addr, uint32_t data, bool spanning) {
  apb_write_ = write;
  apb_addr_ = addr & 0xFFC;
  apb_data_ = data;
  apb_strb_ = write ? 0xF : 0;
  start_reset(cycles, spanning);
  apb_against_model_ = false;
  if (!spanning) apb_queued_ = true;
  top_->rst_n = 1;
  top_->eval();
  release_cycle_ = cycle_;
  drive();
  return finish_release_access();
}

ApbResult Bench::finish_release_access() {
  for (int count = 0; count < 4 && !apb_result_.done; ++count) step();
  apb_against_model_ = true;
  check(apb_result_.done, "APB access started around reset never completed");
  ApbResult result = apb_result_;
  apb_result_ = ApbResult();
  return result;
}

ApbResult Bench::reset_with_stopped_clock(int periods, bool write, uint32_t addr, uint32_t data) {
  // At power-up rst_n falls at time zero, before any time has passed. A
  // two-state model runs its asynchronous reset only on that falling edge,
  // which a four-state simulator takes from rst_n leaving X.
  bool power_up = cycle_ == 0 && context_->time() == 0;
  // rst_n falls with clk, or half a period later
  top_->clk = 0;
  if (!power_up && (rng() & 1)) settle_eval();
  top_->rst_n = 0;
  top_->chan_tvalid = 0;
  top_->rx_tvalid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
  clear_for_reset();
  apb_write_ = write;
  apb_addr_ = addr & 0xFFC;
  apb_data_ = data;
  apb_strb_ = write ? 0xF : 0;

  // clock held low with no edge
  for (int half = 0; half < 2 * periods; ++half) {
    scramble_inputs();
    settle_eval();
    if (top_->chan_tready || top_->rx_tready || top_->ctx_tvalid || top_->vec_tvalid || top_->ord_tvalid ||
        top_->pready) {
      check(false, "a ready, a TVALID or pready is high in reset with the clock stopped, at time " +
                       std::to_string(context_->time()));
    }
  }

  // release while clk is low, with an access set up at E0
  top_->chan_tvalid = 0;
  top_->rx_tvalid = 0;
  top_->rst_n = 1;
  top_->eval();
  release_cycle_ = cycle_;
  apb_against_model_ = false;
  apb_queued_ = true;
  drive();
  return finish_release_access();
}

// clocking

void Bench::step() {
  top_->clk = 0;
  settle_eval();
  sample_and_clock();
  drive();
}

void Bench::run(long cycles) {
  for (long count = 0; count < cycles; ++count) step();
}

bool Bench::run_until_done(long limit) {
  long stop = cycle_ + limit;
  while (!(all_sent() && !outputs_pending())) {
    step();
    if (hung_) return false;
    if (cycle_ >= stop) {
      check(false, "traffic did not finish within " + std::to_string(limit) + " cycles: " +
                       std::to_string(scenario.packets.size() - next_packet_) + " packets and " +
                       std::to_string(scenario.vectors.size() - next_vector_) + " vectors unsent, " +
                       std::to_string(vectors.size() - vec_out_) + " vectors and " +
                       std::to_string(contexts.size() - ctx_packets_out_) + " contexts outstanding");
      hung_ = true;
      return false;
    }
  }
  run(4);
  return true;
}

void Bench::watch_valids() {
  // ready levels while an output is awaited
  for (size_t index = ctx_packets_out_; index < contexts.size(); ++index) {
    ContextRecord& record = contexts[index];
    if (record.done_in >= 0 && record.first_valid < 0 && !top_->ctx_tready) record.ready_low = true;
  }
  for (size_t index = vec_out_; index < vectors.size(); ++index) {
    if (vectors[index].first_valid < 0 && !top_->vec_tready) vectors[index].ready_low = true;
  }

  // first cycle of a context's packet at the port, order rule 3 and latency
  if (top_->ctx_tvalid && ctx_beat_out_ == 0 && ctx_packets_out_ < contexts.size() &&
      contexts[ctx_packets_out_].first_valid < 0) {
    size_t index = ctx_packets_out_;
    ContextRecord& record = contexts[index];
    record.first_valid = cycle_;
    for (auto it = unmatched_.rbegin(); it != unmatched_.rend(); ++it) {
      const VectorRecord& vector = vectors[*it];
      if (vector.handshake > record.first_in) continue;
      ++rule3_checks;
      if (vector.handshake == record.first_in) ++rule3_same_edge;
      check(vector.out >= 0 && vector.out < cycle_,
            "order rule 3: context " + std::to_string(index) + " (first channel beat at edge " +
                std::to_string(record.first_in) + ") offered in cycle " + std::to_string(cycle_) +
                " before unmatched vector " + std::to_string(*it) + " (handshake at edge " +
                std::to_string(vector.handshake) + ") left" +
                (vector.out >= 0 ? " at edge " + std::to_string(vector.out) : ""));
      break;
    }
    if (record.done_in >= 0) {
      bool qualified = !record.ready_low;
      if (index > 0) {
        const ContextRecord& previous = contexts[index - 1];
        qualified = qualified && previous.last_out >= 0 && previous.last_out <= record.done_in - kContextGap &&
                    previous.ord_out >= 0 && previous.ord_out <= record.done_in - kContextGap;
      }
      if (qualified) context_latencies.push_back(static_cast<int>(cycle_ - record.done_in));
    }
  }

  // first cycle of a vector at the port, order rule 2 and latency
  if (top_->vec_tvalid && vec_out_ < vectors.size() && vectors[vec_out_].first_valid < 0) {
    VectorRecord& record = vectors[vec_out_];
    record.first_valid = cycle_;
    if (!record.binding.unmatched) {
      size_t context = static_cast<size_t>(record.binding.context);
      long left = context < contexts.size() ? contexts[context].last_out : -1;
      ++rule2_checks;
      check(left >= 0 && left < cycle_, "order rule 2: vector " + std::to_string(vec_out_) + " offered in cycle " +
                                            std::to_string(cycle_) + " before context " + std::to_string(context) +
                                            " left" + (left >= 0 ? " at edge " + std::to_string(left) : ""));
      bool qualified = !record.ready_low && left >= 0 && left <= record.handshake - kVectorGap;
      if (vec_out_ > 0) {
        long previous = vectors[vec_out_ - 1].out;
        qualified = qualified && previous >= 0 && previous <= record.handshake - kVectorGap;
      }
      if (qualified) vector_latencies.push_back(static_cast<int>(cycle_ - record.handshake));
    }
  }
}

void Bench::sample_and_clock() {
  bool running = top_->rst_n;
  bool e0 = running && in_reset_;

  // levels in reset and at E0
  if (!running) {
    if (top_->chan_tready || top_->rx_tready || top_->ctx_tvalid || top_->vec_tvalid || top_->ord_tvalid ||
        top_->pready) {
      check(false, "a ready, a TVALID or pready is high during reset");
    }
  } else if (e0) {
    if (top_->pready) check(false, "pready high before E0");
    if (top_->ctx_tvalid || top_->vec_tvalid || top_->ord_tvalid) check(false, "an output TVALID is high at E0");
  } else if (!top_->pready) {
    check(false, "pready low after E0");
  }
  if (running && !enable_ && cycle_ > disable_edge_ && (top_->chan_tready || top_->rx_tready)) {
    check(false, "stream ready high after enable was cleared");
  }
  bool first_beat = frame_beats_ == 0 && !frame_discard_;
  if (running && !e0 && enable_ && cycle_ > enable_edge_ + 2 && top_->chan_tvalid && !first_beat &&
      !top_->chan_tready && beat_waits_++ == 0) {
    check(false, "a channel beat other than a first beat waited while the block was enabled");
  }

  // irq never runs ahead of the model's sticky bits
  uint32_t allowed = model.err() & irq_mask_;
  if (running && irq_rule_ && top_->irq && allowed == 0 && irq_allowed_before_ == 0) {
    check(false, "irq high with ERR " + hex(model.err()) + " and IRQ_MASK " + hex(irq_mask_) + " in the model");
  }
  irq_allowed_before_ = allowed;
  sampled_irq_ = top_->irq;

  bool chan_fire = running && top_->chan_tvalid && top_->chan_tready;
  bool rx_fire = running && top_->rx_tvalid && top_->rx_tready;
  bool ctx_fire = running && top_->ctx_tvalid && top_->ctx_tready;
  bool vec_fire = running && top_->vec_tvalid && top_->vec_tready;
  bool ord_fire = running && top_->ord_tvalid && top_->ord_tready;
  bool apb_fire = running && top_->psel && top_->penable && top_->pready;
  if (e0 && (chan_fire || rx_fire)) check(false, "stream transfer at E0");

  // outputs hold TVALID and data until the transfer
  Held ctx_now;
  ctx_now.valid = running && top_->ctx_tvalid;
  ctx_now.data[0] = top_->ctx_tdata;
  ctx_now.last = top_->ctx_tlast;
  Held vec_now;
  vec_now.valid = running && top_->vec_tvalid;
  vec_now.data[0] = static_cast<uint64_t>(top_->vec_tdata[0]) | static_cast<uint64_t>(top_->vec_tdata[1]) << 32;
  vec_now.data[1] = static_cast<uint64_t>(top_->vec_tdata[2]) | static_cast<uint64_t>(top_->vec_tdata[3]) << 32;
  vec_now.user = top_->vec_tuser;
  vec_now.last = top_->vec_tlast;
  Held ord_now;
  ord_now.valid = running && top_->ord_tvalid;
  ord_now.data[0] = top_->ord_tdata;
  auto same = [](const Held& a, const Held& b) {
    return a.valid == b.valid && a.data[0] == b.data[0] && a.data[1] == b.data[1] && a.user == b.user &&
           a.last == b.last;
  };
  if (running && ctx_held_.valid && !same(ctx_held_, ctx_now)) check(false, "context beat dropped or changed while stalled");
  if (running && vec_held_.valid && !same(vec_held_, vec_now)) check(false, "vector beat dropped or changed while stalled");
  if (running && ord_held_.valid && !same(ord_held_, ord_now)) check(false, "order beat dropped or changed while stalled");
  ctx_held_ = ctx_now;
  ctx_held_.valid = ctx_now.valid && !ctx_fire;
  vec_held_ = vec_now;
  vec_held_.valid = vec_now.valid && !vec_fire;
  ord_held_ = ord_now;
  ord_held_.valid = ord_now.valid && !ord_fire;

  if (running) watch_valids();

  uint64_t chan_data = top_->chan_tdata;
  bool chan_last = top_->chan_tlast;
  uint32_t prdata = top_->prdata;
  bool pslverr = top_->pslverr;
  bool paired = pair_valid_;

  top_->clk = 1;
  settle_eval();
  if (context_->gotError() || context_->errorCount() > assertions_seen_) {
    check(false, "design assertion failed");
    context_->gotError(false);
    assertions_seen_ = context_->errorCount();
  }

  if (verbose && (chan_fire || rx_fire || ctx_fire || vec_fire || ord_fire || apb_fire)) {
    std::printf("edge %ld:%s%s%s%s%s%s\n", cycle_, chan_fire ? (" chan " + hex(chan_data)).c_str() : "",
                rx_fire ? (" rx " + std::to_string(next_vector_)).c_str() : "",
                ctx_fire ? (" ctx " + hex(ctx_now.data[0])).c_str() : "", vec_fire ? " vec" : "",
                ord_fire ? (" ord " + hex(ord_now.data[0])).c_str() : "", apb_fire ? " apb" : "");
  }

  // a vector binds on the slot states at the start of its cycle, so it goes to
  // the model ahead of a channel beat taken at the same edge
  if (paired && (rx_fire || chan_fire)) {
    check(rx_fire && chan_fire, "a paired vector and first channel beat did not transfer at the same edge");
    pair_valid_ = false;
  }
  if (rx_fire) {
    on_rx(scenario.vectors[next_vector_]);
    rx_valid_ = false;
    ++next_vector_;
  }
  if (chan_fire) {
    on_channel(chan_data, chan_last);
    chan_valid_ = false;
    delay_left_ = -1;
    if (++next_beat_ == static_cast<int>(scenario.packets[next_packet_].beats.size())) {
      ++next_packet_;
      next_beat_ = 0;
      packets_sent_ = next_packet_;
    }
  }
  if (ctx_fire) on_ctx(ctx_now.data[0], ctx_now.last);
  if (vec_fire) on_vec(vec_now.data, static_cast<uint8_t>(vec_now.user), vec_now.last);
  if (ord_fire) {
    on_ord(static_cast<uint16_t>(ord_now.data[0]));
    ord_wait_ = 0;
  }
  if (apb_fire) on_apb(prdata, pslverr);

  // watchdog
  bool waiting = chan_valid_ || rx_valid_ || outputs_pending();
  if (running && waiting && !(chan_fire || rx_fire || ctx_fire || vec_fire || ord_fire)) {
    if (++quiet_cycles_ == watchdog_limit_) {
      check(false, "watchdog: no stream transfer for " + std::to_string(watchdog_limit_) + " cycles with " +
                       std::to_string(vectors.size() - vec_out_) + " vectors, " +
                       std::to_string(contexts.size() - ctx_packets_out_) + " contexts and " +
                       std::to_string(contexts.size() - ord_out_) + " order beats outstanding (chan " +
                       std::to_string(chan_valid_) + "/" + std::to_string(top_->chan_tready) + ", rx " +
                       std::to_string(rx_valid_) + "/" + std::to_string(top_->rx_tready) + ")");
      hung_ = true;
    }
  } else {
    quiet_cycles_ = 0;
  }
  if (cycle_ == cycle_limit_) {
    check(false, "total cycle limit reached");
    hung_ = true;
  }

  if (e0) in_reset_ = false;
  if (!running) in_reset_ = true;
  ++cycle_;
}

// handshakes

void Bench::on_rx(const VectorItem& item) {
  VectorRecord record;
  record.item = next_vector_;
  record.handshake = cycle_;
  record.binding = {true, 0, false};
  try {
    record.binding = model.rx_beat(item.data, item.tag, item.last);
  } catch (const nks_qrd::ProtocolError& error) {
    check(false, std::string("vector accepted against the protocol: ") + error.what());
  }
  if (record.binding.unmatched) {
    unmatched_.push_back(vectors.size());
    ++unmatched_vectors;
  }
  vectors.push_back(record);
  ++accepted_;
  if (first_rx_edge < 0) first_rx_edge = cycle_;
}

void Bench::on_channel(uint64_t data, bool last) {
  uint64_t before = model.contexts_seen();
  try {
    model.channel_beat(data, last);
  } catch (const nks_qrd::ProtocolError& error) {
    check(false, std::string("channel beat accepted against the protocol: ") + error.what());
  }
  bool started = model.contexts_seen() > before;

  // framing as the bench reads it, for the cycle in which a packet is complete
  bool first = false;
  bool done = false;
  if (frame_discard_) {
    frame_discard_ = !last;
  } else {
    first = frame_beats_ == 0;
    ++frame_beats_;
    if (last || frame_beats_ == nks_qrd::channel_beats(build)) {
      done = true;
      frame_discard_ = !last;
      frame_beats_ = 0;
    }
  }
  if (first != started) check(false, "the model and the bench disagree on where a packet starts");
  if (first) {
    contexts.emplace_back();
    contexts.back().tag = static_cast<int>(data & 0xFF);
    contexts.back().first_in = cycle_;
  }
  if (done && !contexts.empty()) contexts.back().done_in = cycle_;
  ++channel_beats_in;
  if (first_channel_edge < 0) first_channel_edge = cycle_;
}

void Bench::on_ctx(uint64_t data, bool last) {
  size_t index = ctx_packets_out_;
  if (model.ctx.empty()) {
    check(false, "context beat " + hex(data) + " with none expected by the model");
    return;
  }
  nks_qrd::CtxBeat expected = model.ctx.front();
  model.ctx.pop_front();
  bool same = expected.data == data && expected.last == last;
  if (!same && messages_ < kMessageLimit) {
    std::printf("mismatch on context %zu beat %d\n  expected %s\n  seen     %s\n", index, ctx_beat_out_,
                text_of(expected).c_str(), text_of(nks_qrd::CtxBeat{data, last}).c_str());
  }
  check(same, "context " + std::to_string(index) + " beat " + std::to_string(ctx_beat_out_) + " differs from the model");
  if (index < contexts.size()) {
    if (ctx_beat_out_ == 0) {
      contexts[index].first_out = cycle_;
      context_out_cycles.push_back(cycle_);
    }
    if (expected.last) contexts[index].last_out = cycle_;
  }
  ++ctx_beat_out_;
  if (expected.last) {
    ++ctx_packets_out_;
    ctx_beat_out_ = 0;
  }
}

void Bench::on_vec(const uint64_t data[2], uint8_t tag, bool last) {
  if (vec_out_ >= vectors.size()) {
    check(false, "vector beat with no vector outstanding");
    return;
  }
  size_t index = vec_out_++;
  VectorRecord& record = vectors[index];
  record.out = cycle_;
  vector_out_cycles.push_back(cycle_);
  const VectorItem& item = scenario.vectors[record.item];
  check(tag == item.tag && last == item.last, "vector " + std::to_string(index) + " left with tag " +
                                                  std::to_string(tag) + " last " + std::to_string(last) +
                                                  ", sent with tag " + std::to_string(item.tag) + " last " +
                                                  std::to_string(item.last));
  if (model.vec.empty()) {
    check(false, "vector " + std::to_string(index) + " left before the model could form it");
    return;
  }
  nks_qrd::VecBeat expected = model.vec.front();
  model.vec.pop_front();
  bool same = expected.data[0] == data[0] && expected.data[1] == data[1] && expected.tag == tag &&
              expected.last == last;
  if (!same && messages_ < kMessageLimit) {
    std::string bound = record.binding.unmatched ? "unmatched" : "context " + std::to_string(record.binding.context);
    std::string input;
    if (!record.binding.unmatched && record.binding.context < contexts.size()) {
      input = "\n  sent     " + text_of(item.data, item.tag, item.last);
    }
    std::printf("mismatch on vector %zu (%s)%s\n  expected %s\n  seen     %s\n", index, bound.c_str(), input.c_str(),
                text_of(expected.data, expected.tag, expected.last).c_str(), text_of(data, tag, last).c_str());
  }
  check(same, "vector " + std::to_string(index) + " differs from the model");
}

void Bench::on_ord(uint16_t data) {
  size_t index = ord_out_++;
  if (index < contexts.size()) contexts[index].ord_out = cycle_;
  if (model.ord.empty()) {
    check(false, "order beat " + hex(data) + " with none expected by the model");
    return;
  }
  nks_qrd::OrdBeat expected = model.ord.front();
  model.ord.pop_front();
  check(expected.data == data, "order beat " + std::to_string(index) + " is " + hex(data) + ", model " +
                                   hex(expected.data));
}

// apb

bool Bench::expected_read(uint32_t addr, uint32_t* value, bool* slverr) const {
  *slverr = false;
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
      return false;
    case reg::kErr:
      *value = model.err();
      return true;
    case reg::kIrqMask:
      *value = irq_mask_;
      return true;
    case reg::kLlrFrac:
      *value = model.llr_frac();
      return true;
    case reg::kRankCount:
      *value = model.rank_count();
      return true;
    case reg::kZsatCount:
      *value = model.zsat_count();
      return true;
    case reg::kClampCount:
      *value = model.clamp_count();
      return true;
    default:
      *value = 0;
      *slverr = true;
      return true;
  }
}

void Bench::on_apb(uint32_t prdata, bool pslverr) {
  uint32_t addr = apb_addr_ & 0xFFC;
  if (apb_write_) {
    bool writable = addr == reg::kCtrl || addr == reg::kErr || addr == reg::kIrqMask || addr == reg::kLlrFrac;
    check(pslverr == !writable, "pslverr " + std::to_string(pslverr) + " on a write of " + hex(apb_data_) + " to " +
                                    hex(addr));
    if (writable && (apb_strb_ & 1)) {
      if (addr == reg::kCtrl) {
        bool enable = apb_data_ & 1;
        if (enable_ && !enable) disable_edge_ = cycle_;
        if (!enable_ && enable) enable_edge_ = cycle_;
        enable_ = enable;
        if (apb_data_ & 2) model.clear_counters();
      } else if (addr == reg::kErr) {
        model.clear_err(apb_data_ & 0xF);
      } else if (addr == reg::kIrqMask) {
        irq_mask_ = apb_data_ & 0xF;
      } else {
        model.set_llr_frac(apb_data_ & 0xF);
      }
    }
  } else if (apb_against_model_) {
    uint32_t expected = 0;
    bool error = false;
    bool moving = addr == reg::kErr || addr == reg::kRankCount || addr == reg::kZsatCount || addr == reg::kClampCount;
    if (expected_read(addr, &expected, &error) && (settled || !moving)) {
      check(prdata == expected && pslverr == error, "read of " + hex(addr) + " gave " + hex(prdata) + " pslverr " +
                                                        std::to_string(pslverr) + ", expected " + hex(expected) +
                                                        " pslverr " + std::to_string(error));
    } else {
      check(!pslverr, "pslverr on a read of " + hex(addr));
    }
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
    if (count > 64) {
      check(false, "APB read of " + hex(addr) + " never completed");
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
    if (count > 64) {
      check(false, "APB write to " + hex(addr) + " never completed");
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
  if (!top_->rst_n) {
    top_->chan_tvalid = 0;
    top_->rx_tvalid = 0;
    return;
  }
  drive_inputs();
  drive_outputs();
  drive_apb();
}

void Bench::drive_inputs() {
  int packet_count = static_cast<int>(scenario.packets.size());
  int vector_count = static_cast<int>(scenario.vectors.size());

  // channel stream
  if (!chan_valid_ && traffic.channel_enabled && next_packet_ < packet_count) {
    const PacketItem& item = scenario.packets[next_packet_];
    bool allowed = traffic.packet_limit < 0 || next_packet_ < traffic.packet_limit || next_beat_ > 0;
    if (next_beat_ == 0) {
      if (item.after_vectors >= 0) allowed = allowed && accepted_ >= item.after_vectors;
      if (item.paired) allowed = false;
      if (item.delay > 0 && allowed) {
        if (delay_left_ < 0) delay_left_ = item.delay;
        if (delay_left_ > 0) {
          --delay_left_;
          allowed = false;
        }
      }
    }
    if (allowed && traffic.chan.next(&rng)) chan_valid_ = true;
  }

  // receive stream, each vector once its packet is sent
  if (!rx_valid_ && traffic.vectors_enabled && next_vector_ < vector_count) {
    const VectorItem& vector = scenario.vectors[next_vector_];
    bool allowed = (vector.packet < 0 || packets_sent_ > vector.packet) && !vector.paired;
    if (traffic.vector_limit >= 0 && next_vector_ >= traffic.vector_limit) allowed = false;
    if (allowed && traffic.rx.next(&rng)) rx_valid_ = true;
  }

  // a paired vector and first beat are offered together, and only in a cycle where both readys are high
  if (!chan_valid_ && !rx_valid_ && traffic.channel_enabled && traffic.vectors_enabled &&
      next_vector_ < vector_count && scenario.vectors[next_vector_].paired && next_packet_ < packet_count &&
      next_beat_ == 0 && scenario.packets[next_packet_].paired) {
    const VectorItem& vector = scenario.vectors[next_vector_];
    const PacketItem& item = scenario.packets[next_packet_];
    bool allowed = (vector.packet < 0 || packets_sent_ > vector.packet) &&
                   (item.after_vectors < 0 || accepted_ >= item.after_vectors);
    if (allowed) {
      top_->chan_tvalid = 0;
      top_->rx_tvalid = 0;
      top_->eval();
      if (top_->chan_tready && top_->rx_tready) {
        chan_valid_ = true;
        rx_valid_ = true;
        pair_valid_ = true;
      }
    }
  }

  top_->chan_tvalid = chan_valid_;
  if (chan_valid_) {
    const PacketItem& item = scenario.packets[next_packet_];
    top_->chan_tdata = item.beats[next_beat_];
    top_->chan_tlast = item.last[next_beat_] != 0;
  } else {
    top_->chan_tdata = rng();
    top_->chan_tlast = rng() & 1;
  }
  top_->rx_tvalid = rx_valid_;
  if (rx_valid_) {
    const VectorItem& vector = scenario.vectors[next_vector_];
    for (int word = 0; word < 4; ++word) {
      top_->rx_tdata[2 * word] = static_cast<uint32_t>(vector.data[word]);
      top_->rx_tdata[2 * word + 1] = static_cast<uint32_t>(vector.data[word] >> 32);
    }
    top_->rx_tuser = vector.tag;
    top_->rx_tlast = vector.last;
  } else {
    for (int word = 0; word < 8; ++word) top_->rx_tdata[word] = static_cast<uint32_t>(rng());
    top_->rx_tuser = rng() & 0xFF;
    top_->rx_tlast = rng() & 1;
  }
}

void Bench::drive_outputs() {
  top_->ctx_tready = traffic.ctx.next(&rng);
  top_->vec_tready = traffic.vec.next(&rng);
  if (traffic.ord_hold > 0) {
    // the level of ord_tvalid after this edge
    if (top_->ord_tvalid) ++ord_wait_;
    top_->ord_tready = ord_wait_ > traffic.ord_hold;
  } else {
    top_->ord_tready = traffic.ord.next(&rng);
  }
}

void Bench::drive_apb() {
  if (apb_state_ == ApbState::kIdle && apb_queued_) {
    apb_queued_ = false;
    apb_state_ = ApbState::kSetup;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = apb_write_;
    top_->paddr = (apb_addr_ & 0xFFC) | (rng() & 3);
    top_->pwdata = apb_write_ ? apb_data_ : static_cast<uint32_t>(rng());
    top_->pstrb = apb_write_ ? apb_strb_ : 0;
    top_->pprot = rng() & 7;
  } else if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
    top_->penable = 1;
  } else if (apb_state_ == ApbState::kIdle) {
    top_->psel = 0;
    top_->penable = 0;
    top_->paddr = rng() & 0xFFF;
    top_->pwrite = rng() & 1;
    top_->pwdata = static_cast<uint32_t>(rng());
    top_->pstrb = rng() & 0xF;
  }
}

}  // namespace nks_qrd_tb
