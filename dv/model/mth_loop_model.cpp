// Bit-accurate model of the gain and offset statistics, the freeze checks and the trim rules.
#include "mth_loop_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <stdexcept>

namespace mth {

namespace {

int log2_of(int m) {
  int l = 0;
  while ((1 << l) < m) ++l;
  return l;
}

__int128 abs128(__int128 v) { return v < 0 ? -v : v; }

}  // namespace

// STATISTICS

StatModel::StatModel(int m) : m_(m) { reset(); }

void StatModel::clear(StatSums* s) const {
  s->sum.assign(m_, 0);
  s->alt.assign(m_, 0);
  s->sq.assign(m_, 0);
  s->frames = 0;
  for (int h = 0; h < 2; ++h) {
    s->half_frames[h] = 0;
    s->half_sum[h].assign(m_, 0);
    s->half_sq[h].assign(m_, 0);
  }
}

void StatModel::reset() {
  clear(&run_);
  clear(&block_);
}

bool StatModel::cycle(const int32_t* y, const uint8_t* ovr, const TapSide& side) {
  for (int group = 0; group < 2; ++group) {
    const bool accumulate = group == 0 ? side.acc_g0 : side.acc_g1;
    if (!accumulate || !side.clean) continue;
    bool whole = true;
    for (int c = 0; c < m_; ++c) {
      if (ovr[group * m_ + c]) whole = false;
    }
    if (!whole) continue;

    const int h = side.late ? 1 : 0;
    for (int c = 0; c < m_; ++c) {
      const int64_t v = y[group * m_ + c];
      run_.sum[c] += v;
      run_.alt[c] += group ? -v : v;
      run_.sq[c] += v * v;
      run_.half_sum[h][c] += v;
      run_.half_sq[h][c] += v * v;
    }
    ++run_.frames;
    ++run_.half_frames[h];
  }

  if (!side.blk_last) return false;
  block_ = run_;
  clear(&run_);
  return true;
}

// PROPOSALS

int leading_one(unsigned __int128 v) {
  int e = -1;
  while (v != 0) {
    v >>= 1;
    ++e;
  }
  return e;
}

int32_t offset_step(int64_t sum_c, int64_t sum_1, int llog, int k_off) {
  const int sh = llog + k_off - 10;
  const __int128 diff = static_cast<__int128>(sum_c) - sum_1;
  if (sh == 0) return static_cast<int32_t>(sat_signed(diff, kOfsStateW));
  const __int128 q = (diff + (static_cast<__int128>(1) << (sh - 1))) >> sh;
  return static_cast<int32_t>(sat_signed(q, kOfsStateW));
}

int32_t offset_of_state(int64_t state) {
  return static_cast<int32_t>(sat_signed((static_cast<__int128>(state) + 32) >> 6, 20));
}

int32_t gain_step(int64_t sq_1, int64_t sq_c, int k_gain) {
  if (sq_1 == 0) return 0;
  const int e = leading_one(static_cast<unsigned __int128>(sq_1));
  const __int128 g = static_cast<__int128>(sq_1) - sq_c;
  const int s = e + k_gain - 22;
  __int128 q;
  if (s > 0) {
    q = (g + (static_cast<__int128>(1) << (s - 1))) >> s;
  } else {
    q = g * (static_cast<__int128>(1) << (-s));
  }
  return static_cast<int32_t>(sat_signed(q, 25));
}

// FREEZE CHECKS

uint32_t Freeze::bits() const {
  return uint32_t(quiet) | uint32_t(det_odd) << 1 | uint32_t(det_even) << 2 |
         uint32_t(ofs_implausible) << 3 | uint32_t(rss_low) << 4 | uint32_t(frames) << 5 |
         uint32_t(hold) << 6 | uint32_t(clipped) << 7;
}

int twiddle(int j) {
  return static_cast<int>(std::floor(256.0 * std::cos(M_PI * (j & 31) / 16.0) + 0.5));
}

__int128 detector_energy(int m, int k, const std::vector<int64_t>& scaled) {
  const int step = 16 / m;
  __int128 re = 0;
  __int128 im = 0;
  for (int c = 0; c < m; ++c) {
    const int j = (k * c * step) % 32;
    re += static_cast<__int128>(scaled[c]) * twiddle(j);
    im += static_cast<__int128>(scaled[c]) * twiddle((j + 24) % 32);
  }
  return re * re + im * im;
}

bool counts_unbalanced(const std::vector<uint32_t>& cnt) {
  uint32_t lo = cnt.empty() ? 0 : cnt[0];
  uint32_t hi = lo;
  for (uint32_t c : cnt) {
    lo = std::min(lo, c);
    hi = std::max(hi, c);
  }
  return hi == 0 || lo < hi - hi / 8;
}

Checks freeze_checks(int m, const StatSums& s, const BlockSums& x, int llog,
                     const LoopCfg& cfg) {
  Checks out;

  // Quiet input, exact mean AC power per channel of each half
  for (int h = 0; h < 2; ++h) {
    const __int128 n = s.half_frames[h];
    __int128 total = 0;
    for (int c = 0; c < m; ++c) {
      const __int128 sum = s.half_sum[h][c];
      total += n * s.half_sq[h][c] - sum * sum;
    }
    out.ac[h] = total;
    out.quiet_half[h] = n == 0 || total < static_cast<__int128>(m) * cfg.quiet_thr * n * n;
  }
  out.why.quiet = cfg.quiet_thr != 0 && (out.quiet_half[0] || out.quiet_half[1]);

  // Critical frequencies
  __int128 total = 0;
  for (int c = 0; c < m; ++c) total += s.sq[c];
  out.power = static_cast<int64_t>(total >> llog);
  const __int128 limit = static_cast<__int128>(cfg.det_thr) * out.power
                         << (log2_of(m) - 1);
  std::vector<int64_t> odd(m);
  std::vector<int64_t> even(m);
  for (int c = 0; c < m; ++c) {
    odd[c] = s.alt[c] >> llog;
    even[c] = s.sum[c] >> llog;
  }
  for (int k = 1; k <= m; ++k) {
    __int128 e = detector_energy(m, k, k % 2 ? odd : even);
    if (k == m) e >>= 1;
    out.energy.push_back(e);
    if (cfg.det_thr != 0 && e > limit) {
      out.hits |= 1u << (k - 1);
      if (k % 2) {
        out.why.det_odd = true;
      } else {
        out.why.det_even = true;
      }
    }
  }

  // Plausible offsets, with no off value
  const __int128 bound = static_cast<__int128>(cfg.ofs_plaus) << llog;
  for (int c = 1; c < m; ++c) {
    if (abs128(static_cast<__int128>(s.sum[c]) - s.sum[0]) > bound) out.why.ofs_implausible = true;
  }

  // Low R'ss and frame balance
  out.why.rss_low = cfg.rss_thr != 0 && (abs128(x.r) << 10) <
                                            static_cast<__int128>(cfg.rss_thr) * s.sq[0];
  out.why.frames = counts_unbalanced(x.cnt);

  // Clipping, from the whole-frame count
  const int64_t l = int64_t{1} << llog;
  out.why.clipped = s.frames < l - l / 64;
  return out;
}

// TRIM ARITHMETIC

int32_t dt_of_state(int64_t state) {
  return static_cast<int32_t>(sat_signed((static_cast<__int128>(state) + 32) >> 6, kDtW));
}

int trim_jump(int32_t dt_p) { return -(dt_p / 1024); }

int end_stop_move(int code, int move, bool* limited) {
  const int wanted = code + move;
  const int got = std::min(63, std::max(-64, wanted));
  *limited = got != wanted;
  return got - code;
}

// RUNAWAY STOP

int run_lim_reset(int taps) {
  if (taps <= 19) return 120;
  if (taps <= 21) return 112;
  if (taps <= 25) return 104;
  if (taps <= 29) return 96;
  return 88;
}

int64_t relative_skew(int64_t state_p, int32_t code, int32_t state_1, int32_t code_1) {
  return (state_p - int64_t{kTrimStateLsb} * code) -
         (int64_t{state_1} - int64_t{kTrimStateLsb} * code_1);
}

bool runaway_event(const std::vector<int64_t>& state_p, const std::vector<int32_t>& code,
                   int32_t state_1, int run_lim) {
  if (run_lim == 0) return false;
  const int64_t limit = int64_t{kTrimStateLsb} * run_lim;
  const int64_t hi = (int64_t{1} << (kDtStateW - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (kDtStateW - 1));
  for (size_t c = 1; c < state_p.size(); ++c) {
    if (std::llabs(relative_skew(state_p[c], code[c], state_1, code[0])) > limit) return true;
    if (state_p[c] == hi || state_p[c] == lo) return true;
  }
  return false;
}

bool clean_commit(const std::vector<int64_t>& state_p, const std::vector<int32_t>& code,
                  int32_t state_1, int run_lim, bool moved) {
  if (moved) return false;
  const int64_t half = int64_t{kTrimStateLsb / 2} * run_lim;
  for (size_t c = 1; c < state_p.size(); ++c) {
    if (std::llabs(relative_skew(state_p[c], code[c], state_1, code[0])) > half) return false;
  }
  return true;
}

RunawaySet runaway_set(bool trim_en, int32_t state_1, int32_t code_1, int32_t code_c) {
  if (trim_en) return {state_1, code_1};
  const int64_t state = int64_t{state_1} + int64_t{kTrimStateLsb} * (code_c - code_1);
  return {static_cast<int32_t>(sat_signed(state, kDtStateW)), code_c};
}

int log_entry(int f) {
  return static_cast<int>(std::floor(64.0 * std::log2(1.0 + (f + 0.5) / 64.0) + 0.5));
}

int signature_log(uint64_t x) {
  static const std::vector<int> table = [] {
    std::vector<int> t(64);
    for (int f = 0; f < 64; ++f) t[f] = log_entry(f);
    return t;
  }();
  const int e = leading_one(x);
  const uint64_t f = e >= 6 ? (x >> (e - 6)) & 63 : (x << (6 - e)) & 63;
  return 64 * e + table[f];
}

int signature(int64_t rss, int64_t q1) {
  const uint64_t bits = static_cast<uint64_t>(rss);
  const uint64_t mag = rss < 0 ? uint64_t{0} - bits : bits;
  return signature_log(mag) - signature_log(static_cast<uint64_t>(q1));
}

void stop_update(StopState* s, const LoopCfg& cfg, const StopCommit& c) {
  // Stopped commit: decrement, reference and change count, then the end
  if (c.stopped) {
    if (s->count != 0) --s->count;
    if (s->first) {
      s->first = false;
      s->has_ref = c.signature;
      s->ref = c.signature ? c.sigma : 0;
      s->changes = 0;
    } else if (c.signature && s->has_ref) {
      if (std::abs(c.sigma - s->ref) > cfg.stop_sig) {
        s->changes = std::min(s->changes + 1, kStopChanges);
      } else {
        s->changes = 0;
        s->ref = c.sigma;
      }
    }
    const bool release = !s->has_ref || s->changes == kStopChanges || cfg.stop_sig == 0 ||
                         cfg.run_lim == 0;
    if (s->count == 0 && release) s->wait = false;
  }

  if (c.event) {
    s->count = cfg.stop_hold << std::min(s->exp, cfg.stop_cap);
    if (cfg.stop_hold != 0) s->exp = std::min(s->exp + 1, cfg.stop_cap);
    s->clean = 0;
    s->wait = c.limit && cfg.stop_sig != 0 && s->count != 0;
    s->first = true;
    s->has_ref = false;
    s->ref = 0;
    s->changes = 0;
  } else if (c.adapted) {
    s->clean = c.clean ? std::min(s->clean + 1, kStopCleanMax) : 0;
    if (s->clean >= cfg.stop_clean) s->exp = 0;
  }
  if (c.clear) *s = StopState{};
}

// QUALITY CHECK

int quality_figure(int64_t u, int64_t q1) {
  return signature_log(static_cast<uint64_t>(u)) - signature_log(static_cast<uint64_t>(q1));
}

bool jumped(const std::vector<int>& jsign) {
  for (size_t c = 1; c < jsign.size(); ++c) {
    if (jsign[c] != 0) return true;
  }
  return false;
}

QualityDecision quality_decide(const QualityState& s, int qual_lim, const QualityCommit& c) {
  QualityDecision d;
  if (!c.block) return d;
  d.level_move = s.set && std::abs(c.level - s.level) > kLevelMove;
  d.checked = !d.level_move && c.adapts && s.set && qual_lim != 0 && !c.jumped;
  d.over = d.checked && c.v > s.ref + qual_lim;
  d.event = d.checked && (c.v > s.ref + 2 * qual_lim || (d.over && s.over));
  return d;
}

bool quality_update(QualityState* s, int qual_lim, const QualityCommit& c,
                    const QualityDecision& d, bool event, bool clear) {
  bool snapshot = false;
  auto take = [&] {
    s->set = true;
    s->ref = c.v;
    s->level = c.level;
    s->over = false;
    s->moves = 0;
    snapshot = true;
  };

  if (c.block && d.level_move) {
    if (++s->moves == kLevelMoves) take();
  } else if (c.block) {
    s->moves = 0;
    if (!event && (!s->set || c.stopped)) {
      take();
    } else if (!event && d.checked) {
      s->over = d.over;
      if (c.v + qual_lim < s->ref) {
        s->ref = c.v + qual_lim;
        snapshot = true;
      }
    }
  }

  // Clears come last
  if (event || clear) {
    s->set = false;
    s->over = false;
    s->moves = 0;
  }
  return snapshot;
}

}  // namespace mth
