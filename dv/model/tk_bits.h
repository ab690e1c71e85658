// =============================================================================
// tk_bits.h : bit-field access on packed structure words
// =============================================================================
#pragma once

#include <cstdint>

namespace tkm {

// Words are 32 bits, least significant word first, as Verilator stores them
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1u) {
      words[bit >> 5] |= mask;
    } else {
      words[bit >> 5] &= ~mask;
    }
  }
}

inline uint64_t get_bits64(uint64_t word, int lsb, int width) {
  return (word >> lsb) & (width >= 64 ? ~0ull : ((1ull << width) - 1));
}

inline void set_bits64(uint64_t* word, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  *word = (*word & ~mask) | ((value << lsb) & mask);
}

}  // namespace tkm
