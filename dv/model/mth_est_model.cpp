// Bit-accurate model of the estimator correlators and the skew solver.
#include <algorithm>
#include "mth_est_model.h"

#include <cstdlib>
#include <numeric>
#include <stdexcept>
#include <string>

namespace mth {

int64_t sat_signed(__int128 v, int width) {
  const __int128 hi = (static_cast<__int128>(1) << (width - 1)) - 1;
  const __int128 lo = -(static_cast<__int128>(1) << (width - 1));
  if (v > hi) return static_cast<int64_t>(hi);
  if (v < lo) return static_cast<int64_t>(lo);
  return static_cast<int64_t>(v);
}

static int log2_exact(int m) {
  int l = 0;
  while ((1 << l) < m) ++l;
  if ((1 << l) != m) throw std::invalid_argument("M must be a power of two");
  return l;
}

// CORRELATORS

XcorrModel::XcorrModel(int m) : m_(m) {
  if (m < 4 || m > 16) throw std::invalid_argument("M out of range");
  log2_exact(m);
  reset();
}

void XcorrModel::reset() {
  sum_.assign(m_, 0);
  count_.assign(m_, 0);
  pairs_ = 0;
  block_.d.assign(m_ - 1, 0);
  block_.r = 0;
  block_.cnt.assign(m_, 0);
  block_.u = 0;
  prev_y_ = 0;
  prev_good_ = false;
}

bool XcorrModel::cycle(const int32_t* y, const uint8_t* ovr, const TapSide& side) {
  std::vector<__int128> add(m_, 0);
  std::vector<uint32_t> inc(m_, 0);
  __int128 add_pairs = 0;

  for (int group = 0; group < 2; ++group) {
    // y(0) of group 0 is channel M of the previous cycle's group 1
    std::vector<int64_t> v(m_ + 1);
    std::vector<bool> good(m_ + 1);
    if (group == 0) {
      v[0] = prev_y_;
      good[0] = prev_good_;
    } else {
      v[0] = y[m_ - 1];
      good[0] = side.clean && !ovr[m_ - 1];
    }
    for (int c = 1; c <= m_; ++c) {
      const int lane = group * m_ + c - 1;
      v[c] = y[lane];
      good[c] = side.clean && !ovr[lane];
    }

    const bool accumulate = group == 0 ? side.acc_g0 : side.acc_g1;
    if (!accumulate) continue;

    for (int k = 1; k <= m_ - 1; ++k) {
      if (good[k - 1] && good[k] && good[k + 1]) {
        add[k - 1] += static_cast<__int128>(v[k]) * (v[k + 1] - v[k - 1]);
        inc[k - 1] += 1;
      }
    }
    if (good[1] && good[2] && good[3]) {
      add[m_ - 1] += static_cast<__int128>(v[1]) * (v[3] - v[1]);
      inc[m_ - 1] += 1;
    }
    for (int k = 1; k <= m_; ++k) {
      if (good[k - 1] && good[k]) {
        const __int128 pair = v[k - 1] + v[k];
        add_pairs += pair * pair;
      }
    }
  }

  // Both groups of a cycle enter the sum together, then saturate
  for (int k = 0; k < m_; ++k) {
    sum_[k] = sat_signed(static_cast<__int128>(sum_[k]) + add[k], kAccW);
    count_[k] += inc[k];
  }
  pairs_ = sat_signed(static_cast<__int128>(pairs_) + add_pairs, kPairW);

  prev_y_ = y[2 * m_ - 1];
  prev_good_ = side.clean && !ovr[2 * m_ - 1];

  if (!side.blk_last) return false;

  for (int k = 0; k < m_ - 1; ++k) block_.d[k] = sum_[k];
  block_.r = sum_[m_ - 1];
  block_.cnt = count_;
  block_.u = pairs_;
  sum_.assign(m_, 0);
  count_.assign(m_, 0);
  pairs_ = 0;
  return true;
}

const BlockSums& XcorrModel::block() const { return block_; }

// SOLVER

int recip_entry(int f) {
  // floor(2^13 / (1 + (f + 1/2)/64) + 1/2) = floor((2^21 + q) / (2q)), q = 129 + 2f
  const int64_t q = 129 + 2 * static_cast<int64_t>(f);
  return static_cast<int>(((int64_t{1} << 21) + q) / (2 * q));
}

std::vector<int32_t> solve_steps(int m, const BlockSums& b, int mu_k) {
  const int log2m = log2_exact(m);
  const std::vector<std::vector<int>> n = n_matrix(m);
  std::vector<int32_t> step(m, 0);
  if (b.r == 0) return step;

  // Count balance rule of the Solver section
  if (!b.cnt.empty()) {
    uint32_t cnt_min = b.cnt[0];
    uint32_t cnt_max = b.cnt[0];
    for (uint32_t c : b.cnt) {
      cnt_min = std::min(cnt_min, c);
      cnt_max = std::max(cnt_max, c);
    }
    if (cnt_min < cnt_max - cnt_max / 8) return step;
  }

  const __int128 mag = b.r < 0 ? -static_cast<__int128>(b.r) : static_cast<__int128>(b.r);
  int e = 0;
  while ((mag >> (e + 1)) != 0) ++e;
  int f;
  if (e >= 6) {
    f = static_cast<int>((mag >> (e - 6)) & 63);
  } else {
    f = static_cast<int>((mag << (6 - e)) & 63);
  }
  const int sh = 26 - mu_k - log2m - 13 - e;
  const int recip = recip_entry(f);

  for (int c = 2; c <= m; ++c) {
    __int128 num = 0;
    for (int k = 0; k < m - 1; ++k) {
      num += static_cast<__int128>(n[c - 2][k]) * b.d[k];
    }
    __int128 p = num * recip;
    if (b.r > 0) p = -p;
    __int128 shifted;
    if (sh >= 0) {
      shifted = p * (static_cast<__int128>(1) << sh);
    } else {
      const int right = -sh;
      shifted = (p + (static_cast<__int128>(1) << (right - 1))) >> right;
    }
    step[c - 1] = static_cast<int32_t>(sat_signed(shifted, kDtStateW));
  }
  return step;
}

// GAMMA INVERSE

namespace {

struct Rational {
  __int128 num;
  __int128 den;  // always positive
};

__int128 gcd128(__int128 a, __int128 b) {
  if (a < 0) a = -a;
  if (b < 0) b = -b;
  while (b != 0) {
    const __int128 t = a % b;
    a = b;
    b = t;
  }
  return a;
}

Rational make(__int128 num, __int128 den) {
  if (den == 0) throw std::domain_error("zero denominator");
  if (den < 0) {
    num = -num;
    den = -den;
  }
  const __int128 g = gcd128(num, den);
  if (g > 1) {
    num /= g;
    den /= g;
  }
  return {num, den};
}

Rational sub(Rational a, Rational b) {
  return make(a.num * b.den - b.num * a.den, a.den * b.den);
}

Rational mul(Rational a, Rational b) { return make(a.num * b.num, a.den * b.den); }

Rational divide(Rational a, Rational b) { return make(a.num * b.den, a.den * b.num); }

}  // namespace

std::vector<std::vector<int>> n_matrix(int m) {
  if (m < 3) throw std::invalid_argument("M must be 3 or more");
  const int size = m - 1;

  // Auxiliary (M-1) x M matrix from cyclic right shifts of [2, -1, 0, ..., 0, -1]
  std::vector<int> base(m, 0);
  base[0] = 2;
  base[1] = -1;
  base[m - 1] = -1;
  std::vector<std::vector<Rational>> gamma(size, std::vector<Rational>(size));
  for (int row = 0; row < size; ++row) {
    for (int col = 1; col < m; ++col) {
      const int value = base[((col - row) % m + m) % m];
      gamma[row][col - 1] = make(value, 1);
    }
  }

  // Gauss-Jordan on [Gamma | I]
  std::vector<std::vector<Rational>> inv(size, std::vector<Rational>(size));
  for (int row = 0; row < size; ++row) {
    for (int col = 0; col < size; ++col) inv[row][col] = make(row == col ? 1 : 0, 1);
  }
  for (int col = 0; col < size; ++col) {
    int pivot = col;
    while (pivot < size && gamma[pivot][col].num == 0) ++pivot;
    if (pivot == size) throw std::domain_error("Gamma is singular");
    std::swap(gamma[pivot], gamma[col]);
    std::swap(inv[pivot], inv[col]);
    const Rational lead = gamma[col][col];
    for (int k = 0; k < size; ++k) {
      gamma[col][k] = divide(gamma[col][k], lead);
      inv[col][k] = divide(inv[col][k], lead);
    }
    for (int row = 0; row < size; ++row) {
      if (row == col || gamma[row][col].num == 0) continue;
      const Rational factor = gamma[row][col];
      for (int k = 0; k < size; ++k) {
        gamma[row][k] = sub(gamma[row][k], mul(factor, gamma[col][k]));
        inv[row][k] = sub(inv[row][k], mul(factor, inv[col][k]));
      }
    }
  }

  // N = M * inverse must be integer
  std::vector<std::vector<int>> n(size, std::vector<int>(size));
  for (int row = 0; row < size; ++row) {
    for (int col = 0; col < size; ++col) {
      const Rational scaled = mul(inv[row][col], make(m, 1));
      if (scaled.den != 1) {
        throw std::domain_error("M * inverse(Gamma) is not integer at row " +
                                std::to_string(row) + " column " + std::to_string(col));
      }
      n[row][col] = static_cast<int>(scaled.num);
    }
  }
  return n;
}

}  // namespace mth
