#pragma once

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

// field access on verilated ports of any width

inline uint64_t field_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
inline void set_field(T& port, int lsb, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "integral port");
  uint64_t mask = field_mask(width);
  uint64_t word = static_cast<uint64_t>(port);
  word &= ~(mask << lsb);
  word |= (value & mask) << lsb;
  port = static_cast<T>(word);
}

template <typename T>
inline uint64_t get_field(const T& port, int lsb, int width) {
  static_assert(std::is_integral<T>::value, "integral port");
  return (static_cast<uint64_t>(port) >> lsb) & field_mask(width);
}

template <std::size_t N>
inline void set_field(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width;) {
    int bit = lsb + i;
    int word = bit / 32;
    int offset = bit % 32;
    int take = 32 - offset;
    if (take > width - i) take = width - i;
    uint32_t mask = static_cast<uint32_t>(field_mask(take)) << offset;
    uint32_t part = static_cast<uint32_t>((value >> i) & field_mask(take)) << offset;
    port[word] = (port[word] & ~mask) | part;
    i += take;
  }
}

template <std::size_t N>
inline uint64_t get_field(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width;) {
    int bit = lsb + i;
    int word = bit / 32;
    int offset = bit % 32;
    int take = 32 - offset;
    if (take > width - i) take = width - i;
    uint64_t part = (static_cast<uint64_t>(port[word]) >> offset) & field_mask(take);
    value |= part << i;
    i += take;
  }
  return value;
}

template <typename T>
inline void assign_port(T& port, uint64_t value) {
  port = static_cast<T>(value);
}

// 256-bit data beats, bytes 0 to 31 of one half line
template <std::size_t N>
inline void set_beat(VlWide<N>& port, const uint8_t* bytes) {
  for (int w = 0; w < 8; ++w) {
    uint32_t v = 0;
    for (int b = 0; b < 4; ++b) v |= static_cast<uint32_t>(bytes[w * 4 + b]) << (8 * b);
    port[w] = v;
  }
}

template <std::size_t N>
inline void get_beat(const VlWide<N>& port, uint8_t* bytes) {
  for (int w = 0; w < 8; ++w)
    for (int b = 0; b < 4; ++b) bytes[w * 4 + b] = static_cast<uint8_t>(port[w] >> (8 * b));
}
