#ifndef TIC_PORT_BITS_H
#define TIC_PORT_BITS_H

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

// port access for wide and narrow signals
template <std::size_t N>
void put_bits(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      sig[bit / 32] |= mask;
    } else {
      sig[bit / 32] &= ~mask;
    }
  }
}

template <typename T>
std::enable_if_t<std::is_integral_v<T>> put_bits(T& sig, int lsb, int width, uint64_t value) {
  const uint64_t mask = ((width == 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  sig = static_cast<T>((static_cast<uint64_t>(sig) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((sig[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

template <typename T>
std::enable_if_t<std::is_integral_v<T>, uint64_t> get_bits(const T& sig, int lsb, int width) {
  return (static_cast<uint64_t>(sig) >> lsb) & ((1ull << width) - 1);
}

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (1ull << width) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

#endif
