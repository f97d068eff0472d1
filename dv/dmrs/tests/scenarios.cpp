#include "scenarios.h"

#include <algorithm>
#include <functional>
#include <map>
#include <utility>

namespace nks_dmrs_tb {

using nks_dmrs::Beat;
using nks_dmrs::Build;
using nks_dmrs::Fading;
using nks_dmrs::HeaderFault;
using nks_dmrs::JobOptions;
using nks_dmrs::JobSpec;
using nks_dmrs::SampleBeat;
using nks_dmrs::SampleKind;
using nks_dmrs::SampleStyle;
using nks_dmrs::Scrambling;

namespace {

uint64_t name_hash(const std::string& text) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (char letter : text) {
    hash ^= static_cast<uint8_t>(letter);
    hash *= 0x100000001B3ull;
  }
  return hash;
}

// Tags count up by one from a random start, so that the queued jobs never
// share a tag. Stray tags sit half the tag space away from the count.
class Writer {
 public:
  Writer(Scenario* scenario, const Build& build, uint64_t seed)
      : build(build), rng(seed ^ name_hash(scenario->name)), scenario_(scenario) {
    tag_ = static_cast<uint8_t>(rng());
  }

  const Build build;
  std::mt19937_64 rng;
  double reserved_share = 0.3;

  int draw(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability; }

  void set_tag(uint8_t tag) { tag_ = tag; }
  uint8_t stray_tag() const { return static_cast<uint8_t>(tag_ + 128); }

  JobOptions options(int count_max = 6) const {
    JobOptions options;
    options.layers_max = build.layers;
    options.antennas_max = build.antennas;
    options.count_max = count_max;
    return options;
  }

  JobSpec job(JobOptions options) {
    options.tag = tag_++;
    return nks_dmrs::random_job(rng, build, options);
  }

  JobSpec job() { return job(options()); }

  int send(const JobSpec& spec, const std::string& note = "") {
    std::vector<Beat> beats = nks_dmrs::job_packet(spec);
    if (chance(reserved_share)) nks_dmrs::scramble_reserved(&beats, spec.layers, rng);
    return push_job(beats, false, note.empty() ? nks_dmrs::describe(spec) : note);
  }

  int push_job(const std::vector<Beat>& beats, bool header_fault, const std::string& note) {
    scenario_->jobs.push_back(ScenarioJob{beats, header_fault, note});
    return static_cast<int>(scenario_->jobs.size()) - 1;
  }

  void push_samples(const std::vector<SampleBeat>& beats, int after, bool double_symbol, bool clean,
                    const std::string& note) {
    scenario_->samples.push_back(ScenarioSamples{beats, after, double_symbol ? 24 : 12, clean, note});
  }

  std::vector<SampleBeat> packet(const JobSpec& spec, const SampleStyle& style) {
    return nks_dmrs::sample_packet(spec, style, rng);
  }

  void samples(const JobSpec& spec, const SampleStyle& style, int after) {
    push_samples(packet(spec, style), after, spec.double_symbol, true, "samples of tag " + std::to_string(spec.tag));
  }

  int good(const JobSpec& spec, const SampleStyle& style) {
    int index = send(spec);
    samples(spec, style, index);
    return index;
  }

  int good(const JobSpec& spec) { return good(spec, nks_dmrs::random_style(rng)); }

  // good jobs after a fault, which must come out exact
  void trail(int jobs, int count_max = 4) {
    for (int index = 0; index < jobs; ++index) good(job(options(count_max)));
  }

  void raise(uint32_t bits) { scenario_->err |= bits; }

 private:
  Scenario* scenario_;
  uint8_t tag_ = 0;
};

SampleStyle channel_style(double snr_db = 25.0, Fading fading = Fading::kBlock) {
  SampleStyle style;
  style.snr_db = snr_db;
  style.fading = fading;
  return style;
}

SampleStyle kind_style(SampleKind kind, Fading fading = Fading::kBlock) {
  SampleStyle style;
  style.kind = kind;
  style.fading = fading;
  return style;
}

// a job on `port` of the type, alone or with other legal ports of one configuration
JobSpec port_job(Writer* writer, bool type2, int port, int layers) {
  JobOptions options = writer->options(4);
  options.type = type2 ? 2 : 1;
  JobSpec spec = writer->job(options);
  if (nks_dmrs::cover_t(type2, port) < 0) spec.double_symbol = true;
  if (spec.double_symbol && spec.symbol > 12) spec.symbol = 12;
  spec.cdm = std::max(spec.cdm, nks_dmrs::group_of(type2, port) + 1);
  std::vector<int> pool;
  for (int other = 0; other < nks_dmrs::port_limit(type2); ++other) {
    if (other != port && nks_dmrs::port_allowed(type2, spec.double_symbol, spec.cdm, other)) pool.push_back(other);
  }
  if (static_cast<int>(pool.size()) < layers - 1) {
    spec.double_symbol = true;
    spec.cdm = type2 ? 3 : 2;
    if (spec.symbol > 12) spec.symbol = 12;
    pool.clear();
    for (int other = 0; other < nks_dmrs::port_limit(type2); ++other) {
      if (other != port) pool.push_back(other);
    }
  }
  std::shuffle(pool.begin(), pool.end(), writer->rng);
  pool.resize(layers - 1);
  pool.insert(pool.begin() + writer->draw(0, layers - 1), port);
  spec.layers = layers;
  for (int layer = 0; layer < layers; ++layer) spec.ports[layer] = pool[layer];
  for (int layer = layers; layer < 4; ++layer) spec.ports[layer] = writer->draw(0, 15);
  return spec;
}

void ports_of_type(Writer* writer, bool type2) {
  int ports = nks_dmrs::port_limit(type2);
  for (int port = 0; port < ports; ++port) writer->good(port_job(writer, type2, port, 1));
  for (int port = 0; port < ports; ++port) writer->good(port_job(writer, type2, port, writer->build.layers));
  for (int index = 0; index < 6; ++index) {
    JobOptions options = writer->options(5);
    options.type = type2 ? 2 : 1;
    options.layers_min = 2;
    options.spread_groups = writer->chance(0.5);
    writer->good(writer->job(options));
  }
}

void mixed_groups(Writer* writer) {
  static const Scrambling kRules[] = {Scrambling::kPerGroup, Scrambling::kGroupDependent, Scrambling::kSame};
  for (Scrambling rule : kRules) {
    for (int type = 1; type <= 2; ++type) {
      for (int duration = 1; duration <= 2; ++duration) {
        JobOptions options = writer->options(5);
        options.type = type;
        options.duration = duration;
        options.cdm = type == 2 ? 3 : 2;
        options.layers_min = writer->build.layers;
        options.spread_groups = true;
        options.scrambling = rule;
        writer->good(writer->job(options), channel_style(writer->draw(10, 30)));
      }
    }
  }

  // groups above zero only
  JobOptions options = writer->options(4);
  options.type = 2;
  options.cdm = 3;
  options.scrambling = Scrambling::kPerGroup;
  options.ports = {2, 4, 3, 5};
  options.ports.resize(writer->build.layers);
  writer->good(writer->job(options), channel_style(20.0));
  options.type = 1;
  options.cdm = 2;
  options.ports = {2, 3};
  writer->good(writer->job(options), channel_style(20.0));
}

void common_blocks(Writer* writer) {
  std::vector<std::pair<int, int>> spans = {{0, 1}, {0, 3}, {0, 275}, {274, 1}, {274, 4}, {2199, 1}, {2199, 275},
                                            {2464, 10}, {2470, 4}};
  for (int start = 2464; start <= 2473; ++start) spans.push_back({start, 1});
  int turn = 0;
  for (const auto& span : spans) {
    JobOptions options = writer->options();
    options.type = 1 + turn % 2;
    options.duration = 1 + (turn / 2) % 2;
    options.start = span.first;
    options.count_min = span.second;
    options.count_max = span.second;
    writer->good(writer->job(options), channel_style(writer->draw(5, 30)));
    ++turn;
  }
}

void job_sizes(Writer* writer) {
  static const int kSizes[] = {1, 2, 275, 1, 2, 1, 1, 2, 2, 1, 275, 1, 2, 1};
  int turn = 0;
  for (int size : kSizes) {
    JobOptions options = writer->options();
    options.count_min = size;
    options.count_max = size;
    options.smooth = turn % 2;
    options.n0_mode = (turn / 2) % 3;
    writer->good(writer->job(options));
    ++turn;
  }
}

void stream(Writer* writer, int duration, const std::vector<int>& sizes) {
  int turn = 0;
  for (int size : sizes) {
    JobOptions options = writer->options();
    options.duration = duration;
    options.count_min = size;
    options.count_max = size;
    options.smooth = writer->draw(0, 1);
    options.n0_mode = turn % 3;
    writer->good(writer->job(options), channel_style(writer->draw(0, 30), Fading::kSelective));
    ++turn;
  }
}

std::vector<int> rate_sizes(Writer* writer) {
  std::vector<int> sizes = {1, 1, 2, 3, 1, 5, 8, 1, 2, 20, 1, 1, 3, 2, 12, 1};
  for (int index = 0; index < 8; ++index) sizes.push_back(writer->draw(1, 6));
  return sizes;
}

void styled(Writer* writer, const std::vector<SampleStyle>& styles, int jobs, int count_max) {
  for (int index = 0; index < jobs; ++index) {
    JobOptions options = writer->options(count_max);
    options.smooth = index % 2;
    options.n0_mode = index % 3;
    writer->good(writer->job(options), styles[index % styles.size()]);
  }
}

void saturation(Writer* writer) {
  // one group without data, so beta is 1 and the scale the largest of each type
  for (int index = 0; index < 12; ++index) {
    JobOptions options = writer->options(4);
    options.cdm = 1;
    options.type = 1 + index % 2;
    options.duration = 1 + (index / 2) % 2;
    if (options.duration == 1) options.layers_max = 2;
    options.smooth = (index / 4) % 2;
    options.n0_mode = index % 3;
    Fading fading = index % 3 == 0 ? Fading::kBlock : Fading::kFlat;
    writer->good(writer->job(options), kind_style(SampleKind::kFullScale, fading));
  }

  // inputs clipped at the converter
  for (int index = 0; index < 4; ++index) {
    SampleStyle style = channel_style(30.0, Fading::kFlat);
    style.level = 16384.0;
    JobOptions options = writer->options(3);
    options.cdm = 1;
    writer->good(writer->job(options), style);
  }
  writer->good(writer->job(writer->options(3)), kind_style(SampleKind::kExtreme));
}

void channel_styles(Writer* writer) {
  std::vector<SampleStyle> styles;
  for (Fading fading : {Fading::kFlat, Fading::kBlock, Fading::kSelective}) {
    for (double snr : {0.0, 10.0, 20.0, 30.0}) styles.push_back(channel_style(snr, fading));
  }
  SampleStyle quiet = channel_style(30.0, Fading::kFlat);
  quiet.noise = false;
  styles.push_back(quiet);
  for (double level : {64.0, 512.0, 2048.0, 8192.0}) {
    SampleStyle style = channel_style(20.0, Fading::kSelective);
    style.level = level;
    style.random_unused = false;
    styles.push_back(style);
  }
  SampleStyle offset = channel_style(20.0, Fading::kSelective);
  offset.timing_offset_ns = 130.0;
  styles.push_back(offset);
  styled(writer, styles, static_cast<int>(styles.size()), 8);
}

// a header-faulty job with a sample packet of up to two blocks, which is discarded
void faulty_job(Writer* writer, HeaderFault fault, bool with_samples) {
  JobSpec base = writer->job(writer->options(4));
  std::vector<Beat> beats = nks_dmrs::job_packet_faulty(base, fault, writer->build, writer->rng);
  int index = writer->push_job(beats, true, "header fault " + nks_dmrs::fault_name(fault));
  writer->raise(nks_dmrs::kErrHeader);
  if (!with_samples) {
    writer->raise(nks_dmrs::kErrFraming);
    return;
  }
  int beats_out = std::min(std::max(base.count, 1), 2) * (base.double_symbol ? 24 : 12);
  writer->push_samples(nks_dmrs::orphan_packet(base.tag, beats_out, writer->rng), index, base.double_symbol, false,
                       "samples of a header-faulty job");
}

void header_faults(Writer* writer) {
  for (HeaderFault fault : nks_dmrs::header_faults()) {
    faulty_job(writer, fault, true);
    writer->trail(1);
  }
  writer->trail(2);
}

void header_fault_skipped(Writer* writer) {
  for (HeaderFault fault : {HeaderFault::kLayersZero, HeaderFault::kPortRepeat, HeaderFault::kLastBeat2,
                            HeaderFault::kLastMissing}) {
    faulty_job(writer, fault, false);
    writer->trail(2);
  }
}

// missing TLAST on a job packet with nothing after it, so the next job packet is discarded
void job_swallowed(Writer* writer) {
  for (int turn = 0; turn < 3; ++turn) {
    JobSpec lost_end = writer->job(writer->options(3));
    std::vector<Beat> beats = nks_dmrs::job_packet(lost_end);
    beats[4].last = false;
    int faulty = writer->push_job(beats, true, "job TLAST missing");
    writer->push_samples(nks_dmrs::orphan_packet(lost_end.tag, 12, writer->rng), faulty, false, false,
                         "samples of a header-faulty job");

    JobSpec swallowed = writer->job(writer->options(2));
    writer->push_job(nks_dmrs::job_packet(swallowed), true, "discarded job packet");

    JobSpec next = writer->job(writer->options(3));
    int index = writer->send(next);
    writer->push_samples(writer->packet(swallowed, nks_dmrs::random_style(writer->rng)), index,
                         swallowed.double_symbol, false, "samples of the discarded job");
    writer->samples(next, nks_dmrs::random_style(writer->rng), index);
    writer->trail(2);
  }
  writer->raise(nks_dmrs::kErrHeader | nks_dmrs::kErrOrphan);
}

void sample_last_missing(Writer* writer) {
  // one-block jobs with tags 10 to 13, the first losing its TLAST
  writer->set_tag(10);
  for (int index = 0; index < 4; ++index) {
    JobOptions options = writer->options(1);
    JobSpec spec = writer->job(options);
    int job = writer->send(spec);
    std::vector<SampleBeat> beats = writer->packet(spec, channel_style());
    if (index == 0) nks_dmrs::drop_last(&beats, 12, writer->rng);
    writer->push_samples(beats, job, spec.double_symbol, index != 0, "samples");
  }

  // tail lengths of none, one and many beats, single and double symbol
  for (int extra : {1, 0, 30, 5}) {
    JobOptions options = writer->options(6);
    options.count_min = 2;
    options.smooth = 1;
    options.n0_mode = 1;
    JobSpec spec = writer->job(options);
    int job = writer->send(spec);
    std::vector<SampleBeat> beats = writer->packet(spec, channel_style());
    nks_dmrs::drop_last(&beats, extra, writer->rng);
    writer->push_samples(beats, job, spec.double_symbol, false, "TLAST missing, tail " + std::to_string(extra));
    writer->trail(2);
  }
  writer->raise(nks_dmrs::kErrFraming);
}

void sample_last_early(Writer* writer) {
  auto early = [writer](JobSpec spec, int beat, const std::string& note) {
    int job = writer->send(spec);
    std::vector<SampleBeat> beats = writer->packet(spec, channel_style());
    nks_dmrs::early_last(&beats, std::min(beat, static_cast<int>(beats.size()) - 2));
    writer->push_samples(beats, job, spec.double_symbol, false, note);
    writer->trail(2);
  };

  // TLAST inside block 5 of eight, with the filter and the window on
  JobOptions options = writer->options();
  options.count_min = 8;
  options.count_max = 8;
  options.duration = 1;
  options.smooth = 1;
  options.n0_mode = 1;
  early(writer->job(options), 5 * 12 + writer->draw(0, 10), "TLAST early in block 5");

  options.duration = 2;
  early(writer->job(options), 5 * 24 + writer->draw(12, 22), "TLAST early in the second symbol of block 5");

  // first beat, a block's last beat, and the beat before the expected last
  JobSpec spec = writer->job(writer->options(6));
  early(spec, 0, "TLAST on the first beat");
  options = writer->options(6);
  options.count_min = 4;
  spec = writer->job(options);
  early(spec, 3 * (spec.double_symbol ? 24 : 12) - 1, "TLAST on the last beat of block 2");
  spec = writer->job(options);
  early(spec, nks_dmrs::sample_beats(spec) - 2, "TLAST one beat early");
  writer->raise(nks_dmrs::kErrFraming);
}

void sample_skipped(Writer* writer) {
  // one job skipped, then two, then a long one
  for (int skipped : {1, 2, 1}) {
    for (int index = 0; index < skipped; ++index) {
      JobOptions options = writer->options(skipped == 1 && index == 0 ? 8 : 2);
      writer->send(writer->job(options), "job whose sample packet is skipped");
    }
    writer->trail(2);
  }
  writer->raise(nks_dmrs::kErrFraming);
}

void orphans(Writer* writer) {
  std::vector<uint8_t> finished;
  for (int beats : {1, 12, 30, 2}) {
    JobSpec spec = writer->job(writer->options(3));
    int job = writer->send(spec);
    uint8_t tag = finished.empty() || beats == 12 ? writer->stray_tag() : finished.back();
    writer->push_samples(nks_dmrs::orphan_packet(tag, beats, writer->rng), job, false, false, "orphan packet");
    writer->samples(spec, nks_dmrs::random_style(writer->rng), job);
    finished.push_back(spec.tag);
    writer->trail(1);
  }

  // two orphans in a row
  JobSpec spec = writer->job(writer->options(2));
  int job = writer->send(spec);
  for (int index = 0; index < 2; ++index) {
    uint8_t tag = static_cast<uint8_t>(writer->stray_tag() + index);
    writer->push_samples(nks_dmrs::orphan_packet(tag, writer->draw(1, 40), writer->rng), job, false, false,
                         "orphan packet");
  }
  writer->samples(spec, nks_dmrs::random_style(writer->rng), job);
  writer->trail(2);
  writer->raise(nks_dmrs::kErrOrphan);
}

void tag_change(Writer* writer) {
  // the rest of the packet under a tag that no job has, with the next job already waiting
  for (int pick = 0; pick < 3; ++pick) {
    JobOptions options = writer->options(4);
    options.count_min = 2;
    JobSpec first = writer->job(options);
    JobSpec second = writer->job(writer->options(3));
    writer->send(first);
    int second_job = writer->send(second);
    std::vector<SampleBeat> beats = writer->packet(first, channel_style());
    int block = first.double_symbol ? 24 : 12;
    int at = pick == 0 ? 1 : pick == 1 ? block : static_cast<int>(beats.size()) - 1;
    nks_dmrs::change_tag(&beats, at, writer->stray_tag());
    writer->push_samples(beats, second_job, first.double_symbol, false, "tag change to a stray tag");
    writer->samples(second, channel_style(), second_job);
    writer->trail(1);
  }

  // the packet cut short by the next job's own packet
  for (int pick = 0; pick < 2; ++pick) {
    JobOptions options = writer->options(4);
    options.count_min = 2;
    JobSpec first = writer->job(options);
    JobSpec second = writer->job(writer->options(3));
    writer->send(first);
    int second_job = writer->send(second);
    std::vector<SampleBeat> beats = writer->packet(first, channel_style());
    int block = first.double_symbol ? 24 : 12;
    beats.resize(pick == 0 ? block + writer->draw(1, block - 1) : block);
    beats.back().last = false;
    writer->push_samples(beats, second_job, first.double_symbol, false, "packet cut by the next tag");
    writer->samples(second, channel_style(), second_job);
    writer->trail(1);
  }

  // the tag of the job after next, which closes the one between
  JobSpec first = writer->job(writer->options(3));
  JobSpec middle = writer->job(writer->options(3));
  JobSpec last = writer->job(writer->options(3));
  writer->send(first);
  writer->send(middle, "job closed by a younger tag");
  int last_job = writer->send(last);
  std::vector<SampleBeat> beats = writer->packet(first, channel_style());
  beats.resize(std::max(1, static_cast<int>(beats.size()) / 2));
  beats.back().last = false;
  writer->push_samples(beats, last_job, first.double_symbol, false, "packet cut by a younger job's tag");
  writer->samples(last, channel_style(), last_job);
  writer->trail(2);
  writer->raise(nks_dmrs::kErrTag | nks_dmrs::kErrOrphan | nks_dmrs::kErrFraming);
}

void report_hold(Writer* writer) {
  for (int index = 0; index < 80; ++index) {
    if (index % 9 == 4) {
      const auto& faults = nks_dmrs::header_faults();
      faulty_job(writer, faults[writer->draw(0, static_cast<int>(faults.size()) - 1)], true);
      continue;
    }
    JobOptions options = writer->options(1);
    writer->good(writer->job(options), channel_style(writer->draw(5, 30)));
  }
}

void fault_mix(Writer* writer) {
  // at most two jobs left without a sample packet in a row, because they hold
  // queue entries until a younger packet closes them
  const auto& faults = nks_dmrs::header_faults();
  int unpaired = 0;
  for (int round = 0; round < 30; ++round) {
    int pick = writer->draw(0, 9);
    JobOptions options = writer->options(5);
    bool skip = pick == 3 || (pick == 0 && writer->chance(0.2));
    if (skip && unpaired >= 2) pick = 9;
    unpaired = skip && pick != 9 ? unpaired + 1 : 0;
    if (pick == 0) {
      faulty_job(writer, faults[writer->draw(0, static_cast<int>(faults.size()) - 1)], !skip);
    } else if (pick == 1) {
      JobSpec spec = writer->job(options);
      int job = writer->send(spec);
      std::vector<SampleBeat> beats = writer->packet(spec, channel_style());
      nks_dmrs::drop_last(&beats, writer->draw(0, 20), writer->rng);
      writer->push_samples(beats, job, spec.double_symbol, false, "TLAST missing");
      writer->raise(nks_dmrs::kErrFraming);
    } else if (pick == 2) {
      JobSpec spec = writer->job(options);
      int job = writer->send(spec);
      std::vector<SampleBeat> beats = writer->packet(spec, channel_style());
      if (beats.size() > 1) {
        nks_dmrs::early_last(&beats, writer->draw(0, static_cast<int>(beats.size()) - 2));
        writer->raise(nks_dmrs::kErrFraming);
      }
      writer->push_samples(beats, job, spec.double_symbol, false, "TLAST early");
    } else if (pick == 3) {
      writer->send(writer->job(options), "job whose sample packet is skipped");
      writer->raise(nks_dmrs::kErrFraming);
    } else if (pick == 4) {
      JobSpec spec = writer->job(options);
      int job = writer->send(spec);
      writer->push_samples(nks_dmrs::orphan_packet(writer->stray_tag(), writer->draw(1, 30), writer->rng), job,
                           false, false, "orphan packet");
      writer->samples(spec, nks_dmrs::random_style(writer->rng), job);
      writer->raise(nks_dmrs::kErrOrphan);
    } else {
      writer->good(writer->job(options));
    }
  }
  writer->trail(2);
}

struct Entry {
  std::string summary;
  std::function<void(Writer*)> build;
  bool full_rate;
  bool hold_report;
};

const std::map<std::string, Entry>& table() {
  static const std::map<std::string, Entry> kTable = {
      {"ports_type1",
       {"every type 1 port as a one-layer job and inside full-width jobs", [](Writer* w) { ports_of_type(w, false); },
        false, false}},
      {"ports_type2",
       {"every type 2 port as a one-layer job and inside full-width jobs", [](Writer* w) { ports_of_type(w, true); },
        false, false}},
      {"mixed_groups",
       {"ports spread over every CDM group under each scrambling rule, and groups above zero only", mixed_groups,
        false, false}},
      {"common_blocks",
       {"allocations at common blocks 0, 274, 2199 and 2464 to 2473", common_blocks, false, false}},
      {"job_sizes",
       {"one-, two- and 275-block jobs back to back through every smoothing and N0 mode", job_sizes, false, false}},
      {"short_jobs_rate",
       {"one- and two-block jobs at full rate mixing smoothing and N0 modes",
        [](Writer* w) {
          std::vector<int> sizes;
          for (int index = 0; index < 40; ++index) sizes.push_back(w->draw(1, 2));
          stream(w, -1, sizes);
        },
        true, false}},
      {"rate_single",
       {"single-symbol jobs of mixed sizes at full rate", [](Writer* w) { stream(w, 1, rate_sizes(w)); }, true,
        false}},
      {"rate_double",
       {"double-symbol jobs of mixed sizes at full rate", [](Writer* w) { stream(w, 2, rate_sizes(w)); }, true,
        false}},
      {"zero_samples",
       {"all-zero samples in every mode",
        [](Writer* w) { styled(w, {kind_style(SampleKind::kZero)}, 8, 4); }, false, false}},
      {"full_scale",
       {"full-scale sign patterns that pile each group's sum onto one port",
        [](Writer* w) {
          styled(w, {kind_style(SampleKind::kFullScale, Fading::kFlat), kind_style(SampleKind::kFullScale)}, 12, 4);
        },
        false, false}},
      {"saturation",
       {"full-scale patterns with one group without data, clipped inputs and extreme codes", saturation, false,
        false}},
      {"extreme_samples",
       {"extreme and uniform random codes",
        [](Writer* w) { styled(w, {kind_style(SampleKind::kExtreme), kind_style(SampleKind::kRandom)}, 10, 4); },
        false, false}},
      {"channel_styles",
       {"flat, per-block and frequency-selective channels over SNR, level and timing offset", channel_styles, false,
        false}},
      {"random_jobs",
       {"random legal jobs and sample styles",
        [](Writer* w) {
          for (int index = 0; index < 24; ++index) w->good(w->job(w->options(20)));
        },
        false, false}},
      {"header_faults", {"every header check failing alone, each followed by a good job", header_faults, false, false}},
      {"header_fault_skipped",
       {"header-faulty jobs whose sample packets never come, followed by good jobs", header_fault_skipped, false,
        false}},
      {"job_swallowed",
       {"a job packet without TLAST that swallows the next job packet, whose samples become an orphan",
        job_swallowed, false, false}},
      {"sample_last_missing",
       {"sample packets without TLAST, with tails of none to 30 beats, then good jobs", sample_last_missing, false,
        false}},
      {"sample_last_early",
       {"sample packets with TLAST early inside a block, on a block's last beat and on the first beat",
        sample_last_early, false, false}},
      {"sample_skipped", {"jobs whose sample packets are skipped, closed by a younger tag", sample_skipped, false,
                          false}},
      {"orphans", {"orphan packets of stray and finished tags ahead of good packets", orphans, false, false}},
      {"tag_change",
       {"tag changes inside a packet to a stray tag, the next job's tag and a younger job's tag", tag_change, false,
        false}},
      {"report_hold", {"80 one-block jobs with header faults among them", report_hold, false, true}},
      {"fault_mix", {"random faults among good jobs", fault_mix, false, false}},
  };
  return kTable;
}

}  // namespace

const std::vector<std::string>& scenario_names() {
  static const std::vector<std::string> kNames = [] {
    std::vector<std::string> names;
    for (const auto& entry : table()) names.push_back(entry.first);
    return names;
  }();
  return kNames;
}

std::string scenario_summary(const std::string& name) {
  auto found = table().find(name);
  return found == table().end() ? "" : found->second.summary;
}

bool make_scenario(const std::string& name, const Build& build, uint64_t seed, Scenario* scenario) {
  auto found = table().find(name);
  if (found == table().end()) return false;
  *scenario = Scenario();
  scenario->name = name;
  scenario->full_rate = found->second.full_rate;
  scenario->hold_report = found->second.hold_report;
  Writer writer(scenario, build, seed);
  found->second.build(&writer);
  return true;
}

}  // namespace nks_dmrs_tb
