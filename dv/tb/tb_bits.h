// Bit access on model ports

#ifndef TB_BITS_H
#define TB_BITS_H

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tb {

inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// Scalar ports (CData, SData, IData, QData)
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void put_bits(T& port, int lsb, int width, uint64_t value) {
  const uint64_t mask = low_mask(width) << lsb;
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~mask) | ((value << lsb) & mask);
  port = static_cast<T>(word);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint64_t get_bits(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & low_mask(width);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void put_byte(T& port, int index, uint8_t value) {
  put_bits(port, index * 8, 8, value);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint8_t get_byte(const T& port, int index) {
  return static_cast<uint8_t>(get_bits(port, index * 8, 8));
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline bool get_bit(const T& port, int index) {
  return get_bits(port, index, 1) != 0;
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void clear_all(T& port) {
  port = 0;
}

// Wide ports
template <std::size_t N>
inline void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1ull) {
      port[bit / 32] |= mask;
    } else {
      port[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    if ((port[bit / 32] >> (bit % 32)) & 1u) value |= 1ull << i;
  }
  return value;
}

template <std::size_t N>
inline void put_byte(VlWide<N>& port, int index, uint8_t value) {
  const int shift = (index % 4) * 8;
  port[index / 4] = (port[index / 4] & ~(0xFFu << shift)) | (static_cast<uint32_t>(value) << shift);
}

template <std::size_t N>
inline uint8_t get_byte(const VlWide<N>& port, int index) {
  return static_cast<uint8_t>(port[index / 4] >> ((index % 4) * 8));
}

template <std::size_t N>
inline bool get_bit(const VlWide<N>& port, int index) {
  return ((port[index / 32] >> (index % 32)) & 1u) != 0;
}

template <std::size_t N>
inline void clear_all(VlWide<N>& port) {
  for (std::size_t i = 0; i < N; ++i) port[i] = 0;
}

}  // namespace tb

#endif
