// Unit testbench of mth_correct_skew: every lane bit-exact against the model's skew arithmetic.
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmth_correct_skew.h"
#include "mth_model.h"
#include "tb_bits.h"
#include "verilated.h"

#if !defined(TB_M) || !defined(TB_DERIV2)
#error "TB_M and TB_DERIV2 must give the build"
#endif

namespace {

constexpr int M = TB_M;
constexpr bool DERIV2 = TB_DERIV2 != 0;
constexpr int LANES = 2 * M;
constexpr int SKEW_LAT = 4;
constexpr int LVL_W = 18;
constexpr int XD_W = 21;
constexpr int DT_W = 18;
constexpr int C2_W = 20;
constexpr int OUT_W = 16;

// Bit positions of mth_side_t, first field at the top
constexpr int SIDE_VALID = 9;
constexpr int SIDE_BYPASS = 7;
constexpr int SIDE_COMMIT_G0 = 1;
constexpr int SIDE_COMMIT_G1 = 0;

// Ranges of the operands for every coefficient table
constexpr int64_t LVL_MAX = (int64_t{1} << (LVL_W - 1)) - 1;
constexpr int64_t LVL_MIN = -(int64_t{1} << (LVL_W - 1));
constexpr int64_t XD_MAX = 714973;
constexpr int64_t X2_MAX = 487509;
constexpr int64_t DT_MAX = (int64_t{1} << (DT_W - 1)) - 1;
constexpr int64_t DT_MIN = -(int64_t{1} << (DT_W - 1));

struct Sample {
  int64_t lvl = 0;
  int64_t xd = 0;
  int64_t x2 = 0;
  bool ovr = false;
};

struct Cycle {
  std::vector<Sample> lanes = std::vector<Sample>(LANES);
  bool bypass = false;
  bool commit_g0 = false;
  bool commit_g1 = false;
};

struct Expected {
  std::vector<int64_t> y = std::vector<int64_t>(LANES);
  std::vector<bool> ovr = std::vector<bool>(LANES);
  bool valid = false;
};

class Bench {
 public:
  explicit Bench(tb::Checker& check) : check_(check) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmth_correct_skew>(context_.get());
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->eval();
    tick();
    tick();
    top_->i_rst_n = 1;
    active_dt_.assign(M, 0);
    pending_dt_.assign(M, 0);
  }

  ~Bench() { top_->final(); }

  void set_pending(const std::vector<int64_t>& dt, bool x2_en) {
    pending_dt_ = dt;
    pending_x2_en_ = x2_en;
  }

  // One cycle on the inputs. The result is checked SKEW_LAT cycles later.
  void step(const Cycle& in, const char* label) {
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_pending_dt, c * DT_W, DT_W, static_cast<uint64_t>(pending_dt_[c]));
      tb::put(top_->i_pending_c2, c * C2_W, C2_W,
              mth::TopModel::c2_of(static_cast<int32_t>(pending_dt_[c])));
    }
    top_->i_pending_x2_en = pending_x2_en_;

    uint32_t ovr = 0;
    for (int s = 0; s < LANES; ++s) {
      const Sample& v = in.lanes[s];
      tb::put(top_->i_level, s * LVL_W, LVL_W, static_cast<uint64_t>(v.lvl));
      tb::put(top_->i_xd, s * XD_W, XD_W, static_cast<uint64_t>(v.xd));
      tb::put(top_->i_x2, s * XD_W, XD_W, static_cast<uint64_t>(v.x2));
      ovr |= static_cast<uint32_t>(v.ovr) << s;
    }
    top_->i_ovr = ovr;
    top_->i_side = (1u << SIDE_VALID) | (in.bypass ? 1u << SIDE_BYPASS : 0u) |
                   (in.commit_g0 ? 1u << SIDE_COMMIT_G0 : 0u) |
                   (in.commit_g1 ? 1u << SIDE_COMMIT_G1 : 0u);

    queue_.push_back(expect(in));
    tick();
    if (static_cast<int>(queue_.size()) < SKEW_LAT) return;

    const Expected want = queue_.front();
    queue_.pop_front();
    check_.expect(((top_->o_side >> SIDE_VALID) & 1) == want.valid, "%s: sideband not delayed by %d",
                  label, SKEW_LAT);
    for (int s = 0; s < LANES; ++s) {
      const int64_t y = tb::sign_extend(tb::get(top_->o_y, s * OUT_W, OUT_W), OUT_W);
      const bool flag = (top_->o_ovr >> s) & 1;
      check_.expect(y == want.y[s] && flag == want.ovr[s],
                    "%s: lane %d expected %lld (ovr %d), seen %lld (ovr %d)", label, s,
                    static_cast<long long>(want.y[s]), static_cast<int>(want.ovr[s]),
                    static_cast<long long>(y), static_cast<int>(flag));
    }
  }

 private:
  void tick() {
    top_->i_clk = 1;
    top_->eval();
    top_->i_clk = 0;
    top_->eval();
  }

  // A commit_g1 cycle gives the pending set to group 1 only, and the active
  // set follows at the end of any commit cycle.
  Expected expect(const Cycle& in) {
    Expected out;
    out.valid = true;
    for (int s = 0; s < LANES; ++s) {
      const int ch = s % M;
      const bool pending = in.commit_g0 || (s >= M && in.commit_g1);
      const int64_t dt = in.bypass ? 0 : (pending ? pending_dt_[ch] : active_dt_[ch]);
      const bool x2_on = DERIV2 && !in.bypass && (pending ? pending_x2_en_ : active_x2_en_);
      const uint32_t c2 = x2_on ? mth::TopModel::c2_of(static_cast<int32_t>(dt)) : 0;
      bool sat = false;
      const Sample& v = in.lanes[s];
      out.y[s] = mth::TopModel::skew(static_cast<int32_t>(v.lvl), static_cast<int32_t>(dt), c2,
                                     static_cast<int32_t>(v.xd), static_cast<int32_t>(v.x2), &sat);
      out.ovr[s] = v.ovr || sat;
    }
    if (in.commit_g0 || in.commit_g1) {
      active_dt_ = pending_dt_;
      active_x2_en_ = DERIV2 && pending_x2_en_;
    }
    return out;
  }

  tb::Checker& check_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_correct_skew> top_;
  std::vector<int64_t> active_dt_;
  std::vector<int64_t> pending_dt_;
  bool active_x2_en_ = DERIV2;
  bool pending_x2_en_ = true;
  std::deque<Expected> queue_;
};

int64_t draw(std::mt19937_64& rng, int64_t low, int64_t high) {
  switch (rng() % 8) {
    case 0:
      return low;
    case 1:
      return high;
    default:
      return low + static_cast<int64_t>(rng() % static_cast<uint64_t>(high - low + 1));
  }
}

// RANDOM OPERANDS
// Sets change every 37 cycles and commit alternately in group 0 and group 1.
void test_random(Bench& bench, std::mt19937_64& rng) {
  const int cycles = 60000;
  for (int cycle = 0; cycle < cycles; ++cycle) {
    if (cycle % 37 == 0) {
      std::vector<int64_t> dt(M);
      for (auto& v : dt) v = draw(rng, DT_MIN, DT_MAX);
      bench.set_pending(dt, rng() % 4 != 0);
    }
    Cycle in;
    in.commit_g0 = cycle % 74 == 5;
    in.commit_g1 = cycle % 74 == 42;
    in.bypass = cycle % 101 < 3;
    for (auto& v : in.lanes) {
      v.lvl = draw(rng, LVL_MIN, LVL_MAX);
      v.xd = draw(rng, -XD_MAX, XD_MAX);
      v.x2 = draw(rng, -X2_MAX, X2_MAX);
      v.ovr = rng() % 16 == 0;
    }
    bench.step(in, "random");
  }
}

// ROUNDING BOUNDARIES
// dt = +-1 leaves c2 = 0, so y turns on xd alone at the half-LSB points.
// |dt| = 128 gives c2 = 1, where the x'' term turns at multiples of 4.
void test_boundaries(Bench& bench, std::mt19937_64& rng) {
  const int64_t half = int64_t{1} << 18;
  const std::vector<int64_t> dts = {1, -1, 128, -128, 181, DT_MIN, DT_MAX};
  for (int64_t dt_value : dts) {
    bench.set_pending(std::vector<int64_t>(M, dt_value), true);
    Cycle commit;
    commit.commit_g0 = true;
    bench.step(commit, "boundary commit");
    for (int64_t k = -3; k <= 3; ++k) {
      for (int64_t offset = -2; offset <= 2; ++offset) {
        Cycle in;
        for (int s = 0; s < LANES; ++s) {
          Sample& v = in.lanes[s];
          v.lvl = draw(rng, -1000, 1000);
          v.xd = std::max(-XD_MAX, std::min(XD_MAX, (2 * k + 1) * half + offset));
          v.x2 = std::max(-X2_MAX, std::min(X2_MAX, 4 * (k * 1000 + s) + offset));
        }
        bench.step(in, "boundary");
      }
    }
  }
}

// SATURATION
// Full-scale levels against the largest products of either sign.
void test_saturation(Bench& bench, std::mt19937_64& rng) {
  for (int64_t dt_value : {DT_MIN, DT_MAX, int64_t{20000}, int64_t{-20000}}) {
    bench.set_pending(std::vector<int64_t>(M, dt_value), true);
    Cycle commit;
    commit.commit_g0 = true;
    bench.step(commit, "saturation commit");
    for (int cycle = 0; cycle < 200; ++cycle) {
      Cycle in;
      for (auto& v : in.lanes) {
        v.lvl = rng() % 2 ? LVL_MAX : LVL_MIN;
        v.xd = rng() % 2 ? XD_MAX : -XD_MAX;
        v.x2 = rng() % 2 ? X2_MAX : -X2_MAX;
      }
      bench.step(in, "saturation");
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  tb::Checker check;
  std::mt19937_64 rng(0x5e3u + M * 2 + DERIV2);
  Bench bench(check);

  test_random(bench, rng);
  std::printf("random         %s\n", check.failures == 0 ? "pass" : "FAIL");
  const long after_random = check.failures;
  test_boundaries(bench, rng);
  std::printf("boundaries     %s\n", check.failures == after_random ? "pass" : "FAIL");
  const long after_boundaries = check.failures;
  test_saturation(bench, rng);
  std::printf("saturation     %s\n", check.failures == after_boundaries ? "pass" : "FAIL");

  std::printf("M=%d DERIV2=%d: %ld checks, %ld failures\n", M, static_cast<int>(DERIV2), check.checks,
              check.failures);
  return check.failures == 0 && check.checks > 0 ? 0 : 1;
}
