#include <exception>

#include "common.h"
#include "qrd_cases.h"
#include "tests.h"

namespace nks_qrd_tb {

// channels and received vectors drawn with NumPy, in the order of the case file
void case_test(Bench* bench, const Options& options) {
  traffic_from(bench, options);
  std::string path = options.text("cases", "");
  std::vector<nks_qrd::Case> cases;
  try {
    cases = nks_qrd::read_cases(path);
  } catch (const std::exception& error) {
    bench->check(false, error.what());
    return;
  }
  bench->check(!cases.empty(), path + " holds no context");
  std::string build = bench->build.layers == nks_qrd::build_large().layers ? "large" : "small";
  Scenario& scenario = bench->scenario;
  for (const nks_qrd::Case& entry : cases) {
    if (entry.build != build) {
      bench->check(false, entry.where + " is a case for the " + entry.build + " build");
      return;
    }
    int packet = static_cast<int>(scenario.packets.size());
    scenario.packets.push_back(make_packet(bench->build, entry.input, &bench->rng));
    for (const nks_qrd::CaseVector& sent : entry.vectors) {
      VectorItem vector = random_vector(static_cast<uint8_t>(entry.input.tag), sent.last, &bench->rng);
      for (int antenna = 0; antenna < entry.input.antennas; ++antenna) {
        set_entry(&vector, antenna, sent.y[antenna][0], sent.y[antenna][1]);
      }
      vector.packet = packet;
      scenario.vectors.push_back(vector);
    }
  }
  check_encoding(bench);
  bench->reset(3);
  run_traffic(bench, background_from(options), 200000);
  finish(bench, true);
}

}  // namespace nks_qrd_tb
