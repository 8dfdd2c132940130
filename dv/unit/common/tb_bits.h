// Field access on Verilator port values of any width.
#ifndef TB_BITS_H
#define TB_BITS_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <type_traits>

#include "verilated.h"

namespace tb {

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put(T& sig, int lsb, int width,
                                                               uint64_t value) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  uint64_t word = static_cast<uint64_t>(sig);
  word &= ~(mask << lsb);
  word |= (value & mask) << lsb;
  sig = static_cast<T>(word);
}

template <std::size_t N>
void put(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    const EData one = EData{1} << (pos % 32);
    if ((value >> bit) & 1) {
      sig[pos / 32] |= one;
    } else {
      sig[pos / 32] &= ~one;
    }
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& sig, int lsb,
                                                                         int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  return (static_cast<uint64_t>(sig) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    value |= static_cast<uint64_t>((sig[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

// Failure count shared by every check of one testbench
struct Checker {
  long failures = 0;
  long checks = 0;
  long reported = 0;

  bool expect(bool ok, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
};

inline bool Checker::expect(bool ok, const char* fmt, ...) {
  ++checks;
  if (ok) return true;
  ++failures;
  if (reported < 40) {
    ++reported;
    va_list args;
    va_start(args, fmt);
    std::fputs("FAIL ", stdout);
    std::vprintf(fmt, args);
    std::fputc('\n', stdout);
    va_end(args);
  }
  return false;
}

}  // namespace tb

#endif
