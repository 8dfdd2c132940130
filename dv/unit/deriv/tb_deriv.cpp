// Unit testbench of mth_deriv: bit-exact formula, latency and accuracy against A*w*cos.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_deriv.h"
#include "mth_deriv_coef.h"
#include "tb_bits.h"
#include "verilated.h"

#if !defined(TB_LANES) || !defined(TB_IN_W) || !defined(TB_IN_SHIFT) || !defined(TB_TAPS)
#error "TB_LANES, TB_IN_W, TB_IN_SHIFT and TB_TAPS must give the build"
#endif

namespace {

constexpr int LANES = TB_LANES;
constexpr int IN_W = TB_IN_W;
constexpr int IN_SHIFT = TB_IN_SHIFT;
constexpr int TAPS = TB_TAPS;
constexpr int HALF = (TAPS - 1) / 2;
constexpr int NB = (HALF + LANES - 1) / LANES;
constexpr int DERIV_PIPE = 4;
constexpr int DLAT = NB + DERIV_PIPE;
constexpr int XD_W = 21;
constexpr int CF = 14;
constexpr double PI = 3.14159265358979323846;

int64_t floor_div_pow2(int64_t value, int bits) { return value >> bits; }

class Bench {
 public:
  Bench(tb::Checker& check, const std::vector<int64_t>& coef) : check_(check), coef_(coef) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmth_deriv>(context_.get());
    top_->i_clk = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // Runs a sample stream through the filter and returns the output stream aligned to the input
  std::vector<int64_t> run(const std::vector<int64_t>& x, const char* label) {
    const int cycles = static_cast<int>(x.size()) / LANES;
    std::vector<int64_t> out(x.size(), 0);
    std::vector<int64_t> expected = formula(x);
    int mismatches = 0;
    for (int cycle = 0; cycle < cycles + DLAT; ++cycle) {
      for (int lane = 0; lane < LANES; ++lane) {
        const int64_t value = cycle < cycles ? x[cycle * LANES + lane] : 0;
        tb::put(top_->i_x, lane * IN_W, IN_W, static_cast<uint64_t>(value));
      }
      top_->i_clk = 1;
      top_->eval();
      top_->i_clk = 0;
      top_->eval();

      // After edge number cycle+1 the output holds input cycle cycle+1-DLAT
      const int source = cycle + 1 - DLAT;
      if (source < 0 || source >= cycles) continue;
      for (int lane = 0; lane < LANES; ++lane) {
        const int n = source * LANES + lane;
        out[n] = tb::sign_extend(tb::get(top_->o_xd, lane * XD_W, XD_W), XD_W);
        if (!usable(n, cycles)) continue;
        if (out[n] != expected[n]) {
          ++mismatches;
          check_.expect(false, "%s: sample %d (cycle %d lane %d) expected %lld seen %lld", label, n,
                        source, lane, static_cast<long long>(expected[n]),
                        static_cast<long long>(out[n]));
        } else {
          check_.expect(true, "");
        }
      }
    }
    if (mismatches > 0) {
      std::printf("%s: %d mismatches at DLAT = %d\n", label, mismatches, DLAT);
    }
    return out;
  }

  // Samples whose whole reach was driven in this run
  static bool usable(int n, int cycles) {
    const int first = (NB + 1) * LANES;
    const int last = (cycles - NB - 1) * LANES;
    return n >= first && n < last;
  }

  // Specification formula with the tables of the coefficient header
  std::vector<int64_t> formula(const std::vector<int64_t>& x) const {
    std::vector<int64_t> u(x.size());
    for (size_t n = 0; n < x.size(); ++n) {
      u[n] = IN_SHIFT == 0 ? x[n] : floor_div_pow2(x[n] + (int64_t{1} << (IN_SHIFT - 1)), IN_SHIFT);
    }
    std::vector<int64_t> xd(x.size(), 0);
    const int size = static_cast<int>(x.size());
    for (int n = 0; n < size; ++n) {
      int64_t sum = 0;
      for (int i = 1; i <= HALF; ++i) {
        const int64_t ahead = n + i < size ? u[n + i] : 0;
        const int64_t behind = n - i >= 0 ? u[n - i] : 0;
        sum += coef_[i - 1] * (ahead - behind);
      }
      xd[n] = floor_div_pow2(sum + (int64_t{1} << (CF - 1)), CF);
    }
    return xd;
  }

 private:
  tb::Checker& check_;
  std::vector<int64_t> coef_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_deriv> top_;
};

// Level samples are LVL_W bits wide. A shifted build reads x' of the same
// table over level samples, so its input range is the first stage's output range.
constexpr int LVL_W = 18;

int64_t first_stage_extreme(const std::vector<int64_t>& coef, int sign) {
  int64_t span = 0;
  for (int64_t c : coef) span += std::abs(c) * ((int64_t{1} << LVL_W) - 1);
  return floor_div_pow2(sign * span + (int64_t{1} << (CF - 1)), CF);
}

int64_t input_max(const std::vector<int64_t>& coef) {
  return IN_SHIFT == 0 ? (int64_t{1} << (IN_W - 1)) - 1 : first_stage_extreme(coef, 1);
}

int64_t input_min(const std::vector<int64_t>& coef) {
  return IN_SHIFT == 0 ? -(int64_t{1} << (IN_W - 1)) : first_stage_extreme(coef, -1);
}

// First-stage formula over a level stream, the input of a shifted build
std::vector<int64_t> first_stage(const std::vector<int64_t>& coef, const std::vector<int64_t>& lvl) {
  const int size = static_cast<int>(lvl.size());
  std::vector<int64_t> xd(lvl.size(), 0);
  for (int n = 0; n < size; ++n) {
    int64_t sum = 0;
    for (int i = 1; i <= HALF; ++i) {
      const int64_t ahead = n + i < size ? lvl[n + i] : 0;
      const int64_t behind = n - i >= 0 ? lvl[n - i] : 0;
      sum += coef[i - 1] * (ahead - behind);
    }
    xd[n] = floor_div_pow2(sum + (int64_t{1} << (CF - 1)), CF);
  }
  return xd;
}

// IMPULSES

// A single sample of 2^14 (after the input shift) reads the table back and shows the latency
void test_impulse(tb::Checker& check, const std::vector<int64_t>& coef) {
  const int cycles = 8 + 4 * NB + 2 * DLAT;
  for (int lane = 0; lane < LANES; lane += std::max(1, LANES / 4)) {
    std::vector<int64_t> x(cycles * LANES, 0);
    const int n0 = (cycles / 2) * LANES + lane;
    x[n0] = int64_t{1} << (CF + IN_SHIFT);

    // Raw cycle-by-cycle capture to find the first response independently of the bench
    auto context = std::make_unique<VerilatedContext>();
    auto top = std::make_unique<Vmth_deriv>(context.get());
    std::vector<std::vector<int64_t>> seen;
    for (int cycle = 0; cycle < cycles + DLAT + 4; ++cycle) {
      for (int l = 0; l < LANES; ++l) {
        const int64_t value = cycle < cycles ? x[cycle * LANES + l] : 0;
        tb::put(top->i_x, l * IN_W, IN_W, static_cast<uint64_t>(value));
      }
      top->i_clk = 1;
      top->eval();
      top->i_clk = 0;
      top->eval();
      std::vector<int64_t> row(LANES);
      for (int l = 0; l < LANES; ++l) row[l] = tb::sign_extend(tb::get(top->o_xd, l * XD_W, XD_W), XD_W);
      seen.push_back(row);
    }
    top->final();

    // The response to n0 - 1 carries +C_1, so find the edge where that sample appears
    const int probe = n0 - 1;
    int found = -1;
    for (int edge = (NB + 2); edge < static_cast<int>(seen.size()); ++edge) {
      if (seen[edge][probe % LANES] == coef[0]) {
        // Edge number edge+1 holds input cycle edge+1-latency
        const int latency = edge + 1 - probe / LANES;
        if (latency >= 1) {
          found = latency;
          break;
        }
      }
    }
    check.expect(found == DLAT, "impulse on lane %d: latency %d, expected DLAT = %d", lane, found,
                 DLAT);
    if (found != DLAT) continue;

    for (int i = 1; i <= HALF; ++i) {
      const int before = n0 - i;
      const int after = n0 + i;
      const int64_t lead = seen[before / LANES + DLAT - 1][before % LANES];
      const int64_t lag = seen[after / LANES + DLAT - 1][after % LANES];
      check.expect(lead == coef[i - 1] && lag == -coef[i - 1],
                   "impulse on lane %d: tap %d reads %lld and %lld, table C_%d = %lld", lane, i,
                   static_cast<long long>(lead), static_cast<long long>(lag), i,
                   static_cast<long long>(coef[i - 1]));
    }
  }
}

// RANDOM AND FULL-SCALE STREAMS

void test_random(tb::Checker& check, Bench& bench, const std::vector<int64_t>& coef,
                 std::mt19937_64& rng) {
  const int cycles = 3000;
  const int64_t low = input_min(coef);
  const int64_t high = input_max(coef);
  std::vector<int64_t> x(cycles * LANES);
  for (auto& v : x) v = low + static_cast<int64_t>(rng() % static_cast<uint64_t>(high - low + 1));
  bench.run(x, "random");

  // Alternating full scale drives the largest sums of both signs
  std::vector<int64_t> edge(cycles * LANES);
  for (size_t n = 0; n < edge.size(); ++n) {
    const size_t phase = (n / (1 + (n / 5000) % 3)) % 2;
    edge[n] = phase ? high : low;
  }
  bench.run(edge, "full scale");

  // A shifted build also takes x' of random and alternating full-scale levels,
  // as the x'' stage sees it, and the rounding is checked at every sample.
  if (IN_SHIFT > 0) {
    std::vector<int64_t> lvl(cycles * LANES);
    for (auto& v : lvl) v = tb::sign_extend(rng(), LVL_W);
    const std::vector<int64_t> xd = first_stage(coef, lvl);
    check.expect(*std::max_element(xd.begin(), xd.end()) <= high &&
                     *std::min_element(xd.begin(), xd.end()) >= low,
                 "x' stream leaves the first stage's range");
    bench.run(xd, "x' of random levels");

    // Blocks of 2*HALF+1 levels that give the largest x' of either sign at
    // their centres
    const int64_t level_max = (int64_t{1} << (LVL_W - 1)) - 1;
    const int64_t level_min = -(int64_t{1} << (LVL_W - 1));
    const int span = 2 * HALF + 1;
    for (size_t n = 0; n < lvl.size(); ++n) {
      const int offset = static_cast<int>(n % span) - HALF;
      const bool up = ((n / span) % 2 == 0) == (offset > 0);
      const bool positive = offset == 0 || (coef[std::abs(offset) - 1] > 0) == up;
      lvl[n] = positive ? level_max : level_min;
    }
    const std::vector<int64_t> extreme = first_stage(coef, lvl);
    check.expect(*std::max_element(extreme.begin(), extreme.end()) == high &&
                     *std::min_element(extreme.begin(), extreme.end()) == low,
                 "full-scale levels do not reach the x' range");
    bench.run(extreme, "x' of full-scale levels");
  }
}

// ACCURACY

struct Accuracy {
  double bound = 0;   // relative error of the table over its band
  double margin = 0;  // rounding margin in output LSBs
  double band = 0.46;
};

void test_accuracy(tb::Checker& check, Bench& bench, const std::vector<int64_t>& coef,
                   const Accuracy& limit) {
  // Input rounding of the sine passes the filter with gain sum 2|C_i| / 2^14
  double noise_gain = 0;
  for (int64_t c : coef) noise_gain += 2.0 * std::fabs(static_cast<double>(c));
  noise_gain /= std::ldexp(1.0, CF);

  const int cycles = 1024 / LANES * 8 + 4 * NB;
  const double amplitude = 0.9 * std::ldexp(1.0, 16 + 0);  // output scale, below 2^17
  const double in_scale = std::ldexp(1.0, IN_SHIFT);
  double worst = 0;
  double worst_f = 0;
  for (int step = 1; step <= 46; ++step) {
    const double f = 0.01 * step;  // cycles per aggregate sample
    const double omega = 2 * PI * f;
    const double phase = 0.37 * step;
    std::vector<int64_t> x(cycles * LANES);
    for (size_t n = 0; n < x.size(); ++n) {
      x[n] = std::llround(in_scale * amplitude * std::sin(omega * n + phase));
    }
    const std::vector<int64_t> xd = bench.run(x, "tone");

    // Rounding of the input at this stage, in output-scale LSBs
    const double input_error = IN_SHIFT == 0 ? 0.5 : 0.5 + 0.5 / in_scale;
    const double allowed_abs = limit.margin + input_error * noise_gain;
    double err_max = 0;
    for (size_t n = 0; n < xd.size(); ++n) {
      if (!Bench::usable(static_cast<int>(n), cycles)) continue;
      const double ideal = amplitude * omega * std::cos(omega * n + phase);
      err_max = std::max(err_max, std::fabs(static_cast<double>(xd[n]) - ideal));
    }
    const double relative = std::max(0.0, err_max - allowed_abs) / (amplitude * omega);
    if (relative > worst) {
      worst = relative;
      worst_f = f;
    }
    check.expect(relative <= limit.bound,
                 "tone %.2f fs: error %.2f LSB, allowance %.2f LSB, relative %.3g above bound %.3g",
                 f, err_max, allowed_abs, relative, limit.bound);
  }
  std::printf("accuracy: worst relative error %.3g at %.2f fs (bound %.3g, margin %.2f LSB, "
              "input rounding gain %.2f)\n",
              worst, worst_f, limit.bound, limit.margin, noise_gain);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Accuracy limit;
  bool have_bound = false;
  std::vector<int64_t> doc_coef;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+rel_bound=", 11) == 0) {
      limit.bound = std::atof(argv[i] + 11);
      have_bound = true;
    } else if (std::strncmp(argv[i], "+margin=", 8) == 0) {
      limit.margin = std::atof(argv[i] + 8);
    } else if (std::strncmp(argv[i], "+doc_coef=", 10) == 0) {
      std::string text = argv[i] + 10;
      size_t start = 0;
      while (start < text.size()) {
        const size_t comma = text.find(',', start);
        doc_coef.push_back(std::stoll(text.substr(start, comma - start)));
        if (comma == std::string::npos) break;
        start = comma + 1;
      }
    }
  }

  tb::Checker check;
  std::vector<int64_t> coef;
  for (int i = 1; i <= HALF; ++i) coef.push_back(mth::deriv_coef(TAPS, i));

  // The header must match the table of the coefficient document
  check.expect(!doc_coef.empty(), "no document table given (+doc_coef=), header not cross-checked");
  if (!doc_coef.empty()) {
    check.expect(doc_coef == coef, "coefficient header differs from the document table for TAPS = %d",
                 TAPS);
  }

  std::mt19937_64 rng(0xde51u + TAPS * 64 + LANES);
  Bench bench(check, coef);

  test_impulse(check, coef);
  std::printf("impulse        %s\n", check.failures == 0 ? "pass" : "FAIL");
  const long after_impulse = check.failures;
  test_random(check, bench, coef, rng);
  std::printf("bit exact      %s\n", check.failures == after_impulse ? "pass" : "FAIL");
  const long after_random = check.failures;
  if (have_bound) {
    test_accuracy(check, bench, coef, limit);
    std::printf("accuracy       %s\n", check.failures == after_random ? "pass" : "FAIL");
  } else {
    check.expect(false, "no accuracy bound given (+rel_bound=), accuracy not checked");
  }

  std::printf("LANES=%d IN_W=%d IN_SHIFT=%d TAPS=%d DLAT=%d: %ld checks, %ld failures\n", LANES,
              IN_W, IN_SHIFT, TAPS, DLAT, check.checks, check.failures);
  return check.failures == 0 ? 0 : 1;
}
