// Self-check of the top-level model and the plant against double-precision arithmetic.
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "mth_loop_model.h"
#include "mth_model.h"
#include "mth_plant.h"

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    std::printf("FAIL: %s\n", what.c_str());
    ++failures;
  }
}

// Least-squares differentiator over 0 to 0.46 fs, used to check the model
// independently of the generated table
std::vector<int32_t> own_table(int taps) {
  const int half = (taps - 1) / 2;
  std::vector<std::vector<double>> a(half, std::vector<double>(half + 1, 0.0));
  for (int g = 1; g <= 400; ++g) {
    const double w = M_PI * 0.92 * g / 400.0;
    for (int i = 0; i < half; ++i) {
      const double bi = 2.0 * std::sin(w * (i + 1));
      for (int j = 0; j < half; ++j) a[i][j] += bi * 2.0 * std::sin(w * (j + 1));
      a[i][half] += bi * w;
    }
  }
  for (int i = 0; i < half; ++i) {
    for (int r = i + 1; r < half; ++r) {
      const double f = a[r][i] / a[i][i];
      for (int c = i; c <= half; ++c) a[r][c] -= f * a[i][c];
    }
  }
  std::vector<double> x(half);
  for (int i = half - 1; i >= 0; --i) {
    double v = a[i][half];
    for (int j = i + 1; j < half; ++j) v -= a[i][j] * x[j];
    x[i] = v / a[i][i];
  }
  std::vector<int32_t> c(half);
  for (int i = 0; i < half; ++i) c[i] = static_cast<int32_t>(std::lround(x[i] * 16384.0));
  return c;
}

// LANE ARITHMETIC
void check_arithmetic(const mth::Build& b) {
  mth::TopModel m(b);
  std::mt19937_64 rng(1);
  for (int i = 0; i < 100000; ++i) {
    const int32_t x = static_cast<int32_t>(rng() % (1u << b.in_w)) - (1 << (b.in_w - 1));
    const int32_t ofs = static_cast<int32_t>(rng() % (1u << 20)) - (1 << 19);
    const uint32_t gain = static_cast<uint32_t>(rng() % (1u << 24));
    bool sat = false;
    const int r = 2 * static_cast<int>(rng() % 16) + 1;
    const int32_t lvl = m.level(x, ofs, gain, r, &sat);
    const double exact = (std::ldexp(x, 16 - b.in_w) - ofs / 16.0) * gain / 4194304.0;
    const double dithered = std::floor(exact + r / 32.0);
    const double clamped = std::fmin(131071.0, std::fmax(-131072.0, dithered));
    check(lvl == clamped, "level stage rounding");
    check(sat == (dithered > 131071.0 || dithered < -131072.0), "level stage saturation flag");

    // Over the 16 dither values the sum is round(16 exact)
    int64_t total = 0;
    bool any_sat = false;
    for (int u = 0; u < 16; ++u) {
      bool s = false;
      total += m.level(x, ofs, gain, 2 * u + 1, &s);
      any_sat = any_sat || s;
    }
    if (!any_sat) check(total == std::floor(16.0 * exact + 0.5), "level stage dither mean");
    bool bypass_sat = false;
    check(m.level(x, 0, mth::kGainOne, r, &bypass_sat) == std::ldexp(x, 16 - b.in_w),
          "level stage is exact at offset 0 and gain 1.0");

    const int32_t dt = static_cast<int32_t>(rng() % (1u << 18)) - (1 << 17);
    const uint32_t c2 = mth::TopModel::c2_of(dt);
    check(std::fabs(c2 - double(dt) * dt / 32768.0) <= 0.5, "c2 rounding");
    check(c2 < (1u << 20), "c2 width");

    const int32_t lv = static_cast<int32_t>(rng() % (1u << 18)) - (1 << 17);
    const int32_t xd = static_cast<int32_t>(rng() % (1u << 21)) - (1 << 20);
    const int32_t x2 = static_cast<int32_t>(rng() % (1u << 21)) - (1 << 20);
    const int32_t y = mth::TopModel::skew(lv, dt, c2, xd, x2, &sat);
    const double ye = lv - std::ldexp(double(dt) * xd, -19) - std::ldexp(double(c2) * x2, -21);
    const double yc = std::fmin(32767.0, std::fmax(-32768.0, ye));
    check(std::fabs(y - yc) <= 0.5 + std::ldexp(1.0, -19) + 1e-9, "skew stage rounding");
  }
}

// PLANT
void check_plant(const mth::Build& b) {
  mth::Plant p(b.m, b.in_w, 5);
  p.add_tone({0.123, 0.4, 0.3});
  p.set_skew(1, 0.02);
  p.set_gain(2, 1.01);
  p.set_offset(3, 3.0);
  p.set_misalign(3, {1, 0, 2, 3});
  bool valid;
  std::vector<int32_t> data;
  std::vector<uint8_t> ovr;
  const int lanes = b.lanes();
  for (int64_t t = 0; t < 200; ++t) {
    p.drive(t, &valid, &data, &ovr);
    for (int l = 0; l < lanes; ++l) {
      const int dly = l < 4 ? std::vector<int>{1, 0, 2, 3}[l] : 0;
      const int64_t k = t + 2 + dly;
      const int s = ((l - 3) % lanes + lanes) % lanes;
      const int ch = s % b.m;
      const double n = double(lanes) * k + s + (ch == 1 ? 0.02 : 0.0);
      const double v = 0.4 * std::sin(2 * M_PI * 0.123 * n + 0.3) * (ch == 2 ? 1.01 : 1.0) *
                           std::ldexp(1.0, b.in_w - 1) + (ch == 3 ? 3.0 : 0.0);
      check(std::fabs(data[l] - v) <= 0.5 + 1e-6, "plant sample of lane " + std::to_string(l));
    }
  }
}

// WHOLE MODEL: hold mode with factory skews must undo the plant's skews.
// Every channel gets the same skew, so the differentiator sees a uniformly
// sampled stream and its outputs are the derivatives at the skewed instant
// t. The skew stage then gives s(t) - dt s'(t) - dt^2/2 s''(t), which is
// the expected value here, and only quantization and the filter error
// remain around it.
void check_correction(const mth::Build& b, const std::vector<int32_t>& table, bool own) {
  mth::TopModel m(b);
  if (own || m.coefficients().empty()) m.set_coefficients(table);
  mth::Plant p(b.m, b.in_w, 9);
  p.add_tone({0.0731, 0.45, 0.0});
  p.add_tone({0.2113, 0.35, 1.0});
  const double skew = -0.045;
  for (int c = 0; c < b.m; ++c) p.set_skew(c, skew);

  mth::PortIn in;
  int64_t t = 0;
  auto step = [&](mth::PortOut* out) {
    p.drive(t, &in.valid, &in.data, &in.ovr);
    *out = m.outputs(in);
    m.clock(in);
    ++t;
  };
  mth::PortOut o;
  in.rst_n = false;
  step(&o);
  step(&o);
  in.rst_n = true;
  auto write = [&](int addr, uint32_t data) {
    in.psel = true;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = 0xF;
    step(&o);
    in.penable = true;
    step(&o);
    check(!o.pslverr, "model write error");
    in.psel = in.penable = false;
  };
  for (int c = 0; c < b.m; ++c) {
    write(mth::reg_address("FACT_DT", c), static_cast<uint32_t>(std::lround(skew * 524288.0)));
  }
  write(mth::reg_address("CMD", 0), 2);
  write(mth::reg_address("CTRL", 0), mth::kHold);
  // Two blocks of the reset length bring the load and the hold mode in
  for (int i = 0; i < 2 * 4608 + 400; ++i) step(&o);

  double worst = 0.0;
  for (int i = 0; i < 2000; ++i) {
    step(&o);
    check(o.valid, "valid output in hold");
    const int64_t k = t - 1 - (b.latency() - 2);
    for (int s = 0; s < b.lanes(); ++s) {
      const double t = static_cast<double>(int64_t{b.lanes()} * k + s) + skew;
      double want = 0.0;
      for (const mth::Tone& tn : p.tones()) {
        const double w = 2.0 * M_PI * tn.freq;
        const double ph = w * t + tn.phase;
        want += tn.amp * (std::sin(ph) - skew * w * std::cos(ph) +
                          0.5 * skew * skew * w * w * std::sin(ph));
      }
      want *= 32768.0;
      worst = std::fmax(worst, std::fabs(o.data[s] - want));
    }
  }
  // Bound from the table's own derivative error up to 0.25 fs
  const std::vector<int32_t>& c = m.coefficients();
  double rel = 0.0;
  for (int g = 1; g <= 250; ++g) {
    const double w = 2.0 * M_PI * 0.25 * g / 250.0;
    double h = 0.0;
    for (size_t i = 0; i < c.size(); ++i) h += 2.0 * c[i] / 16384.0 * std::sin(w * (i + 1));
    rel = std::fmax(rel, std::fabs(h / w - 1.0));
  }
  double slope = 0.0;
  for (const mth::Tone& tn : p.tones()) slope += tn.amp * 2.0 * M_PI * tn.freq * 32768.0;
  const double bound = 12.0 + 1.3 * rel * slope * std::fabs(skew);
  std::printf("correction M=%d TAPS=%d %s table: worst error %.1f LSB, bound %.1f\n", b.m, b.taps,
              own ? "own" : "generated", worst, bound);
  check(worst < bound, "corrected output far from the ideal samples");
}

// LOOP ARITHMETIC, against values worked by hand from the specification
void check_loop_arithmetic() {
  // Twiddle table, round(256 cos(pi j / 16)) with round half up
  const int table[32] = {256,  251,  237,  213,  181,  142,  98,   50,   0,    -50,  -98,
                         -142, -181, -213, -237, -251, -256, -251, -237, -213, -181, -142,
                         -98,  -50,  0,    50,   98,   142,  181,  213,  237,  251};
  for (int j = 0; j < 32; ++j) {
    check(mth::twiddle(j) == table[j], "twiddle entry " + std::to_string(j));
  }

  // Offset step in loop-state LSBs: l = 13, k_off = 2, so the divisor is 2^5
  check(mth::offset_step(3 * 32 + 16, 0, 13, 2) == 4, "offset step 3.5 rounds up to 4");
  check(mth::offset_step(0, 3 * 32 + 16, 13, 2) == -3, "offset step -3.5 rounds up to -3");
  check(mth::offset_step(1000 + 3 * 32 + 15, 1000, 13, 2) == 3, "offset step below a half");
  check(mth::offset_step(int64_t{40000000} << 5, 0, 13, 2) == (1 << 25) - 1,
        "offset step saturates");
  check(mth::offset_step(0, int64_t{40000000} << 5, 13, 2) == -(1 << 25),
        "offset step saturates low");
  check(mth::offset_step(12345, 0, 10, 0) == 12345, "offset step at a shift of zero");
  check(mth::offset_step(int64_t{1} << 40, 0, 10, 0) == (1 << 25) - 1,
        "offset step saturates at a shift of zero");
  check(mth::offset_step(3 * 64 + 32, 0, 10, 6) == 4, "offset step at k_off 6");
  check(mth::offset_of_state(31) == 0 && mth::offset_of_state(32) == 1 &&
            mth::offset_of_state(-33) == -1 && mth::offset_of_state(-32) == 0,
        "applied offset rounds the state");
  check(mth::offset_of_state((1 << 25) - 1) == (1 << 19) - 1 &&
            mth::offset_of_state(-(1 << 25)) == -(1 << 19),
        "applied offset at the state ends");

  // Gain step: Q_1 = 2^40, k_gain = 3, so s = 40 + 3 - 22 = 21
  const int64_t q1 = int64_t{1} << 40;
  const int64_t g = 11 * (int64_t{1} << 20);  // 5.5 * 2^21
  check(mth::gain_step(q1, q1 - g, 3) == 6, "gain step 5.5 rounds up to 6");
  check(mth::gain_step(q1, q1 + g, 3) == -5, "gain step -5.5 rounds up to -5");
  check(mth::gain_step(q1 + (int64_t{1} << 39), q1, 3) == 1 << 18, "gain step, leading one");
  // Q_1 = 2^20 and k_gain = 1 give s = -1, a left shift
  check(mth::gain_step(int64_t{1} << 20, (int64_t{1} << 20) - 1000, 1) == 2000, "gain step s < 0");
  check(mth::gain_step(1024, int64_t{1} << 40, 0) == -(1 << 24), "gain step saturates");
  check(mth::gain_step(0, 5000, 3) == 0, "gain step with Q_1 zero");

  // Detector, M = 4, J = 4. V' = (100, 0, -100, 0) at k = 1 gives Re from
  // TW[0, 4, 8, 12] = 25600 and Im from TW[24, 28, 0, 4] = -25600.
  const __int128 e1 = mth::detector_energy(4, 1, {100, 0, -100, 0});
  check(e1 == static_cast<__int128>(2) * 25600 * 25600, "detector energy at k = 1");

  // A tone at fs/4 on M = 4 puts (A, 0, -A, 0) on the channels, and
  // channels 2 and 4 carry three times that power in noise. With L = 2^10
  // frames, E_2 = (512 A)^2 = 2^18 A^2 and P' = 8 A^2, so the hit limit
  // DET_THR P' 2^(log2 M - 1) = 16 DET_THR A^2 reaches E_2 at DET_THR 2^14.
  const int64_t amp = 1000;
  const int64_t frames = 1024;
  mth::StatSums s;
  s.sum = {amp * frames, 0, -amp * frames, 0};
  s.alt = {0, 0, 0, 0};
  s.sq = {amp * amp * frames, 3 * amp * amp * frames, amp * amp * frames, 3 * amp * amp * frames};
  s.frames = frames;
  for (int h = 0; h < 2; ++h) {
    s.half_frames[h] = frames / 2;
    s.half_sum[h] = {amp * frames / 2, amp * frames / 2, amp * frames / 2, amp * frames / 2};
    s.half_sq[h].assign(4, amp * amp * frames / 2);
  }
  mth::BlockSums x;
  x.d = {0, 0, 0};
  x.r = 1 << 20;
  x.cnt = {1024, 1024, 1024, 1024};
  mth::LoopCfg cfg;
  cfg.quiet_thr = 0;
  cfg.ofs_plaus = 0xFFFF;
  cfg.det_thr = 16383;
  mth::Checks hit = mth::freeze_checks(4, s, x, 10, cfg);
  check(hit.power == 8 * amp * amp, "detector power P'");
  check(hit.energy[1] == static_cast<__int128>(512 * amp) * (512 * amp),
        "detector energy at k = 2");
  check(hit.energy[0] == 0 && hit.energy[2] == 0, "no energy at odd k");
  check(hit.energy[3] == 0, "no energy at k = M");
  check(hit.hits == 2 && hit.why.det_even && !hit.why.det_odd, "hit at k = 2 with DET_THR 16383");
  cfg.det_thr = 16384;
  check(mth::freeze_checks(4, s, x, 10, cfg).hits == 0, "no hit at DET_THR 16384");
  cfg.det_thr = 0;
  check(mth::freeze_checks(4, s, x, 10, cfg).hits == 0, "DET_THR 0 turns the detector off");

  // At k = M the channel values alternate, (B, -B, B, -B) gives Re = 1024 B
  // and Im = 0, and E'_M = E_M / 2 = 2^19 B^2
  const __int128 e_m = mth::detector_energy(4, 4, {7, -7, 7, -7});
  check(e_m == static_cast<__int128>(1024 * 7) * (1024 * 7), "detector energy at k = M");
  mth::StatSums alternating = s;
  alternating.sum = {7 * frames, -7 * frames, 7 * frames, -7 * frames};
  check(mth::freeze_checks(4, alternating, x, 10, cfg).energy[3] == e_m / 2, "E'_M halves E_M");

  // Clipping: N below L - L/64 = 1008 frames
  s.frames = 1008;
  check(!mth::freeze_checks(4, s, x, 10, cfg).why.clipped, "1008 whole frames of 1024");
  s.frames = 1007;
  check(mth::freeze_checks(4, s, x, 10, cfg).why.clipped, "1007 whole frames of 1024");
  s.frames = frames;

  // Quiet input: every channel has mean 1000 and mean square 10^6 in each
  // half, so the AC sum is zero
  check(hit.ac[0] == 0 && hit.ac[1] == 0, "AC power of a constant");
  cfg.quiet_thr = 1;
  check(mth::freeze_checks(4, s, x, 10, cfg).why.quiet, "quiet below a threshold of 1");
  cfg.quiet_thr = 0;
  check(!mth::freeze_checks(4, s, x, 10, cfg).why.quiet, "QUIET_THR 0 turns the check off");
  cfg.quiet_thr = -1;
  check(!mth::freeze_checks(4, s, x, 10, cfg).why.quiet, "QUIET_THR compares signed");

  // Channel 1 constant and channels 2 to 4 at an AC power of 400 in both
  // halves, so the mean over the channels is 300
  const int64_t n = frames / 2;
  mth::StatSums one = s;
  for (int h = 0; h < 2; ++h) {
    one.half_sum[h] = {amp * n, 0, 0, 0};
    one.half_sq[h] = {amp * amp * n, 400 * n, 400 * n, 400 * n};
  }
  cfg.quiet_thr = 300;
  mth::Checks busy = mth::freeze_checks(4, one, x, 10, cfg);
  check(busy.ac[0] == static_cast<__int128>(1200) * n * n && busy.ac[1] == busy.ac[0],
        "AC sum of three channels");
  check(!busy.why.quiet, "not quiet when only channel 1 is constant");
  cfg.quiet_thr = 301;
  check(mth::freeze_checks(4, one, x, 10, cfg).why.quiet, "quiet above the mean AC power");

  // Every channel constant in the second half
  for (int c = 1; c < 4; ++c) {
    one.half_sum[1][c] = amp * n;
    one.half_sq[1][c] = amp * amp * n;
  }
  cfg.quiet_thr = 1;
  mth::Checks late = mth::freeze_checks(4, one, x, 10, cfg);
  check(!late.quiet_half[0] && late.quiet_half[1] && late.why.quiet, "quiet in the second half");

  // Codes alternating between two levels have an AC power of 1/4, which a
  // floor of the half means would read as 0 or as 1
  mth::StatSums pair = s;
  for (int h = 0; h < 2; ++h) {
    for (int c = 0; c < 4; ++c) {
      pair.half_sum[h][c] = 8192 * n + n / 2;
      pair.half_sq[h][c] = 8192 * 8192 * n + 8192 * n + n / 2;
    }
  }
  mth::Checks dc = mth::freeze_checks(4, pair, x, 10, cfg);
  check(dc.ac[0] == n * n && dc.why.quiet, "two alternating codes read quiet");

  // A gap removes frames from one half, and the test stays exact
  one.half_frames[1] = n - 3;
  for (int c = 0; c < 4; ++c) {
    one.half_sum[1][c] = -8191 * (n - 3);
    one.half_sq[1][c] = 8191 * 8191 * (n - 3);
  }
  check(mth::freeze_checks(4, one, x, 10, cfg).ac[1] == 0, "constant half with fewer frames");
  one.half_frames[1] = 0;
  one.half_sum[1].assign(4, 0);
  one.half_sq[1].assign(4, 0);
  cfg.quiet_thr = -5;
  check(mth::freeze_checks(4, one, x, 10, cfg).why.quiet, "a half without frames is quiet");

  // Plausible offsets, |S_c - S_1| > OFS_PLAUS 2^l with channel 3 at 2 A
  // from channel 1, and R'ss
  cfg.ofs_plaus = 2000;
  check(!mth::freeze_checks(4, s, x, 10, cfg).why.ofs_implausible, "difference equal to the limit");
  cfg.ofs_plaus = 1999;
  check(mth::freeze_checks(4, s, x, 10, cfg).why.ofs_implausible, "difference above the limit");
  cfg.ofs_plaus = 0;
  check(mth::freeze_checks(4, s, x, 10, cfg).why.ofs_implausible, "OFS_PLAUS 0 is a limit");
  cfg.rss_thr = 1;  // |R'ss| 2^10 = 2^30 against Q_1 = 1.024e9
  check(!mth::freeze_checks(4, s, x, 10, cfg).why.rss_low, "R'ss above its threshold");
  x.r = -(1 << 19);
  check(mth::freeze_checks(4, s, x, 10, cfg).why.rss_low, "R'ss below its threshold");

  // Frame balance: 1024 against 1024 - 128
  x.cnt = {896, 1024, 1024, 1024};
  check(!mth::counts_unbalanced(x.cnt), "counts at the balance limit");
  x.cnt = {895, 1024, 1024, 1024};
  check(mth::counts_unbalanced(x.cnt), "counts past the balance limit");
  check(mth::counts_unbalanced({0, 0, 0, 0}), "no frames");

  // Δt of a state, then the acquire jump rounded toward zero
  check(mth::dt_of_state(64 * 1000 + 31) == 1000, "dt of a state below a half");
  check(mth::dt_of_state(64 * 1000 + 32) == 1001, "dt of a state at a half");
  check(mth::dt_of_state(-33) == -1 && mth::dt_of_state(-32) == 0, "dt of negative states");
  check(mth::dt_of_state((1 << 23) - 1) == 131071, "dt saturates");
  check(mth::trim_jump(2047) == -1 && mth::trim_jump(-2047) == 1, "jump truncates toward zero");
  check(mth::trim_jump(1023) == 0 && mth::trim_jump(-1023) == 0, "jump below one code");
  check(mth::trim_jump(-1024) == 1 && mth::trim_jump(3072) == -3, "jump of whole codes");

  // End stops at -64 and 63
  bool limited = false;
  check(mth::end_stop_move(62, 3, &limited) == 1 && limited, "end stop at 63");
  check(mth::end_stop_move(-63, -5, &limited) == -1 && limited, "end stop at -64");
  check(mth::end_stop_move(0, 5, &limited) == 5 && !limited, "move inside the range");
  check(mth::end_stop_move(63, -1, &limited) == -1 && !limited, "move away from an end stop");
}

// CLOSED LOOPS
// The model drives the plant's trim DAC model, so the loops close through
// it. Expected values come from the plant settings.
class Bench {
 public:
  Bench(const mth::Build& b, uint64_t seed) : b_(b), model_(b), plant_(b.m, b.in_w, seed) {}

  mth::Plant& plant() { return plant_; }
  const mth::TopModel& model() const { return model_; }
  int64_t now() const { return t_; }

  // The DAC model sees o_trim_code of this cycle before the inputs are driven
  void step() {
    out_ = model_.outputs(in_);
    if (!plant_.observe_trim(t_, out_.trim)) check(false, "trim latency too short for the plant");
    plant_.drive(t_, &in_.valid, &in_.data, &in_.ovr);
    out_ = model_.outputs(in_);
    model_.clock(in_);
    ++t_;
  }

  void reset() {
    in_.rst_n = false;
    step();
    step();
    in_.rst_n = true;
  }

  uint32_t access(bool write, const std::string& reg, uint32_t data, int index = 0) {
    in_.psel = true;
    in_.pwrite = write;
    in_.paddr = static_cast<uint32_t>(mth::reg_address(reg, index));
    in_.pwdata = data;
    in_.pstrb = 0xF;
    step();
    in_.penable = true;
    plant_.drive(t_, &in_.valid, &in_.data, &in_.ovr);
    const mth::PortOut o = model_.outputs(in_);
    check(!o.pslverr, "access error at " + reg);
    step();
    in_.psel = in_.penable = false;
    return o.prdata;
  }

  void write(const std::string& reg, uint32_t data, int index = 0) {
    access(true, reg, data, index);
  }

  // FACT_DT of channel c is 1000 c and FACT_CODE is -c
  void load_channels(int m) {
    for (int c = 0; c < m; ++c) {
      write("FACT_DT", static_cast<uint32_t>(1000 * c), c);
      write("FACT_CODE", static_cast<uint32_t>(-c), c);
    }
  }
  uint32_t read(const std::string& reg) { return access(false, reg, 0); }

  // Runs until n boundaries outside off have passed
  void blocks(int n) {
    for (int i = 0; i < n;) {
      if (model_.wrap() && model_.block_mode() != mth::kOff) ++i;
      step();
    }
  }

 private:
  mth::Build b_;
  mth::TopModel model_;
  mth::Plant plant_;
  mth::PortIn in_;
  mth::PortOut out_;
  int64_t t_ = 0;
};

// Acquire with automatic track entry on the target build: the offset, gain
// and skew phases in order, trim jumps, then a skew step in track that the
// drift limit rolls back.
void check_loops() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 11);
  mth::Plant& p = bench.plant();
  // Both tones complete whole cycles per channel in a window of 2^10
  // frames, so the channel means and powers carry no tone residue.
  p.add_tone({301.0 / 4096, 0.45, 0.0});
  p.add_tone({867.0 / 4096, 0.3, 1.0});
  p.set_offset(2, 5.0);
  p.set_gain(1, 1.01);
  const double skew[4] = {0.0, 0.0123, 0.0, -0.0081};
  for (int c = 1; c < 4; ++c) p.set_skew(c, skew[c]);
  p.enable_trim(8, 0);

  bench.reset();
  bench.write("CONFIG", 0x0801030a);       // L 2^10, mu 2^-3, x'' on, TLAT 8
  bench.write("LOOP_CFG", 0x3132);         // k_off 2, k_gain 3, duty 1, auto, trim
  bench.write("WINDOW_CFG", 0x00020810);   // window 16, hold 8, wait 2
  bench.write("DRIFT_LIM", 40000);
  bench.write("CMD", 1);
  bench.write("CTRL", mth::kAcquire);
  bench.blocks(2);
  check((bench.read("SEQ_STATUS") & 0x2003) == 0x2000, "acquire starts in the offset phase");

  // Phases in order, then track
  int seen[4] = {-1, -1, -1, -1};
  for (int i = 0; i < 160 && bench.model().block_mode() != mth::kTrack; ++i) {
    bench.blocks(1);
    const uint32_t seq = bench.read("SEQ_STATUS");
    const int phase = bench.model().block_mode() == mth::kTrack ? 3 : int(seq & 3);
    if (seen[phase] < 0) seen[phase] = i;
  }
  std::printf("loops: gain phase at block %d, skew phase at %d, track at %d\n", seen[1], seen[2],
              seen[3]);
  check(seen[1] > 0 && seen[2] > seen[1] && seen[3] > seen[2], "phases out of order");
  check((bench.read("STATUS") >> 4 & 7) == mth::kTrack, "automatic track entry");
  check((bench.read("CTRL") & 7) == mth::kAcquire, "CTRL keeps acquire");
  check((bench.read("IRQ_RAW") >> 7 & 1) == 1, "TRACK cause");
  bench.blocks(12);

  // Offset in 1/16 output LSB, gain against channel 1, skew split into code and state
  const mth::BlockRecord& r = bench.model().blocks().back();
  std::printf("loops: offset %d, gain %u, codes %d %d %d, states %d %d %d\n", r.offset[2],
              r.gain[1], r.code[1], r.code[2], r.code[3], r.state[1], r.state[2], r.state[3]);
  check(std::abs(r.offset[2] - 1280) <= 32, "offset of channel 3");
  check(std::fabs(r.gain[1] * 1.01 / 4194304.0 - 1.0) < 2e-4, "gain of channel 2");
  for (int c = 1; c < 4; ++c) {
    const double total = (r.state[c] - 65536.0 * r.code[c]) / 33554432.0;
    check(std::fabs(total - skew[c]) < 1e-3, "static skew of channel " + std::to_string(c + 1));
    check(std::abs(r.state[c]) <= 2 * 65536, "loop state beyond two codes after the handoff");
  }
  check(r.code[1] <= -5 && r.code[3] >= 3, "trim jumps");

  // A skew step of 0.003 T on channel 2 exceeds the drift limit
  const size_t before = bench.model().blocks().size();
  const mth::BlockRecord snap = bench.model().blocks().back();
  p.set_skew(1, skew[1] + 0.003);
  bench.blocks(10);
  const std::vector<mth::BlockRecord>& all = bench.model().blocks();
  size_t roll = 0;
  for (size_t i = before; i < all.size() && roll == 0; ++i) {
    if (all[i].rollback) roll = i;
  }
  check(roll > 0, "drift event after a skew step");
  check((bench.read("COUNT1") & 0xFFFF) >= 1, "rollback counter");
  check((bench.read("IRQ_RAW") >> 2 & 1) == 1, "ROLL cause");
  check((bench.read("SEQ_STATUS") >> 12 & 1) == 1, "hold after the rollback");
  if (roll > 0) {
    // The snapshot was written at the track entry or at a clean window end,
    // never after it, so every loop state lies within the drift limit of it.
    const mth::BlockRecord& rb = all[roll];
    for (int c = 1; c < 4; ++c) {
      const int64_t zr = rb.state[c] - 65536 * int64_t{rb.code[c]};
      const int64_t zs = snap.state[c] - 65536 * int64_t{snap.code[c]};
      check(std::llabs(zr - zs) <= 40000, "rolled-back set far from the last good set");
    }
    // With duty 1 every second commit follows an estimation block
    check(roll + 2 < all.size() && (all[roll + 1].frozen || all[roll + 2].frozen),
          "no hold freeze after the rollback");
  }
}

// A factory load in hold lands Δt and the DAC code on the commit frame,
// block frame 2 COMMIT_CYCLE + TRIM_LAT, with an odd TRIM_LAT.
void check_commit_frame() {
  const mth::Build b{8, 12, 23, 1};
  Bench bench(b, 5);
  mth::Plant& p = bench.plant();
  p.add_tone({0.0611, 0.4, 0.0});
  const int tlat = 9;
  p.enable_trim(tlat, 77);
  bench.reset();
  bench.write("CONFIG", 0x0001060a | uint32_t(tlat) << 24);
  bench.write("CMD", 1);
  bench.write("CTRL", mth::kHold);
  bench.blocks(1);
  bench.load_channels(b.m);
  bench.write("CMD", 2);
  bench.blocks(1);
  while (bench.model().block_cycle() != 0) bench.step();
  const int64_t start = bench.now();
  while (bench.now() < start + 400) bench.step();
  const int64_t frame = 2 * start + 2 * mth::kCommitCycle + tlat;
  for (int c = 0; c < b.m; ++c) {
    const std::string ch = " of channel " + std::to_string(c + 1);
    check(bench.model().applied_dt(c, frame - 1) == 0, "Δt before the commit frame" + ch);
    check(bench.model().applied_dt(c, frame) == 1000 * c, "Δt on the commit frame" + ch);
    check(p.trim_at(c, frame - 1) == 0, "DAC code before the commit frame" + ch);
    check(p.trim_at(c, frame) == -c, "DAC code on the commit frame" + ch);
    check(bench.model().code(c) == -c, "model code" + ch);
  }

  // INL table of the DAC model: fixed per code, within half a step
  double largest = 0.0;
  for (int code = -64; code < 64; ++code) {
    check(std::fabs(p.inl(code)) <= 0.5, "INL beyond half a step");
    largest = std::fmax(largest, std::fabs(p.inl(code)));
  }
  check(largest > 0.25, "INL table with a nonzero seed is nearly flat");
  mth::Plant flat(b.m, b.in_w, 5);
  flat.enable_trim(tlat, 0);
  check(flat.inl(5) == 0.0 && flat.inl(-64) == 0.0, "seed 0 gives no INL");
  mth::Plant again(b.m, b.in_w, 99);
  again.enable_trim(tlat, 77);
  check(again.inl(-3) == p.inl(-3) && again.inl(40) == p.inl(40), "INL depends on its seed only");
}

}  // namespace

int main() {
  check_loop_arithmetic();
  check_loops();
  check_commit_frame();
  const mth::Build builds[] = {{4, 12, 31, 1}, {8, 12, 23, 1}, {8, 14, 15, 0}, {16, 12, 31, 1}};
  for (const mth::Build& b : builds) {
    check_arithmetic(b);
    check_plant(b);
    check_correction(b, own_table(b.taps), true);
    if (!mth::deriv_table(b.taps).empty()) {
      check_correction(b, {}, false);
    } else {
      std::printf("FAIL: no generated differentiator table for TAPS=%d\n", b.taps);
      ++failures;
    }
  }
  std::printf(failures ? "FAIL: %d checks\n" : "PASS\n", failures);
  return failures ? 1 : 0;
}
