#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmerge_harness.h"
#include "verilated.h"

#ifndef K_MAX
#define K_MAX 16
#endif
#ifndef FILL
#define FILL K_MAX
#endif
#ifndef ROW
#define ROW 0
#endif
#ifndef BUILD_LEVELS
#define BUILD_LEVELS 8
#endif

namespace {

constexpr int LEVELS = 8;
constexpr int SYM_W = 5;
constexpr int S_W = 23;
constexpr int METRIC_W = 24;
constexpr uint32_t METRIC_MAX = (1u << METRIC_W) - 1;
constexpr int METRIC_SHIFT = 6;
constexpr uint32_t WIDE_SAT = 1u << (METRIC_W + METRIC_SHIFT);
constexpr int64_t B_MIN = -(1 << (S_W - 1));
constexpr int64_t B_MAX = (1 << (S_W - 1)) - 1;
constexpr int64_t R_MIN = 16;
constexpr int64_t R_MAX = 32767;

struct Side {
  bool live = false;
  int sym = 0;
  uint32_t w = 0;
  uint32_t diff = 0;
};

struct Parent {
  bool live = false;
  uint32_t metric = 0;
  int64_t b = 0;
  int64_t r = R_MIN;
  int bits = 0;  // bits per real dimension, 0 for a pass-through row
  int sym[LEVELS] = {};
  int32_t s[LEVELS] = {};
  uint32_t key = 0;
  bool key_lo = false;
  uint32_t second = METRIC_MAX;
  bool second_lo = false;
  Side lo;
  Side hi;
  uint32_t step = 0;
  int max_sym = 0;
};

struct Child {
  uint32_t metric;
  int rank;
  int sym;
};

struct Vector {
  std::vector<Parent> parents;
  bool err = false;
  int vid = 0;
  int k = K_MAX;
  uint32_t c = 0;
  uint32_t thr[LEVELS] = {};
  long first_cycle = 0;
  long tok_cycle = 0;
  long out_cycle = 0;
  std::vector<Child> expect;
  bool failed = false;
  std::string scenario;
};

uint32_t clamp_wide(int64_t v) { return v >= WIDE_SAT ? WIDE_SAT : static_cast<uint32_t>(v); }

int64_t square_error(const Parent& p, int sym) {
  int64_t e = p.b - p.r * sym;
  return e * e;
}

// child metric as the specification defines it
uint32_t child_metric(const Parent& p, int sym) {
  if (p.metric == METRIC_MAX) return METRIC_MAX;
  int64_t sum = static_cast<int64_t>(p.metric) + (square_error(p, sym) >> METRIC_SHIFT);
  return sum >= METRIC_MAX ? METRIC_MAX : static_cast<uint32_t>(sum);
}

// parent * 64 + e^2, saturating
uint32_t side_wide(const Parent& p, int sym) {
  if (p.metric == METRIC_MAX) return WIDE_SAT;
  return clamp_wide((static_cast<int64_t>(p.metric) << METRIC_SHIFT) + square_error(p, sym));
}

uint32_t random_wide(std::mt19937_64& rng) { return static_cast<uint32_t>(rng() % (WIDE_SAT + 1ull)); }

// wide sum and difference of one side's child, random where the contract
// leaves them open
void set_side_sums(const Parent& p, Side& side, int sym, int stride, std::mt19937_64& rng) {
  side.w = random_wide(rng);
  side.diff = random_wide(rng);
  if (!side.live || sym < -p.max_sym || sym > p.max_sym) return;
  side.w = side_wide(p, sym);
  if (sym + stride >= -p.max_sym && sym + stride <= p.max_sym)
    side.diff = clamp_wide(square_error(p, sym + stride) - square_error(p, sym));
}

// expand fields as the contract defines them: the first two children of the
// parent, and per side its head and the sums of its first child after those two
void make_kids(Parent& p, std::mt19937_64& rng) {
  p.lo = Side{};
  p.hi = Side{};
  p.step = clamp_wide(8 * p.r * p.r);
  p.second = METRIC_MAX;
  p.second_lo = false;
  if (p.bits == 0) {
    p.lo = Side{true, 0, random_wide(rng), random_wide(rng)};
    p.hi = Side{false, static_cast<int>(rng() % 31) - 15, random_wide(rng), random_wide(rng)};
    p.max_sym = 0;
    p.key = p.live ? p.metric : METRIC_MAX;
    p.key_lo = true;
    return;
  }
  p.max_sym = (1 << p.bits) - 1;
  int lo_head = -p.max_sym - 2;
  int hi_head = p.max_sym + 2;
  for (int s = -p.max_sym; s <= p.max_sym; s += 2) {
    if (p.r * s <= p.b) lo_head = s;
    if (p.r * s > p.b && hi_head > p.max_sym) hi_head = s;
  }
  p.lo.live = lo_head >= -p.max_sym;
  p.lo.sym = p.lo.live ? lo_head : static_cast<int>(rng() % 31) - 15;
  p.hi.live = hi_head <= p.max_sym;
  p.hi.sym = p.hi.live ? hi_head : static_cast<int>(rng() % 31) - 15;

  // zig-zag over the two sides, lower side on exact ties
  int lo_next = lo_head;
  int hi_next = hi_head;
  auto take = [&](bool& from_lo) {
    bool lo_ok = p.lo.live && lo_next >= -p.max_sym;
    bool hi_ok = p.hi.live && hi_next <= p.max_sym;
    if (!lo_ok && !hi_ok) return false;
    from_lo = lo_ok && (!hi_ok || square_error(p, lo_next) <= square_error(p, hi_next));
    if (from_lo)
      lo_next -= 2;
    else
      hi_next += 2;
    return true;
  };
  take(p.key_lo);
  p.key = child_metric(p, p.key_lo ? lo_head : hi_head);
  int second_sym = 0;
  bool second_lo = false;
  if (take(second_lo)) {
    second_sym = second_lo ? lo_next + 2 : hi_next - 2;
    p.second = child_metric(p, second_sym);
    p.second_lo = second_lo;
  }
  set_side_sums(p, p.lo, lo_next, -2, rng);
  set_side_sums(p, p.hi, hi_next, 2, rng);

  // an empty slot carries no metric
  if (!p.live) {
    p.key = METRIC_MAX;
    p.second = METRIC_MAX;
  }
}

// every child of every live parent, in candidate order
std::vector<Child> enumerate(const Vector& v) {
  std::vector<Child> all;
  for (int r = 0; r < static_cast<int>(v.parents.size()); ++r) {
    const Parent& p = v.parents[r];
    if (!p.live) continue;
    if (p.bits == 0) {
      all.push_back({p.metric, r, 0});
      continue;
    }
    for (int s = -p.max_sym; s <= p.max_sym; s += 2) all.push_back({child_metric(p, s), r, s});
  }
  std::sort(all.begin(), all.end(), [](const Child& a, const Child& b) {
    if (a.metric != b.metric) return a.metric < b.metric;
    if (a.rank != b.rank) return a.rank < b.rank;
    return a.sym < b.sym;
  });
  return all;
}

int64_t uniform(std::mt19937_64& rng, int64_t lo, int64_t hi) {
  return lo + static_cast<int64_t>(rng() % static_cast<uint64_t>(hi - lo + 1));
}

enum Scenario { NORMAL, TIES, SATURATE, EXHAUST, SPARSE, PASS, MIXED, ERROR, SCENARIOS };
const char* scenario_name[SCENARIOS] = {"normal", "ties",  "saturate", "exhaust",
                                        "sparse", "pass",  "mixed",    "error"};

Vector make_vector(std::mt19937_64& rng, int vid) {
  Vector v;
  v.vid = vid;
  static const int weight[SCENARIOS] = {25, 15, 15, 10, 10, 5, 15, 5};
  int total = 0;
  for (int w : weight) total += w;
  int pick = static_cast<int>(rng() % total);
  int scenario = 0;
  while (pick >= weight[scenario]) pick -= weight[scenario++];
  v.scenario = scenario_name[scenario];

  int bits = 1 + static_cast<int>(rng() % 4);
  int64_t diag = R_MIN + static_cast<int64_t>(rng() % 3200);
  if (scenario == TIES) diag = R_MIN + static_cast<int64_t>(rng() % 3);
  if (scenario == SATURATE) diag = uniform(rng, 4800, R_MAX);
  if (scenario == EXHAUST) bits = 1;
  if (scenario == PASS) bits = 0;
  // every parent of a vector shares its row, and so its diagonal and size
  if (scenario == MIXED) {
    bits = static_cast<int>(rng() % 5);
    diag = uniform(rng, R_MIN, R_MAX);
  }

  for (int r = 0; r < FILL; ++r) {
    Parent p;
    p.bits = bits;
    p.r = diag;
    int max_sym = p.bits ? (1 << p.bits) - 1 : 0;
    p.live = (rng() % 10) != 0;
    if (scenario == SPARSE || scenario == EXHAUST) p.live = (rng() % 4) == 0;
    if (scenario == ERROR) p.live = (rng() % 2) == 0;
    if (FILL == 1) p.live = scenario == ERROR ? false : (rng() % 16) != 0;

    switch (scenario) {
      case TIES: {
        static const uint32_t metrics[] = {0, 4, 4, 8, 16, 16};
        p.metric = metrics[rng() % 6];
        int point = 2 * static_cast<int>(rng() % (max_sym + 1)) - max_sym;
        p.b = p.r * point + ((rng() % 2) ? p.r : 0);
        break;
      }
      case SATURATE: {
        switch (rng() % 4) {
          case 0: p.metric = METRIC_MAX; break;
          case 1: p.metric = METRIC_MAX - static_cast<uint32_t>(rng() % (1 << 16)); break;
          case 2: p.metric = METRIC_MAX - static_cast<uint32_t>(rng() % (1 << 23)); break;
          default: p.metric = static_cast<uint32_t>(rng() % (1 << 24)); break;
        }
        p.b = uniform(rng, B_MIN, B_MAX);
        if (rng() % 2) p.b = uniform(rng, -p.r * (max_sym + 2), p.r * (max_sym + 2));
        break;
      }
      default: {
        p.metric = static_cast<uint32_t>(rng() % 20000);
        int64_t reach = p.r * (max_sym + 3);
        p.b = uniform(rng, std::max(B_MIN, -reach), std::min(B_MAX, reach));
        if (scenario == MIXED && rng() % 4 == 0) p.b = uniform(rng, B_MIN, B_MAX);
        if (scenario == MIXED && rng() % 4 == 0)
          p.metric = static_cast<uint32_t>(rng() % (METRIC_MAX + 1ull));
        break;
      }
    }
    for (int j = 0; j < LEVELS; ++j) {
      p.sym[j] = static_cast<int>(rng() % 31) - 15;
      p.s[j] = static_cast<int32_t>(uniform(rng, -(1 << 22), (1 << 22) - 1));
    }
    make_kids(p, rng);
    v.parents.push_back(p);
  }

  // parents usually arrive as a sorted list with the empty slots last
  if (rng() % 2) {
    std::stable_sort(v.parents.begin(), v.parents.end(), [](const Parent& a, const Parent& b) {
      if (a.live != b.live) return a.live;
      return a.live && a.metric < b.metric;
    });
  }

  v.err = scenario == ERROR;
  v.k = (rng() % 2) ? K_MAX : 1 + static_cast<int>(rng() % K_MAX);
  if (scenario == EXHAUST) v.k = K_MAX;
  v.c = static_cast<uint32_t>(rng() % (METRIC_MAX + 1ull));
  for (int j = 0; j < LEVELS; ++j) v.thr[j] = static_cast<uint32_t>(rng() % (METRIC_MAX + 1ull));

  std::vector<Child> all = enumerate(v);
  uint32_t thr = METRIC_MAX;
  switch (rng() % 4) {
    case 0: thr = METRIC_MAX; break;
    case 1:
      if (!all.empty()) {
        const Child& cut = all[rng() % std::min<size_t>(all.size(), K_MAX + 2)];
        int64_t shifted = static_cast<int64_t>(cut.metric) + static_cast<int>(rng() % 3) - 1;
        thr = static_cast<uint32_t>(std::clamp<int64_t>(shifted, 0, METRIC_MAX));
      }
      break;
    case 2: thr = static_cast<uint32_t>(rng() % 40000); break;
    default: thr = all.empty() ? 0 : all[0].metric; break;
  }
  if (scenario == EXHAUST) thr = METRIC_MAX;
  v.thr[ROW] = thr;

  if (!v.err) {
    for (const Child& c : all) {
      if (static_cast<int>(v.expect.size()) == v.k || c.metric > thr) break;
      v.expect.push_back(c);
    }
  }
  return v;
}

struct Directed {
  const char* name;
  int64_t r;
  int bits;
  std::vector<int64_t> b;
  std::vector<uint32_t> metric;
};

// every parent live, K max survivors and no threshold; b and the parent
// metric are taken in turn from the case's lists
Vector make_directed(std::mt19937_64& rng, int vid, const Directed& d, int live_parents) {
  Vector v = make_vector(rng, vid);
  v.scenario = d.name;
  v.err = false;
  v.k = K_MAX;
  v.thr[ROW] = METRIC_MAX;
  for (int r = 0; r < FILL; ++r) {
    Parent& p = v.parents[r];
    p.live = r < live_parents;
    p.bits = d.bits;
    p.r = d.r;
    p.b = d.b[r % d.b.size()];
    p.metric = d.metric[r % d.metric.size()];
    make_kids(p, rng);
  }
  v.expect.clear();
  for (const Child& c : enumerate(v)) {
    if (static_cast<int>(v.expect.size()) == v.k) break;
    v.expect.push_back(c);
  }
  return v;
}

std::vector<Directed> directed_cases(std::mt19937_64& rng) {
  std::vector<Directed> cases = {
      // children beyond +-9 saturate and must leave in symbol order
      {"saturated order", 2400, 4, {0}, {METRIC_MAX - 8000000}},
      // on point -1 the children -3 and +1 tie at 9,000,000 and +3 saturates
      {"r 12000", 12000, 2, {-12000, -11999, -12001, 12000, 0, 24000}, {0, 0, 3, 9000000}},
      // b one below point -1: -3 gets 16,001,000 and +1 gets 15,999,000
      {"r 16000", 16000, 2, {-15999, -16000, -16001, 48000, 47999, 0}, {0, 1, 999, 16000}},
      // one side from the outer point, its second child just below saturation
      {"r 16383", 16383, 2, {49149, 49150, -49149, -49150, 16383, 16384, 0, 1},
       {0, 1023, 1024, 2047, 2048}},
      {"r 16383 qam256", 16383, 4, {245745, 245746, -245745, -245746, 16383, 16384, 0, -1},
       {0, 5, 100, 1000}},
      // lower side e = 3, 203, 403 gives 0, 643, 2537
      {"b -97", 100, 3, {-97}, {0, 1, 63, 64, 1000, 2536}},
  };

  // sides whose sums cross the saturation point at different children
  Directed crossing{"saturation crossing", 16 + static_cast<int64_t>(rng() % 48), 4, {}, {}};
  for (int n = 0; n < 8; ++n) {
    crossing.b.push_back(static_cast<int64_t>(rng() % 400) - 200);
    crossing.metric.push_back(METRIC_MAX - static_cast<uint32_t>(rng() % 3000));
  }
  cases.push_back(crossing);
  return cases;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

uint64_t pack_sym(const int* sym) {
  uint64_t word = 0;
  for (int j = 0; j < LEVELS; ++j)
    word |= static_cast<uint64_t>(sym[j] & ((1 << SYM_W) - 1)) << (SYM_W * j);
  return word;
}

struct Slot {
  int vector = -1;
  int parent = -1;
};

struct Out {
  int vector = -1;
  int slot = -1;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000);

  uint64_t seed = 1;
  int count = 2000;
  std::string coverage_file;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+vectors=", 0) == 0) count = std::stoi(arg.substr(9));
    if (arg.rfind("+coverage=", 0) == 0) coverage_file = arg.substr(10);
  }
  std::mt19937_64 rng(seed);

  // stimulus and schedule
  std::vector<Vector> vectors;
  for (const Directed& d : directed_cases(rng)) {
    int n = static_cast<int>(vectors.size());
    vectors.push_back(make_directed(rng, n % 64, d, 1));
    vectors.push_back(make_directed(rng, (n + 1) % 64, d, FILL));
  }
  for (int n = static_cast<int>(vectors.size()); n < count; ++n)
    vectors.push_back(make_vector(rng, n % 64));

  long cycle = 8;
  long last_tok = -1000;
  for (Vector& v : vectors) {
    long gap = (rng() % 3 == 0) ? static_cast<long>(rng() % 24) : 0;
    v.first_cycle = cycle;
    if (FILL > 1) {
      v.tok_cycle = cycle;
      v.out_cycle = cycle + FILL + 1;
    } else {
      v.tok_cycle = std::max(cycle + 1 + static_cast<long>(rng() % 12), last_tok + K_MAX);
      v.out_cycle = v.tok_cycle + 2;
    }
    last_tok = v.tok_cycle;
    cycle += K_MAX + gap;
  }
  long end_cycle = vectors.back().out_cycle + K_MAX + 16;

  std::vector<Slot> slot_at(end_cycle);
  std::vector<int> tok_at(end_cycle, -1);
  std::vector<Out> out_at(end_cycle);
  for (int n = 0; n < static_cast<int>(vectors.size()); ++n) {
    const Vector& v = vectors[n];
    for (int r = 0; r < FILL; ++r) slot_at[v.first_cycle + r] = Slot{n, r};
    tok_at[v.tok_cycle] = n;
    for (int r = 0; r < K_MAX; ++r) out_at[v.out_cycle + r] = Out{n, r};
  }

  auto top = std::make_unique<Vmerge_harness>(context.get());
  long errors = 0;
  long stray = 0;
  long saturated_out = 0;
  long parent_ties = 0;
  long empty_tail = 0;
  auto report = [&](long cyc, int n, const char* what, uint64_t got, uint64_t want) {
    if (errors < 20)
      std::printf("cycle %ld vector %d (%s): %s got 0x%llx want 0x%llx\n", cyc, n,
                  n >= 0 ? vectors[n].scenario.c_str() : "-", what,
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    ++errors;
    if (n >= 0) vectors[n].failed = true;
  };

  // a falling reset edge clears the random start state
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  context->timeInc(1);

  for (long cyc = 0; cyc < end_cycle; ++cyc) {
    top->rst_n = cyc >= 3;

    // parent slot, garbage when idle
    Parent idle;
    make_kids(idle, rng);
    const Slot& slot = slot_at[cyc];
    const Parent& p = slot.vector >= 0 ? vectors[slot.vector].parents[slot.parent] : idle;
    top->in_valid = slot.vector >= 0;
    top->in_live = slot.vector >= 0 ? p.live : rng() % 2;
    top->in_first = slot.vector >= 0 && slot.parent == 0;
    top->in_rank = slot.vector >= 0 ? slot.parent : rng() % 16;
    top->in_metric = p.metric;
    top->in_sym = pack_sym(p.sym);
    for (int j = 0; j < LEVELS; ++j)
      set_bits(top->in_s.data(), S_W * j, S_W, static_cast<uint64_t>(p.s[j]));
    top->in_key = p.key;
    top->in_key_lo = p.key_lo;
    top->in_second = p.second;
    top->in_second_lo = p.second_lo;
    top->lo_live = p.lo.live;
    top->lo_sym = p.lo.sym & 31;
    top->lo_w = p.lo.w;
    top->lo_diff = p.lo.diff;
    top->hi_live = p.hi.live;
    top->hi_sym = p.hi.sym & 31;
    top->hi_w = p.hi.w;
    top->hi_diff = p.hi.diff;
    top->in_step = p.step;
    top->in_max_sym = p.max_sym;

    // token
    int tn = tok_at[cyc];
    top->tok_valid = tn >= 0;
    if (tn >= 0) {
      const Vector& v = vectors[tn];
      top->tok_err = v.err;
      top->tok_vid = v.vid;
      top->tok_k = v.k;
      top->tok_c = v.c;
      for (int j = 0; j < LEVELS; ++j) set_bits(top->tok_thr.data(), METRIC_W * j, METRIC_W, v.thr[j]);
    } else {
      top->tok_err = rng() % 2;
      top->tok_vid = rng() % 64;
      top->tok_k = rng() % 17;
      top->tok_c = static_cast<uint32_t>(rng()) & METRIC_MAX;
    }

    top->clk = 0;
    top->eval();

    // check this cycle's output
    const Out& out = out_at[cyc];
    if (out.vector < 0) {
      if (top->out_valid || top->otok_valid) {
        ++stray;
        report(cyc, -1, "output outside a burst", top->out_valid, 0);
      }
    } else {
      Vector& v = vectors[out.vector];
      int r = out.slot;
      bool live = r < static_cast<int>(v.expect.size());
      if (!top->out_valid) report(cyc, out.vector, "valid", 0, 1);
      if (top->out_first != (r == 0)) report(cyc, out.vector, "first", top->out_first, r == 0);
      if (top->out_rank != r) report(cyc, out.vector, "rank", top->out_rank, r);
      if (top->out_live != live) report(cyc, out.vector, "live", top->out_live, live);
      if (live && top->out_live) {
        const Child& c = v.expect[r];
        const Parent& parent = v.parents[c.rank];
        if (top->out_metric != c.metric) report(cyc, out.vector, "metric", top->out_metric, c.metric);
        // the survivor keeps the symbols of decided rows and the values of rows ahead
        for (int j = 0; j < LEVELS; ++j) {
          int want = j == ROW ? c.sym : (j > ROW && j < BUILD_LEVELS) ? parent.sym[j] : 0;
          int got = static_cast<int>(sign_extend((top->out_sym >> (SYM_W * j)) & 31, SYM_W));
          if (got != want) report(cyc, out.vector, "sym", got & 31, want & 31);
          int64_t want_s = j < ROW ? parent.s[j] : 0;
          int64_t s = sign_extend(get_bits(top->out_s.data(), S_W * j, S_W), S_W);
          if (s != want_s) report(cyc, out.vector, "payload s", s, want_s);
        }
        if (c.metric == METRIC_MAX) ++saturated_out;
        if (r > 0 && v.expect[r - 1].metric == c.metric && v.expect[r - 1].rank != c.rank)
          ++parent_ties;
      }
      if (!live && r > 0 && r - 1 < static_cast<int>(v.expect.size())) ++empty_tail;
      if (top->otok_valid != (r == 0)) report(cyc, out.vector, "token valid", top->otok_valid, r == 0);
      if (r == 0) {
        if (top->otok_vid != v.vid) report(cyc, out.vector, "token vid", top->otok_vid, v.vid);
        if (top->otok_k != v.k) report(cyc, out.vector, "token k", top->otok_k, v.k);
        if (top->otok_err != v.err) report(cyc, out.vector, "token err", top->otok_err, v.err);
        if (top->otok_c != v.c) report(cyc, out.vector, "token c", top->otok_c, v.c);
        uint32_t thr = static_cast<uint32_t>(get_bits(top->otok_thr.data(), METRIC_W * ROW, METRIC_W));
        if (thr != v.thr[ROW]) report(cyc, out.vector, "token thr", thr, v.thr[ROW]);
      }
    }

    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
  }
  top->final();
#if VM_COVERAGE
  if (!coverage_file.empty()) context->coveragep()->write(coverage_file.c_str());
#endif

  long passed = 0;
  long failed = 0;
  for (const Vector& v : vectors) {
    if (v.failed)
      ++failed;
    else
      ++passed;
  }
  if (stray) ++failed;
  if (context->gotError() || context->errorCount() > 0) {
    std::printf("%d assertion failures\n", context->errorCount());
    ++failed;
  }
  std::printf("merge k_max %d fill %d row %d seed %llu: %ld vectors, %ld saturated survivors, "
              "%ld parent ties, %ld cut bursts\n",
              K_MAX, FILL, ROW, static_cast<unsigned long long>(seed), static_cast<long>(vectors.size()),
              saturated_out, parent_ties, empty_tail);
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
