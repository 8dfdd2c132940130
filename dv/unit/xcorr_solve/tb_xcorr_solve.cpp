// Unit testbench of mth_xcorr and mth_solve against the estimator model, and of U against its own sum.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_xcorr_solve_tb.h"
#include "mth_est_model.h"
#include "tb_bits.h"
#include "verilated.h"

#ifndef TB_M
#error "TB_M must give the channel count"
#endif

namespace {

constexpr int M = TB_M;
constexpr int LANES = 2 * M;
constexpr int OUT_W = 16;
constexpr int ACC_W = 48;
constexpr int U_W = 56;
constexpr int CNT_W = 17;
constexpr int STEP_W = 24;
constexpr int BLK_DONE_LIMIT = 40;
constexpr int SOLVE_LIMIT = 250;

int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

struct Tap {
  int32_t y[LANES] = {};
  uint8_t ovr[LANES] = {};
  mth::TapSide side = {};
};

// U = sum over accumulated frames of (y(m-1) + y(m))^2 for m = 1 to M, a pair
// only when both samples are good, both groups of a cycle added before the
// 56-bit saturation at 2^55 - 1. Kept here apart from the estimator model.
class PairPower {
 public:
  static constexpr int64_t kMax = (int64_t{1} << (U_W - 1)) - 1;

  void reset() {
    sum_ = 0;
    block_ = 0;
    prev_y_ = 0;
    prev_good_ = false;
    saturated_ = false;
  }

  void cycle(const Tap& tap) {
    int64_t add = 0;
    for (int group = 0; group < 2; ++group) {
      const bool accumulate = tap.side.est && (group == 0 ? tap.side.acc_g0 : tap.side.acc_g1);
      int64_t before = group == 0 ? prev_y_ : tap.y[M - 1];
      bool before_good = group == 0 ? prev_good_ : good(tap, M - 1);
      for (int m = 1; m <= M; ++m) {
        const int lane = group * M + m - 1;
        const int64_t pair = before + tap.y[lane];
        if (accumulate && before_good && good(tap, lane)) add += pair * pair;
        before = tap.y[lane];
        before_good = good(tap, lane);
      }
    }
    sum_ = std::min(sum_ + add, kMax);
    saturated_ = saturated_ || sum_ == kMax;
    prev_y_ = tap.y[LANES - 1];
    prev_good_ = good(tap, LANES - 1);
    if (tap.side.blk_last) {
      block_ = sum_;
      sum_ = 0;
    }
  }

  int64_t block() const { return block_; }
  bool saturated() const { return saturated_; }

 private:
  static bool good(const Tap& tap, int lane) { return tap.side.clean && !tap.ovr[lane]; }

  int64_t sum_ = 0;
  int64_t block_ = 0;
  int64_t prev_y_ = 0;
  bool prev_good_ = false;
  bool saturated_ = false;
};

class Bench {
 public:
  explicit Bench(tb::Checker& check) : check_(check), model_(M) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmth_xcorr_solve_tb>(context_.get());
    top_->i_clk = 0;
    top_->i_direct = 0;
    top_->i_direct_start = 0;
    top_->i_mu_k = 6;
    drive(Tap{});
    reset(2);
  }

  ~Bench() { top_->final(); }

  // Synchronous reset for the given number of cycles
  void reset(int cycles) {
    top_->i_rst_n = 0;
    for (int i = 0; i < cycles; ++i) tick();
    top_->i_rst_n = 1;
    model_.reset();
    pair_power_.reset();
    block_pending_ = false;
    solve_pending_ = false;
  }

  void set_mu(int mu_k) {
    mu_k_ = mu_k;
    top_->i_mu_k = static_cast<CData>(mu_k);
  }

  // One tap cycle through the RTL and the model
  void step(const Tap& tap) {
    drive(tap);
    pair_power_.cycle(tap);
    if (model_.cycle(tap.y, tap.ovr, tap.side)) {
      check_.expect(!block_pending_, "block closed at cycle %lu before the previous o_blk_done",
                    static_cast<unsigned long>(cycle_));
      block_pending_ = true;
      block_edge_ = cycle_ + 1;
      expected_block_ = model_.block();
      expected_u_ = pair_power_.block();
      ++blocks_closed_;
    }
    tick();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(Tap{});
  }

  // Solver fed directly, result compared with the model
  void solve_direct(const mth::BlockSums& sums, int mu_k, const char* label) {
    top_->i_direct = 1;
    set_mu(mu_k);
    for (int k = 0; k < M - 1; ++k) tb::put(top_->i_direct_d, k * ACC_W, ACC_W, sums.d[k]);
    tb::put(top_->i_direct_r, 0, ACC_W, sums.r);
    for (int k = 0; k < M; ++k) {
      const uint64_t count = k < static_cast<int>(sums.cnt.size()) ? sums.cnt[k] : 0;
      tb::put(top_->i_direct_cnt, k * CNT_W, CNT_W, count);
    }
    top_->i_direct_start = 1;
    solve_pending_ = true;
    solve_edge_ = cycle_ + 1;
    expected_step_ = mth::solve_steps(M, sums, mu_k);
    label_ = label;
    last_step_.clear();
    step(Tap{});
    top_->i_direct_start = 0;
    while (solve_pending_ && cycle_ <= solve_edge_ + SOLVE_LIMIT + 2) step(Tap{});

    // Starts in real use are a block apart, so leave the solver a few idle cycles
    for (int i = 0; i < 8; ++i) step(Tap{});
    top_->i_direct = 0;
  }

  bool settled() const { return !block_pending_ && !solve_pending_; }

  void drain() {
    int guard = 0;
    while (!settled() && guard++ < BLK_DONE_LIMIT + SOLVE_LIMIT + 10) step(Tap{});
  }

  std::vector<int32_t> last_step() const { return last_step_; }
  const mth::XcorrModel& model() const { return model_; }
  const PairPower& pair_power() const { return pair_power_; }
  long blocks_closed() const { return blocks_closed_; }
  long solves_checked() const { return solves_checked_; }

 private:
  void drive(const Tap& tap) {
    for (int lane = 0; lane < LANES; ++lane) {
      tb::put(top_->i_y, lane * OUT_W, OUT_W, static_cast<uint64_t>(tap.y[lane]));
      tb::put(top_->i_ovr, lane, 1, tap.ovr[lane]);
    }
    top_->i_side_valid = tap.side.valid;
    top_->i_side_clean = tap.side.clean;
    top_->i_side_bypass = tap.side.bypass;
    top_->i_side_est = tap.side.est;
    top_->i_side_acc_g0 = tap.side.acc_g0;
    top_->i_side_acc_g1 = tap.side.acc_g1;
    top_->i_side_blk_last = tap.side.blk_last;
    top_->i_side_commit_g0 = tap.side.commit_g0;
    top_->i_side_commit_g1 = tap.side.commit_g1;
  }

  // Inputs settle while the clock is low, so no input changes on the edge.
  void tick() {
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
    observe();
    top_->i_clk = 0;
    top_->eval();
  }

  // Checks on the outputs after each rising edge
  void observe() {
    if (!top_->i_rst_n) return;

    if (top_->o_blk_done) {
      if (check_.expect(block_pending_, "o_blk_done at cycle %lu with no block closed",
                        static_cast<unsigned long>(cycle_))) {
        const uint64_t latency = cycle_ - block_edge_;
        check_.expect(latency <= BLK_DONE_LIMIT, "o_blk_done %lu cycles after the last window cycle",
                      static_cast<unsigned long>(latency));
        compare_block();
        block_pending_ = false;
        if (!top_->i_direct) {
          solve_pending_ = true;
          solve_edge_ = cycle_ + 1;
          expected_step_ = mth::solve_steps(M, expected_block_, mu_k_);
          label_ = "stream block";
        }
      }
    } else if (block_pending_ && cycle_ > block_edge_ + BLK_DONE_LIMIT) {
      check_.expect(false, "no o_blk_done within %d cycles of the block closed at cycle %lu",
                    BLK_DONE_LIMIT, static_cast<unsigned long>(block_edge_));
      block_pending_ = false;
    }

    if (top_->o_solve_done) {
      if (check_.expect(solve_pending_, "o_done at cycle %lu with no solver start",
                        static_cast<unsigned long>(cycle_))) {
        const uint64_t latency = cycle_ - solve_edge_;
        check_.expect(latency <= SOLVE_LIMIT, "solver took %lu cycles",
                      static_cast<unsigned long>(latency));
        compare_step();
        solve_pending_ = false;
      }
    } else if (solve_pending_ && cycle_ > solve_edge_ + SOLVE_LIMIT) {
      check_.expect(false, "%s: no o_done within %d cycles of the start", label_.c_str(),
                    SOLVE_LIMIT);
      solve_pending_ = false;
    }
  }

  void compare_block() {
    for (int k = 0; k < M - 1; ++k) {
      const int64_t seen = tb::sign_extend(tb::get(top_->o_d, k * ACC_W, ACC_W), ACC_W);
      check_.expect(seen == expected_block_.d[k], "block %ld d_%d expected %lld seen %lld",
                    blocks_closed_, k + 1, static_cast<long long>(expected_block_.d[k]),
                    static_cast<long long>(seen));
    }
    const int64_t seen_r = tb::sign_extend(tb::get(top_->o_r, 0, ACC_W), ACC_W);
    check_.expect(seen_r == expected_block_.r, "block %ld R'ss expected %lld seen %lld",
                  blocks_closed_, static_cast<long long>(expected_block_.r),
                  static_cast<long long>(seen_r));
    const int64_t seen_u = static_cast<int64_t>(tb::get(top_->o_u, 0, U_W));
    check_.expect(seen_u == expected_u_, "block %ld U expected %lld seen %lld", blocks_closed_,
                  static_cast<long long>(expected_u_), static_cast<long long>(seen_u));
    for (int k = 0; k < M; ++k) {
      const uint64_t seen = tb::get(top_->o_cnt, k * CNT_W, CNT_W);
      check_.expect(seen == expected_block_.cnt[k], "block %ld count %d expected %u seen %lu",
                    blocks_closed_, k, expected_block_.cnt[k], static_cast<unsigned long>(seen));
    }
  }

  void compare_step() {
    last_step_.assign(M, 0);
    for (int c = 0; c < M; ++c) {
      const int64_t seen = tb::sign_extend(tb::get(top_->o_step, c * STEP_W, STEP_W), STEP_W);
      last_step_[c] = static_cast<int32_t>(seen);
      check_.expect(seen == expected_step_[c], "%s: step of channel %d expected %d seen %lld",
                    label_.c_str(), c + 1, expected_step_[c], static_cast<long long>(seen));
    }
    ++solves_checked_;
  }

  tb::Checker& check_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_xcorr_solve_tb> top_;
  mth::XcorrModel model_;
  PairPower pair_power_;
  int64_t expected_u_ = 0;
  uint64_t cycle_ = 0;
  int mu_k_ = 6;

  bool block_pending_ = false;
  uint64_t block_edge_ = 0;
  mth::BlockSums expected_block_;
  long blocks_closed_ = 0;

  bool solve_pending_ = false;
  uint64_t solve_edge_ = 0;
  std::vector<int32_t> expected_step_;
  std::vector<int32_t> last_step_;
  std::string label_;
  long solves_checked_ = 0;
};

mth::BlockSums empty_sums() {
  mth::BlockSums sums;
  sums.d.assign(M - 1, 0);
  sums.r = 0;
  sums.cnt.assign(M, 0);
  return sums;
}

// GAMMA AND N

void test_n_matrix(tb::Checker& check) {
  const std::vector<std::vector<int>> n = mth::n_matrix(M);

  // Gamma by the cyclic-shift rule, then Gamma * N must be M * I
  std::vector<int> base(M, 0);
  base[0] = 2;
  base[1] = -1;
  base[M - 1] = -1;
  for (int row = 0; row < M - 1; ++row) {
    for (int col = 0; col < M - 1; ++col) {
      long acc = 0;
      for (int k = 0; k < M - 1; ++k) {
        const int gamma = base[((k + 1 - row) % M + M) % M];
        acc += static_cast<long>(gamma) * n[k][col];
      }
      check.expect(acc == (row == col ? M : 0), "(Gamma N)[%d][%d] = %ld", row, col, acc);
    }
  }

  // Inverse from the reference paper, M = 4
  if (M == 4) {
    const double paper[3][3] = {{-0.25, 0.5, 0.25}, {-0.5, 0.0, 0.5}, {-0.75, -0.5, -0.25}};
    for (int row = 0; row < 3; ++row) {
      for (int col = 0; col < 3; ++col) {
        check.expect(n[row][col] == static_cast<int>(std::lround(4 * paper[row][col])),
                     "N[%d][%d] = %d, paper 4*Gamma^-1 = %g", row, col, n[row][col],
                     4 * paper[row][col]);
      }
    }
  }
}

// Column isolation: d = D on one correlator gives steps in the ratios of column j of N
void test_columns(Bench& bench, tb::Checker& check) {
  const std::vector<std::vector<int>> n = mth::n_matrix(M);
  const int64_t amplitude = int64_t{1} << 24;
  const int64_t r_magnitude = int64_t{1} << 30;

  for (int sign_r = -1; sign_r <= 1; sign_r += 2) {
    for (int sign_d = -1; sign_d <= 1; sign_d += 2) {
      for (int col = 0; col < M - 1; ++col) {
        mth::BlockSums sums = empty_sums();
        sums.d[col] = sign_d * amplitude;
        sums.r = sign_r * r_magnitude;
        bench.solve_direct(sums, 6, "column");
        const std::vector<int32_t> step = bench.last_step();
        if (step.size() != static_cast<size_t>(M)) {
          check.expect(false, "column %d: no solver result", col);
          continue;
        }

        // Exact scale: 2^24 * 8128 * 2^(13 - 6 - log2 M - 30), RECIP[0] = 8128
        const int64_t scale = (amplitude * 8128) >> (23 + log2_int(M));
        check.expect(step[0] == 0, "column %d: channel 1 step %d", col, step[0]);
        for (int c = 2; c <= M; ++c) {
          const int64_t expected = -sign_r * sign_d * n[c - 2][col] * scale;
          check.expect(step[c - 1] == expected,
                       "column %d, R'ss sign %d, d sign %d: channel %d step %d, expected %lld", col,
                       sign_r, sign_d, c, step[c - 1], static_cast<long long>(expected));
        }
      }
    }
  }
}

// Scaling and rounding across mu, R'ss classes and d classes
void test_scaling(Bench& bench, tb::Checker& check, std::mt19937_64& rng) {
  const int64_t acc_max = (int64_t{1} << 47) - 1;
  const int64_t acc_min = -(int64_t{1} << 47);
  std::vector<int64_t> r_values = {1,       -1,      2,      -3,      5,      63,     -64,
                                   127,     -128,    1000,   -99999,  acc_max, acc_min,
                                   -acc_max, int64_t{1} << 40, -(int64_t{1} << 33) - 7};
  for (int i = 0; i < 24; ++i) {
    const int bits = 1 + static_cast<int>(rng() % 47);
    int64_t value = static_cast<int64_t>(rng() >> (64 - bits));
    if (value == 0) value = 1;
    r_values.push_back((rng() & 1) ? value : -value);
  }

  int shift_up = 0;
  int shift_down = 0;
  int saturated = 0;
  for (int64_t r : r_values) {
    for (int mu_k = 0; mu_k < 16; mu_k += 3) {
      for (int d_class = 0; d_class < 4; ++d_class) {
        mth::BlockSums sums = empty_sums();
        sums.r = r;
        for (int k = 0; k < M - 1; ++k) {
          switch (d_class) {
            case 0:
              sums.d[k] = static_cast<int64_t>(rng() % 2001) - 1000;
              break;
            case 1:
              sums.d[k] = tb::sign_extend(rng(), ACC_W);
              break;
            case 2:
              sums.d[k] = (rng() & 1) ? acc_max : acc_min;
              break;
            default:
              sums.d[k] = tb::sign_extend(rng() >> 20, 30);
              break;
          }
        }
        bench.solve_direct(sums, mu_k, "scaling");

        const uint64_t magnitude = r < 0 ? -static_cast<uint64_t>(r) : static_cast<uint64_t>(r);
        const int e = 63 - __builtin_clzll(magnitude);
        const int sh = 13 - mu_k - log2_int(M) - e;
        (sh >= 0 ? shift_up : shift_down)++;
        for (int32_t s : bench.last_step()) {
          if (s == (1 << 23) - 1 || s == -(1 << 23)) ++saturated;
        }
      }
    }
  }

  // R'ss zero gives zero steps whatever d is
  mth::BlockSums zero = empty_sums();
  for (int k = 0; k < M - 1; ++k) zero.d[k] = acc_max;
  bench.solve_direct(zero, 0, "R'ss zero");
  for (int32_t s : bench.last_step()) check.expect(s == 0, "R'ss zero gave step %d", s);

  // Count balance: one count just below and one at seven eighths of the largest
  for (int below = 0; below < 2; ++below) {
    mth::BlockSums sums = zero;
    sums.r = -(int64_t{1} << 36);
    for (int k = 0; k < M - 1; ++k) sums.d[k] = (int64_t{1} << 30) * (k + 1);
    sums.cnt.assign(M, 8192);
    sums.cnt[1] = 8192 - 1024 - below;
    bench.solve_direct(sums, 6, below ? "counts unbalanced" : "counts balanced");
    bool all_zero = true;
    for (int32_t s : bench.last_step()) all_zero = all_zero && s == 0;
    check.expect(all_zero == (below == 1), "count balance: %s block gave %s steps",
                 below ? "unbalanced" : "balanced", all_zero ? "zero" : "nonzero");
  }

  check.expect(shift_up > 0 && shift_down > 0 && saturated > 0,
               "scaling coverage: sh >= 0 %d, sh < 0 %d, saturated steps %d", shift_up,
               shift_down, saturated);
}

// Ties of the rounding shift in both directions
void test_rounding_ties(Bench& bench, tb::Checker& check) {
  // N[0][M-2] = 1 and N[M-2][M-2] = -1, so channels 2 and M see num = +-127 * 2^(r-7)
  const int mu_k = 6;
  const int e = 30;
  const int right = e + mu_k + log2_int(M) - 13;
  for (int sign_r = -1; sign_r <= 1; sign_r += 2) {
    mth::BlockSums sums = empty_sums();
    sums.d[M - 2] = int64_t{127} << (right - 7);
    sums.r = sign_r * (int64_t{1} << e);
    bench.solve_direct(sums, mu_k, "rounding tie");
    const std::vector<int32_t> step = bench.last_step();
    if (step.size() != static_cast<size_t>(M)) continue;

    // p = +-127^2 * 2^(right-1) exactly, half up gives (p + half) / 2^right
    const int64_t half_units = 127 * 127;
    const int64_t up = (half_units + 1) / 2;
    const int64_t down = -(half_units - 1) / 2;
    const int64_t channel2 = sign_r < 0 ? up : down;
    const int64_t channel_m = sign_r < 0 ? down : up;
    check.expect(step[1] == channel2, "tie, R'ss sign %d: channel 2 step %d expected %lld", sign_r,
                 step[1], static_cast<long long>(channel2));
    check.expect(step[M - 1] == channel_m, "tie, R'ss sign %d: channel %d step %d expected %lld",
                 sign_r, M, step[M - 1], static_cast<long long>(channel_m));
  }
}

// STREAM STIMULUS

struct BlockPlan {
  int settle = 0;
  int window = 0;
  bool track = false;
  bool est = true;
  double ovr_rate = 0.0;
  double gap_rate = 0.0;
  int amplitude = 20000;
  bool noise = false;
  int mu_k = 6;
};

class Stream {
 public:
  explicit Stream(std::mt19937_64& rng) : rng_(rng) {}

  void run_block(Bench& bench, const BlockPlan& plan) {
    const int total = plan.settle + plan.window;
    for (int cycle = 0; cycle < total; ++cycle) {
      Tap tap;
      const bool in_window = cycle >= plan.settle;
      const int window_cycle = cycle - plan.settle;
      tap.side.valid = !chance(plan.gap_rate);
      tap.side.clean = tap.side.valid && !chance(plan.gap_rate);
      tap.side.est = plan.est;
      if (in_window && plan.est) {
        if (plan.track) {
          tap.side.acc_g0 = window_cycle < plan.window / 2;
          tap.side.acc_g1 = !tap.side.acc_g0;
        } else {
          tap.side.acc_g0 = true;
          tap.side.acc_g1 = true;
        }
      }
      tap.side.blk_last = cycle == total - 1;
      for (int lane = 0; lane < LANES; ++lane) {
        int32_t value;
        if (plan.noise) {
          value = static_cast<int32_t>(rng_() % 65536) - 32768;
        } else {
          value = static_cast<int32_t>(
              std::lround(plan.amplitude * std::sin(phase_ + omega_ * (LANES * sample_ + lane))));
        }
        tap.y[lane] = tap.side.valid ? value : 0;
        tap.ovr[lane] = tap.side.valid && chance(plan.ovr_rate);
      }
      ++sample_;

      // The solver sees the mu of the block that ended, from before its last window cycle
      if (tap.side.blk_last) bench.set_mu(plan.mu_k);
      bench.step(tap);
    }
  }

  void new_tone() {
    omega_ = 0.05 + 2.9 * uniform();
    phase_ = 6.28 * uniform();
  }

 private:
  bool chance(double rate) { return rate > 0 && uniform() < rate; }
  double uniform() { return static_cast<double>(rng_() >> 11) / 9007199254740992.0; }

  std::mt19937_64& rng_;
  long sample_ = 0;
  double omega_ = 0.3;
  double phase_ = 0.0;
};

void test_stream(Bench& bench, tb::Checker& check, std::mt19937_64& rng) {
  Stream stream(rng);
  const long before = bench.solves_checked();
  int mu_k = 6;
  for (int block = 0; block < 24; ++block) {
    BlockPlan plan;
    plan.settle = 300 + static_cast<int>(rng() % 200);
    plan.window = 64 + static_cast<int>(rng() % 900);
    plan.track = block % 3 == 1;
    plan.est = block % 7 != 3;
    plan.ovr_rate = (block % 4 == 2) ? 0.02 : 0.0;
    plan.gap_rate = (block % 5 == 4) ? 0.01 : 0.0;
    plan.noise = block % 6 == 5;
    plan.amplitude = 1000 + static_cast<int>(rng() % 31000);
    if (block % 4 == 0) mu_k = static_cast<int>(rng() % 16);
    plan.mu_k = mu_k;
    stream.new_tone();
    stream.run_block(bench, plan);
  }
  bench.drain();
  check.expect(bench.solves_checked() - before == 24, "stream: %ld of 24 solver results seen",
               bench.solves_checked() - before);
}

// Overrange on lane 2M-1 only: y(0) of group 0 and y(M) of both groups are bad
void test_pairing(Bench& bench, tb::Checker& check) {
  const int window = 200;
  bench.idle(50);
  for (int cycle = 0; cycle < 300 + window; ++cycle) {
    Tap tap;
    tap.side.valid = true;
    tap.side.clean = true;
    tap.side.est = true;
    tap.side.acc_g0 = cycle >= 300;
    tap.side.acc_g1 = cycle >= 300;
    tap.side.blk_last = cycle == 300 + window - 1;
    for (int lane = 0; lane < LANES; ++lane) tap.y[lane] = 100 * (lane + 1) - 700;
    tap.ovr[LANES - 1] = 1;
    bench.step(tap);
  }
  bench.drain();
  const mth::BlockSums& sums = bench.model().block();

  // Counts worked out from the rule, independent of the model
  for (int k = 1; k <= M - 1; ++k) {
    int expected = 2 * window;
    if (k == 1) expected = window;
    if (k == M - 1) expected = window;
    check.expect(static_cast<int>(sums.cnt[k - 1]) == expected,
                 "pairing: model count of d_%d is %u, rule gives %d", k, sums.cnt[k - 1], expected);
  }
  check.expect(static_cast<int>(sums.cnt[M - 1]) == 2 * window, "pairing: R count %u",
               sums.cnt[M - 1]);

  // U of the same pattern: pair m = 1 of group 0 and pair m = M of group 1
  // hold the bad lane, every other pair of lanes l-1 and l enters.
  int64_t per_cycle = 0;
  for (int lane = 1; lane < LANES - 1; ++lane) {
    const int64_t pair = (100 * lane - 700) + (100 * (lane + 1) - 700);
    per_cycle += pair * pair;
  }
  check.expect(bench.pair_power().block() == window * per_cycle,
               "pairing: U of the bench %lld, rule gives %lld",
               static_cast<long long>(bench.pair_power().block()),
               static_cast<long long>(window * per_cycle));

  // An unclean cycle spoils group 0 of the next cycle through y(0)
  for (int cycle = 0; cycle < 300 + window; ++cycle) {
    Tap tap;
    tap.side.valid = true;
    tap.side.clean = (cycle % 3) != 0;
    tap.side.est = true;
    tap.side.acc_g0 = cycle >= 300;
    tap.side.acc_g1 = cycle >= 300;
    tap.side.blk_last = cycle == 300 + window - 1;
    for (int lane = 0; lane < LANES; ++lane) tap.y[lane] = (lane % 3) * 9000 - 9000 + cycle;
    bench.step(tap);
  }
  bench.drain();
}

// Full-scale pattern that drives every sum onto a rail, then partly back
void test_saturation(Bench& bench, tb::Checker& check) {
  const int to_rail = 36000;
  const int back = 3000;
  int64_t seen_max = 0;
  int64_t seen_min = 0;
  for (int cycle = 0; cycle < 300 + to_rail + back; ++cycle) {
    Tap tap;
    tap.side.valid = true;
    tap.side.clean = true;
    tap.side.est = true;
    tap.side.acc_g0 = cycle >= 300;
    tap.side.acc_g1 = cycle >= 300;
    tap.side.blk_last = cycle == 300 + to_rail + back - 1;
    const bool reverse = cycle >= 300 + to_rail;
    for (int lane = 0; lane < LANES; ++lane) {
      const bool high = (lane % M) < M / 2;
      tap.y[lane] = (high != reverse) ? 32767 : -32768;
    }
    bench.step(tap);
    if (cycle == 300 + to_rail - 1) {
      // Close a copy of the model to read the running sums
      mth::XcorrModel probe = bench.model();
      Tap close;
      close.side.blk_last = true;
      probe.cycle(close.y, close.ovr, close.side);
      for (int64_t v : probe.block().d) {
        seen_max = std::max(seen_max, v);
        seen_min = std::min(seen_min, v);
      }
      seen_max = std::max(seen_max, probe.block().r);
      seen_min = std::min(seen_min, probe.block().r);
    }
  }
  bench.drain();
  check.expect(seen_max == (int64_t{1} << 47) - 1 && seen_min == -(int64_t{1} << 47),
               "saturation coverage: largest sum %lld, smallest %lld",
               static_cast<long long>(seen_max), static_cast<long long>(seen_min));
}

// U at its saturation. Every third sample is bad, so no P_m or R'ss term and
// no count enters, and a third of the pairs add 2^32 each until U saturates.
void test_u_saturation(Bench& bench, tb::Checker& check) {
  const int64_t good_pairs = LANES / 3;  // at least, per cycle
  const int64_t to_top = ((int64_t{1} << (U_W - 1)) >> 32) / good_pairs + 1000;
  int64_t sample = 0;
  for (int64_t cycle = 0; cycle < 300 + to_top; ++cycle) {
    Tap tap;
    tap.side.valid = true;
    tap.side.clean = true;
    tap.side.est = true;
    tap.side.acc_g0 = cycle >= 300;
    tap.side.acc_g1 = cycle >= 300;
    tap.side.blk_last = cycle == 300 + to_top - 1;
    for (int lane = 0; lane < LANES; ++lane, ++sample) {
      tap.y[lane] = -32768;
      tap.ovr[lane] = sample % 3 == 2;
    }
    bench.step(tap);
  }
  bench.drain();
  check.expect(bench.pair_power().saturated() &&
                   bench.pair_power().block() == (int64_t{1} << (U_W - 1)) - 1,
               "U saturation coverage: U of the bench %lld",
               static_cast<long long>(bench.pair_power().block()));
}

// Reset in mid-window clears the sums
void test_reset(Bench& bench, std::mt19937_64& rng) {
  Stream stream(rng);
  stream.new_tone();
  BlockPlan half;
  half.settle = 100;
  half.window = 400;
  for (int cycle = 0; cycle < 300; ++cycle) {
    Tap tap;
    tap.side.valid = true;
    tap.side.clean = true;
    tap.side.est = true;
    tap.side.acc_g0 = true;
    tap.side.acc_g1 = true;
    for (int lane = 0; lane < LANES; ++lane) tap.y[lane] = 12000 - 1000 * lane;
    bench.step(tap);
  }
  bench.reset(1);
  stream.run_block(bench, half);
  bench.drain();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "--test=", 7) == 0) only = argv[i] + 7;
  }

  tb::Checker check;
  std::mt19937_64 rng(0x5eed0000u + M);
  Bench bench(check);

  struct Case {
    const char* name;
    std::function<void()> body;
  };
  const std::vector<Case> cases = {
      {"n_matrix", [&] { test_n_matrix(check); }},
      {"columns", [&] { test_columns(bench, check); }},
      {"scaling", [&] { test_scaling(bench, check, rng); }},
      {"rounding_ties", [&] { test_rounding_ties(bench, check); }},
      {"stream", [&] { test_stream(bench, check, rng); }},
      {"pairing", [&] { test_pairing(bench, check); }},
      {"saturation", [&] { test_saturation(bench, check); }},
      {"U saturation", [&] { test_u_saturation(bench, check); }},
      {"reset", [&] { test_reset(bench, rng); }},
  };

  int ran = 0;
  for (const Case& c : cases) {
    if (!only.empty() && only != c.name) continue;
    const long failures_before = check.failures;
    c.body();
    ++ran;
    std::printf("%-14s %s\n", c.name, check.failures == failures_before ? "pass" : "FAIL");
  }

  std::printf("M=%d: %ld checks, %ld failures, %ld blocks, %ld solver results\n", M, check.checks,
              check.failures, bench.blocks_closed(), bench.solves_checked());
  if (ran == 0) {
    std::printf("FAIL no test matched\n");
    return 1;
  }
  return check.failures == 0 ? 0 : 1;
}
