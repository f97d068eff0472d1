#include "tests_errors.h"

#include <algorithm>
#include <cstdio>
#include <functional>

namespace nks_tb {

namespace {

constexpr uint32_t kErrHeader = 0x1;
constexpr uint32_t kErrFraming = 0x2;
constexpr uint32_t kErrStale = 0x4;
constexpr uint32_t kErrUnmatched = 0x8;
constexpr uint32_t kStatusIdle = 0x00004008;
constexpr uint32_t kStatusBusy = 0x00010000;
constexpr int kQuiet = 300;
constexpr int kContextTags = 192;

using Edit = std::function<void(nks::ContextFields*)>;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t status_value(int free_slots, int credits, bool busy) {
  return static_cast<uint32_t>(free_slots) | static_cast<uint32_t>(credits) << 8 | (busy ? kStatusBusy : 0);
}

int draw(Bench* bench, int low, int high) { return std::uniform_int_distribution<int>(low, high)(bench->rng); }

// Builds the bench's scenario item by item. Context tags count up below kContextTags, and vectors of
// contexts that are never sent use the tags above, so that no late context can match them.
class Plan {
 public:
  explicit Plan(Bench* bench) : bench_(bench), tag_(draw(bench, 0, kContextTags - 1)) {
    spec_.layers_max = bench->build.layers;
    spec_.k = {1, 2, 3, 8, 16};
    spec_.prune = {0, 1, 2};
  }

  int context(int vectors, const Edit& edit = nullptr) { return add(spec_, vectors, edit); }

  // two 16-QAM layers, K 4, pruning off
  int fixed(int vectors, uint8_t tag) {
    RandomSpec spec = spec_;
    spec.layers_min = 2;
    spec.layers_max = 2;
    spec.k = {4};
    spec.prune = {0};
    return add(spec, vectors, [tag](nks::ContextFields* f) {
      f->tag = tag;
      f->mod[0] = 2;
      f->mod[1] = 2;
    });
  }

  // a packet of full length whose last beat has no TLAST
  int unterminated(int vectors) { return unterminate(context(vectors)); }

  int unterminate(int index) {
    ContextItem& item = bench_->scenario.contexts[index];
    item.last.assign(item.beats.size(), false);
    return index;
  }

  // a packet that ends with TLAST after its first `beats` beats
  int truncated(int vectors, int beats) {
    int index = context(vectors);
    bench_->scenario.contexts[index].beats.resize(beats);
    return index;
  }

  // random beats, TLAST on the last one
  int filler(int beats) {
    ContextItem item = {};
    for (int count = 0; count < beats; ++count) item.beats.push_back(bench_->rng());
    bench_->scenario.contexts.push_back(item);
    return static_cast<int>(bench_->scenario.contexts.size()) - 1;
  }

  // vectors of a context that is never sent, presented after context `after` is sent
  void lost(int after, int count, int after_beats = -1, bool last = true) {
    uint8_t tag = static_cast<uint8_t>(kContextTags + lost_++ % (256 - kContextTags));
    for (int index = 0; index < count; ++index) {
      VectorItem vector = {};
      for (int16_t& value : vector.z) value = static_cast<int16_t>(bench_->rng());
      vector.tag = tag;
      vector.last = last && index == count - 1;
      vector.context = after;
      vector.after_beats = after_beats;
      bench_->scenario.vectors.push_back(vector);
    }
  }

  // the last vector of a context loses its TLAST
  void drop_last(int context) {
    std::vector<VectorItem>& vectors = bench_->scenario.vectors;
    for (auto it = vectors.rbegin(); it != vectors.rend(); ++it) {
      if (it->context == context && it->last) {
        it->last = false;
        return;
      }
    }
  }

  void early(int context, int after_beats) {
    for (VectorItem& vector : bench_->scenario.vectors) {
      if (vector.context == context) vector.after_beats = after_beats;
    }
  }

  // move the vectors of `context` in front of the first vector of `before`
  void move_vectors(int context, int before) {
    std::vector<VectorItem>& vectors = bench_->scenario.vectors;
    std::vector<VectorItem> moved;
    std::vector<VectorItem> rest;
    for (const VectorItem& vector : vectors) (vector.context == context ? moved : rest).push_back(vector);
    auto at = std::find_if(rest.begin(), rest.end(),
                           [&](const VectorItem& vector) { return vector.context == before; });
    rest.insert(at, moved.begin(), moved.end());
    vectors = rest;
  }

 private:
  int add(const RandomSpec& base, int vectors, const Edit& edit) {
    Scenario scratch;
    RandomSpec spec = base;
    spec.vectors_per_context = vectors;
    add_random_contexts(&scratch, bench_->build, spec, &bench_->rng, 1);
    ContextItem item = scratch.contexts[0];
    tag_ = (tag_ + 1) % kContextTags;
    item.fields.tag = static_cast<uint8_t>(tag_);
    if (edit) edit(&item.fields);
    item.beats = encode_fields(bench_->build, item.fields);
    scramble_ignored(bench_->build, &item.beats, &bench_->rng);

    Scenario& scenario = bench_->scenario;
    int index = static_cast<int>(scenario.contexts.size());
    scenario.contexts.push_back(item);
    for (VectorItem vector : scratch.vectors) {
      vector.tag = item.fields.tag;
      vector.context = index;
      vector.has_sent = vector.has_sent && !edit;
      scenario.vectors.push_back(vector);
    }
    return index;
  }

  Bench* bench_;
  RandomSpec spec_;
  int tag_;
  int lost_ = 0;
};

int vectors_of(const Bench& bench, int contexts) {
  int count = 0;
  for (const VectorItem& vector : bench.scenario.vectors) count += vector.context < contexts;
  return count;
}

// let contexts below `contexts` go (all for -1) and run until their vectors are back and the block is quiet
bool run_phase(Bench* bench, int contexts, const std::function<void()>& each = nullptr, long limit = 100000) {
  int total = static_cast<int>(bench->scenario.contexts.size());
  int goal_contexts = contexts < 0 ? total : std::min(contexts, total);
  int goal_vectors = vectors_of(*bench, goal_contexts);
  bench->traffic.context_limit = contexts;
  long stop = bench->cycle() + limit;
  while (!(bench->contexts_sent() >= goal_contexts && bench->received_vectors() >= goal_vectors &&
           bench->outstanding() == 0 && (contexts >= 0 || bench->all_sent()))) {
    if (each) each();
    bench->step();
    if (bench->hung()) return false;
    if (bench->cycle() >= stop) {
      bench->check(false, "phase with " + std::to_string(goal_contexts) + " contexts did not finish, " +
                              std::to_string(bench->received_vectors()) + " of " + std::to_string(goal_vectors) +
                              " beats received");
      return false;
    }
  }
  bench->settle(kQuiet);
  return true;
}

void start(Bench* bench, const Options& options, uint32_t irq_mask) {
  bench->check_irq_quiet(false);
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  bench->traffic.llr_ready = options.real("llr_ready", 0.8);
  bench->set_watchdog(options.number("watchdog", 4000));
  bench->reset(4);
  if (irq_mask) bench->apb_write(reg::kIrqMask, irq_mask);
}

uint32_t irq_mask_of(Bench* bench) {
  bool slverr = false;
  return bench->model.apb_read(reg::kIrqMask, &slverr);
}

// ERR against the specification's expectation (and the model, inside the read), then irq
void expect_err(Bench* bench, uint32_t expected, const std::string& what) {
  uint32_t err = bench->apb_read(reg::kErr);
  bench->check(err == expected, what + ": ERR reads " + hex(err) + ", expected " + hex(expected));
  bench->settle(4);
  bool irq = (expected & irq_mask_of(bench)) != 0;
  bench->check(bench->irq() == irq, what + ": irq " + std::to_string(bench->irq()) + " with ERR " + hex(expected) +
                                        " and IRQ_MASK " + hex(irq_mask_of(bench)));
}

void clear_err(Bench* bench) {
  bench->apb_write(reg::kErr, 0xF);
  bench->settle(4);
}

void expect_status(Bench* bench, uint32_t expected, const std::string& what, bool against_model = true) {
  bool slverr = false;
  uint32_t status = bench->apb_read(reg::kStatus, &slverr, against_model);
  bench->check(status == expected && !slverr,
               what + ": STATUS reads " + hex(status) + ", expected " + hex(expected));
}

void expect_errors(Bench* bench, long expected, const std::string& what) {
  bench->check(bench->errors == expected, what + ": " + std::to_string(bench->errors) + " error beats, expected " +
                                              std::to_string(expected));
}

void finish(Bench* bench, uint32_t err, uint32_t status, long errors, const std::string& name) {
  bool complete = bench->all_sent() && bench->outstanding() == 0 &&
                  bench->received_vectors() == bench->sent_vectors() &&
                  bench->sent_vectors() == static_cast<int>(bench->scenario.vectors.size());
  bench->check(complete, name + ": " + std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received");
  bench->check(bench->model.outstanding() == 0 && bench->model.pending_vectors() == 0,
               name + ": model still expects " + std::to_string(bench->model.outstanding()) + " beats");
  expect_errors(bench, errors, name);
  expect_err(bench, err, name);
  expect_status(bench, status, name);
  bench->report_stats(name);
}

}  // namespace

// header faults

void err_header(Bench* bench, const Options& options) {
  const nks::Build build = bench->build;
  start(bench, options, 0xF);
  Plan plan(bench);

  struct Case {
    std::string name;
    bool fault;
    Edit edit;
  };
  auto row = [bench](const nks::ContextFields& fields) { return draw(bench, 0, 2 * fields.layers - 1); };
  // fewer layers than the build, never more than the context had, so no garbage row becomes active
  auto fewer = [bench, build](nks::ContextFields* fields) {
    fields->layers = draw(bench, 1, std::max(1, std::min(fields->layers, build.layers - 1)));
  };
  std::vector<Case> cases = {
      {"zero active diagonal", false, [&](nks::ContextFields* f) { int j = row(*f); f->r[j][j] = 0; }},
      {"all active diagonals zero", false,
       [](nks::ContextFields* f) { for (int j = 0; j < 2 * f->layers; ++j) f->r[j][j] = 0; }},
      {"negative inactive diagonals", false,
       [&](nks::ContextFields* f) {
         fewer(f);
         for (int j = 2 * f->layers; j < build.levels; ++j) f->r[j][j] = static_cast<int16_t>(-draw(bench, 1, 32768));
       }},
      {"inactive modulations out of range", false,
       [&](nks::ContextFields* f) {
         fewer(f);
         static const int values[4] = {0, 5, 6, 7};
         for (int l = f->layers; l < 4; ++l) f->mod[l] = values[draw(bench, 0, 3)];
       }},
      {"largest fields", false,
       [&](nks::ContextFields* f) {
         f->layers = build.layers;
         for (int j = 0; j < build.levels; ++j) f->r[j][j] = static_cast<int16_t>(draw(bench, 0, 32767));
         f->k = build.k_max;
         f->clip = 127;
         f->prune = 2;
         for (int& m : f->mod) m = 4;
       }},
      {"smallest fields", false,
       [&](nks::ContextFields* f) {
         f->layers = 1;
         f->k = 1;
         f->clip = 1;
         f->prune = 0;
         f->mod[0] = 1;
       }},
      {"layers 0", true, [](nks::ContextFields* f) { f->layers = 0; }},
      {"layers above the build", true, [&](nks::ContextFields* f) { f->layers = build.layers + 1; }},
      {"layers 7", true, [](nks::ContextFields* f) { f->layers = 7; }},
      {"k 0", true, [](nks::ContextFields* f) { f->k = 0; }},
      {"k above the maximum", true, [&](nks::ContextFields* f) { f->k = build.k_max + 1; }},
      {"k 31", true, [](nks::ContextFields* f) { f->k = 31; }},
      {"modulation 0 on layer 0", true, [](nks::ContextFields* f) { f->mod[0] = 0; }},
      {"modulation 5 on the last layer", true, [](nks::ContextFields* f) { f->mod[f->layers - 1] = 5; }},
      {"modulation 6", true, [&](nks::ContextFields* f) { f->mod[draw(bench, 0, f->layers - 1)] = 6; }},
      {"modulation 7", true, [&](nks::ContextFields* f) { f->mod[draw(bench, 0, f->layers - 1)] = 7; }},
      {"clip 0", true, [](nks::ContextFields* f) { f->clip = 0; }},
      {"clip 128", true, [](nks::ContextFields* f) { f->clip = 128; }},
      {"clip 255", true, [](nks::ContextFields* f) { f->clip = 255; }},
      {"prune 3", true, [](nks::ContextFields* f) { f->prune = 3; }},
      {"diagonal -1 on row 0", true, [](nks::ContextFields* f) { f->r[0][0] = -1; }},
      {"diagonal -32768 on the last active row", true,
       [](nks::ContextFields* f) { f->r[2 * f->layers - 1][2 * f->layers - 1] = -32768; }},
      {"negative active diagonal with fewer layers", true,
       [&](nks::ContextFields* f) {
         fewer(f);
         int j = row(*f);
         f->r[j][j] = static_cast<int16_t>(-draw(bench, 1, 32768));
       }},
  };

  long errors = 0;
  for (size_t index = 0; index < cases.size(); ++index) {
    const Case& item = cases[index];
    int faulty = plan.context(3, item.edit);
    plan.context(2);
    long before = bench->errors;
    if (!run_phase(bench, faulty + 2)) return;
    errors += item.fault ? 3 : 0;
    bench->check(bench->errors - before == (item.fault ? 3 : 0),
                 item.name + ": " + std::to_string(bench->errors - before) + " error beats");
    expect_err(bench, item.fault ? kErrHeader : 0, item.name);
    clear_err(bench);
    bench->check(!bench->irq(), item.name + ": irq still high after ERR was cleared");
  }
  finish(bench, 0, kStatusIdle, errors, "err_header");
}

// framing faults

void err_framing(Bench* bench, const Options& options) {
  start(bench, options, 0xF);
  Plan plan(bench);
  int beats = bench->build.context_beats();
  long errors = 0;

  auto phase = [&](const std::string& name, uint32_t err, long error_beats) {
    plan.context(2);
    if (!run_phase(bench, static_cast<int>(bench->scenario.contexts.size()))) return false;
    errors += error_beats;
    expect_errors(bench, errors, name);
    expect_err(bench, err, name);
    clear_err(bench);
    return true;
  };

  for (int last : {0, 1, 2, beats - 2}) {
    plan.truncated(3, last + 1);
    if (!phase("TLAST on beat " + std::to_string(last), kErrFraming, 3)) return;
  }

  // header faults in the beats that did arrive still count
  int faulty = plan.truncated(3, 1);
  bench->scenario.contexts[faulty].beats[0] |= 3ull << 17;
  if (!phase("TLAST on beat 0 with prune 3", kErrFraming | kErrHeader, 3)) return;

  faulty = plan.truncated(3, 3);
  bench->scenario.contexts[faulty].beats[2] |= 0x8000;
  if (!phase("TLAST on beat 2 with a negative first diagonal", kErrFraming | kErrHeader, 3)) return;

  faulty = plan.unterminated(3);
  bench->scenario.contexts[faulty].beats[0] &= ~(0x1Full << 12);
  plan.filler(2);
  if (!phase("TLAST missing with K 0", kErrFraming | kErrHeader, 3)) return;

  plan.unterminated(3);
  plan.filler(3);
  if (!phase("TLAST missing, three beats discarded", kErrFraming, 3)) return;

  plan.unterminated(3);
  plan.filler(1);
  if (!phase("TLAST missing, one beat discarded", kErrFraming, 3)) return;

  // the whole next packet is discarded, so its vectors find no slot
  plan.unterminated(3);
  plan.context(2);
  if (!phase("TLAST missing, next packet discarded", kErrFraming | kErrUnmatched, 5)) return;

  // discarded beats are accepted while every slot is taken
  int first = static_cast<int>(bench->scenario.contexts.size());
  for (int index = 0; index < 7; ++index) plan.context(1);
  plan.unterminated(1);
  plan.filler(3);
  plan.context(1);
  bench->traffic.vector_limit = bench->sent_vectors();
  bench->traffic.context_limit = -1;
  bench->run(kQuiet);
  bench->check(bench->contexts_sent() == first + 9, "with every slot taken, " +
                                                       std::to_string(bench->contexts_sent() - first - 8) +
                                                       " of 1 discarded packets accepted");
  bench->check(!bench->ctx_ready(), "ctx_tready high for a header with every slot taken");
  bench->traffic.vector_limit = -1;
  if (!run_phase(bench, -1)) return;
  errors += 1;
  expect_errors(bench, errors, "TLAST missing with every slot taken");
  expect_err(bench, kErrFraming, "TLAST missing with every slot taken");
  clear_err(bench);

  finish(bench, 0, kStatusIdle, errors, "err_framing");
}

// binding

void bind_lost_context(Bench* bench, const Options& options) {
  start(bench, options, 0x8);
  Plan plan(bench);
  plan.lost(0, 2, 0);
  int count = static_cast<int>(options.number("contexts", 14));
  long errors = 2;
  for (int index = 0; index < count; ++index) {
    int context = plan.context(draw(bench, 1, 4));
    if (index == 1 || index == 4) {
      plan.lost(context, 3);
      errors += 3;
    }
    if (index == 7) {
      plan.lost(context, 1);
      errors += 1;
    }
  }
  run_phase(bench, -1);
  finish(bench, kErrUnmatched, kStatusIdle, errors, "bind_lost_context");
}

void bind_lost_tlast(Bench* bench, const Options& options) {
  start(bench, options, 0x4);
  Plan plan(bench);
  int count = static_cast<int>(options.number("contexts", 14));
  long errors = 0;
  for (int index = 0; index < count; ++index) {
    int vectors = draw(bench, 1, 4);
    int context = index == 9 ? plan.context(vectors, [](nks::ContextFields* f) { f->prune = 3; })
                             : plan.context(vectors);
    if (index == 9) errors += vectors;
    if (index == 1 || index == 4 || index == 5 || index == 9 || index == count - 1) plan.drop_last(context);
  }
  run_phase(bench, -1);
  // the last context is never closed, so its slot stays allocated
  finish(bench, kErrStale | kErrHeader, kStatusIdle - 1, errors, "bind_lost_tlast");
}

void bind_mismatch(Bench* bench, const Options& options) {
  start(bench, options, 0xF);
  Plan plan(bench);

  // a vector of the third open context closes the two before it
  int first = plan.context(4);
  plan.drop_last(first);
  int skipped = plan.context(3);
  int matched = plan.context(3);
  plan.context(2);
  plan.move_vectors(matched, skipped);
  if (!run_phase(bench, -1)) return;
  expect_errors(bench, 3, "younger match");
  expect_err(bench, kErrStale | kErrUnmatched, "younger match");
  clear_err(bench);

  // foreign vectors inside an open context match nothing and leave it open
  int open = plan.context(6);
  plan.context(2);
  std::vector<VectorItem>& vectors = bench->scenario.vectors;
  std::vector<VectorItem> own(vectors.end() - 8, vectors.end() - 2);
  std::vector<VectorItem> next(vectors.end() - 2, vectors.end());
  vectors.resize(vectors.size() - 8);
  vectors.insert(vectors.end(), own.begin(), own.begin() + 2);
  plan.lost(open, 1, -1, false);
  vectors.insert(vectors.end(), own.begin() + 2, own.begin() + 4);
  plan.lost(open, 1, -1, true);
  vectors.insert(vectors.end(), own.begin() + 4, own.end());
  vectors.insert(vectors.end(), next.begin(), next.end());
  if (!run_phase(bench, -1)) return;
  finish(bench, kErrUnmatched, kStatusIdle, 5, "bind_mismatch");
}

void bind_early(Bench* bench, const Options& options) {
  start(bench, options, 0xF);
  bench->check_vector_ready(true);
  Plan plan(bench);
  int first = plan.context(4);
  int loading = plan.context(3);
  int waiting = plan.context(3);
  plan.context(2);
  plan.early(first, 0);
  bench->scenario.vectors[vectors_of(*bench, loading)].after_beats = 1;
  plan.early(waiting, 0);

  // no slot is allocated, so vectors wait at the port
  bench->traffic.context_limit = 0;
  bench->run(400);
  bench->check(bench->sent_vectors() == 0,
               std::to_string(bench->sent_vectors()) + " vectors accepted before any context");
  bench->check(bench->received_vectors() == 0 && !bench->llr_valid(), "a beat left before any context arrived");
  expect_status(bench, kStatusIdle, "vectors offered before any context", false);
  if (!run_phase(bench, 1)) return;

  // a vector bound to its slot while the slot loads slowly
  bench->traffic.ctx_valid = 0.05;
  bench->traffic.vector_limit = vectors_of(*bench, waiting);
  if (!run_phase(bench, 2)) return;
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  bench->traffic.vector_limit = -1;
  int bound = vectors_of(*bench, loading);
  bool during = bench->handshake_cycles[bound] <= bench->context_done_cycle[loading];
  bench->note(std::string("the first vector of a slowly loaded context was accepted ") +
              (during ? "while its slot was loading" : "after its slot was loaded"));

  // every slot closed, the next vector waits at the port
  bench->run(300);
  bench->check(bench->sent_vectors() == vectors_of(*bench, waiting),
               std::to_string(bench->sent_vectors() - vectors_of(*bench, waiting)) +
                   " vectors accepted while every slot was closed");
  bench->check(bench->received_vectors() == vectors_of(*bench, waiting), "a vector left before its context arrived");
  if (!run_phase(bench, -1)) return;

  // a foreign vector offered while the oldest slot loads matches nothing, and the
  // context with its tag, allocated later, does not take it
  int slow = plan.context(3);
  int later = plan.context(2);
  VectorItem foreign = {};
  for (int16_t& value : foreign.z) value = static_cast<int16_t>(bench->rng());
  foreign.tag = bench->scenario.contexts[later].fields.tag;
  foreign.context = slow;
  foreign.after_beats = 1;
  std::vector<VectorItem>& vectors = bench->scenario.vectors;
  int foreign_index = vectors_of(*bench, slow);
  vectors.insert(vectors.begin() + foreign_index, foreign);
  bench->scenario.contexts[later].after_vectors = foreign_index + 1;
  double normal = bench->traffic.ctx_valid;
  auto pace = [&]() { bench->traffic.ctx_valid = bench->contexts_sent() == slow ? 0.05 : normal; };
  if (!run_phase(bench, -1, pace)) return;
  bench->traffic.ctx_valid = normal;
  bool error = static_cast<size_t>(foreign_index) < bench->beats.size() &&
               (bench->beats[foreign_index].user & nks::tuser::kError);
  bench->check(error, "a vector offered while the oldest slot loaded, with the tag of a later context, "
                      "did not leave as an error vector");
  bool loading_seen = bench->handshake_cycles[foreign_index] <= bench->context_done_cycle[slow];
  bench->note(std::string("the foreign vector was accepted ") +
              (loading_seen ? "while the oldest slot was loading" : "after the oldest slot was loaded"));
  finish(bench, kErrUnmatched, kStatusIdle, 1, "bind_early");
}

// A vector that matches no slot at its handshake leaves as an error vector,
// even when it waits for a credit and the context with its tag arrives before
// it is admitted.
void bind_late_context(Bench* bench, const Options& options) {
  start(bench, options, 0xF);
  bench->check_vector_ready(true);
  Plan plan(bench);
  long errors = 0;
  std::vector<VectorItem>& vectors = bench->scenario.vectors;
  const char* names[3] = {"context after the handshake", "context header at the handshake edge",
                          "context after the handshake, its vector ahead of the open context's last"};
  for (int variant = 0; variant < 3; ++variant) {
    std::string name = names[variant];
    int open = plan.context(nks::kCredits + 2);
    int late = plan.context(3);
    plan.context(2);

    // the foreign vector goes in front of the open context's last vector
    int last = vectors_of(*bench, open + 1) - 1;
    VectorItem foreign = {};
    for (int16_t& value : foreign.z) value = static_cast<int16_t>(bench->rng());
    foreign.tag = bench->scenario.contexts[late].fields.tag;
    foreign.context = open;
    vectors.insert(vectors.begin() + last, foreign);
    int foreign_index = last;
    if (variant == 2) {
      int own = vectors_of(*bench, late);
      VectorItem moved = vectors[own];
      vectors.erase(vectors.begin() + own);
      vectors.insert(vectors.begin() + foreign_index + 1, moved);
    }
    bench->scenario.contexts[late].after_vectors = variant == 1 ? foreign_index : foreign_index + 1;
    bench->scenario.contexts[late].at_vector_edge = variant == 1;

    // credits run out with the LLR stream stalled
    bench->traffic.llr_ready = 0.0;
    bench->traffic.ctx_valid = 1.0;
    bench->traffic.vec_valid = 1.0;
    bench->traffic.context_limit = late + 1;
    long stop = bench->cycle() + 2000;
    while (bench->cycle() < stop && !bench->hung() &&
           !(bench->sent_vectors() > foreign_index && bench->contexts_sent() > late)) {
      bench->step();
    }
    bench->run(100);
    bench->check(bench->sent_vectors() == foreign_index + 1 && bench->contexts_sent() == late + 1,
                 name + ": " + std::to_string(bench->sent_vectors()) + " vectors and " +
                     std::to_string(bench->contexts_sent()) + " contexts accepted with the LLR stream stalled");
    bool slverr = false;
    uint32_t status = bench->apb_read(reg::kStatus, &slverr, false);
    bench->check(((status >> 8) & 0x7F) == 0, name + ": STATUS reads " + hex(status) + " with credits expected out");
    long handshake = bench->handshake_cycles.size() > static_cast<size_t>(foreign_index)
                         ? bench->handshake_cycles[foreign_index]
                         : -1;
    long header = bench->context_first_cycle.size() > static_cast<size_t>(late)
                      ? bench->context_first_cycle[late]
                      : -1;
    bench->note(name + ": vector accepted at cycle " + std::to_string(handshake) + ", header of its context at " +
                std::to_string(header));
    if (variant == 1) {
      bench->check(handshake >= 0 && handshake == header, name + ": the header and the vector missed each other");
    } else {
      bench->check(handshake >= 0 && header > handshake, name + ": the header came before the vector");
    }

    // release the stream and let everything leave
    bench->traffic.llr_ready = options.real("llr_ready", 0.8);
    bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
    bench->traffic.vec_valid = options.real("vec_valid", 0.8);
    if (!run_phase(bench, -1)) return;
    bool error = static_cast<size_t>(foreign_index) < bench->beats.size() &&
                 (bench->beats[foreign_index].user & nks::tuser::kError);
    bench->check(error, name + ": the foreign vector did not leave as an error vector");
    errors += variant == 2 ? 2 : 1;
    expect_errors(bench, errors, name);
    expect_err(bench, variant == 2 ? kErrStale | kErrUnmatched : kErrUnmatched, name);
    clear_err(bench);
  }
  finish(bench, 0, kStatusIdle, errors, "bind_late_context");
}

// a slot closed as stale with no vector in flight must still be freed

void stale_ring(Bench* bench, const Options& options) {
  start(bench, options, 0x4);
  Plan plan(bench);

  plan.context(0);
  int drained = plan.context(5);
  plan.drop_last(drained);
  if (!run_phase(bench, 2)) return;
  expect_err(bench, kErrStale, "slot without vectors closed as stale");
  expect_status(bench, status_value(7, 64, false), "one context left open");

  plan.context(3);
  if (!run_phase(bench, 3)) return;
  expect_status(bench, kStatusIdle, "drained slot closed as stale");

  int count = static_cast<int>(options.number("contexts", 12));
  for (int index = 0; index < count; ++index) plan.context(index == 0 || index == 5 ? 0 : draw(bench, 1, 3));
  if (!run_phase(bench, -1)) return;

  // the ring is full and only the stale close can free the slot that the ninth header waits for
  int full = plan.context(2);
  plan.drop_last(full);
  for (int index = 0; index < 8; ++index) plan.context(2);
  bench->traffic.vector_limit = bench->sent_vectors();
  bench->traffic.context_limit = -1;
  bench->run(kQuiet);
  bench->check(bench->contexts_sent() == full + 8 && !bench->ctx_ready(),
               "ring full: " + std::to_string(bench->contexts_sent() - full) + " contexts accepted, ctx_tready " +
                   std::to_string(bench->ctx_ready()));
  bench->traffic.vector_limit = -1;
  run_phase(bench, -1);
  finish(bench, kErrStale, kStatusIdle, 0, "stale_ring");
}

// a vector of a slowly sent context waits at the head after the stale close

void stale_slow_context(Bench* bench, const Options& options) {
  start(bench, options, 0x4);
  Plan plan(bench);
  int beats = bench->build.context_beats();
  for (int index = 0; index < 8; ++index) plan.context(2);
  if (!run_phase(bench, 8)) return;

  double slow = options.real("slow_valid", 0.03);
  double normal = bench->traffic.ctx_valid;
  for (int after : {1, 2, beats - 1}) {
    int open = plan.context(3);
    plan.drop_last(open);
    int late = plan.context(3);
    bench->scenario.vectors[vectors_of(*bench, late)].after_beats = after;
    auto pace = [&]() { bench->traffic.ctx_valid = bench->contexts_sent() == late ? slow : normal; };
    if (!run_phase(bench, late + 1, pace)) return;
  }
  bench->traffic.ctx_valid = normal;
  finish(bench, kErrStale, kStatusIdle, 0, "stale_slow_context");
}

// registers

void regs_err(Bench* bench, const Options& options) {
  start(bench, options, 0);
  Plan plan(bench);
  plan.context(2);
  plan.context(2, [](nks::ContextFields* f) { f->prune = 3; });
  plan.truncated(2, 4);
  int open = plan.context(3);
  plan.drop_last(open);
  int next = plan.context(2);
  plan.lost(next, 2);
  plan.context(2);
  if (!run_phase(bench, -1)) return;
  expect_errors(bench, 6, "all four faults");
  expect_err(bench, 0xF, "all four faults");

  // irq follows ERR and IRQ_MASK
  auto sweep = [bench](uint32_t err, const std::string& when) {
    for (uint32_t mask = 0; mask < 16; ++mask) {
      bench->apb_write(reg::kIrqMask, mask | 0xFFFFFFF0u);
      bench->settle(3);
      bool expected = (err & mask) != 0;
      bench->check(bench->irq() == expected, when + ": irq " + std::to_string(bench->irq()) + " with ERR " + hex(err) +
                                                 " and IRQ_MASK " + hex(mask));
    }
    uint32_t value = bench->apb_read(reg::kIrqMask);
    bench->check(value == 0xF, when + ": IRQ_MASK reads " + hex(value) + " after a write of 0xffffffff");
  };
  sweep(0xF, "all bits set");

  // writes that clear nothing
  bench->apb_write(reg::kErr, 0x0);
  bench->apb_write(reg::kErr, 0xFFFFFFF0u);
  bench->apb_write(reg::kErr, 0xFFFFFFFFu, 0xE);
  bench->apb_write(reg::kErr, 0xFFFFFFFFu, 0x0);
  expect_err(bench, 0xF, "writes without a one in a strobed ERR bit");

  uint32_t err = 0xF;
  for (uint32_t bit : {kErrStale, kErrHeader, kErrUnmatched, kErrFraming}) {
    bench->apb_write(reg::kErr, bit | (0xFFFFFFF0u & static_cast<uint32_t>(bench->rng())), 0x1);
    err &= ~bit;
    expect_err(bench, err, "after clearing " + hex(bit));
    sweep(err, "after clearing " + hex(bit));
  }

  // read-only and unmapped addresses
  bench->apb_write(reg::kIrqMask, 0x5);
  for (uint32_t addr : {reg::kId, reg::kBuild, reg::kStatus}) {
    bool slverr = false;
    uint32_t before = bench->apb_read(addr);
    for (uint8_t strb : {0x0, 0xF, 0x3}) {
      slverr = bench->apb_write(addr, ~before, strb);
      bench->check(slverr, "write to read-only " + hex(addr) + " with strobes " + std::to_string(strb) +
                               " gave no pslverr");
    }
    uint32_t after = bench->apb_read(addr, &slverr);
    bench->check(after == before && !slverr, "read-only " + hex(addr) + " changed from " + hex(before) + " to " +
                                                 hex(after));
  }
  for (uint32_t addr : {0x018u, 0x01Cu, 0x028u, 0x02Cu, 0x030u, 0x100u, 0x808u, 0x810u, 0x814u, 0x820u, 0xFFCu}) {
    bool slverr = false;
    uint32_t value = bench->apb_read(addr, &slverr);
    bench->check(value == 0 && slverr, "read of unmapped " + hex(addr) + " gave " + hex(value) + " pslverr " +
                                           std::to_string(slverr));
    slverr = bench->apb_write(addr, addr == 0x808u ? 0 : 0xFFFFFFFFu);
    bench->check(slverr, "write to unmapped " + hex(addr) + " gave no pslverr");
  }
  bool slverr = false;
  uint32_t ctrl = bench->apb_read(reg::kCtrl, &slverr);
  uint32_t mask = bench->apb_read(reg::kIrqMask, &slverr);
  uint32_t alpha = bench->apb_read(reg::kAlphaLo, &slverr);
  bench->check(ctrl == 1 && mask == 0x5 && alpha == 0x535A6066,
               "a write to an unmapped alias changed CTRL, IRQ_MASK or ALPHA_LO");

  // a strobe-less write to a writable register changes nothing and is no error
  slverr = bench->apb_write(reg::kCtrl, 0, 0x0);
  bench->check(!slverr && bench->apb_read(reg::kCtrl) == 1, "CTRL write without strobes");
  finish(bench, 0, kStatusIdle, 6, "regs_err");
}

void regs_status(Bench* bench, const Options& options) {
  start(bench, options, 0);
  Plan plan(bench);
  expect_status(bench, kStatusIdle, "after reset");

  // credits and slots with the LLR stream stalled
  plan.context(10);
  int open = plan.context(5);
  bench->traffic.llr_ready = 0.0;
  bench->traffic.vector_limit = vectors_of(*bench, open + 1) - 1;
  bench->traffic.context_limit = 2;
  while (bench->sent_vectors() < 14 && !bench->hung()) bench->step();
  bench->settle(kQuiet);
  expect_status(bench, status_value(7, 50, true), "14 vectors held, one context open", false);
  bench->traffic.llr_ready = 0.8;
  bench->traffic.vector_limit = -1;
  if (!run_phase(bench, 2)) return;
  expect_status(bench, kStatusIdle, "stalled vectors drained");

  // no credit left
  int many = plan.context(70);
  bench->traffic.llr_ready = 0.0;
  bench->traffic.vec_valid = 1.0;
  bench->traffic.context_limit = many + 1;
  int before = bench->sent_vectors();
  long stop = bench->cycle() + 1500;
  while (bench->cycle() < stop && bench->sent_vectors() - before < 66 && !bench->hung()) bench->step();
  bench->settle(kQuiet);
  bench->check(bench->sent_vectors() - before == 66, std::to_string(bench->sent_vectors() - before) +
                                                        " vectors accepted with the LLR stream stalled, expected 66");
  bench->check(!bench->vec_ready(), "vec_tready high with no credit and a full input buffer");
  expect_status(bench, status_value(7, 0, true), "no credit left", false);
  bench->traffic.llr_ready = 0.8;
  bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  if (!run_phase(bench, many + 1)) return;
  expect_status(bench, kStatusIdle, "credits returned");

  // every slot open, the ninth header waits
  int ring = static_cast<int>(bench->scenario.contexts.size());
  for (int index = 0; index < 9; ++index) plan.context(1);
  bench->traffic.vector_limit = bench->sent_vectors();
  bench->traffic.context_limit = -1;
  bench->traffic.ctx_valid = 1.0;
  bench->run(kQuiet);
  bench->check(bench->contexts_sent() == ring + 8, std::to_string(bench->contexts_sent() - ring) +
                                                      " contexts accepted into eight free slots");
  bench->check(!bench->ctx_ready(), "ctx_tready high for a header with every slot open");
  expect_status(bench, status_value(0, 64, false), "every slot open");
  bench->traffic.vector_limit = -1;
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  run_phase(bench, -1);
  finish(bench, 0, kStatusIdle, 0, "regs_status");
}

// A slot whose packet lacks its last TLAST is complete at its last beat, so it is freed once its
// vectors are written, while the beats up to the next TLAST are still being discarded.

void status_discard(Bench* bench, const Options& options) {
  start(bench, options, kErrFraming);
  Plan plan(bench);
  int open = plan.unterminate(plan.fixed(2, 0));
  plan.filler(2);
  plan.context(3);
  bench->traffic.context_limit = 0;
  expect_status(bench, kStatusIdle, "ring empty after reset");

  bench->traffic.context_limit = open + 1;
  long stop = bench->cycle() + 5000;
  while (bench->received_vectors() < 2 && bench->cycle() < stop && !bench->hung()) bench->step();
  bench->check(bench->received_vectors() == 2 && bench->contexts_sent() == open + 1,
               std::to_string(bench->received_vectors()) + " of 2 beats back from the unterminated packet");
  expect_errors(bench, 2, "vectors of the unterminated packet");
  bench->run(40);
  expect_status(bench, kStatusIdle, "slot closed and its vectors written, discarding");

  bench->traffic.context_limit = open + 2;
  while (bench->contexts_sent() < open + 2 && bench->cycle() < stop && !bench->hung()) bench->step();
  bench->run(20);
  expect_status(bench, kStatusIdle, "discarded run ended");
  expect_err(bench, kErrFraming, "status_discard");
  clear_err(bench);

  // the next packet is taken as a context again
  if (!run_phase(bench, -1)) return;
  finish(bench, 0, kStatusIdle, 2, "status_discard");
}

// A fault and a write-one-to-clear of the same bit at one edge. The set edge is not visible at the
// ports, so it is found from irq. The lag from a clear to irq falling is measured first, and the
// same lag separates the set from irq rising, whether irq is registered or not. Each run replays
// the same stimulus at full rate from reset, so every cycle repeats.

namespace {

struct Stimulus {
  std::vector<ContextItem> contexts;
  std::vector<VectorItem> vectors;
};

void replay(Bench* bench, const Stimulus& stimulus) {
  int offset = static_cast<int>(bench->scenario.contexts.size());
  for (const ContextItem& item : stimulus.contexts) bench->scenario.contexts.push_back(item);
  for (VectorItem vector : stimulus.vectors) {
    vector.context += offset;
    bench->scenario.vectors.push_back(vector);
  }
}

// one run from reset, with a clear of `bit` completing `clear_at` edges after the stimulus starts (-1 for
// none); returns the edge of the first cycle with irq high, or -1
long fault_run(Bench* bench, const Stimulus& stimulus, uint32_t bit, long clear_at) {
  int first = static_cast<int>(bench->scenario.contexts.size());
  replay(bench, stimulus);
  bench->traffic.context_limit = first;
  bench->reset(4);
  bench->apb_write(reg::kIrqMask, bit);
  long base = bench->cycle();
  bench->traffic.context_limit = -1;
  long rise = -1;
  long stop = base + 3000;
  while (!(bench->all_sent() && bench->outstanding() == 0) && bench->cycle() < stop && !bench->hung()) {
    if (clear_at >= 0 && bench->cycle() == base + clear_at - 2) bench->apb_post_write(reg::kErr, bit);
    bench->step();
    if (rise < 0 && bench->irq()) rise = bench->cycle() - 1 - base;
  }
  while (clear_at >= 0 && bench->cycle() < base + clear_at + 1) {
    if (bench->cycle() == base + clear_at - 2) bench->apb_post_write(reg::kErr, bit);
    bench->step();
    if (rise < 0 && bench->irq()) rise = bench->cycle() - 1 - base;
  }
  for (int count = 0; count < kQuiet; ++count) {
    bench->step();
    if (rise < 0 && bench->irq()) rise = bench->cycle() - 1 - base;
  }
  return rise;
}

}  // namespace

void regs_set_wins(Bench* bench, const Options& options) {
  start(bench, options, 0);
  bench->traffic.ctx_valid = 1.0;
  bench->traffic.vec_valid = 1.0;
  bench->traffic.llr_ready = 1.0;
  Plan plan(bench);

  struct Fault {
    const char* name;
    uint32_t bit;
    std::function<void()> build;
  };
  std::vector<Fault> faults = {
      {"header", kErrHeader, [&]() { plan.context(2, [](nks::ContextFields* f) { f->prune = 3; }); }},
      {"framing", kErrFraming, [&]() { plan.truncated(2, 3); }},
      {"stale",
       kErrStale,
       [&]() {
         plan.drop_last(plan.context(2));
         plan.context(2);
       }},
      {"unmatched",
       kErrUnmatched,
       [&]() {
         plan.lost(plan.context(2), 1);
         plan.context(1);
       }},
  };

  for (const Fault& fault : faults) {
    // the stimulus is drawn once and replayed in every run
    Scenario& scenario = bench->scenario;
    size_t contexts = scenario.contexts.size();
    size_t vectors = scenario.vectors.size();
    fault.build();
    Stimulus stimulus;
    stimulus.contexts.assign(scenario.contexts.begin() + contexts, scenario.contexts.end());
    stimulus.vectors.assign(scenario.vectors.begin() + vectors, scenario.vectors.end());
    for (VectorItem& vector : stimulus.vectors) vector.context -= static_cast<int>(contexts);
    scenario.contexts.resize(contexts);
    scenario.vectors.resize(vectors);
    std::string name = fault.name;

    long rise = fault_run(bench, stimulus, fault.bit, -1);
    if (rise < 0) {
      bench->check(false, name + ": irq never rose, the meeting edge cannot be found");
      continue;
    }
    long post = bench->cycle();
    bench->apb_post_write(reg::kErr, fault.bit);
    long clear = post + 2;
    long fall = -1;
    for (int count = 0; count < 16 && fall < 0; ++count) {
      bench->step();
      if (!bench->irq()) fall = bench->cycle() - 1;
    }
    if (fall < 0) {
      bench->check(false, name + ": irq did not fall after ERR was cleared");
      continue;
    }
    long meet = rise - (fall - clear);

    for (long offset : {0L, 1L, -1L}) {
      long seen = fault_run(bench, stimulus, fault.bit, meet + offset);
      bool slverr = false;
      uint32_t err = bench->apb_read(reg::kErr, &slverr, false);
      bool set = (err & fault.bit) != 0;
      bool expected = offset <= 0;
      std::string where = name + " bit cleared " + std::to_string(offset) + " edges from the set";
      bench->check(seen == rise, where + ": irq rose at " + std::to_string(seen) + ", first run " +
                                     std::to_string(rise) + ", so the runs do not repeat");
      bench->check(set == expected,
                   where + ": ERR reads " + hex(err) + ", bit expected " + (expected ? "set" : "clear"));
      bench->check(bench->irq() == expected, where + ": irq " + std::to_string(bench->irq()));
      bench->apb_write(reg::kErr, 0xF);
    }
    std::printf("regs_set_wins: %s bit set %ld edges after the stimulus starts, clear to irq lag %ld\n",
                fault.name, meet, fall - clear);
  }
  bench->settle(4);
  expect_err(bench, 0, "regs_set_wins");
  expect_status(bench, kStatusIdle, "regs_set_wins");
  bench->report_stats("regs_set_wins");
}

// a reset while the beats after a missing TLAST are being discarded

void reset_discard(Bench* bench, const Options& options) {
  start(bench, options, 0xF);
  Plan plan(bench);
  plan.context(2);
  plan.unterminated(2);
  int resent = plan.context(3);
  plan.context(2);
  bench->traffic.context_limit = resent + 1;
  int stop_at = draw(bench, 1, bench->build.context_beats() - 1);
  long limit = bench->cycle() + 5000;
  while (!(bench->contexts_sent() == resent && bench->beats_of_current_context() >= stop_at) &&
         bench->cycle() < limit && !bench->hung()) {
    bench->step();
  }
  bench->check(bench->contexts_sent() == resent, "the discarded packet was never reached");

  // the packet is offered again from its first beat and must now be taken as a context
  bench->reset(draw(bench, 1, 4), static_cast<int>(reg::kErr));
  bench->check(bench->e0_read_done && bench->e0_read_data == 0, "ERR read at E0 gave " + hex(bench->e0_read_data));
  bench->apb_write(reg::kIrqMask, 0xF);
  bench->traffic.context_limit = -1;
  long before = bench->errors;
  if (bench->drain(100000)) bench->settle(kQuiet);
  bench->check(bench->errors == before, std::to_string(bench->errors - before) +
                                             " error beats after the reset, none expected");
  expect_err(bench, 0, "reset_discard");
  expect_status(bench, kStatusIdle, "reset_discard");
  bench->report_stats("reset_discard");
}

// reset with all three streams busy

void reset_busy(Bench* bench, const Options& options) {
  start(bench, options, 0);
  bench->traffic.llr_ready = options.real("llr_ready", 0.3);
  Plan plan(bench);
  int count = static_cast<int>(options.number("contexts", 100));
  for (int index = 0; index < count; ++index) {
    if (index % 7 == 3) {
      plan.context(draw(bench, 1, 12), [](nks::ContextFields* f) { f->prune = 3; });
    } else {
      plan.context(draw(bench, 1, 12));
    }
  }
  for (VectorItem& vector : bench->scenario.vectors) vector.after_beats = 0;

  struct Access {
    uint32_t addr;
    bool write;
    uint32_t data;
  };
  std::vector<Access> accesses = {
      {reg::kErr, false, 0},
      {reg::kStatus, false, 0},
      {reg::kIrqMask, true, 0xF},
      {reg::kCtrl, true, 0},
  };
  int resets = static_cast<int>(options.number("resets", 4));
  int busy = 0;
  for (int index = 0; index < resets; ++index) {
    long earliest = bench->cycle() + draw(bench, 50, 400);
    long latest = earliest + 3000;
    while (bench->cycle() < latest && !bench->hung()) {
      bench->step();
      bool streams = bench->in_packet() && bench->vec_valid() && bench->llr_valid() && bench->outstanding() >= 6;
      if (bench->cycle() >= earliest && streams) {
        ++busy;
        break;
      }
    }

    // both streams offer a transfer at the first edge after the release
    const Access& access = accesses[index % accesses.size()];
    bench->traffic.ctx_valid = 1.0;
    bench->traffic.vec_valid = 1.0;
    int length = draw(bench, 1, 4);
    if (access.write) {
      bench->reset_with_write(length, access.addr, access.data);
    } else {
      bench->reset(length, static_cast<int>(access.addr));
    }
    bench->check(bench->e0_read_done, "APB access at the first edge after reset did not complete");
    if (!access.write) {
      uint32_t expected = access.addr == reg::kStatus ? kStatusIdle : 0;
      bench->check(bench->e0_read_data == expected, "read at the first edge after reset gave " +
                                                        hex(bench->e0_read_data) + ", expected " + hex(expected));
    }
    bench->step();
    std::printf("reset_busy: reset %d of %d cycles, transfers at the edge after E0: context %d vector %d\n", index,
                length, bench->e1_context_transfer, bench->e1_vector_transfer);
    if (access.write) {
      bool slverr = false;
      uint32_t value = bench->apb_read(access.addr, &slverr);
      bench->check(value == access.data, "write at the first edge after reset reads back " + hex(value));
      if (access.addr == reg::kCtrl) {
        bench->run(50);
        bench->apb_write(reg::kCtrl, 1);
      }
    }
    bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
    bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  }
  bench->check(busy == resets, std::to_string(busy) + " of " + std::to_string(resets) +
                                   " resets found every stream busy");
  bench->traffic.llr_ready = 0.8;
  if (bench->drain(200000)) bench->settle(kQuiet);

  bool complete = bench->all_sent() && bench->outstanding() == 0 &&
                  bench->received_vectors() + bench->discarded_vectors() == bench->sent_vectors();
  bench->check(complete, std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received, " +
                             std::to_string(bench->discarded_vectors()) + " discarded by reset");
  bench->check(bench->model.outstanding() == 0 && bench->model.pending_vectors() == 0,
               "model still expects " + std::to_string(bench->model.outstanding()) + " beats");
  uint32_t err = bench->model.err_bits();
  expect_err(bench, err, "reset_busy");
  expect_status(bench, kStatusIdle, "reset_busy");
  bench->report_stats("reset_busy");
}

// Resets with the clock stopped low, so that no rising edge falls inside the reset: one from time zero,
// one after a context's last beat has left, and some with beats in flight. Each release is followed by
// an APB access set up at E0 and by traffic against the model.

namespace {

struct E0Access {
  uint32_t addr;
  bool write;
  uint32_t reset;
};

const E0Access kE0Accesses[] = {
    {reg::kId, false, 0x4E4B0102},
    {reg::kStatus, false, kStatusIdle},
    {reg::kErr, false, 0x0},
    {reg::kAlphaLo, false, 0x535A6066},
    {reg::kIrqMask, true, 0x0},
    {reg::kAlphaHi, true, 0x4040464D},
};

void stopped_reset(Bench* bench, const E0Access& access, bool fall_with_clock_high, const std::string& when) {
  uint32_t data = access.write ? static_cast<uint32_t>(bench->rng()) : 0;
  if (access.addr == reg::kIrqMask) data &= 0xF;
  bench->reset_clock_stopped(3, fall_with_clock_high, static_cast<int>(access.addr), access.write, data);
  std::printf("reset_stopped_clock: %s, rst_n fell with clk %s, E0 at edge %ld (time %llu)\n", when.c_str(),
              fall_with_clock_high ? "high" : "low", bench->e0_cycle,
              static_cast<unsigned long long>(bench->e0_time));
  bench->check(bench->e0_read_done, when + ": APB access set up at E0 did not complete at the next edge");
  if (access.write) {
    bool slverr = false;
    uint32_t value = bench->apb_read(access.addr, &slverr);
    bench->check(value == data && !slverr, when + ": write at E0 reads back " + hex(value) + ", wrote " + hex(data));
  } else {
    bench->check(bench->e0_read_data == access.reset,
                 when + ": read of " + hex(access.addr) + " set up at E0 gave " + hex(bench->e0_read_data) +
                     ", reset value " + hex(access.reset));
  }
}

}  // namespace

void reset_stopped_clock(Bench* bench, const Options& options) {
  bench->traffic.ctx_valid = options.real("ctx_valid", 0.8);
  bench->traffic.vec_valid = options.real("vec_valid", 0.8);
  bench->traffic.llr_ready = options.real("llr_ready", 0.8);
  bench->set_watchdog(options.number("watchdog", 4000));
  Plan plan(bench);

  // power-up, rst_n low from time zero
  bench->check(bench->cycle() == 0, "the power-up reset does not start at time zero");
  for (int index = 0; index < 3; ++index) plan.context(draw(bench, 1, 6));
  bench->traffic.context_limit = 0;
  stopped_reset(bench, kE0Accesses[0], false, "power-up");
  if (!run_phase(bench, 3)) return;

  // after a normal reset, one context's beats all back, then five idle cycles
  bench->reset(4);
  int shape = plan.fixed(3, 5);
  bench->traffic.context_limit = shape + 1;
  int goal = vectors_of(*bench, shape + 1);
  long stop = bench->cycle() + 5000;
  while (bench->received_vectors() < goal && bench->cycle() < stop && !bench->hung()) bench->step();
  bench->check(bench->received_vectors() == goal && bench->outstanding() == 0,
               std::to_string(bench->received_vectors()) + " of " + std::to_string(goal) +
                   " beats back before the reset");
  bench->run(5);
  stopped_reset(bench, kE0Accesses[1], false, "five cycles after the last beat");

  // beats in flight
  int resets = static_cast<int>(options.number("resets", 4));
  int busy = 0;
  for (int index = 0; index < resets; ++index) {
    for (int count = 0; count < 6; ++count) plan.context(draw(bench, 1, 8));
    bench->traffic.context_limit = -1;
    long earliest = bench->cycle() + draw(bench, 30, 150);
    long latest = earliest + 3000;
    while (bench->cycle() < latest && !bench->hung()) {
      bench->step();
      if (bench->cycle() >= earliest && bench->outstanding() >= 4) {
        ++busy;
        break;
      }
    }
    const E0Access& access = kE0Accesses[2 + index % 4];
    stopped_reset(bench, access, (bench->rng() & 1) != 0, "reset " + std::to_string(index) + " in traffic");
  }
  bench->check(busy == resets, std::to_string(busy) + " of " + std::to_string(resets) +
                                   " resets found four or more beats in flight");

  for (int count = 0; count < 4; ++count) plan.context(draw(bench, 1, 8));
  bench->traffic.context_limit = -1;
  if (bench->drain(100000)) bench->settle(kQuiet);
  bool complete = bench->all_sent() && bench->outstanding() == 0 &&
                  bench->received_vectors() + bench->discarded_vectors() == bench->sent_vectors();
  bench->check(complete, std::to_string(bench->sent_vectors()) + " vectors sent, " +
                             std::to_string(bench->received_vectors()) + " beats received, " +
                             std::to_string(bench->discarded_vectors()) + " discarded by reset");
  bench->check(bench->model.outstanding() == 0 && bench->model.pending_vectors() == 0,
               "model still expects " + std::to_string(bench->model.outstanding()) + " beats");
  expect_errors(bench, 0, "reset_stopped_clock");
  expect_err(bench, 0, "reset_stopped_clock");
  expect_status(bench, kStatusIdle, "reset_stopped_clock");
  bench->report_stats("reset_stopped_clock");
}

}  // namespace nks_tb
