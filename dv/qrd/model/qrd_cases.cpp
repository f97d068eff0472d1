#include "qrd_cases.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace nks_qrd {

namespace {

[[noreturn]] void fail(const std::string& where, const std::string& what) {
  throw std::runtime_error(where + ": " + what);
}

template <typename T>
T take(std::istringstream& words, const std::string& where, const char* what) {
  T value{};
  if (!(words >> value)) fail(where, std::string("missing or bad ") + what);
  return value;
}

int16_t take_part(std::istringstream& words, const std::string& where) {
  const long value = take<long>(words, where, "entry");
  if (value < -32768 || value > 32767) fail(where, "entry outside 16 bits");
  return static_cast<int16_t>(value);
}

void expect_end(std::istringstream& words, const std::string& where) {
  std::string extra;
  if (words >> extra) fail(where, "unexpected text '" + extra + "'");
}

}  // namespace

std::vector<Case> read_cases(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error(path + ": cannot open");

  std::vector<Case> cases;
  std::string build;
  bool format_seen = false;
  bool in_context = false;
  bool h_seen = false;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    const std::string where = path + ":" + std::to_string(number);
    std::istringstream words(line);
    std::string keyword;
    if (!(words >> keyword) || keyword[0] == '#') continue;

    if (!format_seen) {
      if (keyword != "nks_qrd-cases" || take<int>(words, where, "format version") != 1) {
        fail(where, "not a case file of format 1");
      }
      expect_end(words, where);
      format_seen = true;
    } else if (keyword == "build") {
      build = take<std::string>(words, where, "build");
      if (build != "large" && build != "small") fail(where, "unknown build " + build);
      expect_end(words, where);
    } else if (keyword == "context") {
      if (in_context) fail(where, "context inside a context");
      if (build.empty()) fail(where, "context before the build line");
      Case entry{};
      entry.build = build;
      entry.where = where;
      ContextInput& input = entry.input;
      input.tag = take<int>(words, where, "tag");
      input.layers = take<int>(words, where, "layers");
      input.antennas = take<int>(words, where, "antennas");
      input.k = take<int>(words, where, "k");
      input.prune = take<int>(words, where, "prune");
      input.clip = take<int>(words, where, "clip");
      input.mmse = take<int>(words, where, "mmse") != 0;
      input.sort = take<int>(words, where, "sort") != 0;
      for (int l = 0; l < 4; ++l) input.mods[l] = take<int>(words, where, "modulation");
      input.n0_code = static_cast<uint32_t>(take<unsigned long>(words, where, "N0 code"));
      const std::string alphas = take<std::string>(words, where, "alphas");
      try {
        input.alphas = std::stoull(alphas, nullptr, 0);
      } catch (const std::exception&) {
        fail(where, "bad alphas " + alphas);
      }
      entry.snr_db = take<double>(words, where, "SNR");
      expect_end(words, where);
      const Build limits = build == "large" ? build_large() : build_small();
      if (input.layers < 1 || input.layers > limits.layers || input.antennas < 1 ||
          input.antennas > limits.antennas) {
        fail(where, "layers or antennas outside the build");
      }
      cases.push_back(entry);
      in_context = true;
      h_seen = false;
    } else if (keyword == "h") {
      if (!in_context || h_seen) fail(where, "h line out of place");
      ContextInput& input = cases.back().input;
      for (int a = 0; a < input.antennas; ++a) {
        for (int l = 0; l < input.layers; ++l) {
          input.h[a][l][0] = take_part(words, where);
          input.h[a][l][1] = take_part(words, where);
        }
      }
      expect_end(words, where);
      h_seen = true;
    } else if (keyword == "y") {
      if (!in_context || !h_seen) fail(where, "y line out of place");
      const ContextInput& input = cases.back().input;
      CaseVector vector{};
      for (int a = 0; a < input.antennas; ++a) {
        vector.y[a][0] = take_part(words, where);
        vector.y[a][1] = take_part(words, where);
      }
      for (int l = 0; l < input.layers; ++l) {
        for (int part = 0; part < 2; ++part) {
          const int symbol = take<int>(words, where, "symbol");
          const int top = (1 << input.mods[l]) - 1;
          if (symbol % 2 == 0 || symbol < -top || symbol > top) fail(where, "symbol outside the constellation");
          vector.symbols[l][part] = symbol;
        }
      }
      expect_end(words, where);
      cases.back().vectors.push_back(vector);
    } else if (keyword == "end") {
      if (!in_context || !h_seen) fail(where, "end out of place");
      expect_end(words, where);
      if (cases.back().vectors.empty()) fail(where, "context without vectors");
      cases.back().vectors.back().last = true;
      in_context = false;
    } else {
      fail(where, "unknown line '" + keyword + "'");
    }
  }
  if (!format_seen) throw std::runtime_error(path + ": empty case file");
  if (in_context) throw std::runtime_error(path + ": last context has no end line");
  return cases;
}

}  // namespace nks_qrd
