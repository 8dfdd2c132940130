// Bit fields of Verilator port values of any width.
#ifndef TB_PORT_H
#define TB_PORT_H

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tbport {

inline uint64_t mask(int w) { return w >= 64 ? ~uint64_t{0} : ((uint64_t{1} << w) - 1); }

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put(T& sig, int lsb, int w, uint64_t v) {
  uint64_t word = static_cast<uint64_t>(sig);
  word &= ~(mask(w) << lsb);
  word |= (v & mask(w)) << lsb;
  sig = static_cast<T>(word);
}

template <std::size_t N>
void put(VlWide<N>& sig, int lsb, int w, uint64_t v) {
  for (int i = 0; i < w; ++i) {
    const int pos = lsb + i;
    const EData one = EData{1} << (pos % 32);
    if ((v >> i) & 1) {
      sig[pos / 32] |= one;
    } else {
      sig[pos / 32] &= ~one;
    }
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& sig, int lsb,
                                                                        int w) {
  return (static_cast<uint64_t>(sig) >> lsb) & mask(w);
}

template <std::size_t N>
uint64_t get(const VlWide<N>& sig, int lsb, int w) {
  uint64_t v = 0;
  for (int i = 0; i < w; ++i) {
    const int pos = lsb + i;
    if ((sig[pos / 32] >> (pos % 32)) & 1) v |= uint64_t{1} << i;
  }
  return v;
}

inline int64_t sext(uint64_t v, int w) {
  v &= mask(w);
  if ((v >> (w - 1)) & 1) v |= ~mask(w);
  return static_cast<int64_t>(v);
}

}  // namespace tbport

#endif
