#pragma once

#include <functional>
#include <string>

#include "bench.h"

namespace nks_qrd_tb {

using Edit = std::function<void(nks_qrd::ContextInput*)>;

std::string hex32(uint32_t value);
int draw(Bench* bench, int low, int high);
bool chance(Bench* bench, double probability);

// flows from +chan_valid, +rx_valid, +ctx_ready, +vec_ready, +ord_ready and their
// bursts (+chan_burst ... +ord_burst, +valid_burst and +ready_burst for all), +ord_hold
void traffic_from(Bench* bench, const Options& options);
void set_all(Bench* bench, double valid, double ready);
ContextSpec spec_from(const Bench& bench, const Options& options);

// Adds contexts with tags counting up from a random start, so that tags seen
// together never repeat, and vectors of contexts that are never sent, or stray
// vectors, with tags far from every open one.
class Plan {
 public:
  Plan(Bench* bench, const ContextSpec& spec);
  ContextSpec spec;
  VectorStyle style = VectorStyle::kMixed;

  nks_qrd::ContextInput input(const Edit& edit = nullptr);
  // a context and its vectors; returns the packet index
  int context(int vectors, const Edit& edit = nullptr);
  int context(const nks_qrd::ContextInput& input, int vectors);
  int next_tag();
  // vectors with a tag no open context has, offered once packet `after` is sent
  void stray(int after, int count, bool last);
  // the vectors of a context that is never sent, offered once packet `after` is sent
  void lost(int after, int vectors);
  // the last vector of a packet loses its TLAST
  void drop_last(int packet);

 private:
  Bench* bench_;
  int tag_;
};

// random background APB traffic while a test runs: reads of every register,
// LLR_FRAC writes and enable toggles
struct Background {
  long read_period = 0;
  long frac_period = 0;
  long enable_period = 0;
  int enable_low_max = 200;
};
Background background_from(const Options& options);
// runs until every item is sent and every output has left
bool run_traffic(Bench* bench, const Background& background, long limit);

// after the traffic: every output out, ERR, the counters and irq against the
// model, and STATUS at rest with the contexts that no vector closed still
// open, which are then closed and must bind in order
void finish(Bench* bench, bool check_status);
// latency figures measured under their conditions, equal and within the limits
void check_latency(Bench* bench, bool required_contexts, bool required_vectors);
// the bench's packet encoding against the model's
void check_encoding(Bench* bench);
void figure(const Bench& bench, const std::string& name, const std::string& value);

}  // namespace nks_qrd_tb
