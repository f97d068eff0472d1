#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "nks_model.h"

using namespace nks;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

template <typename Got, typename Want>
void check_equal(Got got, Want want, const std::string& name) {
  if (static_cast<long long>(got) == static_cast<long long>(want)) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s: got %lld (0x%llx), want %lld (0x%llx)\n", name.c_str(), static_cast<long long>(got),
              static_cast<unsigned long long>(got), static_cast<long long>(want),
              static_cast<unsigned long long>(want));
}

void check_beat(const OutBeat& got, const OutBeat& want, const std::string& name) {
  if (got == want) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s\n  got  %s\n  want %s\n", name.c_str(), to_string(got).c_str(), to_string(want).c_str());
}

const uint32_t kDefaultAlpha[2] = {0x535A6066, 0x4040464D};

ContextFields make_context(uint8_t tag, int layers, int k, int mod) {
  ContextFields context = {};
  context.tag = tag;
  context.layers = layers;
  context.k = k;
  context.prune = 0;
  for (int layer = 0; layer < 4; ++layer) context.mod[layer] = mod;
  context.nvr = 1;
  context.clip = 127;
  context.shift = 0;
  for (int depth = 0; depth < 8; ++depth) context.alpha[depth] = 64;
  for (int row = 0; row < 8; ++row) context.r[row][row] = 8;
  return context;
}

OutBeat expected_beat(const int8_t bytes[32], uint32_t hard, uint8_t tag, uint64_t flags, bool last) {
  OutBeat beat = {};
  for (int index = 0; index < 32; ++index) {
    beat.data.w[index / 8] |= static_cast<uint64_t>(static_cast<uint8_t>(bytes[index])) << (8 * (index % 8));
  }
  beat.user = hard | static_cast<uint64_t>(tag) << 32 | flags;
  beat.last = last;
  return beat;
}

// label tables

void test_labels() {
  const char* table[5] = {
      nullptr,
      "1 0",
      "11 10 00 01",
      "111 110 100 101 001 000 010 011",
      "1111 1110 1100 1101 1001 1000 1010 1011 0011 0010 0000 0001 0101 0100 0110 0111",
  };
  for (int m = 1; m <= 4; ++m) {
    std::string text;
    for (int index = 0; index < (1 << m); ++index) {
      uint32_t value = label(m, 2 * index - (1 << m) + 1);
      if (index) text += ' ';
      for (int bit = m - 1; bit >= 0; --bit) text += ((value >> bit) & 1) ? '1' : '0';
    }
    check(text == table[m], "label table m=" + std::to_string(m) + " gives " + text);
  }

  // amplitude from the mapper's bit formula, first bit is the sign
  for (int m = 1; m <= 4; ++m) {
    for (uint32_t value = 0; value < (1u << m); ++value) {
      int magnitude = 1;
      for (int position = m - 1; position >= 1; --position) {
        int bit = (value >> (m - 1 - position)) & 1;
        magnitude = (1 << (m - position)) - (1 - 2 * bit) * magnitude;
      }
      int sign_bit = (value >> (m - 1)) & 1;
      int symbol = (1 - 2 * sign_bit) * magnitude;
      check_equal(label(m, symbol), value, "mapper formula m=" + std::to_string(m) + " label " +
                                               std::to_string(value));
    }
  }
}

// build constants and packet layout

void test_packets() {
  check_equal(Build::large().build_register(), 0x40841084u, "BUILD large");
  check_equal(Build::small().build_register(), 0x40820842u, "BUILD small");
  check_equal(Build::large().context_beats(), 11, "large context beats");
  check_equal(Build::small().context_beats(), 5, "small context beats");

  ContextFields context = make_context(0xA5, 3, 9, 1);
  context.prune = 2;
  context.mod[0] = 1;
  context.mod[1] = 2;
  context.mod[2] = 3;
  context.mod[3] = 4;
  context.nvr = 0x1234;
  context.clip = 100;
  context.shift = 7;
  for (int depth = 0; depth < 8; ++depth) context.alpha[depth] = static_cast<uint8_t>(0x10 + depth);
  for (int row = 0; row < 8; ++row) {
    for (int column = row; column < 8; ++column) {
      context.r[row][column] = static_cast<int16_t>(0x100 * row + column - (column == 7 ? 0x4000 : 0));
    }
  }

  std::vector<uint64_t> beats = encode_context(Build::large(), context);
  check_equal(beats.size(), size_t{11}, "large packet length");
  check_equal(beats[0], 0x076412348D1493A5ull, "header beat 0 layout");
  check_equal(beats[1], 0x1716151413121110ull, "header beat 1 layout");
  check_equal(beats[2], 0x0003000200010000ull, "R beat 2 holds row 0 columns 0 to 3");
  check_equal(beats[3], static_cast<uint64_t>(static_cast<uint16_t>(0x0007 - 0x4000)) << 48 | 0x0000000600050004ull,
              "R beat 3 holds row 0 columns 4 to 7");
  check_equal(beats[4] & 0xFFFF, uint64_t{0x0101}, "R beat 4 starts with R11");
  check_equal(beats[10] >> 48, static_cast<uint64_t>(static_cast<uint16_t>(0x0707 - 0x4000)), "R77 is the last entry");

  ContextFields decoded = decode_context(Build::large(), beats);
  bool same = decoded.tag == context.tag && decoded.layers == context.layers && decoded.k == context.k &&
              decoded.prune == context.prune && decoded.nvr == context.nvr && decoded.clip == context.clip &&
              decoded.shift == context.shift && std::memcmp(decoded.alpha, context.alpha, 8) == 0 &&
              std::memcmp(decoded.mod, context.mod, sizeof context.mod) == 0;
  for (int row = 0; row < 8; ++row) {
    for (int column = row; column < 8; ++column) same = same && decoded.r[row][column] == context.r[row][column];
  }
  check(same, "large packet round trip");

  std::vector<uint64_t> small = encode_context(Build::small(), context);
  check_equal(small.size(), size_t{5}, "small packet length");
  check_equal(small[2], 0x0003000200010000ull, "small R beat 2");
  check_equal(small[3], 0x0202010301020101ull, "small R beat 3 holds R11 R12 R13 R22");
  check_equal(small[4], 0x0000000003030203ull, "small R beat 4 holds R23 R33 and two ignored entries");

  int16_t z[8] = {1, -1, 0x1234, -32768, 5, 6, 7, 8};
  uint64_t tdata[2];
  encode_vector(z, tdata);
  check_equal(tdata[0], 0x80001234FFFF0001ull, "vector TDATA low");
  check_equal(tdata[1], 0x0008000700060005ull, "vector TDATA high");
}

// threshold arithmetic

void test_thresholds() {
  check_equal(threshold_fraction(1, 4), 32, "frac(1,4)");
  check_equal(threshold_fraction(3, 4), 96, "frac(3,4)");
  check_equal(threshold_fraction(8, 4), 256, "frac(8,4)");
  check_equal(threshold_fraction(1, 3), 43, "frac(1,3)");
  check_equal(threshold_fraction(2, 3), 85, "frac(2,3)");
  check_equal(threshold_fraction(4, 3), 171, "frac(4,3)");
  check_equal(threshold_fraction(5, 3), 213, "frac(5,3)");
  check_equal(threshold_fraction(1, 1), 128, "frac(1,1)");
  check_equal(threshold_coefficient(102, 1, 4), 13, "coef alpha 1.6 depth 1 of 8");
  check_equal(threshold_coefficient(96, 3, 3), 48, "coef alpha 1.5 depth 3 of 6");
  check_equal(threshold_coefficient(90, 1, 3), 15, "coef alpha 1.4 depth 1 of 6");
  bool exact = true;
  for (int layers = 1; layers <= 4; ++layers) {
    for (int alpha = 0; alpha < 256; ++alpha) exact = exact && threshold_coefficient(alpha, 2 * layers, layers) == alpha;
  }
  check(exact, "coef at the last depth equals alpha");

  ContextFields context = make_context(1, 2, 4, 1);
  context.prune = 1;
  uint32_t partial[9] = {0, 5000, 20000, 50000, 60000};
  uint32_t threshold[9];
  thresholds(context, kDefaultAlpha, partial, threshold, Floor::kPartial);
  // coefficients 1.6: (102*64+128)/256 = 26, 1.5: (96*128+128)/256 = 48, 1.4: (90*192+128)/256 = 68, 1.3: 83
  check_equal(threshold[1], 24375u, "thr_1 = 26 * 60000 / 64");
  check_equal(threshold[2], 45000u, "thr_2 = 48 * 60000 / 64");
  check_equal(threshold[3], 63750u, "thr_3 = 68 * 60000 / 64");
  check_equal(threshold[4], 77812u, "thr_4 = floor(83 * 60000 / 64)");
  thresholds(context, kDefaultAlpha, partial, threshold);
  check_equal(threshold[1], 32500u, "thr_1 at the block's floor 5000 + 55000 / 2");
  check_equal(threshold[2], 45000u, "thr_2 above the block's floor of 40000");

  uint32_t floor_partial[9] = {0, 30000, 46000, 59000, 60000};
  thresholds(context, kDefaultAlpha, floor_partial, threshold, Floor::kPartial);
  check_equal(threshold[1], 30000u, "thr_1 floored at D_1");
  check_equal(threshold[2], 46000u, "thr_2 floored at D_2");

  // the block's floor, D_i + (C - D_i) / 2 rounded down
  uint32_t odd_partial[9] = {0, 30001, 46000, 59000, 60000};
  thresholds(context, kDefaultAlpha, odd_partial, threshold);
  check_equal(threshold[1], 45000u, "thr_1 = 30001 + 29999 / 2");
  check_equal(threshold[2], 53000u, "thr_2 = 46000 + 14000 / 2");
  check_equal(threshold[3], 63750u, "thr_3 above the floor of 59500");
  check_equal(threshold[4], 77812u, "thr_4 above the floor of 60000");
  thresholds(context, kDefaultAlpha, floor_partial, threshold, Floor::kNone);
  check_equal(threshold[1], 24375u, "thr_1 without the floor");
  check_equal(threshold[2], 45000u, "thr_2 without the floor");

  // floor candidates at depth 1 with D_1 = 30000, C = 60000 and coef_1 = 26
  check_equal(threshold_floor(Floor::kEighth, 26, 30000, 60000), 33750u, "floor D + (C - D) / 8");
  check_equal(threshold_floor(Floor::kQuarter, 26, 30000, 60000), 37500u, "floor D + (C - D) / 4");
  check_equal(threshold_floor(Floor::kHalf, 26, 30000, 60000), 45000u, "floor D + (C - D) / 2");
  check_equal(threshold_floor(Floor::kCoefficient, 26, 30000, 60000), 42187u, "floor D + floor(26 (C - D) / 64)");
  check_equal(threshold_floor(Floor::kNone, 26, 30000, 60000), 0u, "no floor");
  check_equal(threshold_floor(Floor::kQuarter, 26, 30001, 30004), 30001u, "floor share rounds down");
  thresholds(context, kDefaultAlpha, floor_partial, threshold, Floor::kQuarter);
  check_equal(threshold[1], 37500u, "thr_1 with the quarter floor");
  check_equal(threshold[4], 77812u, "thr_4 above every floor");

  uint32_t saturated[9] = {0, 100, kMetricMax, kMetricMax, kMetricMax};
  thresholds(context, kDefaultAlpha, saturated, threshold);
  check_equal(threshold[4], kMetricMax, "threshold limited to METRIC_MAX");

  context.prune = 0;
  thresholds(context, kDefaultAlpha, partial, threshold);
  check_equal(threshold[1], kMetricMax, "no threshold with pruning off");
}

// one layer of QPSK worked by hand

ContextFields hand_context(int k, uint8_t clip) {
  ContextFields context = make_context(0x3C, 1, k, 1);
  context.r[0][0] = 800;
  context.r[0][1] = 240;
  context.r[1][1] = 640;
  context.nvr = 3;
  context.shift = 10;
  context.clip = clip;
  return context;
}

void test_hand_qpsk() {
  const int16_t z[8] = {-500, 600, 0, 0, 0, 0, 0, 0};
  for (const Build& build : {Build::large(), Build::small()}) {
    std::string suffix = build.layers == 4 ? " (large)" : " (small)";

    // row 1: b = 600, +1 gives e = -40 (25), -1 gives e = 1240 (24025)
    // row 0 under +1: b = -740, -1 gives e = 60 (56), +1 gives e = -1540 (37056)
    // row 0 under -1: b = -260, -1 gives e = 540 (4556), +1 gives e = -1060 (17556)
    // list (s0, s1) [(-1,+1) 81, (-1,-1) 28581], so bit 0 has no counter-hypothesis
    Stats stats;
    OutBeat got = detect(build, hand_context(2, 100), z, 0x3C, true, kDefaultAlpha, &stats);
    int8_t bytes[32] = {-100, 83};
    check_beat(got, expected_beat(bytes, 0x1, 0x3C, 0, true), "qpsk hand case K=2" + suffix);
    check_equal(stats.babai_metric, 81u, "qpsk hand case C" + suffix);
    check_equal(stats.partial[1], 25u, "qpsk hand case D_1" + suffix);
    check_equal(stats.list_size[0], 2, "qpsk hand case list at depth 1" + suffix);
    check_equal(stats.list_size[1], 2, "qpsk hand case list at depth 2" + suffix);
    check_equal(stats.children, 6L, "qpsk hand case children formed" + suffix);

    int8_t single[32] = {-100, 100};
    got = detect(build, hand_context(1, 100), z, 0x3C, false, kDefaultAlpha);
    check_beat(got, expected_beat(single, 0x1, 0x3C, 0, false), "qpsk hand case K=1" + suffix);

    // all four paths: bit 0 counter 37081, (37000*3 + 512) >> 10 = 108
    int8_t full[32] = {-108, 83};
    got = detect(build, hand_context(4, 127), z, 0x3C, false, kDefaultAlpha);
    check_beat(got, expected_beat(full, 0x1, 0x3C, 0, false), "qpsk hand case K=4" + suffix);

    ContextFields unscaled = hand_context(4, 127);
    unscaled.shift = 0;
    unscaled.nvr = 1;
    int8_t limited[32] = {-127, 127};
    got = detect(build, unscaled, z, 0x3C, false, kDefaultAlpha);
    check_beat(got, expected_beat(limited, 0x1, 0x3C, 0, false), "qpsk hand case limited by clip" + suffix);
  }
}

// saturated children on a QPSK level

void test_saturation() {
  ContextFields context = make_context(0x11, 1, 1, 1);
  context.r[1][1] = 80;
  context.r[0][1] = 8000;
  context.r[0][0] = 8;
  context.clip = 50;
  const int16_t z[8] = {32000, -80};

  // row 1 takes -1 at e = 0, then b_0 = 40000 and r_0 = 16, both children saturate and -1 stays
  Stats stats;
  OutBeat got = detect(Build::large(), context, z, 0x11, false, kDefaultAlpha, &stats);
  int8_t bytes[32] = {-1, -50};
  check_beat(got, expected_beat(bytes, 0x3, 0x11, tuser::kSaturated, false), "saturated QPSK level");
  check_equal(stats.babai_metric, kMetricMax, "saturated Babai metric");
  check_equal(stats.hard_metric, kMetricMax, "saturated hard metric");

  // r_1 = 16: -1 gives e = 32783 and saturates, +1 gives e = 32751 (16759812) and does not
  ContextFields edge = make_context(0x12, 1, 4, 1);
  edge.r[1][1] = 8;
  edge.r[0][0] = 8;
  edge.clip = 127;
  const int16_t high[8] = {8, 32767};
  got = detect(Build::small(), edge, high, 0x12, false, kDefaultAlpha, &stats);
  check_equal(stats.babai_metric, 16759813u, "large unsaturated square");
  check((got.user & tuser::kSaturated) != 0, "saturated counter-hypothesis sets the flag");
  check_equal(static_cast<int>(got.data.byte(1)), 127, "saturated counter-hypothesis clipped");
  check_equal(static_cast<int>(got.data.byte(0)), 8, "counter-hypothesis 8 above a large metric");

  // A sum of exactly METRIC_MAX is saturated and one below is not. Row 1 gives 11262 under +1 and
  // 95093 under -1, row 0 then gives 16765953 and 16682121 at s0 = +1.
  ContextFields limit = make_context(0x13, 1, 4, 1);
  limit.r[1][1] = 809;
  limit.r[0][1] = -41;
  limit.r[0][0] = 16;
  const int16_t limit_z[8] = {32732, 1658};
  got = detect(Build::large(), limit, limit_z, 0x13, false, kDefaultAlpha, &stats);
  int8_t limit_bytes[32] = {1, -1};
  check_beat(got, expected_beat(limit_bytes, 0x2, 0x13, tuser::kSaturated, false), "sums at the 24-bit limit");
  check_equal(stats.partial[1], 11262u, "limit case D_1");
  check_equal(stats.babai_metric, kMetricMax, "sum of exactly METRIC_MAX");
  check_equal(stats.hard_metric, kMetricMax - 1, "sum one below METRIC_MAX");
  check_equal(stats.final_count, 4, "limit case list length");
  const int order[4][2] = {{1, -1}, {-1, 1}, {1, 1}, {-1, -1}};
  bool ordered = true;
  for (int rank = 0; rank < 4; ++rank) {
    ordered = ordered && stats.final_symbol[rank][0] == order[rank][0] && stats.final_symbol[rank][1] == order[rank][1];
  }
  check(ordered, "saturated paths follow by parent rank and symbol");

  check_equal(child_metric(0, 32784, 16, 1), kMetricMax, "e = 32768 alone saturates");
  check_equal(child_metric(0, 32783, 16, 1), 16776192u, "e = 32767 alone does not");
  check_equal(child_metric(kMetricMax - 1, 16, 16, 1), kMetricMax - 1, "zero increment below the limit");
  check_equal(child_metric(kMetricMax - 1, 0, 16, 1), kMetricMax, "increment of 4 reaches the limit");
  check_equal(child_metric(kMetricMax, 0, 16, 1), kMetricMax, "a saturated parent stays saturated");
}

// Babai path and search under the exact residual rule

// first final-list entry with these symbols on rows 0 and 1, or METRIC_MAX + 1
uint64_t final_metric_of(const Stats& stats, int symbol0, int symbol1) {
  for (int rank = 0; rank < stats.final_count; ++rank) {
    if (stats.final_symbol[rank][0] == symbol0 && stats.final_symbol[rank][1] == symbol1) return stats.final_metric[rank];
  }
  return uint64_t{kMetricMax} + 1;
}

void test_raised_diagonal() {
  // Every active diagonal below 16 acts as 16. At b = 0 (16-QAM row 1) the children are -1 and +1
  // at 4 and -3 and +3 at 36, so K = 2 keeps -1 and +1. At b = 1 they are +1 at 3 and -1 at 4.
  // Row 0 at b = 3 gives +1 2, -1 5, +3 31, -3 40.
  for (int diagonal : {0, 1, 4, 15, 16}) {
    std::string name = " R_jj=" + std::to_string(diagonal);
    ContextFields qam = make_context(0x31, 1, 2, 2);
    qam.r[0][0] = static_cast<int16_t>(diagonal);
    qam.r[1][1] = static_cast<int16_t>(diagonal);

    Stats stats;
    const int16_t midpoint[8] = {3, 0};
    OutBeat got = detect(Build::large(), qam, midpoint, 0x31, false, kDefaultAlpha, &stats);
    int8_t midpoint_bytes[32] = {127, -1, 127, 127};
    check_beat(got, expected_beat(midpoint_bytes, 0x2, 0x31, 0, false), "16-QAM on a midpoint" + name);
    check_equal(stats.babai_symbol[1], -1, "Babai takes the lower symbol on a midpoint" + name);
    check_equal(stats.partial[1], 4u, "D_1 on a midpoint" + name);
    check_equal(stats.list_size[0], 2, "list at depth 1" + name);
    check_equal(final_metric_of(stats, 1, -1), 6u, "path (+1, -1)" + name);
    check_equal(final_metric_of(stats, 1, 1), 6u, "path (+1, +1)" + name);

    const int16_t near[8] = {3, 1};
    got = detect(Build::large(), qam, near, 0x31, false, kDefaultAlpha, &stats);
    int8_t near_bytes[32] = {127, 1, 127, 127};
    check_beat(got, expected_beat(near_bytes, 0x0, 0x31, 0, false), "16-QAM near a midpoint" + name);
    check_equal(stats.babai_metric, 5u, "C near a midpoint" + name);
    check_equal(final_metric_of(stats, 1, -1), 6u, "path (+1, -1) near a midpoint" + name);

    // QPSK at b = 1: +1 (e = -15, 3) before -1 (e = 17, 4)
    ContextFields qpsk = make_context(0x32, 1, 2, 1);
    qpsk.r[0][0] = static_cast<int16_t>(diagonal);
    qpsk.r[1][1] = static_cast<int16_t>(diagonal);
    const int16_t ones[8] = {1, 1};
    got = detect(Build::large(), qpsk, ones, 0x32, false, kDefaultAlpha, &stats);
    int8_t qpsk_bytes[32] = {1, 127};
    check_beat(got, expected_beat(qpsk_bytes, 0x0, 0x32, 0, false), "QPSK near zero" + name);
    check_equal(final_metric_of(stats, -1, 1), 7u, "QPSK path (-1, +1)" + name);
  }
}

void test_wide_residuals() {
  // 16-QAM row 0 with row 1 at R = 16, b = 16, so row 1 adds 0 (+1), 16 (-1, +3) or 64 (-3)
  struct Case {
    int16_t diagonal;
    int16_t z;
    uint32_t minus3;
    uint32_t plus1;
  };
  const Case cases[] = {
      {12000, -12000, 9000000, 9000000},   {12000, -11999, 9000750, 8999250},
      {16000, -16000, 16000000, 16000000}, {16000, -15999, 16001000, 15999000},
      {16383, -16383, 16775168, 16775168}, {16383, -16382, 16776192, 16774144},
      {16383, -16384, 16774144, 16776192},
  };
  for (const Case& wide : cases) {
    std::string name = " R_jj=" + std::to_string(wide.diagonal) + " b=" + std::to_string(wide.z);
    ContextFields context = make_context(0x41, 1, 16, 2);
    context.r[0][0] = wide.diagonal;
    context.r[1][1] = 16;
    const int16_t z[8] = {wide.z, 16};
    Stats stats;
    detect(Build::large(), context, z, 0x41, false, kDefaultAlpha, &stats);
    check_equal(stats.final_count, 16, "all 16 paths kept" + name);
    check_equal(final_metric_of(stats, -1, 1), 0u, "point -1" + name);
    check_equal(final_metric_of(stats, -3, 1), wide.minus3, "child -3" + name);
    check_equal(final_metric_of(stats, 1, 1), wide.plus1, "child +1" + name);
    check_equal(final_metric_of(stats, -3, -3), std::min<uint32_t>(kMetricMax, wide.minus3 + 64), "child -3 under -3" + name);
    check_equal(final_metric_of(stats, 3, 1), kMetricMax, "child +3 saturates" + name);
    check_equal(child_metric(0, wide.z, wide.diagonal, -3), wide.minus3, "child_metric -3" + name);
  }

  // On the point: +1 and -3 both at 9000000, so bits 0 and 2 have 9000000 / 2^17, about 69
  ContextFields context = make_context(0x42, 1, 16, 2);
  context.r[0][0] = 12000;
  context.r[1][1] = 16;
  context.shift = 17;
  const int16_t z[8] = {-12000, 16};
  int8_t bytes[32] = {-69, 1, 69, 1};
  check_beat(detect(Build::large(), context, z, 0x42, false, kDefaultAlpha), expected_beat(bytes, 0x1, 0x42, 0, false),
             "16-QAM R_jj=12000 on point -1");

  // K = 2 on the point keeps -1, then -3 before +1 on the tie at 9000000
  ContextFields single = make_context(0x43, 1, 2, 2);
  single.r[0][0] = 12000;
  single.r[1][1] = 16;
  const int16_t point[8] = {-12000, 16};
  Stats stats;
  detect(Build::large(), single, point, 0x43, false, kDefaultAlpha, &stats);
  check(stats.final_symbol[0][0] == -1 && stats.final_symbol[0][1] == 1, "K=2 first path (-1, +1)");
  check(stats.final_symbol[1][0] == -1 && stats.final_symbol[1][1] == -1, "K=2 second path (-1, -1)");
}

void test_sum_of_floors() {
  // 64-QAM R = 100, b = -97: lower side e = 3, 203, 403, 603 gives 0, 643, 2537, 5681, upper side
  // e = -197, -397, -597, -797 gives 606, 2462, 5568, 9925
  const int symbols[8] = {-1, -3, -5, -7, 1, 3, 5, 7};
  const uint32_t metrics[8] = {0, 643, 2537, 5681, 606, 2462, 5568, 9925};
  for (int index = 0; index < 8; ++index) {
    check_equal(child_metric(0, -97, 100, symbols[index]), metrics[index], "64-QAM R=100 b=-97 child " + std::to_string(symbols[index]));
    check_equal(child_metric(1000, -97, 100, symbols[index]), metrics[index] + 1000, "the same under a parent at 1000");
  }

  ContextFields context = make_context(0x51, 1, 16, 3);
  context.r[0][0] = 100;
  context.r[1][1] = 16;
  const int16_t z[8] = {-97, 16};
  Stats stats;
  detect(Build::large(), context, z, 0x51, false, kDefaultAlpha, &stats);
  // row 1 at b = 16 adds 0 (+1), 16 (-1, +3), 64 (-3, +5), 144 (-5, +7), 256 (-7)
  const uint32_t list[16] = {0, 16, 16, 64, 64, 144, 144, 256, 606, 622, 622, 643, 659, 659, 670, 670};
  bool same = stats.final_count == 16;
  for (int rank = 0; rank < 16 && same; ++rank) same = stats.final_metric[rank] == list[rank];
  check(same, "64-QAM R=100 b=-97 final list");
  check_equal(final_metric_of(stats, -3, 1), 643u, "second lower child in the list");

  // with b = -97 on both rows and K = 16, the third lower child of the best parent is 2537
  context.r[1][1] = 100;
  const int16_t both[8] = {-97, -97};
  detect(Build::large(), context, both, 0x51, false, kDefaultAlpha, &stats);
  check_equal(final_metric_of(stats, -5, -1), 2537u, "third lower child under the best parent");
  check_equal(final_metric_of(stats, -3, -3), 1286u, "second lower child under the second lower parent");
}

void test_babai_saturated() {
  // Row 3 is on the midpoint at 0 and takes -1. Row 2 then has b = 65534 and saturates at +3.
  // Rows 1 and 0 are on midpoints (32 and -32) and still take the lower symbol.
  ContextFields context = make_context(0x61, 2, 16, 2);
  for (int row = 0; row < 4; ++row) context.r[row][row] = 16;
  context.r[2][3] = 32767;
  const int16_t z[8] = {-32, 32, 32767, 0};
  Stats stats;
  detect(Build::large(), context, z, 0x61, false, kDefaultAlpha, &stats);
  const int want[4] = {-3, 1, 3, -1};
  bool same = true;
  for (int row = 0; row < 4; ++row) same = same && stats.babai_symbol[row] == want[row];
  check(same, "Babai midpoints go to the lower symbol on a saturated path");
  check_equal(stats.partial[1], 4u, "D_1 before saturation");
  check_equal(stats.partial[2], kMetricMax, "D_2 saturated");
  check_equal(stats.babai_metric, kMetricMax, "C saturated");
}

// exact ties

void test_ties() {
  ContextFields context = make_context(0x21, 1, 2, 1);
  context.r[1][1] = 80;
  context.r[0][0] = 80;
  context.clip = 60;
  const int16_t zero[8] = {};

  // every path has metric 200, order by parent rank then symbol
  OutBeat got = detect(Build::large(), context, zero, 0x21, false, kDefaultAlpha);
  int8_t bytes[32] = {-1, -60};
  check_beat(got, expected_beat(bytes, 0x3, 0x21, 0, false), "midpoint ties go to the lower symbol");

  // rank 0 child +1 and rank 1 child -1 tie at 200, rank 0 wins
  context.r[0][1] = 160;
  got = detect(Build::large(), context, zero, 0x21, false, kDefaultAlpha);
  int8_t rank_bytes[32] = {1, -1};
  check_beat(got, expected_beat(rank_bytes, 0x2, 0x21, 0, false), "ties go to the lower parent rank");

  // 16-QAM: bg exactly between +1 and +3 takes +1
  ContextFields qam = make_context(0x22, 1, 1, 2);
  qam.r[1][1] = 80;
  qam.r[0][0] = 80;
  qam.clip = 90;
  const int16_t between[8] = {-160, 160};
  Stats stats;
  got = detect(Build::large(), qam, between, 0x22, false, kDefaultAlpha, &stats);
  // row 1 takes +1 (label 00) and row 0 takes -3 (label 11), bits interleave as I0 Q0 I1 Q1
  int8_t qam_bytes[32] = {-90, 90, -90, 90};
  check_beat(got, expected_beat(qam_bytes, 0x5, 0x22, 0, false), "16-QAM midpoint goes to the lower symbol");
  check_equal(stats.babai_metric, 200u, "16-QAM midpoint metric");
}

// deeper level emptied by its threshold

ContextFields fallback_context(int prune) {
  ContextFields context = make_context(0x5A, 2, 2, 1);
  for (int row = 0; row < 4; ++row) context.r[row][row] = 80;
  context.r[1][3] = 760;
  context.r[2][3] = -360;
  context.prune = prune;
  context.clip = 90;
  return context;
}

void test_fallback() {
  const int16_t z[8] = {80, 840, 440, 8};
  Stats stats;
  OutBeat got = detect(Build::large(), fallback_context(2), z, 0x5A, true, kDefaultAlpha, &stats);
  int8_t bytes[32] = {};
  bytes[0] = bytes[1] = bytes[8] = bytes[9] = 90;
  check_beat(got, expected_beat(bytes, 0, 0x5A, tuser::kFallback, true), "threshold empties depth 3");
  check_equal(stats.babai_metric, 8181u, "fallback case C");
  check_equal(stats.list_size[0], 2, "fallback case list at depth 1");
  check_equal(stats.list_size[1], 2, "fallback case list at depth 2");
  check_equal(stats.list_size[2], 0, "fallback case list at depth 3");
  check_equal(stats.pruned, 5L, "fallback case pruned children");

  got = detect(Build::large(), fallback_context(0), z, 0x5A, true, kDefaultAlpha, &stats);
  check((got.user & tuser::kFallback) == 0, "no fallback with pruning off");
  check_equal(stats.list_size[3], 2, "pruning off keeps K at depth 4");
  check_equal(stats.hard_metric, 8181u, "Babai path wins when C is smaller");

  // the same thresholds come from the ALPHA registers with prune 1
  const uint32_t unit_alpha[2] = {0x40404040, 0x40404040};
  got = detect(Build::large(), fallback_context(1), z, 0x5A, true, unit_alpha, &stats);
  check((got.user & tuser::kFallback) != 0, "prune 1 takes the register alphas");
}

// exhaustive search by the metric rule

struct Exhaustive {
  uint32_t metric[256][8];
  int count;
};

void check_against_exhaustive(const Build& build, const ContextFields& context, const int16_t z[8],
                              const std::string& name, int* compared) {
  const int rows = 2 * context.layers;
  std::vector<std::vector<int>> paths;
  std::vector<uint32_t> metrics;
  int combinations = 1;
  for (int row = 0; row < rows; ++row) combinations <<= context.mod[row / 2];
  for (int code = 0; code < combinations; ++code) {
    std::vector<int> symbol(8, 0);
    int rest = code;
    for (int row = 0; row < rows; ++row) {
      int m = context.mod[row / 2];
      symbol[row] = 2 * (rest % (1 << m)) - (1 << m) + 1;
      rest >>= m;
    }
    long long total = 0;
    for (int row = 0; row < rows; ++row) {
      long long b = z[row];
      for (int column = row + 1; column < rows; ++column) b -= static_cast<long long>(context.r[row][column]) * symbol[column];
      long long diagonal = std::max<long long>(16, context.r[row][row]);
      long long error = b - diagonal * symbol[row];
      total += error * error / 64;
    }
    paths.push_back(symbol);
    metrics.push_back(static_cast<uint32_t>(std::min<long long>(total, kMetricMax)));
  }

  int best = 0;
  for (int index = 1; index < combinations; ++index) {
    if (metrics[index] < metrics[best]) best = index;
  }
  int ties = 0;
  for (int index = 0; index < combinations; ++index) ties += metrics[index] == metrics[best];
  if (ties > 1) return;

  int8_t bytes[32] = {};
  uint32_t hard = 0;
  bool saturated = metrics[best] == kMetricMax;
  for (int layer = 0; layer < context.layers; ++layer) {
    int m = context.mod[layer];
    for (int bit = 0; bit < 2 * m; ++bit) {
      auto bit_value = [&](const std::vector<int>& symbol) {
        return static_cast<int>((label(m, symbol[2 * layer + (bit & 1)]) >> (m - 1 - bit / 2)) & 1);
      };
      int hard_bit = bit_value(paths[best]);
      uint32_t other = kMetricMax;
      bool found = false;
      for (int index = 0; index < combinations; ++index) {
        if (bit_value(paths[index]) != hard_bit && (!found || metrics[index] < other)) {
          other = metrics[index];
          found = true;
        }
      }
      int magnitude = context.clip;
      if (found) {
        saturated = saturated || other == kMetricMax;
        double value = std::floor((static_cast<double>(other - metrics[best]) * context.nvr +
                                   (context.shift ? std::ldexp(1.0, context.shift - 1) : 0.0)) /
                                  std::ldexp(1.0, context.shift));
        magnitude = static_cast<int>(std::min<double>(context.clip, std::max(1.0, value)));
      }
      bytes[8 * layer + bit] = static_cast<int8_t>(hard_bit ? -magnitude : magnitude);
      hard |= static_cast<uint32_t>(hard_bit) << (8 * layer + bit);
    }
  }

  OutBeat want = expected_beat(bytes, hard, context.tag, saturated ? tuser::kSaturated : 0, false);
  OutBeat got = detect(build, context, z, context.tag, false, kDefaultAlpha);
  check_beat(got, want, name);
  ++*compared;
}

void test_exhaustive() {
  std::mt19937 random(12345);
  auto uniform = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(random); };

  struct Shape {
    Build build;
    int layers;
    int k;
    int mod0;
    int mod1;
  };
  const Shape shapes[] = {
      {Build::large(), 1, 16, 2, 2}, {Build::large(), 2, 16, 1, 1}, {Build::large(), 1, 4, 1, 1},
      {Build::small(), 1, 4, 1, 1},  {Build::small(), 1, 8, 1, 1},
  };

  int compared = 0;
  int trial = 0;
  for (const Shape& shape : shapes) {
    for (int count = 0; count < 400; ++count, ++trial) {
      ContextFields context = make_context(static_cast<uint8_t>(trial), shape.layers, shape.k, shape.mod0);
      context.mod[1] = shape.mod1;
      context.nvr = static_cast<uint16_t>(uniform(1, 65535));
      context.shift = uniform(0, 40);
      context.clip = static_cast<uint8_t>(uniform(1, 127));
      int rows = 2 * shape.layers;
      int span = count % 4 == 0 ? 60 : 4000;
      for (int row = 0; row < rows; ++row) {
        context.r[row][row] = static_cast<int16_t>(uniform(0, span));
        for (int column = row + 1; column < rows; ++column) context.r[row][column] = static_cast<int16_t>(uniform(-span, span));
      }
      int16_t z[8] = {};
      for (int row = 0; row < rows; ++row) z[row] = static_cast<int16_t>(uniform(count % 8 == 1 ? -32768 : -6000, count % 8 == 1 ? 32767 : 6000));
      check_against_exhaustive(shape.build, context, z, "exhaustive trial " + std::to_string(trial), &compared);
    }
  }
  std::printf("exhaustive search: %d vectors compared\n", compared);
  check(compared > 1500, "exhaustive comparisons made: " + std::to_string(compared));
}

// double precision against the exact residual metrics

void test_double() {
  std::mt19937 random(777);
  std::normal_distribution<double> noise(0.0, 1.0);
  auto uniform = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(random); };

  struct Shape {
    Build build;
    int layers;
    int k;
    int mod;
  };
  const Shape shapes[] = {{Build::large(), 2, 16, 2}, {Build::large(), 2, 16, 3}, {Build::small(), 2, 8, 2},
                          {Build::small(), 2, 8, 4}, {Build::large(), 1, 16, 3}};

  for (const Shape& shape : shapes) {
    double error = 0;
    double power = 0;
    int hard_agree = 0;
    int vectors = 0;
    int entries = 0;
    for (int count = 0; count < 500; ++count) {
      ContextFields context = make_context(9, shape.layers, shape.k, shape.mod);
      int rows = 2 * shape.layers;
      int largest = (1 << shape.mod) - 1;
      int diagonal = 24000 / largest;
      double nearest = std::pow(2 * 0.75 * diagonal / 8, 2);
      context.nvr = static_cast<uint16_t>(std::min(65535.0, std::round(40 * std::ldexp(1.0, 20) / nearest)));
      context.shift = 20;
      context.clip = 127;
      for (int row = 0; row < rows; ++row) {
        context.r[row][row] = static_cast<int16_t>(uniform(diagonal / 2, diagonal));
        for (int column = row + 1; column < rows; ++column) context.r[row][column] = static_cast<int16_t>(uniform(-diagonal / 4, diagonal / 4));
      }
      int symbol[8] = {};
      for (int row = 0; row < rows; ++row) symbol[row] = 2 * uniform(0, largest) - largest;
      int16_t z[8] = {};
      double z_real[8] = {};
      for (int row = 0; row < rows; ++row) {
        double value = noise(random) * diagonal * 0.15;
        for (int column = row; column < rows; ++column) value += context.r[row][column] * symbol[column];
        value = std::max(-32768.0, std::min(32767.0, std::round(value)));
        z[row] = static_cast<int16_t>(value);
        z_real[row] = value;
      }

      OutBeat exact = detect(shape.build, context, z, 9, false, kDefaultAlpha);
      SoftResult soft = detect_double(shape.build, context, z_real);
      ++vectors;
      hard_agree += static_cast<uint32_t>(exact.user) == soft.hard;
      if (exact.user & tuser::kSaturated) continue;
      for (int layer = 0; layer < shape.layers; ++layer) {
        for (int bit = 0; bit < 2 * shape.mod; ++bit) {
          int index = 8 * layer + bit;
          int value = exact.data.byte(index);
          if ((soft.no_counter >> index) & 1) continue;
          if (std::abs(value) >= context.clip || std::fabs(soft.llr[index]) >= context.clip) continue;
          error += (value - soft.llr[index]) * (value - soft.llr[index]);
          power += soft.llr[index] * soft.llr[index];
          ++entries;
        }
      }
    }
    double nmse = 10 * std::log10(error / power);
    std::string name = std::to_string(shape.layers) + " layers, m=" + std::to_string(shape.mod) + ", K=" + std::to_string(shape.k);
    char text[64];
    std::snprintf(text, sizeof text, "%.1f dB over %d LLRs", nmse, entries);
    std::printf("double against exact, %s: NMSE %s, hard decisions %d of %d\n", name.c_str(), text, hard_agree, vectors);
    check(entries > 1000 && nmse < -35, "double against exact NMSE " + name + ": " + text);
    check(hard_agree >= vectors * 98 / 100, "double against exact hard decisions " + name + ": " +
                                                std::to_string(hard_agree) + " of " + std::to_string(vectors));
  }

  // pruning as configured gives the same fallback on the hand case
  double z[8] = {80, 840, 440, 8};
  SoftResult soft = detect_double(Build::large(), fallback_context(2), z, true, kDefaultAlpha);
  check(soft.fallback, "double precision fallback with pruning");
  check_equal(soft.no_counter, 0x303u, "double precision fallback has no counter-hypotheses");
  soft = detect_double(Build::large(), fallback_context(2), z, false, kDefaultAlpha);
  check(!soft.fallback, "double precision without pruning");
}

// whole-block model

void send_context(Model& model, const Build& build, const ContextFields& context) {
  std::vector<uint64_t> beats = encode_context(build, context);
  for (size_t beat = 0; beat < beats.size(); ++beat) model.context_beat(beats[beat], beat + 1 == beats.size());
}

const int16_t kVector[8] = {-500, 600, 0, 0, 0, 0, 0, 0};

void test_registers() {
  for (const Build& build : {Build::large(), Build::small()}) {
    Model model(build);
    bool error = true;
    check_equal(model.apb_read(0x000, &error), 0x4E4B0102u, "ID");
    check(!error, "ID read has no error");
    check_equal(model.apb_read(0x004, &error), build.build_register(), "BUILD");
    check_equal(model.apb_read(0x008, &error), 0x1u, "CTRL reset");
    check_equal(model.apb_read(0x00C, &error), 0x00004008u, "STATUS reset");
    check_equal(model.apb_read(0x010, &error), 0x0u, "ERR reset");
    check_equal(model.apb_read(0x014, &error), 0x0u, "IRQ_MASK reset");
    check_equal(model.apb_read(0x020, &error), 0x535A6066u, "ALPHA_LO reset");
    check_equal(model.apb_read(0x024, &error), 0x4040464Du, "ALPHA_HI reset");
    check_equal(model.apb_read(0x003, &error), 0x4E4B0102u, "address bits 1:0 ignored");

    for (uint32_t address : {0x018u, 0x01Cu, 0x028u, 0x100u, 0xFFCu}) {
      uint32_t data = model.apb_read(address, &error);
      check(error && data == 0, "unmapped read " + std::to_string(address));
      model.apb_write(address, 0xFFFFFFFF, 0xF, &error);
      check(error, "unmapped write " + std::to_string(address));
    }
    for (uint32_t address : {0x000u, 0x004u, 0x00Cu}) {
      uint32_t before = model.apb_read(address, &error);
      model.apb_write(address, 0, 0xF, &error);
      check(error && model.apb_read(address, nullptr) == before, "read-only write " + std::to_string(address));
    }

    model.apb_write(0x020, 0xAABBCCDD, 0x5, &error);
    check(!error, "ALPHA_LO write has no error");
    check_equal(model.apb_read(0x020, nullptr), 0x53BB60DDu, "pstrb selects bytes");
    model.apb_write(0x024, 0x01020304, 0x0, &error);
    check_equal(model.apb_read(0x024, nullptr), 0x4040464Du, "no strobes changes nothing");
    model.apb_write(0x014, 0xFFFFFFFF, 0xF, &error);
    check_equal(model.apb_read(0x014, nullptr), 0xFu, "IRQ_MASK width");
    model.apb_write(0x008, 0xFFFFFFFE, 0xF, &error);
    check_equal(model.apb_read(0x008, nullptr), 0x0u, "CTRL enable cleared");
    model.apb_write(0x008, 0x1, 0xE, &error);
    check_equal(model.apb_read(0x008, nullptr), 0x0u, "CTRL byte 0 not strobed");
    model.apb_write(0x008, 0x1, 0x1, &error);
    check(model.enabled(), "CTRL enable set");

    model.reset();
    check_equal(model.apb_read(0x020, nullptr), 0x535A6066u, "ALPHA_LO after reset");
    check_equal(model.apb_read(0x014, nullptr), 0x0u, "IRQ_MASK after reset");
  }
}

void test_binding() {
  const Build build = Build::large();
  ContextFields first = hand_context(2, 100);
  first.tag = 1;
  ContextFields second = hand_context(4, 127);
  second.tag = 2;
  OutBeat beat;

  {
    Model model(build);
    send_context(model, build, first);
    model.vector_beat(kVector, 1, false);
    model.vector_beat(kVector, 1, false);
    model.vector_beat(kVector, 1, true);
    check_equal(model.apb_read(0x00C, nullptr), 0x00013D08u, "STATUS with three beats waiting");
    for (int count = 0; count < 3; ++count) {
      check(model.pop(&beat), "normal vector " + std::to_string(count));
      check_beat(beat, detect(build, first, kVector, 1, count == 2, kDefaultAlpha), "normal beat " + std::to_string(count));
    }
    check(!model.pop(&beat), "nothing more");
    check_equal(model.apb_read(0x00C, nullptr), 0x00004008u, "STATUS idle again");
    check_equal(model.err_bits(), 0u, "no error in normal traffic");
    check(model.violations().empty(), "no violation in normal traffic");
  }

  {
    Model model(build);
    model.vector_beat(kVector, 2, true);
    check_equal(model.violations().size(), size_t{1}, "vector before any context is flagged");
  }

  {
    Model model(build);
    std::vector<uint64_t> beats = encode_context(build, second);
    model.context_beat(beats[0], false);
    model.vector_beat(kVector, 2, false);
    check(model.slot_state(0) == Model::SlotState::kLoading, "binding leaves a loading slot loading");
    check_equal(model.pending_vectors(), 1, "vector bound to a loading slot");
    check(!model.pop(&beat), "no beat before the packet ends");
    for (size_t index = 1; index < beats.size(); ++index) model.context_beat(beats[index], index + 1 == beats.size());
    check(model.slot_state(0) == Model::SlotState::kOpen, "slot opens at the end of its packet");
    check(model.pop(&beat) && beat == detect(build, second, kVector, 2, false, kDefaultAlpha), "vector bound while loading");
    check(model.violations().empty(), "binding to a loading slot is legal");
  }

  {
    Model model(build);
    send_context(model, build, first);
    send_context(model, build, second);
    model.vector_beat(kVector, 2, true);
    check(model.pop(&beat) && beat == detect(build, second, kVector, 2, true, kDefaultAlpha), "lost vectors bind to the younger match");
    check_equal(model.err_bits(), 0x4u, "stale bit");
    check_equal(model.free_slots(), 8, "stale and closed slots are free");
  }

  {
    Model model(build);
    send_context(model, build, first);
    model.vector_beat(kVector, 1, false);
    send_context(model, build, second);
    model.vector_beat(kVector, 2, false);
    model.vector_beat(kVector, 2, true);
    for (int count = 0; count < 3; ++count) check(model.pop(&beat) && !(beat.user & tuser::kError), "lost TLAST beat " + std::to_string(count));
    check_equal(model.err_bits(), 0x4u, "lost TLAST sets stale");
  }

  {
    Model model(build);
    send_context(model, build, first);
    std::vector<uint64_t> beats = encode_context(build, second);
    model.context_beat(beats[0], false);
    model.vector_beat(kVector, 2, true);
    check(!model.pop(&beat), "beat of a loading match waits for its packet");
    check(model.slot_state(0) == Model::SlotState::kFree, "older slot closed as stale at once");
    check(model.slot_state(1) == Model::SlotState::kClosed, "TLAST closes a loading slot");
    check_equal(model.err_bits(), 0x4u, "stale bit from a loading match");
    model.vector_beat(kVector, 2, false);
    check_equal(model.violations().size(), size_t{1}, "vector with every allocated slot closed is flagged");
    for (size_t index = 1; index < beats.size(); ++index) model.context_beat(beats[index], index + 1 == beats.size());
    check(model.pop(&beat) && beat == detect(build, second, kVector, 2, true, kDefaultAlpha), "vector bound to the loading match");
    check_equal(model.free_slots(), 8, "closed slot freed at the end of its packet");
  }

  {
    Model model(build);
    send_context(model, build, first);
    model.vector_beat(kVector, 2, false);
    check(model.pop(&beat) && beat == error_beat(2, false), "unmatched vector leaves at once");
    send_context(model, build, second);
    model.vector_beat(kVector, 2, true);
    check(model.pop(&beat) && beat == detect(build, second, kVector, 2, true, kDefaultAlpha), "later vector binds to the new context");
    check_equal(model.err_bits(), 0xCu, "unmatched, then stale");
    check(model.violations().empty(), "a later context is legal");
  }

  {
    Model model(build);
    ContextFields poisoned = second;
    poisoned.clip = 0;
    std::vector<uint64_t> beats = encode_context(build, poisoned);
    model.context_beat(beats[0], false);
    model.vector_beat(kVector, 2, true);
    check_equal(model.err_bits(), 0x0u, "header fault not known while loading");
    for (size_t index = 1; index < beats.size(); ++index) model.context_beat(beats[index], index + 1 == beats.size());
    check(model.pop(&beat) && beat == error_beat(2, true), "vector bound while loading to a poisoned slot");
    check_equal(model.err_bits(), 0x1u, "header bit at the end of the packet");
    check_equal(model.free_slots(), 8, "poisoned slot freed");
  }

  {
    Model model(build);
    model.apb_write(0x014, 0x8, 0xF, nullptr);
    send_context(model, build, first);
    model.vector_beat(kVector, 9, true);
    check(model.pop(&beat), "unmatched vector leaves");
    check_beat(beat, error_beat(9, true), "unmatched vector is an error beat");
    check_equal(model.err_bits(), 0x8u, "unmatched bit");
    check(model.irq(), "irq from an enabled bit");
    model.apb_write(0x010, 0x8, 0x1, nullptr);
    check(!model.irq() && model.err_bits() == 0, "W1C clears the bit");
    model.vector_beat(kVector, 1, true);
    check(model.pop(&beat) && beat == detect(build, first, kVector, 1, true, kDefaultAlpha), "matching slot still open");
  }

  {
    Model model(build);
    model.apb_write(0x014, 0x1, 0xF, nullptr);
    model.apb_write(0x010, 0xF, 0xF, nullptr);
    send_context(model, build, first);
    model.vector_beat(kVector, 1, false);
    model.vector_beat(kVector, 7, false);
    check(model.err_bits() == 0x8 && !model.irq(), "masked bit raises no irq");
  }
}

void test_faults() {
  struct Case {
    const char* name;
    void (*edit)(ContextFields&);
    bool fault;
  };
  const Case cases[] = {
      {"layers 0", [](ContextFields& c) { c.layers = 0; }, true},
      {"layers 5", [](ContextFields& c) { c.layers = 5; }, true},
      {"K 0", [](ContextFields& c) { c.k = 0; }, true},
      {"K 17", [](ContextFields& c) { c.k = 17; }, true},
      {"K 16", [](ContextFields& c) { c.k = 16; }, false},
      {"prune 3", [](ContextFields& c) { c.prune = 3; }, true},
      {"clip 0", [](ContextFields& c) { c.clip = 0; }, true},
      {"clip 128", [](ContextFields& c) { c.clip = 128; }, true},
      {"clip 127", [](ContextFields& c) { c.clip = 127; }, false},
      {"active modulation 0", [](ContextFields& c) { c.mod[0] = 0; }, true},
      {"active modulation 5", [](ContextFields& c) { c.mod[0] = 5; }, true},
      {"inactive modulation 0", [](ContextFields& c) { c.mod[1] = 0; }, false},
      {"negative active diagonal", [](ContextFields& c) { c.r[1][1] = -1; }, true},
      {"negative inactive diagonal", [](ContextFields& c) { c.r[2][2] = -8; }, false},
      {"zero active diagonal", [](ContextFields& c) { c.r[0][0] = 0; }, false},
  };
  const Build build = Build::large();
  for (const Case& fault_case : cases) {
    ContextFields context = hand_context(2, 100);
    context.tag = 4;
    fault_case.edit(context);
    Model model(build);
    send_context(model, build, context);
    model.vector_beat(kVector, 4, false);
    model.vector_beat(kVector, 4, true);
    OutBeat beat;
    bool ok = model.pop(&beat);
    bool error_output = ok && beat == error_beat(4, false);
    ok = model.pop(&beat) && ok;
    error_output = error_output && beat == error_beat(4, true);
    std::string name = std::string("header ") + fault_case.name;
    check(ok, name + " beats leave");
    check_equal(model.err_bits(), fault_case.fault ? 0x1u : 0x0u, name + " ERR");
    check(error_output == fault_case.fault, name + " error outputs");
    check_equal(model.free_slots(), 8, name + " slot freed");
  }

  ContextFields small_context = hand_context(8, 100);
  small_context.mod[2] = 0;
  check(!header_fault(Build::small(), small_context), "small build K 8 and layer 2 unchecked");
  small_context.k = 9;
  check(header_fault(Build::small(), small_context), "small build K 9");
  small_context.k = 8;
  small_context.layers = 3;
  check(header_fault(Build::small(), small_context), "small build layers 3");
}

void test_framing() {
  for (const Build& build : {Build::large(), Build::small()}) {
    std::string suffix = build.layers == 4 ? " (large)" : " (small)";
    ContextFields context = hand_context(2, 100);
    context.tag = 6;
    ContextFields good = hand_context(4, 127);
    good.tag = 7;
    std::vector<uint64_t> beats = encode_context(build, context);
    OutBeat beat;

    {
      Model model(build);
      for (int index = 0; index < 3; ++index) model.context_beat(beats[index], index == 2);
      check_equal(model.err_bits(), 0x2u, "early TLAST sets framing" + suffix);
      check(model.slot_state(0) == Model::SlotState::kOpen, "early TLAST slot opens" + suffix);
      model.vector_beat(kVector, 6, true);
      check(model.pop(&beat) && beat == error_beat(6, true), "early TLAST slot is poisoned" + suffix);
      send_context(model, build, good);
      model.vector_beat(kVector, 7, true);
      check(model.pop(&beat) && beat == detect(build, good, kVector, 7, true, kDefaultAlpha), "packet after early TLAST" + suffix);
    }

    {
      Model model(build);
      for (uint64_t word : beats) model.context_beat(word, false);
      check_equal(model.err_bits(), 0x2u, "missing TLAST sets framing" + suffix);
      model.context_beat(0xFFFFFFFFFFFFFFFFull, false);
      model.context_beat(0xFFFFFFFFFFFFFFFFull, true);
      check_equal(model.free_slots(), 7, "discarded beats allocate nothing" + suffix);
      send_context(model, build, good);
      model.vector_beat(kVector, 6, true);
      model.vector_beat(kVector, 7, true);
      check(model.pop(&beat) && beat == error_beat(6, true), "missing TLAST slot is poisoned" + suffix);
      check(model.pop(&beat) && beat == detect(build, good, kVector, 7, true, kDefaultAlpha), "packet after the discarded beats" + suffix);
      check(model.violations().empty(), "framing cases accepted legally" + suffix);
    }

    {
      Model model(build);
      model.context_beat(beats[0], true);
      check_equal(model.err_bits(), 0x2u, "one-beat packet sets framing" + suffix);
      check_equal(model.free_slots(), 7, "one-beat packet takes a slot" + suffix);
    }
  }
}

void test_alpha_capture() {
  const Build build = Build::large();
  const int16_t z[8] = {8, 8};
  const uint32_t unit_alpha[2] = {0x40404040, 0x40404040};
  ContextFields context = make_context(0x5A, 1, 4, 1);
  context.prune = 1;
  context.r[0][0] = 80;
  context.r[1][1] = 80;
  context.clip = 100;

  // default alphas keep all four paths (162, 202, 202, 242), unit alphas keep only 162
  OutBeat with_default = detect(build, context, z, 0x5A, true, kDefaultAlpha);
  OutBeat with_unit = detect(build, context, z, 0x5A, true, unit_alpha);
  int8_t kept[32] = {40, 40};
  int8_t alone[32] = {100, 100};
  check_beat(with_default, expected_beat(kept, 0, 0x5A, 0, true), "default alphas keep every path");
  check_beat(with_unit, expected_beat(alone, 0, 0x5A, 0, true), "unit alphas keep the Babai path");

  // depth 1 with unit alphas: D_1 = 81 and C = 162, so the block's floor of 121 keeps the -1 child
  // at 121, which F_i = D_i drops
  Stats stats;
  detect(build, context, z, 0x5A, true, unit_alpha, &stats);
  check_equal(stats.threshold[1], 121u, "block floor at depth 1");
  check_equal(stats.list_size[0], 2, "block floor keeps both children");
  detect(build, context, z, 0x5A, true, unit_alpha, &stats, Floor::kPartial);
  check_equal(stats.threshold[1], 81u, "floor at D_1");
  check_equal(stats.list_size[0], 1, "floor at D_1 keeps one child");
  detect(build, context, z, 0x5A, true, unit_alpha, &stats, Floor::kNone);
  check_equal(stats.threshold[1], 81u, "literal rule 32 * 162 / 64");
  check_equal(stats.list_size[0], 1, "literal rule keeps one child");

  std::vector<uint64_t> beats = encode_context(build, context);
  for (int split = 1; split <= 2; ++split) {
    Model model(build);
    for (size_t index = 0; index < beats.size(); ++index) {
      if (static_cast<int>(index) == split) {
        model.apb_write(0x020, unit_alpha[0], 0xF, nullptr);
        model.apb_write(0x024, unit_alpha[1], 0xF, nullptr);
      }
      model.context_beat(beats[index], index + 1 == beats.size());
    }
    model.vector_beat(z, 0x5A, true);
    OutBeat beat;
    bool ok = model.pop(&beat);
    if (split == 1) {
      check(ok && beat == with_unit, "write before the second header beat is seen");
    } else {
      check(ok && beat == with_default, "write after the second header beat is not seen");
    }
  }
}

void test_ring() {
  const Build build = Build::small();
  Model model(build);
  OutBeat beat;
  for (int slot = 0; slot < 8; ++slot) {
    ContextFields context = hand_context(2, 100);
    context.tag = static_cast<uint8_t>(0x80 + slot);
    send_context(model, build, context);
  }
  check_equal(model.free_slots(), 0, "eight contexts fill the ring");
  check_equal(model.apb_read(0x00C, nullptr) & 0xF, 0u, "STATUS shows no free slot");
  check(model.violations().empty(), "filling the ring is legal");

  ContextFields ninth = hand_context(2, 100);
  ninth.tag = 0x88;
  model.vector_beat(kVector, 0x80, true);
  check(model.pop(&beat) && !(beat.user & tuser::kError), "slot 0 vector");
  send_context(model, build, ninth);
  check(model.violations().empty(), "ninth context reuses slot 0");

  send_context(model, build, ninth);
  check_equal(model.violations().size(), size_t{1}, "header into a busy slot is flagged");

  model.reset();
  check_equal(model.free_slots(), 8, "reset frees every slot");
  check(!model.pop(&beat), "reset discards output beats");
}

void test_reset_and_enable() {
  const Build build = Build::large();
  Model model(build);
  ContextFields context = hand_context(2, 100);
  send_context(model, build, context);
  model.vector_beat(kVector, context.tag, false);
  model.vector_beat(kVector, 0x77, false);
  model.apb_write(0x014, 0xF, 0xF, nullptr);
  model.apb_write(0x020, 0, 0xF, nullptr);
  model.reset();
  OutBeat beat;
  check(!model.pop(&beat), "reset discards beats in flight");
  check_equal(model.err_bits(), 0u, "reset clears ERR");
  check_equal(model.apb_read(0x020, nullptr), 0x535A6066u, "reset restores ALPHA_LO");
  check_equal(model.apb_read(0x00C, nullptr), 0x00004008u, "reset restores STATUS");

  send_context(model, build, context);
  model.vector_beat(kVector, context.tag, false);
  check(model.pop(&beat) && beat == detect(build, context, kVector, context.tag, false, kDefaultAlpha), "traffic after reset");

  model.apb_write(0x008, 0, 0x1, nullptr);
  model.vector_beat(kVector, context.tag, true);
  check_equal(model.violations().size(), size_t{1}, "vector while disabled is flagged");
}

}  // namespace

int main() {
  test_labels();
  test_packets();
  test_thresholds();
  test_hand_qpsk();
  test_saturation();
  test_ties();
  test_raised_diagonal();
  test_wide_residuals();
  test_sum_of_floors();
  test_babai_saturated();
  test_fallback();
  test_exhaustive();
  test_double();
  test_registers();
  test_binding();
  test_faults();
  test_framing();
  test_alpha_capture();
  test_ring();
  test_reset_and_enable();

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
