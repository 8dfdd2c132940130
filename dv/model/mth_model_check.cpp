// Self-check of the top-level model and the plant against double-precision arithmetic.
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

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
    const int32_t ofs = static_cast<int32_t>(rng() % 65536) - 32768;
    const uint32_t gain = static_cast<uint32_t>(rng() % (1u << 24));
    bool sat = false;
    const int32_t lvl = m.level(x, ofs, gain, &sat);
    const double exact = (std::ldexp(x, 16 - b.in_w) - ofs) * gain / 4194304.0;
    const double clamped = std::fmin(131071.0, std::fmax(-131072.0, exact));
    check(std::fabs(lvl - clamped) <= 0.5 + 1e-9, "level stage rounding");
    check(sat == (exact >= 131071.5 || exact < -131072.5), "level stage saturation flag");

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

}  // namespace

int main() {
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
