// Bit-accurate model of the estimator correlators and the skew solver.
#ifndef MTH_EST_MODEL_H
#define MTH_EST_MODEL_H

#include <cstdint>
#include <vector>

namespace mth {

// Tap sideband of one cycle, field for field as in mth_side_t
struct TapSide {
  bool valid, clean, bypass, est, acc_g0, acc_g1, late, blk_last, commit_g0, commit_g1;
};

struct BlockSums {
  std::vector<int64_t> d;     // M-1 entries, d_1 first
  int64_t r;                  // R'ss
  std::vector<uint32_t> cnt;  // M entries: d_1..d_{M-1}, then R
  int64_t u = 0;              // U of the quality check, 56 bits, no count
};

class XcorrModel {
 public:
  explicit XcorrModel(int m);
  void reset();
  // One tap cycle of 2M lanes. Returns true when the cycle closed a block.
  bool cycle(const int32_t* y, const uint8_t* ovr, const TapSide& side);
  const BlockSums& block() const;

 private:
  int m_;
  std::vector<int64_t> sum_;  // d_1..d_{M-1}, then R
  std::vector<uint32_t> count_;
  int64_t pairs_;  // U
  BlockSums block_;
  int32_t prev_y_;  // channel M of the previous tap cycle's group 1
  bool prev_good_;
};

// Steps in loop-state LSBs, M entries with entry 0 zero
std::vector<int32_t> solve_steps(int m, const BlockSums& b, int mu_k);

// N = M * inverse(Gamma), (M-1) x (M-1), exact
std::vector<std::vector<int>> n_matrix(int m);

int recip_entry(int f);

// Shared constants of the estimator arithmetic
constexpr int kAccW = 48;
constexpr int kPairW = 56;  // U
constexpr int kDtStateW = 24;
constexpr int kDtW = 18;

int64_t sat_signed(__int128 v, int width);

}  // namespace mth

#endif
