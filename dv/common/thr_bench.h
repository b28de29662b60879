// Unit testbench helpers
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>

#include "verilated.h"

namespace thr {

// Bit fields of wide signals
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

inline void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& wide, int lsb, int width) {
  return get_bits(&wide[0], lsb, width);
}

template <std::size_t N>
void put_bits(VlWide<N>& wide, int lsb, int width, uint64_t value) {
  put_bits(&wide[0], lsb, width, value);
}

// Seed of a +seed= argument, 1 without one
inline uint32_t seed_plusarg(int argc, char** argv) {
  uint32_t seed = 1;
  for (int arg = 1; arg < argc; ++arg) {
    const std::string text = argv[arg];
    if (text.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(text.substr(6)));
  }
  return seed;
}

}  // namespace thr
