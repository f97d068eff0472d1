#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace nks_dmrs {

// c(first) to c(first + length - 1), stepped one bit at a time from n = 0
std::vector<uint8_t> gold_serial(uint32_t c_init, uint64_t first, size_t length);
uint32_t c_init(int slot, int symbol, int nid, int scid, int lambda);

}  // namespace nks_dmrs
