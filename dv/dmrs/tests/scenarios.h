#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "stimulus.h"

namespace nks_dmrs_tb {

struct ScenarioJob {
  std::vector<nks_dmrs::Beat> beats;
  bool header_fault = false;
  std::string note;
};

// Offered once job packet `after` has ended at an earlier edge. A packet cut
// short by a tag change ends without TLAST and runs straight into the next one.
struct ScenarioSamples {
  std::vector<nks_dmrs::SampleBeat> beats;
  int after = -1;
  int block_beats = 12;
  // every beat belongs to its own job in order
  bool clean = true;
  std::string note;
};

// Job packets and sample packets each go out in list order, on their own streams.
struct Scenario {
  std::string name;
  std::vector<ScenarioJob> jobs;
  std::vector<ScenarioSamples> samples;
  // inputs offered every cycle with outputs ready, for the rate figure
  bool full_rate = false;
  // built for long holds of the report port
  bool hold_report = false;
  // ERR bits that the scenario raises at the least
  uint32_t err = 0;
};

const std::vector<std::string>& scenario_names();
std::string scenario_summary(const std::string& name);
// false for an unknown name; fault-free scenarios stay legal for the build
bool make_scenario(const std::string& name, const nks_dmrs::Build& build, uint64_t seed, Scenario* scenario);

}  // namespace nks_dmrs_tb
