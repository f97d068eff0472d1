#include "nks_dmrs_model.h"

#include <algorithm>
#include <cmath>
#include <string>

namespace nks_dmrs {

namespace {

constexpr int kStartMax = 2473;
constexpr int kCountLimit = 275;
constexpr int kCarrierBlocks = 2474;
constexpr int kSlotMax = 159;
constexpr int kSymbolMax = 13;
constexpr int kGoldOffset = 1600;
constexpr int kBlockCarriers = 12;
constexpr int64_t kOutMin = -32768;
constexpr int64_t kOutMax = 32767;

// beat 0 fields copied into channel beat 0
constexpr uint64_t kCarriedMask = (uint64_t{0x7} << 8) | (uint64_t{0x1F} << 12) | (uint64_t{0x3} << 17) |
                                  (uint64_t{0xFFF} << 20) | (uint64_t{0xF} << 32) | (uint64_t{1} << 36) |
                                  (uint64_t{1} << 37) | (uint64_t{0xFF} << 48);

uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((uint64_t{1} << width) - 1); }

int parity(uint32_t value) { return __builtin_parity(value); }

// 31 x 31 matrices over GF(2), row k as a mask of the source bits
using Matrix = std::array<uint32_t, 31>;

Matrix step_matrix(uint32_t taps) {
  Matrix matrix{};
  for (int k = 0; k < 30; ++k) matrix[k] = uint32_t{1} << (k + 1);
  matrix[30] = taps;
  return matrix;
}

Matrix multiply(const Matrix& a, const Matrix& b) {
  Matrix product{};
  for (int k = 0; k < 31; ++k) {
    uint32_t row = 0;
    for (int j = 0; j < 31; ++j) {
      if ((a[k] >> j) & 1) row ^= b[j];
    }
    product[k] = row;
  }
  return product;
}

Matrix power(const Matrix& matrix, uint64_t exponent) {
  Matrix result{};
  for (int k = 0; k < 31; ++k) result[k] = uint32_t{1} << k;
  Matrix base = matrix;
  while (exponent != 0) {
    if (exponent & 1) result = multiply(base, result);
    base = multiply(base, base);
    exponent >>= 1;
  }
  return result;
}

uint32_t apply(const Matrix& matrix, uint32_t state) {
  uint32_t next = 0;
  for (int k = 0; k < 31; ++k) next |= static_cast<uint32_t>(parity(matrix[k] & state)) << k;
  return next;
}

uint32_t advance(uint32_t state, uint32_t taps) { return (state >> 1) | (static_cast<uint32_t>(parity(state & taps)) << 30); }

constexpr uint32_t kTapsX1 = 0x9;
constexpr uint32_t kTapsX2 = 0xF;

int64_t saturate(int64_t value, bool& limited) {
  if (value > kOutMax) {
    limited = true;
    return kOutMax;
  }
  if (value < kOutMin) {
    limited = true;
    return kOutMin;
  }
  return value;
}

void saturating_add(uint64_t& counter, uint64_t amount) { counter = std::min<uint64_t>(counter + amount, kCountMax); }

}  // namespace

Build build_large() { return Build{4, 8}; }
Build build_small() { return Build{2, 4}; }
int channel_beats(const Build& build) { return 3 + build.layers * build.antennas / 2; }
int report_beats(const Build& build) { return 2 + build.layers; }

std::array<uint32_t, 8> pack(const SampleBeat& beat) {
  std::array<uint32_t, 8> words{};
  for (int a = 0; a < 8; ++a) {
    words[a] = static_cast<uint32_t>(static_cast<uint16_t>(beat.part[2 * a])) |
               (static_cast<uint32_t>(static_cast<uint16_t>(beat.part[2 * a + 1])) << 16);
  }
  return words;
}

int64_t round_shift(__int128 value, int shift) {
  if (shift <= 0) return static_cast<int64_t>(value);
  return static_cast<int64_t>((value + (static_cast<__int128>(1) << (shift - 1))) >> shift);
}

uint32_t h_scale(bool type2, bool double_symbol, int cdm) {
  const long double elements = (type2 ? 4 : 6) * (double_symbol ? 2 : 1);
  const long double beta = std::sqrt(static_cast<long double>(cdm));
  return static_cast<uint32_t>(std::llround(16777216.0L / (4.0L * std::sqrt(2.0L) * beta * elements)));
}

// round(2^22 / x) and round(2^23 / v), with no exact half in range
uint32_t inverse_dof(int x) { return static_cast<uint32_t>(((uint64_t{1} << 23) + x) / (2 * uint64_t(x))); }
uint32_t inverse_elements(int v) { return static_cast<uint32_t>(((uint64_t{1} << 24) + v) / (2 * uint64_t(v))); }

uint32_t noise_code(uint64_t residual_sum, int x, int elements) {
  const int64_t scaled = round_shift(static_cast<__int128>(residual_sum) * inverse_dof(x), 22);
  const int64_t code = round_shift(static_cast<__int128>(scaled) * inverse_elements(elements), 20);
  return static_cast<uint32_t>(std::min<int64_t>(code, kCountMax));
}

std::vector<uint8_t> gold_sequence(uint32_t c_init, uint64_t first, size_t length) {
  const uint64_t jump = first + kGoldOffset;
  uint32_t x1 = apply(power(step_matrix(kTapsX1), jump), 1);
  uint32_t x2 = apply(power(step_matrix(kTapsX2), jump), c_init & 0x7FFFFFFF);
  std::vector<uint8_t> bits(length);
  for (size_t i = 0; i < length; ++i) {
    bits[i] = static_cast<uint8_t>((x1 ^ x2) & 1);
    x1 = advance(x1, kTapsX1);
    x2 = advance(x2, kTapsX2);
  }
  return bits;
}

uint32_t scrambling_init(int slot, int symbol, int nid, int scid, int lambda) {
  const uint64_t symbols = 14 * static_cast<uint64_t>(slot) + symbol + 1;
  const uint64_t identity = 2 * static_cast<uint64_t>(nid);
  const uint64_t value = ((symbols * (identity + 1) + lambda) << 17) + identity + scid;
  return static_cast<uint32_t>(value & 0x7FFFFFFF);
}

int port_group(bool type2, int port) { return type2 ? (port % 6) / 2 : (port / 2) % 2; }
int port_wf(bool, int port, int k_prime) { return (k_prime == 1 && (port & 1)) ? -1 : 1; }
int port_wt(bool type2, int port, int l_prime) { return (l_prime == 1 && port >= (type2 ? 6 : 4)) ? -1 : 1; }

Model::Model(Build build, bool exact) : build_(build), exact_(exact) { reset(); }

void Model::reset() {
  channel.clear();
  report.clear();
  estimates.clear();
  err = 0;
  job_count = block_count = sat_count = 0;
  job_words_.clear();
  job_discard_ = false;
  waiting_.clear();
  jobs_queued_ = 0;
  state_ = Stream::idle;
  packet_tag_ = 0;
  has_job_ = false;
  current_ = Job{};
  packet_beats_ = 0;
  block_beats_.clear();
}

void Model::add(uint64_t& counter, uint64_t amount) { saturating_add(counter, amount); }

// job stream

void Model::job_beat(const Beat& beat) {
  if (job_discard_) {
    if (beat.last) job_discard_ = false;
    return;
  }
  job_words_.push_back(beat.data);
  const size_t index = job_words_.size() - 1;
  if (beat.last || index == 4) {
    const bool framing = index != 4 || !beat.last;
    Job job;
    for (size_t i = 0; i < job_words_.size(); ++i) job.words[i] = job_words_[i];
    job_words_.clear();
    job_discard_ = !beat.last;
    job.header_fault = framing;
    waiting_.push_back(job);
    end_job_packet();
  }
}

void Model::end_job_packet() {
  Job& job = waiting_.back();
  const uint64_t w0 = job.words[0];
  const uint64_t w1 = job.words[1];
  const uint64_t w2 = job.words[2];
  job.tag = static_cast<uint8_t>(field(w0, 0, 8));
  job.layers = static_cast<int>(field(w0, 8, 3));
  job.antennas = static_cast<int>(field(w0, 32, 4));
  job.type2 = field(w0, 40, 1) != 0;
  job.double_symbol = field(w0, 41, 1) != 0;
  job.cdm = static_cast<int>(field(w0, 42, 2));
  job.smooth = field(w0, 44, 1) != 0;
  job.n0_mode = static_cast<int>(field(w0, 45, 2));
  for (int l = 0; l < kMaxLayers; ++l) job.ports[l] = static_cast<int>(field(w1, 4 * l, 4));
  job.start = static_cast<int>(field(w1, 16, 12));
  job.count = static_cast<int>(field(w1, 32, 9));
  job.slot = static_cast<int>(field(w1, 48, 8));
  job.symbol = static_cast<int>(field(w1, 56, 4));
  job.own_n0 = static_cast<uint32_t>(field(job.words[3], 0, 32));

  // header checks
  bool fault = job.header_fault;
  fault |= job.layers < 1 || job.layers > build_.layers;
  fault |= job.antennas < 1 || job.antennas > build_.antennas;
  fault |= job.cdm == 0 || (job.cdm == 3 && !job.type2) || job.n0_mode == 3;
  fault |= job.start > kStartMax || job.count < 1 || job.count > kCountLimit || job.start + job.count > kCarrierBlocks;
  fault |= job.slot > kSlotMax || job.symbol > kSymbolMax || (job.double_symbol && job.symbol > kSymbolMax - 1);
  const int layers = std::min(job.layers, build_.layers);
  for (int l = 0; l < layers; ++l) {
    const int port = job.ports[l];
    if (port > (job.type2 ? 11 : 7)) {
      fault = true;
      continue;
    }
    fault |= !job.double_symbol && port_wt(job.type2, port, 1) < 0;
    fault |= port_group(job.type2, port) >= job.cdm;
    for (int other = 0; other < l; ++other) fault |= job.ports[other] == port;
  }
  job.header_fault = fault;
  ++jobs_queued_;
  if (fault) {
    err |= kErrHeader;
    return;
  }

  // derived values
  const int symbols = job.double_symbol ? 2 : 1;
  job.elements = (job.type2 ? 4 : 6) * symbols;
  job.scale = h_scale(job.type2, job.double_symbol, job.cdm);
  job.users = {0, 0, 0};
  for (int l = 0; l < job.layers; ++l) ++job.users[port_group(job.type2, job.ports[l])];
  job.dof = 0;
  for (int g = 0; g < 3; ++g) {
    if (job.users[g] > 0) job.dof += job.elements - job.users[g];
  }

  // sequences
  const int bits = job.type2 ? 8 : 12;
  for (int g = 0; g < 3; ++g) {
    if (job.users[g] == 0) continue;
    const int nid = static_cast<int>(field(w2, 16 * g, 16));
    const int scid = static_cast<int>(field(w2, 48 + g, 1));
    const int lambda = static_cast<int>(field(w2, 52 + g, 1));
    for (int s = 0; s < symbols; ++s) {
      const uint32_t init = scrambling_init(job.slot, job.symbol + s, nid, scid, lambda);
      job.sequence[g][s] = gold_sequence(init, uint64_t(bits) * job.start, size_t(bits) * job.count);
    }
  }
}

// sample stream

void Model::sample_beat(const SampleBeat& beat) {
  switch (state_) {
    case Stream::idle:
      first_sample(beat);
      break;
    case Stream::job:
      if (beat.tag != packet_tag_) {
        end_sample_packet(kReportTag);
        first_sample(beat);
      } else {
        job_sample(beat);
      }
      break;
    case Stream::discard:
      if (beat.tag != packet_tag_) {
        if (has_job_) finish_job(current_, kReportTag);
        has_job_ = false;
        state_ = Stream::idle;
        first_sample(beat);
      } else if (beat.last) {
        if (has_job_) finish_job(current_, 0);
        has_job_ = false;
        state_ = Stream::idle;
      }
      break;
  }
}

void Model::first_sample(const SampleBeat& beat) {
  if (waiting_.empty()) throw ProtocolError("first sample beat accepted while no job waits");
  packet_tag_ = beat.tag;

  size_t match = 0;
  while (match < waiting_.size() && waiting_[match].tag != beat.tag) ++match;
  if (match == waiting_.size()) {
    err |= kErrOrphan;
    has_job_ = false;
    state_ = beat.last ? Stream::idle : Stream::discard;
    return;
  }

  // older jobs closed
  for (size_t i = 0; i < match; ++i) {
    Job closed = waiting_.front();
    waiting_.pop_front();
    finish_job(closed, kReportFraming);
  }
  current_ = waiting_.front();
  waiting_.pop_front();

  if (current_.header_fault) {
    has_job_ = true;
    state_ = Stream::discard;
    if (beat.last) {
      finish_job(current_, 0);
      has_job_ = false;
      state_ = Stream::idle;
    }
    return;
  }
  state_ = Stream::job;
  packet_beats_ = 0;
  block_beats_.clear();
  job_sample(beat);
}

void Model::job_sample(const SampleBeat& beat) {
  Job& job = current_;
  const int block_length = kBlockCarriers * (job.double_symbol ? 2 : 1);
  const int expected = block_length * job.count;

  block_beats_.push_back(beat);
  ++packet_beats_;
  if (static_cast<int>(block_beats_.size()) == block_length) {
    block_sums(job);
    block_beats_.clear();
    emit_ready(job);
  }

  if (packet_beats_ == expected) {
    if (beat.last) {
      end_sample_packet(0);
    } else {
      end_sample_packet(kReportFraming);
      state_ = Stream::discard;
    }
  } else if (beat.last) {
    end_sample_packet(kReportFraming);
  }
}

void Model::end_sample_packet(uint64_t faults) {
  finish_job(current_, faults);
  block_beats_.clear();
  has_job_ = false;
  state_ = Stream::idle;
}

void Model::finish_job(Job& job, uint64_t faults) {
  job.faults |= faults;
  if (faults & kReportFraming) err |= kErrFraming;
  if (faults & kReportTag) err |= kErrTag;
  job.ended = true;
  if (!job.header_fault) {
    emit_ready(job);
    for (int b = job.emitted; b < job.count; ++b) emit_poisoned(job, b);
    job.emitted = job.count;
  }
  emit_report(job);
}

// block arithmetic

void Model::block_sums(Job& job) {
  BlockSums sums;
  const int b = static_cast<int>(job.blocks.size());
  const int symbols = job.double_symbol ? 2 : 1;
  const int per_symbol = job.type2 ? 4 : 6;
  const int bits = job.type2 ? 8 : 12;

  for (int g = 0; g < 3; ++g) {
    if (job.users[g] == 0) continue;
    for (int a = 0; a < job.antennas; ++a) {
      int64_t energy = 0;
      for (int s = 0; s < symbols; ++s) {
        for (int j = 0; j < per_symbol; ++j) {
          const int carrier = job.type2 ? 6 * (j / 2) + (j % 2) + 2 * g : 2 * j + g;
          const SampleBeat& beat = block_beats_[s * kBlockCarriers + carrier];
          const int64_t re = beat.part[2 * a];
          const int64_t im = beat.part[2 * a + 1];
          const std::vector<uint8_t>& sequence = job.sequence[g][s];
          const int64_t s0 = 1 - 2 * sequence[bits * b + 2 * j];
          const int64_t s1 = 1 - 2 * sequence[bits * b + 2 * j + 1];
          const std::complex<int64_t> d(s0 * re + s1 * im, s0 * im - s1 * re);
          energy += re * re + im * im;
          for (int l = 0; l < job.layers; ++l) {
            const int port = job.ports[l];
            if (port_group(job.type2, port) != g) continue;
            const int64_t weight = port_wf(job.type2, port, j % 2) * port_wt(job.type2, port, s);
            sums.s[l * kMaxAntennas + a] += weight * d;
          }
        }
      }

      int64_t residual = 2 * int64_t(job.elements) * energy;
      for (int l = 0; l < job.layers; ++l) {
        if (port_group(job.type2, job.ports[l]) != g) continue;
        const std::complex<int64_t> sum = sums.s[l * kMaxAntennas + a];
        residual -= sum.real() * sum.real() + sum.imag() * sum.imag();
      }
      if (residual < 0) throw std::logic_error("negative residual");
      sums.residual += static_cast<uint64_t>(residual);
    }
  }
  job.blocks.push_back(sums);
}

void Model::emit_ready(Job& job) {
  const bool needs_next = job.smooth || job.n0_mode == 1;
  const int complete = static_cast<int>(job.blocks.size());
  while (job.emitted < complete) {
    const int b = job.emitted;
    const bool determined = !needs_next || job.ended || b == job.count - 1 || b + 1 < complete;
    if (!determined) break;
    emit_block(job, b);
    ++job.emitted;
  }
}

void Model::emit_block(Job& job, int b) {
  const int complete = static_cast<int>(job.blocks.size());
  const bool has_previous = b > 0;
  const bool has_next = b + 1 < complete;
  const int m = job.antennas;
  const int n = job.layers;

  // noise variance
  uint64_t window = job.blocks[b].residual;
  int window_blocks = 1;
  if (job.n0_mode == 1) {
    if (has_previous) {
      window += job.blocks[b - 1].residual;
      ++window_blocks;
    }
    if (has_next) {
      window += job.blocks[b + 1].residual;
      ++window_blocks;
    }
  }
  const int x = job.dof * window_blocks;
  const uint32_t code = job.n0_mode == 2 ? job.own_n0 : noise_code(window, x, job.elements * m);

  Estimate estimate{static_cast<uint8_t>(job.tag + b), false, n, m, {}, 0.0};
  estimate.h.resize(static_cast<size_t>(n) * m);
  if (exact_) {
    estimate.n0 = code / 16.0;
  } else if (job.n0_mode == 2) {
    estimate.n0 = job.own_n0 / 16.0;
  } else {
    estimate.n0 = static_cast<double>(window) / (2.0 * job.elements * m * x);
  }

  std::vector<Beat> beats(channel_beats(build_), Beat{0, false});
  beats[0].data = (job.words[0] & kCarriedMask) | static_cast<uint8_t>(job.tag + b);
  beats[1].data = code;
  beats[2].data = job.words[4];
  beats.back().last = true;

  const double divisor = 4.0 * std::sqrt(2.0) * std::sqrt(static_cast<double>(job.cdm)) * job.elements;
  int saturated = 0;
  for (int l = 0; l < n; ++l) {
    for (int a = 0; a < m; ++a) {
      const int index = l * kMaxAntennas + a;
      auto sum = [&](int block) { return job.blocks[block].s[index]; };
      std::complex<int64_t> t = int64_t{4} * sum(b);
      if (job.smooth) {
        if (has_previous && has_next) {
          t = sum(b - 1) + int64_t{2} * sum(b) + sum(b + 1);
        } else if (has_next) {
          t = int64_t{3} * sum(b) + sum(b + 1);
        } else if (has_previous) {
          t = int64_t{3} * sum(b) + sum(b - 1);
        }
      }

      bool limited = false;
      const int64_t re = saturate(round_shift(static_cast<__int128>(t.real()) * job.scale, 24), limited);
      const int64_t im = saturate(round_shift(static_cast<__int128>(t.imag()) * job.scale, 24), limited);
      if (limited) ++saturated;

      const int slot = l * build_.antennas + a;
      const uint64_t entry = static_cast<uint64_t>(static_cast<uint16_t>(re)) |
                             (static_cast<uint64_t>(static_cast<uint16_t>(im)) << 16);
      beats[3 + slot / 2].data |= entry << (32 * (slot % 2));
      job.power[l] += static_cast<uint64_t>(re * re + im * im);

      estimate.h[static_cast<size_t>(l) * m + a] =
          exact_ ? std::complex<double>(double(re), double(im))
                 : std::complex<double>(double(t.real()) / divisor, double(t.imag()) / divisor);
    }
  }

  for (const Beat& beat : beats) channel.push_back(beat);
  estimates.push_back(estimate);
  ++job.good;
  job.saturated += saturated;
  job.n0_sum += code;
  add(block_count, 1);
  add(sat_count, saturated);
}

void Model::emit_poisoned(Job& job, int b) {
  std::vector<Beat> beats(channel_beats(build_), Beat{0, false});
  beats[0].data = static_cast<uint8_t>(job.tag + b);
  beats.back().last = true;
  for (const Beat& beat : beats) channel.push_back(beat);
  estimates.push_back(Estimate{static_cast<uint8_t>(job.tag + b), true, job.layers, job.antennas, {}, 0.0});
}

void Model::emit_report(Job& job) {
  std::vector<Beat> beats(report_beats(build_), Beat{0, false});
  uint64_t head = job.tag;
  if (job.header_fault) {
    head |= kReportHeader;
  } else {
    head |= uint64_t(job.layers) << 8;
  }
  head |= uint64_t(job.good) << 16;
  head |= (job.saturated & 0xFFFF) << 32;
  head |= job.faults & (kReportFraming | kReportTag);
  beats[0].data = head;
  beats[1].data = job.n0_sum;
  for (int l = 0; l < build_.layers; ++l) beats[2 + l].data = job.power[l];
  beats.back().last = true;
  for (const Beat& beat : beats) report.push_back(beat);
  add(job_count, 1);
}

}  // namespace nks_dmrs
