// Copies between Verilator ports of any width and vectors of 32-bit words, least significant first.
#pragma once
#include <cstddef>
#include <cstdint>
#include <type_traits>
#include <vector>

#include "verilated.h"

template <typename Port>
std::enable_if_t<std::is_integral<Port>::value> put_words(Port& port,
                                                          const std::vector<uint32_t>& words) {
  uint64_t value = words.empty() ? 0 : words[0];
  if (sizeof(Port) > 4 && words.size() > 1) value |= static_cast<uint64_t>(words[1]) << 32;
  port = static_cast<Port>(value);
}

template <std::size_t N>
void put_words(VlWide<N>& port, const std::vector<uint32_t>& words) {
  for (std::size_t index = 0; index < N; ++index)
    port[index] = index < words.size() ? words[index] : 0;
}

template <typename Port>
std::enable_if_t<std::is_integral<Port>::value, std::vector<uint32_t>> get_words(const Port& port,
                                                                               std::size_t count) {
  std::vector<uint32_t> words(count, 0);
  const uint64_t value = port;
  if (count > 0) words[0] = static_cast<uint32_t>(value);
  if (count > 1) words[1] = static_cast<uint32_t>(value >> 32);
  return words;
}

template <std::size_t N>
std::vector<uint32_t> get_words(const VlWide<N>& port, std::size_t count) {
  std::vector<uint32_t> words(count, 0);
  for (std::size_t index = 0; index < count && index < N; ++index) words[index] = port[index];
  return words;
}

// Bits [low, low+width) of a word vector, width at most 32.
inline uint32_t word_field(const std::vector<uint32_t>& words, unsigned low, unsigned width) {
  uint32_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned pos = low + bit;
    if (pos / 32 < words.size() && ((words[pos / 32] >> (pos % 32)) & 1u)) value |= 1u << bit;
  }
  return value;
}
