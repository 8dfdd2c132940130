// Self-check of the top-level model and the plant against double-precision arithmetic.
#include <algorithm>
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

// RUNAWAY STOP ARITHMETIC
mth::StopCommit commit(bool stopped, bool event, bool adapted, bool clean, bool clear) {
  mth::StopCommit c;
  c.stopped = stopped;
  c.event = event;
  c.limit = event;
  c.adapted = adapted;
  c.clean = clean;
  c.clear = clear;
  return c;
}

void check_runaway_arithmetic() {
  const int lims[9] = {120, 120, 120, 112, 104, 104, 96, 96, 88};
  for (int i = 0; i < 9; ++i) {
    const int taps = 15 + 2 * i;
    check(mth::run_lim_reset(taps) == lims[i], "RUN_LIM reset, " + std::to_string(taps) + " taps");
  }

  // w = (5 T + 7 + 3 T) - (100 - 2 T) with T = 65536
  const int64_t t = 65536;
  check(mth::relative_skew(5 * t + 7, -3, 100, 2) == 10 * t - 93, "relative skew");
  // A code that walks while the state stays put moves w by one trim LSB a move
  check(mth::relative_skew(1000, 4, 0, 0) - mth::relative_skew(1000, 5, 0, 0) == t,
        "relative skew of a code walk");
  // A trim move with the state shifted by the same amount leaves w
  check(mth::relative_skew(1000 + 3 * t, 6, -50, 1) == mth::relative_skew(1000, 3, -50, 1),
        "relative skew across a move");

  // Channel 1 at state 100 and code 2, limit 80 trim LSBs. Channel 1's own
  // proposal is never judged.
  const int32_t state_1 = 100;
  std::vector<int32_t> code = {2, 2, 2, 2};
  std::vector<int64_t> state_p = {int64_t{1} << 30, 0, 0, 0};
  check(!mth::runaway_event(state_p, code, state_1, 80), "channel 1 is not judged");
  state_p[3] = state_1 + 80 * t;
  check(!mth::runaway_event(state_p, code, state_1, 80), "w at the limit is no event");
  state_p[3] = state_1 + 80 * t + 1;
  check(mth::runaway_event(state_p, code, state_1, 80), "w past the limit");
  check(!mth::runaway_event(state_p, code, state_1, 0), "RUN_LIM 0 turns the check off");
  check(!mth::runaway_event(state_p, code, state_1, 81), "w below a larger limit");
  state_p[3] = 0;
  state_p[2] = state_1 - 80 * t - 1;
  check(mth::runaway_event(state_p, code, state_1, 80), "w past the negative limit");
  // The same state is no event when the channel's code carries the skew
  code[2] = -78;
  check(!mth::runaway_event(state_p, code, state_1, 80), "w relative to the code");
  // A code 90 LSBs from channel 1 with a small state is an event
  state_p = {0, 0, 0, 0};
  code = {-45, 45, -45, -45};
  check(mth::runaway_event(state_p, code, 0, 80), "code walk past the limit");

  // A proposed state at its saturation is an event inside the limit, and
  // only while the check is on
  code = {0, 0, -120, 0};
  state_p = {0, 0, -(int64_t{1} << 23), 0};
  check(mth::relative_skew(state_p[2], code[2], 0, 0) == -8 * t, "w of the saturated channel");
  check(mth::runaway_event(state_p, code, 0, 80), "state at its low saturation");
  state_p[2] = -(int64_t{1} << 23) + 1;
  check(!mth::runaway_event(state_p, code, 0, 80), "state one above its saturation");
  code = {0, 0, 0, 120};
  state_p = {0, 0, 0, (int64_t{1} << 23) - 1};
  check(mth::runaway_event(state_p, code, 0, 80), "state at its high saturation");
  check(!mth::runaway_event(state_p, code, 0, 0), "no saturation test with RUN_LIM 0");

  // Clean commits: no move and every w_c within half the limit
  code = {0, 0, 0, 0};
  state_p = {0, 40 * t, -40 * t, 0};
  check(mth::clean_commit(state_p, code, 0, 80, false), "w at half the limit is clean");
  check(!mth::clean_commit(state_p, code, 0, 80, true), "a code move is not clean");
  state_p[2] = -40 * t - 1;
  check(!mth::clean_commit(state_p, code, 0, 80, false), "w past half the limit");
  state_p = {0, 0, 0, 32768 * 81};
  check(mth::clean_commit(state_p, code, 0, 81, false), "half of an odd limit");
  state_p[3] += 1;
  check(!mth::clean_commit(state_p, code, 0, 81, false), "past half of an odd limit");

  // Set of an event, with TRIM_EN set and clear
  mth::RunawaySet set = mth::runaway_set(true, -1234, 5, -17);
  check(set.state == -1234 && set.code == 5, "runaway set with TRIM_EN");
  set = mth::runaway_set(false, -1234, 5, -17);
  check(set.state == -1234 - 22 * t && set.code == -17, "runaway set without TRIM_EN");
  set = mth::runaway_set(false, (1 << 23) - 100, -10, 10);
  check(set.state == (1 << 23) - 1 && set.code == 10, "runaway set saturates high");
  set = mth::runaway_set(false, -(1 << 23) + 100, 10, -10);
  check(set.state == -(1 << 23) && set.code == -10, "runaway set saturates low");
  check(mth::relative_skew(mth::runaway_set(false, 777, 3, -40).state, -40, 777, 3) == 0,
        "zero relative correction without TRIM_EN");

  // Stop length doubling to the cap: 64, 128, 256, 512, 1024, 1024
  mth::LoopCfg cfg;
  mth::StopState s;
  const int lengths[6] = {64, 128, 256, 512, 1024, 1024};
  for (int e = 0; e < 6; ++e) {
    mth::stop_update(&s, cfg, commit(false, true, false, false, false));
    check(s.count == lengths[e] && s.exp == std::min(e + 1, 4) && s.clean == 0,
          "stop length of event " + std::to_string(e + 1));
    for (int i = 0; i < lengths[e]; ++i) {
      mth::stop_update(&s, cfg, commit(true, false, false, false, false));
    }
    check(s.count == 0, "stop counter runs down");
  }

  // A lowered cap bounds the length before the exponent falls to it
  cfg.stop_cap = 2;
  mth::stop_update(&s, cfg, commit(false, true, false, false, false));
  check(s.count == 256 && s.exp == 2, "stop length at a lowered cap");
  s.count = 0;

  // The clean count clears the exponent at STOP_CLEAN, and a commit that
  // is not clean restarts it
  cfg = mth::LoopCfg{};
  cfg.stop_clean = 3;
  s.exp = 4;
  mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  check(s.clean == 2 && s.exp == 4, "exponent kept below STOP_CLEAN");
  mth::stop_update(&s, cfg, commit(false, false, false, true, false));
  check(s.clean == 2 && s.exp == 4, "a commit that does not adapt keeps the clean count");
  mth::stop_update(&s, cfg, commit(false, false, true, false, false));
  check(s.clean == 0 && s.exp == 4, "an adapting commit that is not clean");
  for (int i = 0; i < 2; ++i) mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  check(s.clean == 2 && s.exp == 4, "clean count restarted");
  mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  check(s.clean == 3 && s.exp == 0, "exponent cleared at STOP_CLEAN");
  for (int i = 0; i < 300; ++i) mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  check(s.clean == 255, "clean count stops at 255");
  cfg.stop_clean = 255;
  s.exp = 2;
  mth::stop_update(&s, cfg, commit(false, false, true, true, false));
  check(s.exp == 0, "STOP_CLEAN 255 reached by a saturated clean count");
  cfg.stop_clean = 0;
  s = mth::StopState{};
  s.exp = 3;
  mth::stop_update(&s, cfg, commit(false, false, true, false, false));
  check(s.exp == 0 && s.clean == 0, "STOP_CLEAN 0 clears at every adapting commit");

  // STOP_HOLD 0 gives no stop and leaves the exponent
  cfg = mth::LoopCfg{};
  cfg.stop_hold = 0;
  s = mth::StopState{};
  s.exp = 1;
  s.clean = 7;
  mth::stop_update(&s, cfg, commit(false, true, false, false, false));
  check(s.count == 0 && s.exp == 1 && s.clean == 0, "STOP_HOLD 0");

  // Largest stop, 255 at an exponent of 7, fits STOP_STAT.COUNT
  cfg.stop_hold = 255;
  cfg.stop_cap = 7;
  s.exp = 7;
  mth::stop_update(&s, cfg, commit(false, true, false, false, false));
  check(s.count == 255 * 128 && s.count < (1 << 15) && s.exp == 7, "largest stop");

  // A clear wins over an event at the same commit
  s = mth::StopState{};
  s.exp = 2;
  s.clean = 9;
  cfg = mth::LoopCfg{};
  mth::stop_update(&s, cfg, commit(false, true, false, false, true));
  check(s.count == 0 && s.exp == 0 && s.clean == 0, "event at an acquire-entry commit");
  s.count = 17;
  s.exp = 3;
  mth::stop_update(&s, cfg, commit(true, false, false, false, true));
  check(s.count == 0 && s.exp == 0 && s.clean == 0, "factory load during a stop");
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
  uint32_t read(const std::string& reg, int index = 0) { return access(false, reg, 0, index); }

  // Runs to the next commit and returns its record
  const mth::BlockRecord& next_commit() {
    const size_t n = model_.blocks().size();
    while (model_.blocks().size() == n) step();
    return model_.blocks().back();
  }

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

// RUNAWAY STOP
// Register outcomes of a runaway commit, worked from the specification's
// table. The build has 31 taps, so RUN_LIM resets to 88.
constexpr uint32_t kSeqStop = 1u << 14;
constexpr uint32_t kIrqRoll = 1u << 2;
constexpr uint32_t kIrqTout = 1u << 5;
constexpr uint32_t kIrqTrack = 1u << 7;
constexpr uint32_t kIrqDtSat = 1u << 8;
constexpr uint32_t kIrqStop = 1u << 9;

uint32_t stop_stat(int count, int exp, int runs) {
  return uint32_t(count) | uint32_t(exp) << 16 | uint32_t(runs) << 24;
}

// Runs to the next commit after an estimation block, within a limit
const mth::BlockRecord* next_estimation(Bench* bench, int limit) {
  for (int i = 0; i < limit; ++i) {
    const mth::BlockRecord& r = bench->next_commit();
    if (!r.d.empty()) return &bench->model().blocks().back();
  }
  return nullptr;
}

// Track with trim moves on. Channel 3 is loaded at the negative end of its
// loop state, so the first adapting commit is an event.
void check_runaway_trim() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 21);
  mth::Plant& p = bench.plant();
  p.add_tone({301.0 / 4096, 0.45, 0.0});
  p.add_tone({867.0 / 4096, 0.3, 1.0});
  p.set_skew(2, 0.004);
  p.enable_trim(8, 0);
  bench.reset();
  check(bench.read("RUN_CFG") == 0xFF844058u, "RUN_CFG reset with 31 taps");
  check(bench.read("STOP_STAT") == 0, "STOP_STAT reset");
  bench.write("RUN_CFG", 0xFFFFFFFFu);
  check(bench.read("RUN_CFG") == 0xFFFFFFFFu, "RUN_CFG fields");
  check(bench.read("STOP_STAT") == 0, "STOP_STAT ignores writes");

  const int32_t fact_code[4] = {5, -2, 0, 3};
  const int32_t fact_dt[4] = {0, 1000, -131072, 0};
  bench.write("CONFIG", 0x0801030a);      // L 2^10, mu 2^-3, x'' on, TLAT 8
  bench.write("LOOP_CFG", 0x2032);        // trim, duty 0
  bench.write("RUN_CFG", 0xFF020350u);    // limit 80, hold 3, cap 2, SIG 0
  for (int c = 0; c < 4; ++c) {
    bench.write("FACT_DT", static_cast<uint32_t>(fact_dt[c]), c);
    bench.write("FACT_CODE", static_cast<uint32_t>(fact_code[c]), c);
  }
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);

  // Load, then the event
  const mth::BlockRecord* r = nullptr;
  for (int i = 0; i < 6 && (r == nullptr || !r->runaway); ++i) r = &bench.next_commit();
  check(r != nullptr && r->runaway && r->rollback && !r->stopped, "runaway event after the load");
  if (r == nullptr || !r->runaway) return;
  const mth::BlockRecord& prev = bench.model().blocks()[bench.model().blocks().size() - 2];
  check(prev.state[2] == -(1 << 23) && prev.code[0] == 5, "loaded set before the event");
  for (int c = 0; c < 4; ++c) {
    const std::string ch = " of channel " + std::to_string(c + 1);
    check(r->code[c] == 5 && r->state[c] == 0, "event writes channel 1's code and state" + ch);
    check(r->offset[c] == prev.offset[c] && r->gain[c] == prev.gain[c],
          "event keeps offset and gain" + ch);
  }
  check(bench.read("STOP_STAT") == stop_stat(3, 1, 1), "STOP_STAT after the event");
  check((bench.read("SEQ_STATUS") & kSeqStop) != 0, "SEQ_STATUS.STOP after the event");
  const uint32_t irq = bench.read("IRQ_RAW");
  check((irq & kIrqStop) != 0, "STOP cause");
  check((irq & (kIrqRoll | kIrqDtSat)) == 0, "no ROLL or DTSAT cause from the event");
  check(bench.read("COUNT1") == 1, "COUNT1.ROLL counts the event, MOVE unchanged");
  check((bench.read("FREEZE_STAT") >> 8 & 7) == 0, "FREEZE_STAT.ADAPT zero");
  check(bench.read("TRIM_STAT") == 0, "TRIM_STAT cleared");
  const uint32_t clamp = bench.read("CLAMP_STAT");
  check((clamp >> 16) == 0, "CLAMP_STAT.SAT follows the new states");
  check((clamp & 0xFFFF) != 0 && (bench.read("COUNT0") >> 16) == 1 &&
            (bench.read("IRQ_RAW") & (1u << 6)) != 0,
        "clamp of channel 3's proposed step reported at the event");

  // Three stopped commits, then the loop adapts again
  for (int k = 2; k >= 0; --k) {
    r = next_estimation(&bench, 3);
    check(r != nullptr && r->stopped && !r->runaway, "stopped commit");
    if (r == nullptr) return;
    check(r->code[2] == 5 && r->state[2] == 0, "a stopped commit keeps the set");
    check(bench.read("STOP_STAT") == stop_stat(k, 1, 1), "stop counter decrements");
    check(((bench.read("SEQ_STATUS") & kSeqStop) != 0) == (k != 0), "SEQ_STATUS.STOP");
  }
  check((bench.read("COUNT0") & 0xFFFF) == 3, "COUNT0.FRZ counts the stopped commits");
  r = next_estimation(&bench, 3);
  check(r != nullptr && !r->stopped && !r->runaway, "the loop adapts after the stop");
  check((bench.read("FREEZE_STAT") >> 10 & 1) == 1, "skew loop adapts after the stop");

  // CMD.CLR clears RUNS and keeps the exponent
  bench.write("CMD", 8);
  check(bench.read("STOP_STAT") == stop_stat(0, 1, 0), "CMD.CLR clears STOP_STAT.RUNS");

  // A factory load during a stop clears it, and the next event starts from
  // an exponent of zero
  bench.write("CMD", 2);
  for (int i = 0; i < 4; ++i) {
    r = &bench.next_commit();
    if (r->runaway) break;
  }
  check(r->runaway, "second event after the second load");
  check(bench.read("STOP_STAT") == stop_stat(3, 1, 1), "load cleared the exponent");

  // An event at the commit of an acquire entry writes its set and counts,
  // and leaves the stop clear
  bench.write("IRQ_RAW", kIrqStop);
  bench.write("CMD", 2);
  r = &bench.next_commit();
  check(!r->runaway && r->state[2] == -(1 << 23) && bench.read("STOP_STAT") == stop_stat(0, 0, 1),
        "third load clears the stop");
  bench.write("CTRL", mth::kAcquire);
  r = &bench.next_commit();
  check(r->runaway && r->mode == mth::kTrack && r->code[2] == 5 && r->state[2] == 0,
        "event at the acquire-entry commit");
  check(bench.read("STOP_STAT") == stop_stat(0, 0, 2), "acquire entry leaves the stop clear");
  check((bench.read("SEQ_STATUS") & kSeqStop) == 0, "SEQ_STATUS.STOP clear at acquire entry");
  check((bench.read("IRQ_RAW") & kIrqStop) != 0, "STOP cause at the acquire-entry commit");
}

// RUN_CFG resets by the build's taps
void check_run_cfg_reset() {
  const mth::Build builds[] = {{8, 12, 23, 1}, {8, 14, 15, 0}, {8, 13, 27, 1}, {16, 14, 19, 0}};
  const uint32_t lim[] = {104, 120, 96, 120};
  for (int i = 0; i < 4; ++i) {
    Bench bench(builds[i], 1);
    bench.reset();
    check(bench.read("RUN_CFG") == (0xFF844000u | lim[i]),
          "RUN_CFG reset with " + std::to_string(builds[i].taps) + " taps");
  }
}

// Trim moves off and a limit of one trim LSB, so the loop runs into the
// limit again after every stop and the stop lengths double to the cap.
void check_runaway_digital() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 23);
  mth::Plant& p = bench.plant();
  p.add_tone({301.0 / 4096, 0.45, 0.0});
  p.add_tone({867.0 / 4096, 0.3, 1.0});
  p.set_skew(1, 0.02);
  bench.reset();
  const int32_t fact_code[4] = {3, -4, 7, 0};
  bench.write("CONFIG", 0x0801030a);
  bench.write("LOOP_CFG", 0x0032);        // no trim, duty 0
  bench.write("RUN_CFG", 0xFF020201u);    // limit 1, hold 2, cap 2, SIG 0
  for (int c = 0; c < 4; ++c) {
    bench.write("FACT_CODE", static_cast<uint32_t>(fact_code[c]), c);
  }
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);
  bench.blocks(60);

  const std::vector<mth::BlockRecord>& all = bench.model().blocks();
  int events = 0;
  int exp = 0;
  for (size_t i = 0; i < all.size(); ++i) {
    const mth::BlockRecord& r = all[i];
    if (!r.runaway) continue;
    ++events;
    for (int c = 1; c < 4; ++c) {
      const std::string ch = " of channel " + std::to_string(c + 1);
      check(r.code[c] == fact_code[c], "event keeps the code without TRIM_EN" + ch);
      check(r.state[c] == r.state[0] + 65536 * (fact_code[c] - fact_code[0]),
            "event state without TRIM_EN" + ch);
    }
    size_t stopped = 0;
    while (i + 1 + stopped < all.size() && all[i + 1 + stopped].stopped) ++stopped;
    const size_t want = size_t{2} << exp;
    if (i + 1 + stopped < all.size()) {
      check(stopped == want, "stop length " + std::to_string(want) + " after event " +
                                 std::to_string(events) + ", seen " + std::to_string(stopped));
    }
    exp = std::min(exp + 1, 2);
  }
  std::printf("runaway: %d events without TRIM_EN\n", events);
  check(events >= 4, "repeated events");
  const uint32_t stat = bench.read("STOP_STAT");
  check((stat >> 24) == uint32_t(events) && (stat >> 16 & 7) == 2, "STOP_STAT after the events");
  check((bench.read("COUNT1") & 0xFFFF) == uint32_t(events), "COUNT1.ROLL counts every event");
  check((bench.read("IRQ_RAW") & (kIrqStop | kIrqRoll)) == kIrqStop, "STOP cause without ROLL");
  for (int c = 0; c < 4; ++c) check(bench.model().code(c) == fact_code[c], "codes never move");
}

// A stop in the acquire skew phase advances the phase counter, so the phase
// times out, and AUTO enters track once the offset and gain loops settle.
void check_runaway_acquire() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 29);
  mth::Plant& p = bench.plant();
  p.add_tone({301.0 / 4096, 0.45, 0.0});
  p.add_tone({867.0 / 4096, 0.3, 1.0});
  p.set_offset(2, 5.0);
  p.set_gain(1, 1.01);
  p.enable_trim(8, 0);
  bench.reset();
  bench.write("CONFIG", 0x0801030a);
  bench.write("LOOP_CFG", 0x3032);        // auto, trim, duty 0
  bench.write("SETTLE_CFG", 0x00020004);  // K 4, timeout 2
  bench.write("RUN_CFG", 0xFF04C850u);    // limit 80, hold 200, SIG 0
  bench.write("FACT_DT", static_cast<uint32_t>(-131072), 2);
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kAcquire);

  const mth::BlockRecord* r = nullptr;
  for (int i = 0; i < 120 && (r == nullptr || !r->runaway); ++i) r = &bench.next_commit();
  check(r != nullptr && r->runaway && r->mode == mth::kAcquire && r->phase == mth::kPhaseSkew,
        "event in the acquire skew phase");
  if (r == nullptr || !r->runaway) return;
  uint32_t seq = bench.read("SEQ_STATUS");
  check((seq & kSeqStop) != 0 && (seq >> 10 & 1) == 0, "stopped, skew phase not timed out");
  check((seq >> 4 & 7) == 0, "the event clears every settled flag");
  for (int i = 0; i < 2; ++i) {
    r = next_estimation(&bench, 2);
    check(r != nullptr && r->stopped, "stopped skew-phase commit");
  }
  seq = bench.read("SEQ_STATUS");
  check((seq >> 10 & 1) == 1 && (bench.read("IRQ_RAW") & kIrqTout) != 0,
        "two stopped commits time the skew phase out");

  int entered = -1;
  for (int i = 0; i < 100 && entered < 0; ++i) {
    bench.blocks(1);
    if (bench.model().block_mode() == mth::kTrack) entered = i;
  }
  seq = bench.read("SEQ_STATUS");
  check(entered >= 0, "AUTO enters track while the skew loop is stopped");
  check((seq & kSeqStop) != 0 && (seq >> 6 & 1) == 0 && (seq & 0x30) == 0x30,
        "track entry with the offset and gain loops settled and the skew loop stopped");
  check((bench.read("IRQ_RAW") & kIrqTrack) != 0, "TRACK cause");

  // A track entry keeps the stop, and an acquire entry clears it
  const uint32_t before = bench.read("STOP_STAT") & 0x7FFF;
  check(before > 150, "track entry keeps the stop counter");
  bench.write("CTRL", mth::kAcquire);
  bench.blocks(1);
  bench.next_commit();
  check(bench.read("STOP_STAT") == stop_stat(0, 0, 1) &&
            (bench.read("SEQ_STATUS") & kSeqStop) == 0,
        "acquire entry clears the stop counter and exponent");
}

// LOOP-STATE SATURATION
// Channel 3 is loaded 1024 above the negative end of its loop state with
// STEP_LIM 1024 and its skew beyond that end, so its first clamped step
// lands exactly on -2^23 without a clip, and the next step clips there.
void check_dtsat_step() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 31);
  bench.plant().add_tone({301.0 / 4096, 0.5, 0.0});
  bench.plant().set_skew(2, -0.26);
  bench.reset();
  bench.write("CONFIG", 0x0001030a);      // L 2^10, mu 2^-3
  bench.write("LOOP_CFG", 0x0032);        // duty 0, no trim
  bench.write("RUN_CFG", 0xFF844000u);    // RUN_LIM 0
  bench.write("QUAL_CFG", 0);
  bench.write("STEP_LIM", 1024);
  bench.write("FACT_DT", static_cast<uint32_t>(-131056), 2);
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);

  const int32_t low = -(1 << 23);
  const mth::BlockRecord* r = nullptr;
  for (int i = 0; i < 3 && (r == nullptr || r->state[2] != low + 1024); ++i) {
    r = &bench.next_commit();
  }
  check(r->state[2] == low + 1024, "channel 3 loaded 1024 above the limit");
  check((bench.read("IRQ_RAW") & kIrqDtSat) == 0, "no DTSAT from the load");

  r = next_estimation(&bench, 2);
  check(r != nullptr && !r->rollback && r->state[2] == low, "clamped step lands on the limit");
  if (r == nullptr) return;
  check((bench.read("CLAMP_STAT") & 0x40004) == 0x40004, "CLAMP and SAT of channel 3");
  check((bench.read("IRQ_RAW") & kIrqDtSat) != 0, "DTSAT from a step that lands on the limit");
  bench.write("IRQ_RAW", kIrqDtSat);

  r = next_estimation(&bench, 2);
  check(r != nullptr && r->state[2] == low, "the next step clips at the limit");
  check((bench.read("IRQ_RAW") & kIrqDtSat) != 0, "DTSAT from a step that clips");
}

// Channel 1 never adapts, so a load at the limit sets its SAT bit and never
// DTSAT, while channels 2 to 4 adapt far from either limit.
void check_dtsat_hold() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 33);
  bench.plant().add_tone({0.137, 0.5, 0.0});
  bench.plant().set_noise(0.5);
  bench.reset();
  bench.write("CONFIG", 0x08010a0a);      // L 2^10, mu 2^-10, TLAT 8
  bench.write("LOOP_CFG", 0x0032);        // duty 0, no trim
  bench.write("RUN_CFG", 0xFF844000u);    // RUN_LIM 0
  bench.write("FACT_DT", static_cast<uint32_t>(-131072), 0);
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);

  const mth::BlockRecord* load = nullptr;
  for (int i = 0; i < 3 && (load == nullptr || load->state[0] != -(1 << 23)); ++i) {
    load = &bench.next_commit();
  }
  int adapted = 0;
  for (int i = 0; i < 8; ++i) {
    const mth::BlockRecord& r = bench.next_commit();
    const uint32_t freeze = bench.read("FREEZE_STAT");
    if (!r.d.empty() && (freeze >> 10 & 1) != 0) ++adapted;
    check(r.state[0] == -(1 << 23), "channel 1 held at the limit");
    check(bench.read("CLAMP_STAT") >> 16 == 1, "SAT of channel 1 alone");
  }
  check(adapted >= 6, "channels 2 to 4 adapt");
  check((bench.read("IRQ_RAW") & kIrqDtSat) == 0, "no DTSAT from a state held at the limit");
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

// RELEASE OF A STOP
// lambda(x) from the frexp of x, with LOG[f] = round(64 log2(1 + (f + 1/2)/64))
int lambda_of(double x) {
  int exp = 0;
  const double mant = std::frexp(x, &exp);  // x = mant 2^exp, mant in [0.5, 1)
  const int f = static_cast<int>(std::floor(64.0 * (2.0 * mant - 1.0)));
  return 64 * (exp - 1) + static_cast<int>(std::lround(64.0 * std::log2(1.0 + (f + 0.5) / 64.0)));
}

mth::StopCommit stopped_commit(bool signature, int sigma) {
  mth::StopCommit c;
  c.stopped = true;
  c.signature = signature;
  c.sigma = sigma;
  return c;
}

mth::StopCommit event_commit() {
  mth::StopCommit c;
  c.event = true;
  c.limit = true;
  return c;
}

void check_release_arithmetic() {
  // LOG table: each entry brackets 1 + (f + 1/2)/64 within half a unit
  check(mth::log_entry(0) == 1 && mth::log_entry(63) == 64, "LOG[0] and LOG[63]");
  for (int f = 0; f < 64; ++f) {
    const double v = 1.0 + (f + 0.5) / 64.0;
    const int e = mth::log_entry(f);
    check(std::pow(2.0, (e - 0.5) / 64.0) <= v && v < std::pow(2.0, (e + 0.5) / 64.0),
          "LOG[" + std::to_string(f) + "] rounds 64 log2");
  }

  // lambda and sigma
  check(mth::signature_log(1) == 1 && mth::signature_log(2) == 65, "lambda of 1 and 2");
  check(mth::signature_log(uint64_t{1} << 47) == 47 * 64 + 1, "lambda of 2^47");
  check(mth::signature_log((uint64_t{1} << 48) - 1) == 47 * 64 + 64, "lambda of 2^48 - 1");
  std::mt19937_64 rng(3);
  int lambda_bad = 0;
  double lambda_err = 0.0;
  for (int i = 0; i < 100000; ++i) {
    const uint64_t x = (rng() >> (16 + rng() % 48)) | 1;
    const int got = mth::signature_log(x);
    if (got != lambda_of(static_cast<double>(x))) ++lambda_bad;
    lambda_err = std::fmax(lambda_err, std::fabs(got - 64.0 * std::log2(static_cast<double>(x))));
  }
  std::printf("release: lambda within %.2f of 64 log2\n", lambda_err);
  check(lambda_bad == 0, "lambda against the double reference");
  check(lambda_err <= 3.0, "lambda within 3 units of 64 log2");
  for (int i = 0; i < 10000; ++i) {
    const int64_t r = static_cast<int64_t>(rng() >> 24) + 1;
    const int64_t q = static_cast<int64_t>(rng() >> 24) + 1;
    const int sigma = mth::signature(r, q);
    check(sigma == lambda_of(double(r)) - lambda_of(double(q)),
          "sigma against the double reference");
    check(mth::signature(-r, q) == sigma, "sigma reads |R'ss|");
    if (r < (int64_t{1} << 44) && q < (int64_t{1} << 45)) {
      check(mth::signature(r << 3, q << 2) == sigma + 64, "sigma of scaled sums");
    }
  }

  // One tone at 252/512 against half a bin either way, |R'ss|/Q_1 = 2 sin^2(2 pi f),
  // over the mantissas of Q_1: the move exceeds the reset STOP_SIG of 16
  int moved_min = 1 << 20;
  int moved_max = 0;
  const double ratio = 2.0 * std::pow(std::sin(2.0 * M_PI * 252.0 / 512.0), 2);
  for (int i = 0; i < 4096; ++i) {
    const double q = std::ldexp(1.0 + i / 4096.0, 36);
    const int64_t q1 = static_cast<int64_t>(q);
    const int at = mth::signature(static_cast<int64_t>(ratio * q), q1);
    for (double k : {251.5, 252.5}) {
      const double r = 2.0 * std::pow(std::sin(2.0 * M_PI * k / 512.0), 2) * q;
      const int d = std::abs(mth::signature(static_cast<int64_t>(r), q1) - at);
      moved_min = std::min(moved_min, d);
      moved_max = std::max(moved_max, d);
    }
  }
  std::printf("release: a half-bin move at 252/512 changes sigma by %d to %d\n", moved_min,
              moved_max);
  check(moved_min > 16, "half-bin move at 252/512 against STOP_SIG 16");

  // The first stopped commit takes the reference, a step up to STOP_SIG moves
  // it, and four signature commits in a row past it end the stop once the
  // counter is zero
  mth::LoopCfg cfg;
  cfg.stop_hold = 2;
  mth::StopState s;
  mth::stop_update(&s, cfg, event_commit());
  check(s.count == 2 && s.wait && !s.has_ref && s.first && s.stopped(), "event sets the wait flag");
  mth::stop_update(&s, cfg, stopped_commit(true, 100));
  check(s.count == 1 && s.wait && s.has_ref && s.ref == 100 && !s.first,
        "reference at the first stopped commit");
  mth::stop_update(&s, cfg, stopped_commit(true, 116));
  check(s.count == 0 && s.wait && s.ref == 116 && s.changes == 0, "a step of STOP_SIG is followed");
  mth::stop_update(&s, cfg, stopped_commit(true, 99));
  check(s.wait && s.ref == 116 && s.changes == 1, "a step past STOP_SIG counts a change");
  mth::stop_update(&s, cfg, stopped_commit(false, 0));
  check(s.wait && s.changes == 1, "a commit without a signature keeps the change count");
  mth::stop_update(&s, cfg, stopped_commit(true, 150));
  mth::stop_update(&s, cfg, stopped_commit(true, 60));
  check(s.wait && s.changes == 3 && s.ref == 116, "three changes keep the stop");
  mth::stop_update(&s, cfg, stopped_commit(true, 126));
  check(s.wait && s.changes == 0 && s.ref == 126, "a signature within STOP_SIG restarts the count");
  for (int i = 0; i < 3; ++i) mth::stop_update(&s, cfg, stopped_commit(true, 300));
  check(s.wait && s.changes == 3, "three changes after the restart");
  mth::stop_update(&s, cfg, stopped_commit(true, 300));
  check(!s.wait && !s.stopped() && s.changes == 4, "the fourth change ends the stop");
  check(s.exp == 1, "the release keeps the exponent");

  // Changes during the back-off end the stop at the commit that takes the
  // counter to zero, and the count stops at 4
  s = mth::StopState{};
  cfg.stop_hold = 8;
  mth::stop_update(&s, cfg, event_commit());
  mth::stop_update(&s, cfg, stopped_commit(true, -700));
  for (int i = 0; i < 6; ++i) mth::stop_update(&s, cfg, stopped_commit(true, -300));
  check(s.count == 1 && s.wait && s.changes == 4, "changes during the back-off");
  mth::stop_update(&s, cfg, stopped_commit(true, -300));
  check(s.count == 0 && !s.wait, "the stop ends at its counter after a change");

  // A first stopped commit without a signature leaves the reference clear
  // for the rest of the stop, which ends at its counter
  s = mth::StopState{};
  cfg.stop_hold = 3;
  mth::stop_update(&s, cfg, event_commit());
  mth::stop_update(&s, cfg, stopped_commit(false, 0));
  mth::stop_update(&s, cfg, stopped_commit(true, 5));
  check(s.count == 1 && s.wait && !s.has_ref, "no reference after a first commit without one");
  mth::stop_update(&s, cfg, stopped_commit(true, 5));
  check(s.count == 0 && !s.wait, "a stop without a reference ends at its counter");

  // Non-stopped commits before the first stopped one (DUTY above zero)
  s = mth::StopState{};
  mth::stop_update(&s, cfg, event_commit());
  mth::stop_update(&s, cfg, mth::StopCommit{});
  mth::stop_update(&s, cfg, mth::StopCommit{});
  check(s.first && s.count == 3, "idle commits leave the stop");
  mth::stop_update(&s, cfg, stopped_commit(true, 42));
  check(s.has_ref && s.ref == 42 && s.count == 2, "reference at the first estimation commit");

  // STOP_SIG or RUN_LIM of the block at zero ends a waiting stop
  mth::stop_update(&s, cfg, stopped_commit(true, 42));
  mth::stop_update(&s, cfg, stopped_commit(true, 42));
  check(s.count == 0 && s.wait, "waiting at a stationary signature");
  mth::LoopCfg off = cfg;
  off.run_lim = 0;
  mth::stop_update(&s, off, stopped_commit(true, 42));
  check(!s.wait, "RUN_LIM 0 ends a waiting stop");
  s.wait = true;
  off = cfg;
  off.stop_sig = 0;
  mth::stop_update(&s, off, stopped_commit(false, 0));
  check(!s.wait, "STOP_SIG 0 ends a waiting stop");

  // STOP_SIG zero and STOP_HOLD zero at the event set no wait
  s = mth::StopState{};
  cfg.stop_sig = 0;
  cfg.stop_hold = 2;
  mth::stop_update(&s, cfg, event_commit());
  check(s.count == 2 && !s.wait, "STOP_SIG 0 sets no wait");
  mth::stop_update(&s, cfg, stopped_commit(true, 0));
  mth::stop_update(&s, cfg, stopped_commit(true, 0));
  check(!s.stopped(), "STOP_SIG 0 ends the stop at its counter");
  cfg = mth::LoopCfg{};
  cfg.stop_hold = 0;
  s = mth::StopState{};
  mth::stop_update(&s, cfg, event_commit());
  check(!s.wait && !s.stopped(), "STOP_HOLD 0 sets no wait");

  // A quality event alone sets no wait, so its stop ends at the counter
  cfg = mth::LoopCfg{};
  cfg.stop_hold = 2;
  s = mth::StopState{};
  mth::StopCommit quality = event_commit();
  quality.limit = false;
  mth::stop_update(&s, cfg, quality);
  check(s.count == 2 && !s.wait && s.first, "a quality event alone sets no wait");
  mth::stop_update(&s, cfg, stopped_commit(true, 7));
  mth::stop_update(&s, cfg, stopped_commit(true, 7));
  check(!s.stopped(), "the stop of a quality event ends at its counter");

  // A second event clears the reference and the change count
  cfg = mth::LoopCfg{};
  s = mth::StopState{};
  s.has_ref = true;
  s.ref = 9;
  s.changes = 2;
  mth::stop_update(&s, cfg, event_commit());
  check(!s.has_ref && s.changes == 0 && s.first && s.wait && s.count == 64,
        "an event clears the reference");

  // A clear after its own check: a load or an acquire entry with a running
  // wait, and an event at an acquire-entry commit
  mth::StopCommit clear = stopped_commit(true, 3);
  clear.clear = true;
  mth::stop_update(&s, cfg, clear);
  check(!s.stopped() && !s.has_ref && !s.first && s.exp == 0, "a clear ends the wait");
  clear = event_commit();
  clear.clear = true;
  mth::stop_update(&s, cfg, clear);
  check(!s.stopped() && !s.has_ref && !s.first && s.count == 0,
        "event at an acquire-entry commit");
}

// QUALITY CHECK
// U against a sum over the samples in time order: every pair of an
// accumulated frame, y(0) being the sample before it, with both samples good
void check_pair_sum() {
  const int m = 4;
  mth::XcorrModel x(m);
  std::mt19937_64 rng(41);
  std::vector<int64_t> sample;
  std::vector<bool> good;
  __int128 want = 0;
  int blocks = 0;
  for (int cycle = 0; cycle < 3 * 64; ++cycle) {
    mth::TapSide side{};
    side.valid = true;
    side.clean = rng() % 10 != 0;
    const int pick = static_cast<int>(rng() % 4);
    side.acc_g0 = pick == 0 || pick == 1;
    side.acc_g1 = pick == 0 || pick == 2;
    side.blk_last = cycle % 64 == 63;
    int32_t y[2 * m];
    uint8_t ovr[2 * m];
    for (int l = 0; l < 2 * m; ++l) {
      y[l] = static_cast<int32_t>(rng() % 65536) - 32768;
      ovr[l] = rng() % 20 == 0;
      sample.push_back(y[l]);
      good.push_back(side.clean && !ovr[l]);
    }
    for (int g = 0; g < 2; ++g) {
      if (!(g == 0 ? side.acc_g0 : side.acc_g1)) continue;
      for (int c = 0; c < m; ++c) {
        const size_t at = (2 * static_cast<size_t>(cycle) + g) * m + c;
        if (at == 0 || !good[at - 1] || !good[at]) continue;
        const __int128 pair = sample[at - 1] + sample[at];
        want += pair * pair;
      }
    }
    if (x.cycle(y, ovr, side)) {
      ++blocks;
      check(x.block().u == static_cast<int64_t>(want), "U of block " + std::to_string(blocks));
      want = 0;
    }
  }
  check(blocks == 3, "three blocks of U");

  // Full-scale pairs on M = 16: the sum stays exact up to 2^55 - 1, then saturates
  const int wide = 16;
  mth::XcorrModel big(wide);
  const __int128 term = static_cast<__int128>(65534) * 65534;
  const __int128 top = (static_cast<__int128>(1) << 55) - 1;
  const int length = static_cast<int>((top / term + 1) / (2 * wide)) + 1;
  for (int cycles : {length - 1, length}) {
    mth::TapSide side{};
    side.valid = side.clean = side.acc_g0 = side.acc_g1 = true;
    int32_t y[2 * wide];
    uint8_t ovr[2 * wide] = {};
    for (int l = 0; l < 2 * wide; ++l) y[l] = 32767;
    big.reset();
    // The first pair of the first cycle has a bad y(0) after reset
    for (int i = 0; i < cycles; ++i) {
      side.blk_last = i == cycles - 1;
      big.cycle(y, ovr, side);
    }
    const __int128 exact = (2 * wide * static_cast<__int128>(cycles) - 1) * term;
    check(big.block().u == static_cast<int64_t>(exact > top ? top : exact),
          "U of " + std::to_string(cycles) + " full-scale cycles");
    check((exact > top) == (cycles == length), "U saturation reached at the expected cycle");
  }
}

mth::QualityCommit quality_commit(int v, bool adapts) {
  mth::QualityCommit c;
  c.block = true;
  c.v = v;
  c.level = 40 * 64;
  c.adapts = adapts;
  return c;
}

// One commit through the rule, returning its decision
mth::QualityDecision quality_step(mth::QualityState* s, int lim, const mth::QualityCommit& c,
                                  bool* snapshot, bool clear = false) {
  const mth::QualityDecision d = mth::quality_decide(*s, lim, c);
  *snapshot = mth::quality_update(s, lim, c, d, d.event, clear);
  return d;
}

void check_quality_arithmetic() {
  // V against the double reference, and of sums a power of two apart
  std::mt19937_64 rng(43);
  for (int i = 0; i < 10000; ++i) {
    const int64_t u = static_cast<int64_t>(rng() >> (9 + rng() % 48)) + 1;
    const int64_t q = static_cast<int64_t>(rng() >> (17 + rng() % 40)) + 1;
    check(mth::quality_figure(u, q) == lambda_of(double(u)) - lambda_of(double(q)),
          "V against the double reference");
  }
  check(mth::quality_figure(int64_t{3} << 30, int64_t{3} << 33) == -192, "V of U = Q_1/8");
  check(mth::quality_figure(int64_t{1} << 40, 1) == 40 * 64, "V of U = 2^40 Q_1");
  check(mth::quality_figure((int64_t{1} << 55) - 1, 1) == 54 * 64 + 64 - 1 &&
            mth::quality_figure(1, (int64_t{1} << 47) - 1) == 1 - 46 * 64 - 64,
        "V at its ends fits 13 bits");

  // A jump of the skew phase: channels 2 to M only
  check(!mth::jumped({0, 0, 0, 0}), "no jump");
  check(mth::jumped({0, 0, -1, 0}), "a jump of channel 3");
  check(!mth::jumped({1, 0, 0, 0}), "channel 1 has no jump");

  // The first quality block takes the reference and the snapshot
  const int lim = 8;
  mth::QualityState s;
  bool snap = false;
  mth::QualityDecision d = quality_step(&s, lim, quality_commit(-250, true), &snap);
  check(!d.checked && s.set && s.ref == -250 && s.level == 40 * 64 && snap,
        "reference and snapshot from the first quality block");

  // Over past V_ref + QUAL_LIM, an event at the second over in a row
  d = quality_step(&s, lim, quality_commit(-242, true), &snap);
  check(d.checked && !d.over && !d.event && !s.over && s.ref == -250 && !snap,
        "V_ref + QUAL_LIM is not over");
  d = quality_step(&s, lim, quality_commit(-241, true), &snap);
  check(d.over && !d.event && s.over && s.ref == -250, "one over is no event");
  d = quality_step(&s, lim, quality_commit(-245, true), &snap);
  check(!d.over && !d.event && !s.over, "a checked commit that is not over clears the flag");
  d = quality_step(&s, lim, quality_commit(-241, true), &snap);
  check(d.over && !d.event && s.over, "over again");
  d = quality_step(&s, lim, quality_commit(-241, true), &snap);
  check(d.event && !s.set && !s.over, "two overs in a row make an event that clears");

  // One commit past twice the limit, none at it
  s = mth::QualityState{};
  quality_step(&s, lim, quality_commit(-250, true), &snap);
  d = quality_step(&s, lim, quality_commit(-234, true), &snap);
  check(d.over && !d.event, "V_ref + 2 QUAL_LIM is over only");
  s.over = false;
  d = quality_step(&s, lim, quality_commit(-233, true), &snap);
  check(d.event, "past V_ref + 2 QUAL_LIM at one commit");

  // The over flag holds across commits that are not checked
  s = mth::QualityState{};
  quality_step(&s, lim, quality_commit(-250, true), &snap);
  quality_step(&s, lim, quality_commit(-240, true), &snap);
  mth::QualityCommit c = quality_commit(0, true);
  c.jumped = true;
  d = quality_step(&s, lim, c, &snap);
  check(!d.checked && !d.event && s.over && s.ref == -250, "no check after a jump");
  d = quality_step(&s, lim, quality_commit(0, false), &snap);
  check(!d.checked && s.over && s.ref == -250, "no check when the loop does not adapt");
  c = quality_commit(0, true);
  c.block = false;
  d = quality_step(&s, lim, c, &snap);
  check(!d.checked && s.set && s.over && s.ref == -250, "no quality block leaves the state");
  d = quality_step(&s, 0, quality_commit(0, true), &snap);
  check(!d.checked && s.over && s.ref == -250, "QUAL_LIM 0 turns the check off");
  d = quality_step(&s, lim, quality_commit(-240, true), &snap);
  check(d.event, "the over flag kept across unchecked commits");

  // The min update lowers V_ref to QUAL_LIM above a better V with the snapshot
  s = mth::QualityState{};
  quality_step(&s, lim, quality_commit(-250, true), &snap);
  quality_step(&s, lim, quality_commit(-257, true), &snap);
  check(s.ref == -250 && !snap, "V + QUAL_LIM above V_ref keeps it");
  quality_step(&s, lim, quality_commit(-258, true), &snap);
  check(s.ref == -250 && !snap, "V + QUAL_LIM at V_ref keeps it");
  quality_step(&s, lim, quality_commit(-259, true), &snap);
  check(s.ref == -251 && snap, "V_ref lowered with the snapshot");
  quality_step(&s, lim, quality_commit(-300, true), &snap);
  check(s.ref == -292 && snap && s.level == 40 * 64, "V_ref lowered, L_ref kept");

  // A stopped block takes the reference both ways
  c = quality_commit(-180, false);
  c.stopped = true;
  quality_step(&s, lim, c, &snap);
  check(s.ref == -180 && snap, "a stopped commit takes a worse V");
  c.v = -320;
  c.jumped = true;
  s.over = true;
  quality_step(&s, lim, c, &snap);
  check(s.ref == -320 && snap && !s.over, "a stopped commit takes V and clears the over flag");

  // Level moves: three in a row change nothing, the fourth takes the reference
  s = mth::QualityState{};
  quality_step(&s, lim, quality_commit(-250, true), &snap);
  c = quality_commit(100, true);
  c.level = 40 * 64 + 65;
  for (int i = 1; i <= 3; ++i) {
    d = quality_step(&s, lim, c, &snap);
    check(d.level_move && !d.checked && !d.event && s.moves == i && s.ref == -250 && !snap,
          "level move " + std::to_string(i) + " is skipped");
  }
  d = quality_step(&s, lim, c, &snap);
  check(d.level_move && s.ref == 100 && s.level == 40 * 64 + 65 && s.moves == 0 && snap,
        "the fourth level move takes the reference");
  c.level = 40 * 64 + 1;
  d = quality_step(&s, lim, c, &snap);
  check(!d.level_move && d.checked, "a level within 64 units of L_ref is checked");
  c.level = 40 * 64 + 130;
  c.v = 100;
  quality_step(&s, lim, c, &snap);
  quality_step(&s, lim, c, &snap);
  check(s.moves == 2 && s.ref == 100, "two level moves counted");
  c.level = 40 * 64 + 65;
  quality_step(&s, lim, c, &snap);
  check(s.moves == 0 && s.ref == 100, "a block back at the level clears the count");
  c.level = 40 * 64;
  s.over = true;
  d = quality_step(&s, lim, c, &snap);
  check(d.level_move && !d.event && s.over && s.moves == 1, "a level move is never checked");

  // Clears, last of all: an event, a load, a drift event or an acquire entry
  s = mth::QualityState{};
  quality_step(&s, lim, quality_commit(-250, true), &snap);
  s.over = true;
  s.moves = 2;
  d = quality_step(&s, lim, quality_commit(-250, true), &snap, true);
  check(!s.set && !s.over && s.moves == 0, "a clear after the commit's own check");
  d = mth::quality_decide(s, lim, quality_commit(-250, true));
  mth::quality_update(&s, lim, quality_commit(-250, true), d, true, false);
  check(!s.set, "an event of the limit test clears the reference");
  d = quality_step(&s, 0, quality_commit(-100, true), &snap);
  check(s.set && s.ref == -100 && snap, "QUAL_LIM 0 still takes a clear reference");
}

// Set s07 at 252/512 with 0.5 LSB of noise reads the wrong sign
void s07_bench(Bench* bench, uint32_t qual_cfg, uint32_t run_cfg) {
  mth::Plant& p = bench->plant();
  p.add_tone({252.0 / 512, 0.9, 0.0});
  p.set_noise(0.5);
  p.set_skew(1, -0.002679);
  p.set_skew(2, -0.035935);
  p.set_skew(3, 0.027696);
  p.enable_trim(12, 7107);
  bench->reset();
  bench->write("CONFIG", 0x0c01050c);  // L 4096, mu 1/32, TLAT 12
  bench->write("LOOP_CFG", 0x2032);    // trim, duty 0
  bench->write("QUAL_CFG", qual_cfg);
  bench->write("RUN_CFG", run_cfg);
  bench->write("CMD", 1);
  bench->write("CTRL", mth::kAcquire);
}

// Replays the rule on the records. clears lists the commits of a load or an
// acquire entry.
void check_quality_records(const std::vector<mth::BlockRecord>& all, size_t from, int lim,
                           const std::vector<size_t>& clears) {
  for (size_t i = from; i < all.size(); ++i) {
    const mth::BlockRecord& r = all[i];
    const mth::BlockRecord& prev = all[i - 1];
    const std::string at = " at record " + std::to_string(i);
    const bool estimates = !r.d.empty();
    check(!r.quality || (estimates && (r.mode == mth::kTrack || r.phase == mth::kPhaseSkew)),
          "quality block outside the skew phase and track" + at);
    check(!r.checked || (r.quality && !r.jumped && !r.stopped && !r.level_move && prev.ref_set &&
                         lim != 0),
          "checked commit" + at);
    check(r.over == (r.checked && r.v > prev.ref + lim), "over" + at);
    check(r.quality_event ==
              (r.checked && (r.v > prev.ref + 2 * lim || (r.over && prev.over_flag))),
          "quality event" + at);
    check(!r.quality_event || r.runaway, "a quality event is a runaway event" + at);
    // rollback is a drift or runaway event
    const bool cleared =
        r.rollback || std::find(clears.begin(), clears.end(), i) != clears.end();
    if (cleared) {
      check(!r.ref_set && !r.over_flag && r.moves == 0, "the commit clears the state" + at);
    } else if (r.quality && r.level_move) {
      check(r.moves == (prev.moves + 1) % 4 && (r.moves != 0 || (r.ref == r.v && r.snapshot)) &&
                (r.moves == 0 || (r.ref == prev.ref && !r.snapshot)),
            "a level move" + at);
    } else if (r.quality && (!prev.ref_set || r.stopped)) {
      check(r.ref_set && r.ref == r.v && r.snapshot && !r.over_flag, "the reference is taken" + at);
    } else if (r.checked) {
      const bool lower = r.v + lim < prev.ref;
      check(r.ref == (lower ? r.v + lim : prev.ref) && r.snapshot == lower &&
                r.over_flag == r.over,
            "the checked commit's update" + at);
    } else {
      check(r.ref_set == prev.ref_set && r.ref == prev.ref && r.over_flag == prev.over_flag &&
                !r.snapshot,
            "the state holds" + at);
    }
  }
}

void check_quality_loop() {
  const mth::Build b{4, 12, 31, 1};
  const uint32_t qual = 1u << 19;

  // QUAL_CFG reset and readback
  {
    Bench bench(b, 1);
    bench.reset();
    check(bench.read("QUAL_CFG") == 8, "QUAL_CFG reset");
    bench.write("QUAL_CFG", 0xFFFFFFFFu);
    check(bench.read("QUAL_CFG") == 0xFF, "QUAL_CFG reads LIM only");
  }

  // No check after the first jump of the skew phase, then the first track
  // commits judge the set that acquire left against the reference from
  // before the jump. Back-off of two estimation commits.
  Bench bench(b, 7107252);
  s07_bench(&bench, 8, 0xFF840258u);  // limit 88, hold 2, cap 4, SIG 16
  const std::vector<mth::BlockRecord>& all = bench.model().blocks();
  size_t first = 0;
  for (int i = 0; i < 40 && first == 0; ++i) {
    bench.next_commit();
    if (all.back().quality) first = all.size() - 1;
  }
  check(first > 0 && all[first].phase == mth::kPhaseSkew && all[first].ref_set &&
            all[first].ref == all[first].v && all[first].snapshot,
        "the first skew-phase block takes the reference and the snapshot");
  if (first == 0) return;
  const mth::BlockRecord start = all[first - 1];
  for (int i = 0; i < 30; ++i) bench.next_commit();
  bool checked_after_jump = false;
  bool jumped = false;
  for (size_t i = first; i < all.size(); ++i) {
    jumped = jumped || all[i].jumped;
    checked_after_jump = checked_after_jump || (all[i].jumped && all[i].checked);
  }
  check(jumped && !checked_after_jump, "no check after the first jump of the skew phase");
  check(bench.read("STOP_STAT") == 0, "no event in the skew phase");

  bench.write("CTRL", mth::kTrack);
  size_t event = 0;
  for (int i = 0; i < 6 && event == 0; ++i) {
    bench.next_commit();
    if (all.back().runaway) event = all.size() - 1;
  }
  check(event > 0 && all[event].quality_event && all[event].mode == mth::kTrack,
        "a quality event at the first checked track commit");
  if (event == 0) return;
  std::printf("quality: event at V %d against a reference of %d\n", all[event].v,
              all[event - 1].ref);
  size_t taken = first;
  for (size_t i = first; i < event; ++i) {
    if (all[i].snapshot) taken = i;
  }
  const mth::BlockRecord& measured = all[taken - 1];
  for (int c = 1; c < 4; ++c) {
    const std::string ch = " of channel " + std::to_string(c + 1);
    check(all[event].code[c] == measured.code[c] && all[event].state[c] == measured.state[c],
          "the event writes the quality snapshot" + ch);
  }
  check(taken > first || (measured.code == start.code && measured.state == start.state),
        "the snapshot is the set that the block was measured with");
  check(bench.read("STOP_STAT") == (stop_stat(2, 1, 1) | qual),
        "STOP_STAT.QUAL and no wait after a quality event alone");
  check((bench.read("IRQ_RAW") & (kIrqStop | kIrqRoll)) == kIrqStop, "STOP cause of the event");

  // The stop ends at its counter and the tries end in events
  for (int i = 0; i < 150; ++i) bench.next_commit();
  int events = 0;
  for (size_t i = event; i < all.size(); ++i) events += all[i].runaway;
  std::printf("quality: %d events in 150 commits after the first\n", events - 1);
  check(events >= 3, "the tries on the same input end in events");
  check((bench.read("STOP_STAT") >> 16 & 7) >= 3, "the exponent grows with the events");

  // A limit event clears STOP_STAT.QUAL and sets the wait flag
  bench.write("RUN_CFG", 0xFF840201u);
  bench.write("CMD", 1);
  size_t limit = 0;
  for (int i = 0; i < 300 && limit == 0; ++i) {
    bench.next_commit();
    if (all.back().runaway && !all.back().quality_event) limit = all.size() - 1;
  }
  const uint32_t stat = bench.read("STOP_STAT");
  check(limit > 0 && (stat & qual) == 0 && (stat & 0x8000u) != 0,
        "a limit event clears STOP_STAT.QUAL and waits");
  for (int c = 1; c < 4 && limit > 0; ++c) {
    check(all[limit].code[c] == all[limit].code[0] && all[limit].state[c] == all[limit].state[0],
          "a limit event writes zero relative correction");
  }
  bench.write("RUN_CFG", 0xFF040258u);
  bench.write("CMD", 1);

  // A factory load clears the reference, and the next quality block sets it
  std::vector<size_t> clears;
  bench.write("FACT_DT", 1000, 1);
  bench.write("CMD", 2);
  for (int i = 0; i < 3 && clears.empty(); ++i) {
    bench.next_commit();
    if (all.back().state[1] == 64000) clears.push_back(all.size() - 1);
  }
  check(clears.size() == 1 && !all.back().ref_set && !all.back().runaway,
        "the load clears the reference");
  bench.next_commit();
  check(all.back().quality && all.back().ref_set && all.back().ref == all.back().v,
        "the first block after the load takes the reference");

  // A track entry keeps it, and an acquire entry clears it after its own check
  bench.blocks(3);
  check(all.back().ref_set, "the reference kept in track");
  bench.write("CTRL", mth::kAcquire);
  bench.blocks(1);
  const mth::BlockRecord& entry = bench.next_commit();
  clears.push_back(all.size() - 1);
  check(entry.mode == mth::kTrack && !entry.ref_set, "the acquire entry clears the reference");
  for (int i = 0; i < 14; ++i) bench.next_commit();
  check_quality_records(all, first, 8, clears);

  // QUAL_LIM 0: no check, and the limit test alone acts
  Bench off(b, 7107252);
  s07_bench(&off, 0, 0xFF844058u);
  for (int i = 0; i < 40; ++i) off.next_commit();
  off.write("CTRL", mth::kTrack);
  for (int i = 0; i < 30; ++i) off.next_commit();
  const std::vector<mth::BlockRecord>& plain = off.model().blocks();
  bool checked = false;
  bool event_limit = false;
  for (const mth::BlockRecord& r : plain) {
    checked = checked || r.checked || r.quality_event;
    event_limit = event_limit || r.runaway;
  }
  check(!checked, "QUAL_LIM 0 checks no commit");
  check(event_limit && (off.read("STOP_STAT") & (qual | 0x8000u)) == 0x8000u,
        "QUAL_LIM 0 leaves the limit test, which waits");
  check_quality_records(plain, 1, 0, {});
}

// A right-signed loop above the band settles at τ/g (10.4 trim LSBs), past
// half of a RUN_LIM of 16, so only the quality check's clean commits clear
// the exponent
int clean_exponent(uint32_t qual_cfg) {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 53);
  mth::Plant& p = bench.plant();
  p.add_tone({252.0 / 512, 0.9, 0.0});
  p.set_skew(1, 3.0 / 512);
  bench.reset();
  bench.write("CONFIG", 0x0801050a);    // L 2^10, mu 2^-5, TLAT 8
  bench.write("LOOP_CFG", 0x0032);      // no trim, duty 0
  bench.write("RUN_CFG", 0x14020210u);  // limit 16, hold 2, cap 2, SIG 0, CLEAN 20
  bench.write("QUAL_CFG", qual_cfg);
  bench.write("FACT_DT", static_cast<uint32_t>(-131072), 1);
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);
  for (int i = 0; i < 150; ++i) bench.next_commit();
  const mth::BlockRecord& r = bench.model().blocks().back();
  const double w = (r.state[1] - r.state[0]) / 65536.0;
  std::printf("quality: clean count with QUAL_LIM %u, w %.2f trim LSBs, STOP_STAT 0x%08x\n",
              qual_cfg, w, bench.read("STOP_STAT"));
  check(w > 8.0 && w < 16.0, "loop settled between half the limit and the limit");
  return static_cast<int>(bench.read("STOP_STAT") >> 16 & 7);
}

void check_quality_clean() {
  check(clean_exponent(8) == 0, "checked commits that are not over clear the exponent");
  check(clean_exponent(0) == 1, "without the check the exponent stays");
}

// TRIM_LAT of a block, and its commit frame with a latency below the floor
void check_trim_latency() {
  std::vector<int> dly(32, 0);
  check(mth::trim_latency(0, dly, 16) == 4, "TRIM_LAT at reset");
  check(mth::trim_latency(9, dly, 16) == 9, "TRIM_LAT above the floor");
  dly[5] = 3;
  check(mth::trim_latency(0, dly, 16) == 10 && mth::trim_latency(9, dly, 16) == 10,
        "TRIM_LAT floor with a lane delay of 3");
  check(mth::trim_latency(11, dly, 16) == 11, "TRIM_LAT above the floor with delays");
  dly[5] = 0;
  dly[20] = 2;
  check(mth::trim_latency(0, dly, 16) == 4 && mth::trim_latency(0, dly, 32) == 8,
        "TRIM_LAT reads the delays of the build's lanes");

  const mth::Build b{8, 12, 23, 1};
  Bench bench(b, 7);
  mth::Plant& p = bench.plant();
  p.add_tone({0.0611, 0.4, 0.0});
  std::vector<int> lane_dly(b.lanes(), 0);
  lane_dly[5] = 3;
  lane_dly[12] = 1;
  p.set_misalign(0, lane_dly);
  const int floor = 2 * (2 + 3);
  p.enable_trim(floor, 0);
  bench.reset();
  const uint32_t config = 0x0001060a | 7u << 24;  // TLAT 7, below the floor
  bench.write("CONFIG", config);
  bench.write("LANE_DLY0", 3u << 10 | 1u << 24);
  check(bench.read("CONFIG") == config, "CONFIG.TLAT reads back as written");
  bench.write("CMD", 1);
  bench.write("CTRL", mth::kHold);
  bench.blocks(1);
  bench.load_channels(b.m);
  bench.write("CMD", 2);
  bench.blocks(1);
  while (bench.model().block_cycle() != 0) bench.step();
  const int64_t start = bench.now();
  while (bench.now() < start + 400) bench.step();
  const int64_t frame = 2 * start + 2 * mth::kCommitCycle + floor;
  for (int c = 0; c < b.m; ++c) {
    const std::string ch = " of channel " + std::to_string(c + 1);
    check(bench.model().applied_dt(c, frame - 1) == 0, "Δt before the floored commit frame" + ch);
    check(bench.model().applied_dt(c, frame) == 1000 * c, "Δt on the floored commit frame" + ch);
    check(p.trim_at(c, frame - 1) == 0 && p.trim_at(c, frame) == -c,
          "DAC code on the floored commit frame" + ch);
  }
  check(bench.read("CONFIG") == config, "CONFIG.TLAT still reads as written");
}

// A stop on a stationary input waits past its counter, and a new tone ends it
void check_release_loop() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 31);
  mth::Plant& p = bench.plant();
  p.add_tone({301.0 / 4096, 0.45, 0.0});
  p.add_tone({867.0 / 4096, 0.3, 1.0});
  p.set_skew(2, 0.004);
  p.enable_trim(8, 0);
  bench.reset();
  bench.write("CONFIG", 0x0801030a);    // L 2^10, mu 2^-3, x'' on, TLAT 8
  bench.write("LOOP_CFG", 0x2032);      // trim, duty 0
  bench.write("RUN_CFG", 0xFF820250u);  // limit 80, hold 2, cap 2, SIG 16
  bench.write("FACT_DT", static_cast<uint32_t>(-131072), 2);
  bench.write("CMD", 3);
  bench.write("CTRL", mth::kTrack);

  const mth::BlockRecord* r = nullptr;
  for (int i = 0; i < 6 && (r == nullptr || !r->runaway); ++i) r = &bench.next_commit();
  check(r != nullptr && r->runaway, "runaway event before the release");
  if (r == nullptr || !r->runaway) return;
  const uint32_t wait = 1u << 15;
  check(bench.read("STOP_STAT") == (stop_stat(2, 1, 1) | wait), "STOP_STAT.WAIT after the event");

  // Back-off, with the reference from the first stopped commit
  r = next_estimation(&bench, 2);
  check(r != nullptr && r->stopped && r->signature, "first stopped commit");
  if (r == nullptr) return;
  const int ref = r->sigma;
  check(bench.read("STOP_STAT") == (stop_stat(1, 1, 1) | wait), "counter at 1");
  r = next_estimation(&bench, 2);
  check(r != nullptr && r->stopped && r->signature, "second stopped commit");
  check(bench.read("STOP_STAT") == (stop_stat(0, 1, 1) | wait), "counter at zero, waiting");
  check((bench.read("SEQ_STATUS") & kSeqStop) != 0, "SEQ_STATUS.STOP while waiting");

  // The stationary input keeps the stop
  int spread = 0;
  for (int i = 0; i < 6; ++i) {
    r = next_estimation(&bench, 2);
    check(r != nullptr && r->stopped && r->signature && !r->runaway, "stopped while waiting");
    if (r == nullptr) return;
    spread = std::max(spread, std::abs(r->sigma - ref));
    check(r->code[2] == 0 && r->state[2] == 0, "the wait keeps the zero relative correction");
  }
  std::printf("release: sigma %d, spread %d over a stationary input\n", ref, spread);
  check((bench.read("SEQ_STATUS") & kSeqStop) != 0, "still stopped on a stationary input");
  check((bench.read("COUNT0") & 0xFFFF) == 8, "COUNT0.FRZ counts the waiting commits");

  // New tones from the next accumulation window on: the fourth signature
  // commit on them ends the stop, and is itself frozen
  p.clear_tones();
  p.add_tone({1111.0 / 4096, 0.45, 0.0});
  p.add_tone({517.0 / 4096, 0.3, 1.0});
  int released = -1;
  for (int i = 0; i < 6 && released < 0; ++i) {
    r = next_estimation(&bench, 2);
    if (r == nullptr) return;
    check(r->stopped && r->signature && std::abs(r->sigma - ref) > 16,
          "a signature past STOP_SIG after the change");
    if (!(bench.read("STOP_STAT") & wait)) released = i;
  }
  check(released == 3, "the fourth signature commit on the new input ends the stop, seen " +
                           std::to_string(released + 1));
  check((bench.read("SEQ_STATUS") & kSeqStop) == 0, "SEQ_STATUS.STOP after the release");
  r = next_estimation(&bench, 2);
  check(r != nullptr && !r->stopped && (bench.read("FREEZE_STAT") >> 10 & 1) == 1,
        "the skew loop adapts after the release");

  // A first stopped commit without a signature: the input is quiet from the
  // event on, so the stop ends at its counter
  bench.write("CMD", 2);
  for (int i = 0; i < 4; ++i) {
    r = &bench.next_commit();
    if (r->runaway) break;
  }
  check(r->runaway, "second event");
  p.clear_tones();
  check((bench.read("STOP_STAT") & 0xFFFFu) == (2 | wait), "second stop waits");
  for (int i = 0; i < 2; ++i) {
    r = next_estimation(&bench, 2);
    check(r != nullptr && r->stopped && !r->signature, "quiet stopped commit");
  }
  check((bench.read("STOP_STAT") & 0xFFFFu) == 0 && (bench.read("SEQ_STATUS") & kSeqStop) == 0,
        "a stop without a reference ends at its counter");
}

// A phase that clipping keeps frozen times out
void check_frozen_timeout() {
  const mth::Build b{4, 12, 31, 1};
  Bench bench(b, 37);
  bench.plant().add_tone({301.0 / 4096, 1.3, 0.0});
  bench.reset();
  bench.write("CONFIG", 0x0001030a);
  bench.write("LOOP_CFG", 0x0432);        // duty 4
  bench.write("SETTLE_CFG", 0x00040004);  // K 4, timeout 4
  bench.write("CMD", 1);
  bench.write("CTRL", mth::kAcquire);
  int commits = 0;
  for (int i = 0; i < 12 && commits < 4; ++i) {
    const mth::BlockRecord& r = bench.next_commit();
    if (r.mode != mth::kAcquire) continue;
    ++commits;
    const uint32_t seq = bench.read("SEQ_STATUS");
    check(r.frozen && (bench.read("FREEZE_STAT") & 0x780) == 0x80,
          "offset loop frozen by clipping");
    check((seq & 3) == mth::kPhaseOffset, "offset phase kept");
    check(((seq >> 8) & 1) == (commits == 4 ? 1u : 0u),
          "offset phase times out at the fourth frozen commit, commit " + std::to_string(commits));
  }
  check(commits == 4 && (bench.read("IRQ_RAW") & kIrqTout) != 0, "TOUT cause of a frozen phase");

  // A TIMEOUT lowered below the counter is not reached in that phase
  Bench lowered(b, 37);
  lowered.plant().add_tone({301.0 / 4096, 1.3, 0.0});
  lowered.reset();
  lowered.write("CONFIG", 0x0001030a);
  lowered.write("LOOP_CFG", 0x0432);
  lowered.write("SETTLE_CFG", 0x00080004);  // timeout 8
  lowered.write("CMD", 1);
  lowered.write("CTRL", mth::kAcquire);
  commits = 0;
  for (int i = 0; i < 20 && commits < 14; ++i) {
    const mth::BlockRecord& r = lowered.next_commit();
    if (r.mode != mth::kAcquire) continue;
    ++commits;
    if (commits == 5) {
      lowered.write("SETTLE_CFG", 0x00030004);  // timeout 3
      lowered.write("CMD", 1);
    }
  }
  check(commits == 14 && (lowered.read("SEQ_STATUS") >> 8 & 1) == 0 &&
            (lowered.read("IRQ_RAW") & kIrqTout) == 0,
        "a TIMEOUT below the phase counter is not reached");
}

}  // namespace

int main() {
  check_loop_arithmetic();
  check_runaway_arithmetic();
  check_loops();
  check_run_cfg_reset();
  check_runaway_trim();
  check_runaway_digital();
  check_runaway_acquire();
  check_dtsat_step();
  check_dtsat_hold();
  check_release_arithmetic();
  check_pair_sum();
  check_quality_arithmetic();
  check_quality_loop();
  check_quality_clean();
  check_trim_latency();
  check_release_loop();
  check_frozen_timeout();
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
