#pragma once

#include <string>
#include <vector>

#include "nks_qrd_model.h"

namespace nks_qrd {

struct CaseVector {
  int16_t y[8][2];      // [antenna]{re, im}, zero at and above the context's antennas
  int symbols[4][2];    // odd-integer symbols [channel layer]{re, im}
  bool last;            // set on the context's last vector
};

struct Case {
  std::string build;    // large or small
  std::string where;    // file and line of the context
  ContextInput input;   // h zero outside m x n
  double snr_db;
  std::vector<CaseVector> vectors;
};

// Reads a case file. Any line it cannot parse throws std::runtime_error.
std::vector<Case> read_cases(const std::string& path);

}  // namespace nks_qrd
