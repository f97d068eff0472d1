#include "gold_serial.h"

namespace nks_dmrs {

std::vector<uint8_t> gold_serial(uint32_t c_init, uint64_t first, size_t length) {
  const uint64_t total = first + length + 1600 + 31;
  std::vector<uint8_t> x1(total, 0);
  std::vector<uint8_t> x2(total, 0);
  x1[0] = 1;
  for (int i = 0; i < 31; ++i) x2[i] = (c_init >> i) & 1;
  for (uint64_t n = 0; n + 31 < total; ++n) {
    x1[n + 31] = x1[n + 3] ^ x1[n];
    x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n];
  }

  std::vector<uint8_t> c(length);
  for (size_t i = 0; i < length; ++i) c[i] = x1[first + i + 1600] ^ x2[first + i + 1600];
  return c;
}

uint32_t c_init(int slot, int symbol, int nid, int scid, int lambda) {
  const uint64_t two17 = uint64_t{1} << 17;
  const uint64_t value = two17 * (14 * uint64_t(slot) + uint64_t(symbol) + 1) * (2 * uint64_t(nid) + 1) +
                         two17 * uint64_t(lambda) + 2 * uint64_t(nid) + uint64_t(scid);
  return static_cast<uint32_t>(value % (uint64_t{1} << 31));
}

}  // namespace nks_dmrs
