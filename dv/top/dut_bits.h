#ifndef DUT_BITS_H
#define DUT_BITS_H

#include <cstdint>
#include <type_traits>

#include "verilated.h"

// PACKED PORT FIELDS
// The top packs every per-port and per-PC signal, so field i of width w sits at bit i * w. Verilator
// holds narrow vectors in integers and wide ones in VlWide.
template <typename T>
inline typename std::enable_if<std::is_integral<T>::value>::type put_bits(T& sig, int lsb, int width,
                                                                          uint64_t value) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  sig = T((uint64_t(sig) & ~(mask << lsb)) | ((value & mask) << lsb));
}

template <typename T>
inline typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T& sig, int lsb,
                                                                                    int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (uint64_t(sig) >> lsb) & mask;
}

template <std::size_t N>
inline void put_bits(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    uint32_t& word = sig[size_t(bit / 32)];
    if ((value >> i) & 1) {
      word |= 1u << (bit % 32);
    } else {
      word &= ~(1u << (bit % 32));
    }
  }
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= uint64_t((sig[size_t(bit / 32)] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <std::size_t N>
inline void put_words(VlWide<N>& sig, int first_word, int count, const uint32_t* src) {
  for (int i = 0; i < count; i++) sig[size_t(first_word + i)] = src[i];
}

template <std::size_t N>
inline void get_words(const VlWide<N>& sig, int first_word, int count, uint32_t* dst) {
  for (int i = 0; i < count; i++) dst[i] = sig[size_t(first_word + i)];
}

#endif
