// Unit testbench of mth_guard against an independent model of the commit rules.
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_guard_tb.h"
#include "tb_bits.h"
#include "verilated.h"

#ifndef TB_M
#error "TB_M must give the channel count"
#endif

namespace {

constexpr int M = TB_M;
constexpr int STATE_W = 24;
constexpr int OFS_W = 20;
constexpr int OFS_STATE_W = 26;
constexpr int OFS_STEP_W = 26;
constexpr int GAIN_W = 24;
constexpr int GAIN_STEP_W = 25;
constexpr int DT_W = 18;
constexpr int TRIM_W = 7;
constexpr int MOVE_W = 8;
constexpr int64_t TRIM_STATE_LSB = 65536;
constexpr int CLEAN_MAX = 255;
constexpr int RSS_W = 48;
constexpr int U_W = 56;
constexpr uint64_t U_MAX = (uint64_t{1} << (U_W - 1)) - 1;  // top of the correlators' U
constexpr int LEVEL_LIM = 64;  // λ(Q_1) step of a level move
constexpr int LEVEL_MOVES = 4;  // level moves in a row that take the quality reference
constexpr int64_t GAIN_ONE = int64_t{1} << 22;
constexpr int DECIDE_CYCLE = 300;
constexpr int COMMIT_CYCLE = 320;
constexpr int DECIDE_TO_COMMIT = COMMIT_CYCLE - 2 - DECIDE_CYCLE;
constexpr int PROP_LAT = 4;
constexpr int QUAL_LEAD = 4;  // cycles from i_stat_valid to i_decide, at least

enum Mode { MODE_OFF = 0, MODE_BYPASS = 1, MODE_ACQUIRE = 2, MODE_TRACK = 3, MODE_HOLD = 4 };
enum Phase { PHASE_OFFSET = 0, PHASE_GAIN = 1, PHASE_SKEW = 2, PHASE_NONE = 3 };

// Freeze reasons, bit positions of FREEZE_STAT.WHY with clipped above them
enum Why { QUIET = 0, DET_ODD, DET_EVEN, OFS_IMPL, RSS_LOW, FRAMES, HOLD, CLIPPED };
constexpr int REASONS = 8;
constexpr unsigned DETECTOR_REASONS = 0xbf;
constexpr unsigned bit(int n) { return 1u << n; }

// Loops, bit positions of FREEZE_STAT.ADAPT
constexpr unsigned LOOP_OFS = 1;
constexpr unsigned LOOP_GAIN = 2;
constexpr unsigned LOOP_SKEW = 4;

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }
int64_t sat(int64_t v, int width) {
  const int64_t top = (int64_t{1} << (width - 1)) - 1;
  return clamp(v, -top - 1, top);
}
int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

// LOG[f] = round(64·log2(1 + (f + ½)/64)), no entry lies near a tie
constexpr int LOG_ENTRIES = 64;
constexpr int LOG_ENTRY_W = 7;
constexpr int SIGMA_OUT_W = 16;
constexpr int CHANGES_END = 4;
int log_entry(int f) {
  return static_cast<int>(std::lround(64.0 * std::log2(1.0 + (f + 0.5) / LOG_ENTRIES)));
}

// λ(x) = 64·e + LOG[f], with x·64/2^e in [64, 128) read as 64 + f
int log_code(uint64_t x) {
  int e = 63;
  while (!((x >> e) & 1)) --e;
  const unsigned __int128 scaled = (static_cast<unsigned __int128>(x) << 6) >> e;
  return 64 * e + log_entry(static_cast<int>(scaled) - 64);
}

uint64_t magnitude(int64_t x) {
  return x < 0 ? uint64_t(0) - static_cast<uint64_t>(x) : static_cast<uint64_t>(x);
}

// A value whose λ is 64·e + f, with the bits below the mantissa set to fill
uint64_t log_value(int e, int f, uint64_t fill = 0) {
  const uint64_t top = uint64_t{64 + static_cast<unsigned>(f)};
  if (e < 6) return top >> (6 - e);
  const uint64_t below = (uint64_t{1} << (e - 6)) - 1;
  return (top << (e - 6)) | (fill & below);
}

// A value below 2^55 whose λ is the nearest to the target that LOG reaches
uint64_t value_with_log(int target) {
  target = static_cast<int>(clamp(target, 1, 64 * 54 + 64));
  uint64_t best = 1;
  int best_error = 1 << 20;
  for (int e = std::max(0, (target - 64) / 64); e <= std::min(54, target / 64); ++e) {
    for (int f = 0; f < LOG_ENTRIES; ++f) {
      const int error = std::abs(64 * e + log_entry(f) - target);
      if (error < best_error) {
        best_error = error;
        best = log_value(e, f, 0x5555555555555555ull);
      }
    }
  }
  return best;
}

// MODEL

struct BlockCfg {
  int mode = MODE_BYPASS;
  int phase = PHASE_NONE;
  bool est = false;
  int64_t step_lim = 0;
  int64_t drift_lim = 0;
  int window = 16;
  int hold = 8;
  bool trim_en = false;
  int run_lim = 0;  // trim LSBs
  int stop_hold = 64;
  int stop_cap = 4;
  int stop_clean = 255;
  int stop_sig = 0;  // 1/64 octave
  int qual_lim = 0;  // 1/64 octave
};

struct Coef {
  int64_t ofs_state = 0;
  int64_t gain = GAIN_ONE;
  int64_t state = 0;
  int64_t code = 0;
  bool operator==(const Coef& o) const {
    return ofs_state == o.ofs_state && gain == o.gain && state == o.state && code == o.code;
  }
};

struct Fact {
  int64_t offset = 0;
  int64_t gain = GAIN_ONE;
  int64_t dt = 0;
  int64_t code = 0;
};

// Everything the guard sees for one block end
struct BlockEnd {
  BlockCfg prev;  // the block that ended
  bool load = false;
  bool track_entry = false;
  bool acq_entry = false;
  bool give_step = false;
  bool give_stat = false;
  bool give_det = false;
  std::array<int64_t, M> step{};
  std::array<int64_t, M> ofs{};
  std::array<int64_t, M> gain{};
  unsigned why = 0;  // detector reasons, the hold bit never set
  unsigned hits = 0;
  int64_t rss = 0;  // R'ss, Q_1 and U of the block that ended
  uint64_t q1 = 0;
  uint64_t u = 0;
  bool jumped = false;  // some channel's JSIGN not zero before the commit
  std::array<Fact, M> fact{};
};

struct Decision {
  unsigned allowed = 0;
  unsigned frozen = 0;
  unsigned run = 0;
  unsigned why = 0;
  bool drift = false;  // drift or runaway event, which replaces the commit
  bool runaway = false;
  bool limit = false;  // the limit test fired
  bool quality = false;  // the quality check fired
  bool quality_block = false;
  bool level_move = false;  // |λ(Q_1) − L_ref| > 64 with the reference set
  bool checked = false;  // the quality check runs at this commit
  bool over = false;  // checked and V > V_ref + QUAL_LIM
  bool single = false;  // checked and V > V_ref + 2·QUAL_LIM
  int v = 0;  // V and λ(Q_1) of a quality block
  int level = 0;
  bool stopped = false;  // skew loop frozen by the stop
  bool outside_half = false;  // some channel past half RUN_LIM, not a clean commit
  std::array<int64_t, M> step{};
  std::array<bool, M> clamp{};
  std::array<int64_t, M> state_p{};
  bool skew_adapt() const { return (run & LOOP_SKEW) && !drift; }
};

struct Moves {
  std::array<int64_t, M> move{};
  unsigned end_stop = 0;
  unsigned reverse = 0;
};

struct Report {
  bool est = false;
  int mode = 0;
  int phase = 0;
  unsigned allowed = 0;
  unsigned adapted = 0;
  unsigned why = 0;
  bool frozen = false;
  bool load = false;
  bool rollback = false;
  bool runaway = false;
  bool stopped = false;
  bool clamp = false;
  uint64_t max_ofs = 0;
  uint64_t max_gain = 0;
  uint64_t max_skew = 0;
  unsigned st_clamp = 0;
  unsigned st_sat = 0;
  unsigned st_dtsat = 0;
  unsigned st_end_stop = 0;
  unsigned st_reverse = 0;
  unsigned st_moved = 0;
  unsigned st_hits = 0;
  bool st_hold = false;
  bool st_stop = false;
  bool st_stop_wait = false;
  bool st_stop_qual = false;
  unsigned st_stop_count = 0;
  unsigned st_stop_exp = 0;
};

struct Cover {
  long reason[REASONS] = {};
  long det_even_plausible = 0;
  long det_even_implausible = 0;
  long clamp = 0;
  long rollback = 0;
  long rollback_changed = 0;
  long runaway = 0;
  long runaway_trim_off = 0;
  long runaway_acq_entry = 0;
  long stopped = 0;
  long stop_expired = 0;
  long stop_cleared = 0;
  long stop_capped = 0;
  long exp_cleaned = 0;
  long stop_waits = 0;
  long ref_taken = 0;
  long ref_none = 0;
  long kept_waiting = 0;
  long ref_followed = 0;
  long change_counted = 0;
  long changes_cleared = 0;
  long released_change = 0;
  long released_no_ref = 0;
  long released_off = 0;
  long wait_cleared = 0;
  long quality_single = 0;
  long quality_second = 0;
  long quality_with_limit = 0;
  long quality_trim_off = 0;
  long quality_checked = 0;
  long quality_jumped = 0;
  long quality_off = 0;
  long u_large = 0;
  long over_set = 0;
  long over_cleared = 0;
  long over_kept = 0;
  long over_kept_level = 0;
  long level_counted = 0;
  long level_taken = 0;
  long level_count_cleared = 0;
  long level_kept = 0;
  long level_edge = 0;
  long qref_taken = 0;
  long qref_lowered = 0;
  long qsnap_moved = 0;
  long clean_by_quality = 0;
  long no_wait_quality = 0;
  long qref_stopped = 0;
  long qref_cleared = 0;
  long qref_drift = 0;
  long stop_qual_set = 0;
  long stop_qual_cleared = 0;
  long hold_done = 0;
  long window_snapshot = 0;
  long window_marked = 0;
  long load = 0;
  long track_entry = 0;
  long moves = 0;
  long move_sat = 0;
  long sat = 0;
  long dtsat_exact = 0;  // a step lands on the limit without clipping
  long dtsat_clipped = 0;
  long dtsat_move = 0;  // a move alone takes the state to the limit
  long limit_kept = 0;  // adapting commit that leaves a state at the limit without a step
  long limit_loaded = 0;
  long ofs_sat = 0;
  long gain_clamp = 0;
  long stale_step = 0;
  long resets = 0;
  long commits = 0;
};

class Model {
 public:
  Model() { reset(); }

  void reset() {
    cur_.fill(Coef{});
    snap_.fill(Coef{});
    zref_.fill(0);
    hold_ = 0;
    stop_count_ = 0;
    stop_exp_ = 0;
    stop_clean_ = 0;
    clear_release();
    wcount_ = 0;
    wmark_ = false;
    qref_ = 0;
    lref_ = 0;
    qref_valid_ = false;
    over_flag_ = false;
    level_count_ = 0;
    qsnap_.fill(Coef{});
    stop_qual_ = false;
  }

  static int64_t static_skew(const Coef& c) { return c.state - TRIM_STATE_LSB * c.code; }

  Decision decide(const BlockEnd& b) const {
    Decision d;
    const BlockCfg& p = b.prev;
    if (p.est) {
      if (p.mode == MODE_ACQUIRE) {
        if (p.phase == PHASE_OFFSET) d.allowed = LOOP_OFS;
        if (p.phase == PHASE_GAIN) d.allowed = LOOP_OFS | LOOP_GAIN;
        if (p.phase == PHASE_SKEW) d.allowed = LOOP_OFS | LOOP_GAIN | LOOP_SKEW;
      } else if (p.mode == MODE_TRACK) {
        d.allowed = LOOP_OFS | LOOP_GAIN | LOOP_SKEW;
      }
      d.why = (b.why & DETECTOR_REASONS) | (hold_ > 0 ? bit(HOLD) : 0);
    }
    auto has = [&](int r) { return (d.why & bit(r)) != 0; };
    const bool all = has(QUIET) || has(DET_ODD) || has(HOLD);
    if (all || has(CLIPPED) || (has(DET_EVEN) && has(OFS_IMPL))) d.frozen |= LOOP_OFS;
    if (all || has(CLIPPED) || has(DET_EVEN)) d.frozen |= LOOP_GAIN;
    if (all || has(CLIPPED) || has(DET_EVEN) || has(RSS_LOW) || has(FRAMES) || stopped()) {
      d.frozen |= LOOP_SKEW;
    }
    d.stopped = p.est && stopped();
    if (!b.load) {
      d.run = d.allowed & ~d.frozen;
      if (!b.give_step) d.run &= ~LOOP_SKEW;
    }
    for (int c = 0; c < M; ++c) {
      int64_t s = 0;
      if (c != 0 && (d.run & LOOP_SKEW)) {
        s = b.step[c];
        if (p.step_lim != 0 && s > p.step_lim) {
          s = p.step_lim;
          d.clamp[c] = true;
        } else if (p.step_lim != 0 && s < -p.step_lim) {
          s = -p.step_lim;
          d.clamp[c] = true;
        }
      }
      d.step[c] = s;
      d.state_p[c] = sat(cur_[c].state + s, STATE_W);
    }
    if ((d.run & LOOP_SKEW) && p.mode == MODE_TRACK && p.drift_lim != 0) {
      for (int c = 0; c < M; ++c) {
        const int64_t z = d.state_p[c] - TRIM_STATE_LSB * cur_[c].code;
        if (std::llabs(z - zref_[c]) > p.drift_lim) d.drift = true;
      }
    }
    // Whole correction relative to channel 1, with the codes before the commit
    // A RUN_LIM of zero turns the event off, but a clean commit still needs
    // every w_c inside half of it.
    if (d.run & LOOP_SKEW) {
      const int64_t reference = static_skew(cur_[0]);
      const int64_t top = (int64_t{1} << (STATE_W - 1)) - 1;
      for (int c = 1; c < M; ++c) {
        const int64_t w = d.state_p[c] - TRIM_STATE_LSB * cur_[c].code - reference;
        const bool over = std::llabs(w) > TRIM_STATE_LSB * p.run_lim;
        const bool saturated = d.state_p[c] == top || d.state_p[c] == -top - 1;
        if (p.run_lim != 0 && (over || saturated)) d.limit = true;
        if (2 * std::llabs(w) > TRIM_STATE_LSB * p.run_lim) d.outside_half = true;
      }
    }

    // Quality check against the reference before the commit. A level move
    // is not checked.
    const bool jumped = b.jumped && p.mode == MODE_ACQUIRE && p.phase == PHASE_SKEW;
    d.quality_block = (d.allowed & LOOP_SKEW) && (d.why & ~bit(OFS_IMPL)) == 0 && has_quality(b);
    d.v = d.quality_block ? quality(b) : 0;
    d.level = d.quality_block ? log_code(b.q1) : 0;
    d.level_move = d.quality_block && qref_valid_ && std::abs(d.level - lref_) > LEVEL_LIM;
    d.checked = d.quality_block && !d.level_move && (d.run & LOOP_SKEW) && qref_valid_ &&
                p.qual_lim != 0 && !jumped;
    d.over = d.checked && d.v > qref_ + p.qual_lim;
    d.single = d.checked && d.v > qref_ + 2 * p.qual_lim;
    d.quality = d.single || (d.over && over_flag_);
    d.runaway = d.limit || d.quality;
    d.drift = d.drift || d.runaway;
    return d;
  }

  Report commit(const BlockEnd& b, const Decision& d, const Moves& mv, Cover& cover) {
    Report r;
    const BlockCfg& p = b.prev;
    const std::array<Coef, M> before = cur_;  // the set the block was measured with
    unsigned adapted = d.drift ? 0 : d.run;
    bool any_clamp = false;
    for (int c = 0; c < M; ++c) any_clamp = any_clamp || d.clamp[c];

    r.est = p.est;
    r.mode = p.mode;
    r.phase = p.phase;
    r.allowed = d.allowed;
    r.adapted = adapted;
    r.why = d.why;
    r.frozen = (d.allowed & d.frozen) != 0;
    r.load = b.load;
    r.rollback = d.drift;
    r.runaway = d.runaway && !b.load;
    r.stopped = d.stopped;
    r.clamp = any_clamp;
    r.st_hold = hold_ > 0;
    r.st_stop = stopped();
    r.st_stop_wait = wait_;
    r.st_stop_qual = stop_qual_;
    r.st_stop_count = static_cast<unsigned>(stop_count_);
    r.st_stop_exp = static_cast<unsigned>(stop_exp_);
    r.st_hits = p.est ? b.hits : 0;
    for (int c = 1; c < M; ++c) {
      if (adapted & LOOP_OFS) {
        r.max_ofs = std::max<uint64_t>(r.max_ofs, std::llabs(b.ofs[c]));
      }
      if (adapted & LOOP_GAIN) {
        const int64_t size = std::min<int64_t>(std::llabs(b.gain[c]), 0xffff);
        r.max_gain = std::max<uint64_t>(r.max_gain, size);
      }
      if (adapted & LOOP_SKEW) r.max_skew = std::max<uint64_t>(r.max_skew, std::llabs(d.step[c]));
    }
    for (int c = 0; c < M; ++c) {
      if (d.clamp[c]) r.st_clamp |= bit(c);
      if ((adapted & LOOP_SKEW) && mv.move[c] != 0) r.st_moved |= bit(c);
    }
    if (adapted & LOOP_SKEW) {
      r.st_end_stop = mv.end_stop;
      r.st_reverse = mv.reverse;
    }

    // Coverage of the decision
    ++cover.commits;
    if (p.est && d.allowed) {
      for (int k = 0; k < REASONS; ++k) {
        if (d.why & bit(k)) ++cover.reason[k];
      }
      if ((d.why & bit(DET_EVEN)) && !(d.why & bit(OFS_IMPL))) ++cover.det_even_plausible;
      if ((d.why & bit(DET_EVEN)) && (d.why & bit(OFS_IMPL))) ++cover.det_even_implausible;
    }
    if (any_clamp) ++cover.clamp;
    if ((d.allowed & LOOP_SKEW) && !b.give_step && !b.load && !(d.frozen & LOOP_SKEW)) {
      ++cover.stale_step;
    }

    // Commit order
    if (b.load) {
      ++cover.load;
      for (int c = 0; c < M; ++c) {
        cur_[c].ofs_state = b.fact[c].offset * 64;
        cur_[c].gain = b.fact[c].gain;
        cur_[c].state = b.fact[c].dt * 64;
        cur_[c].code = b.fact[c].code;
      }
      snap_ = cur_;
      for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
      hold_ = 0;
      restart_window();
    } else if (d.runaway) {
      // A limit event writes zero correction relative to channel 1, and a
      // quality event alone the quality snapshot. The snapshot then takes it.
      ++cover.runaway;
      if (!p.trim_en) ++cover.runaway_trim_off;
      if (b.acq_entry) ++cover.runaway_acq_entry;
      if (!d.limit && !p.trim_en) ++cover.quality_trim_off;
      for (int c = 1; c < M; ++c) {
        const Coef& base = d.limit ? cur_[0] : qsnap_[c];
        if (p.trim_en) {
          cur_[c].state = base.state;
          cur_[c].code = base.code;
        } else {
          cur_[c].state = sat(base.state + TRIM_STATE_LSB * (cur_[c].code - base.code), STATE_W);
        }
      }
      snap_ = cur_;
      for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
      restart_window();
    } else if (d.drift) {
      ++cover.rollback;
      if (!(cur_ == snap_)) ++cover.rollback_changed;
      cur_ = snap_;
      for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
      hold_ = p.hold;
      restart_window();
    } else {
      for (int c = 1; c < M; ++c) {
        if (adapted & LOOP_OFS) {
          const int64_t v = cur_[c].ofs_state + b.ofs[c];
          if (v != sat(v, OFS_STATE_W)) ++cover.ofs_sat;
          cur_[c].ofs_state = sat(v, OFS_STATE_W);
        }
        if (adapted & LOOP_GAIN) {
          const int64_t v = cur_[c].gain + b.gain[c];
          const int64_t top = (int64_t{1} << GAIN_W) - 1;
          if (v < 0 || v > top) ++cover.gain_clamp;
          cur_[c].gain = clamp(v, 0, top);
        }
        if (adapted & LOOP_SKEW) {
          const int64_t s = mv.move[c];
          const int64_t v = d.state_p[c] + TRIM_STATE_LSB * s;
          const int64_t exact = before[c].state + d.step[c] + TRIM_STATE_LSB * s;
          if (s != 0) ++cover.moves;
          if (s != 0 && v != sat(v, STATE_W)) ++cover.move_sat;
          cur_[c].state = sat(v, STATE_W);
          cur_[c].code += s;

          // DTSAT needs the channel's own nonzero step or move.
          if (at_limit(cur_[c].state)) {
            if (d.step[c] != 0 || s != 0) {
              r.st_dtsat |= bit(c);
              if (exact == cur_[c].state) ++cover.dtsat_exact;
              if (exact != cur_[c].state) ++cover.dtsat_clipped;
              if (d.step[c] == 0) ++cover.dtsat_move;
            } else {
              ++cover.limit_kept;
            }
          }
        }
      }

      // Drift window of adapting track blocks
      if ((d.run & LOOP_SKEW) && p.mode == MODE_TRACK) {
        ++wcount_;
        wmark_ = wmark_ || any_clamp;
        if (wcount_ >= std::max(p.window, 1)) {
          if (!wmark_) {
            snap_ = cur_;
            ++cover.window_snapshot;
          } else {
            ++cover.window_marked;
          }
          for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
          restart_window();
        }
      }

      // Hold countdown
      if (p.est && hold_ > 0) {
        --hold_;
        if (hold_ == 0) {
          ++cover.hold_done;
          for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
          restart_window();
        }
      }

      if (b.track_entry) {
        ++cover.track_entry;
        snap_ = cur_;
        for (int c = 0; c < M; ++c) zref_[c] = static_skew(cur_[c]);
        hold_ = 0;
        restart_window();
      }
    }

    // Runaway stop
    if (d.stopped) ++cover.stopped;
    if (stop_count_ > 0 && (b.load || b.acq_entry)) ++cover.stop_cleared;
    if (wait_ && (b.load || b.acq_entry)) ++cover.wait_cleared;
    if (p.est && stop_count_ > 0) {
      --stop_count_;
      if (stop_count_ == 0 && !b.load && !b.acq_entry) ++cover.stop_expired;
    }
    if (d.stopped) release(b, d, cover);
    bool moved = false;
    for (int c = 1; c < M; ++c) moved = moved || mv.move[c] != 0;
    if (d.runaway) {
      const int used = std::min(stop_exp_, p.stop_cap);
      if (used >= p.stop_cap) ++cover.stop_capped;
      stop_count_ = static_cast<int64_t>(p.stop_hold) << used;
      if (p.stop_hold != 0) stop_exp_ = std::min(used + 1, p.stop_cap);
      stop_clean_ = 0;
      clear_release();
      wait_ = d.limit && p.stop_sig != 0 && stop_count_ != 0;
      if (wait_) ++cover.stop_waits;
      if (!d.limit && p.stop_sig != 0 && stop_count_ != 0) ++cover.no_wait_quality;
    } else if ((adapted & LOOP_SKEW) && (moved || (d.outside_half && !(d.checked && !d.over)))) {
      stop_clean_ = 0;
      if (p.stop_clean == 0) stop_exp_ = 0;
    } else if (adapted & LOOP_SKEW) {
      if (d.outside_half) ++cover.clean_by_quality;
      stop_clean_ = std::min(stop_clean_ + 1, CLEAN_MAX);
      if (stop_clean_ >= p.stop_clean) {
        if (stop_exp_ > 0) ++cover.exp_cleaned;
        stop_exp_ = 0;
      }
    }
    if (b.load || b.acq_entry) {
      stop_count_ = 0;
      stop_exp_ = 0;
      stop_clean_ = 0;
      clear_release();
    }

    // Quality reference, in the order of the specification
    const BlockCfg& q = b.prev;
    const bool clears = d.drift || b.load || b.acq_entry;
    if (d.checked) ++cover.quality_checked;
    if (d.quality_block && !d.level_move && (d.run & LOOP_SKEW) && qref_valid_ &&
        q.qual_lim != 0 && !d.checked) {
      ++cover.quality_jumped;
    }
    if (d.quality_block && (d.run & LOOP_SKEW) && qref_valid_ && q.qual_lim == 0) {
      ++cover.quality_off;
    }
    if (d.quality_block && b.u >= (uint64_t{1} << 52)) ++cover.u_large;
    if (d.checked && d.level != lref_) ++cover.level_kept;
    if (d.checked && std::abs(d.level - lref_) == LEVEL_LIM) ++cover.level_edge;
    if (over_flag_ && !d.checked && !clears) ++cover.over_kept;
    bool take = false;
    if (d.level_move) {
      if (over_flag_ && !clears) ++cover.over_kept_level;
      ++level_count_;
      if (level_count_ == LEVEL_MOVES) {
        take = true;
        ++cover.level_taken;
      } else {
        ++cover.level_counted;
      }
    } else if (d.quality_block) {
      if (level_count_ > 0) ++cover.level_count_cleared;
      level_count_ = 0;
      if (!d.runaway && (!qref_valid_ || d.stopped)) {
        if (qref_valid_ && qref_ != d.v) ++cover.qref_stopped;
        take = true;
      } else if (!d.runaway && d.checked) {
        if (d.over && !over_flag_) ++cover.over_set;
        if (!d.over && over_flag_) ++cover.over_cleared;
        over_flag_ = d.over;
        if (d.v + q.qual_lim < qref_) {
          qref_ = d.v + q.qual_lim;
          take_snapshot(before, cover);
          ++cover.qref_lowered;
        }
      }
    }
    if (take) {
      qref_ = d.v;
      lref_ = d.level;
      qref_valid_ = true;
      over_flag_ = false;
      level_count_ = 0;
      take_snapshot(before, cover);
      ++cover.qref_taken;
    }
    if (d.runaway) {
      if (d.quality && !d.limit && d.single) ++cover.quality_single;
      if (d.quality && !d.limit && !d.single) ++cover.quality_second;
      if (d.quality && d.limit) ++cover.quality_with_limit;
      if (!stop_qual_ && !d.limit) ++cover.stop_qual_set;
      if (stop_qual_ && d.limit) ++cover.stop_qual_cleared;
      stop_qual_ = !d.limit;
    }
    if (clears) {
      if (qref_valid_) ++cover.qref_cleared;
      if (qref_valid_ && d.drift && !d.runaway) ++cover.qref_drift;
      qref_ = 0;
      lref_ = 0;
      qref_valid_ = false;
      over_flag_ = false;
      level_count_ = 0;
    }

    for (int c = 0; c < M; ++c) {
      if (at_limit(cur_[c].state)) r.st_sat |= bit(c);
    }
    if (r.st_sat) ++cover.sat;
    if (r.st_sat && b.load) ++cover.limit_loaded;
    if ((adapted & LOOP_SKEW) && !b.load && at_limit(cur_[0].state)) ++cover.limit_kept;
    return r;
  }

  static bool at_limit(int64_t state) {
    const int64_t top = (int64_t{1} << (STATE_W - 1)) - 1;
    return state == top || state == -top - 1;
  }

  const std::array<Coef, M>& current() const { return cur_; }
  int hold() const { return hold_; }
  int64_t stop_count() const { return stop_count_; }
  int stop_exp() const { return stop_exp_; }
  bool stop_wait() const { return wait_; }
  bool stopped() const { return stop_count_ > 0 || wait_; }
  bool stop_qual() const { return stop_qual_; }
  int qref() const { return qref_; }
  int lref() const { return lref_; }
  bool qref_valid() const { return qref_valid_; }
  bool over_flag() const { return over_flag_; }
  int level_count() const { return level_count_; }
  const std::array<Coef, M>& qsnap() const { return qsnap_; }

  // σ of a block with |R'ss| and Q_1 not zero
  static bool has_signature(const BlockEnd& b) { return b.rss != 0 && b.q1 != 0; }
  static int signature(const BlockEnd& b) { return log_code(magnitude(b.rss)) - log_code(b.q1); }

  // V of a block with U and Q_1 not zero
  static bool has_quality(const BlockEnd& b) { return b.u != 0 && b.q1 != 0; }
  static int quality(const BlockEnd& b) { return log_code(b.u) - log_code(b.q1); }

  static int64_t dt_of(int64_t state) { return sat(floor_div(state + 32, 64), DT_W); }
  static int64_t offset_of(int64_t state) { return sat(floor_div(state + 32, 64), OFS_W); }

 private:
  void restart_window() {
    wcount_ = 0;
    wmark_ = false;
  }

  // Quality snapshot, the state and code of channels 2 to M
  void take_snapshot(const std::array<Coef, M>& set, Cover& cover) {
    bool moved = false;
    for (int c = 1; c < M; ++c) {
      moved = moved || qsnap_[c].state != set[c].state || qsnap_[c].code != set[c].code;
      qsnap_[c].state = set[c].state;
      qsnap_[c].code = set[c].code;
    }
    if (moved) ++cover.qsnap_moved;
  }

  void clear_release() {
    wait_ = false;
    has_ref_ = false;
    ref_ = 0;
    changes_ = 0;
    first_stopped_ = true;
  }

  // Release at a stopped commit, after the counter has counted it
  void release(const BlockEnd& b, const Decision& d, Cover& cover) {
    const unsigned others = d.why & ~bit(OFS_IMPL);
    const bool sig_commit = others == 0 && has_signature(b);
    const int sigma = sig_commit ? signature(b) : 0;
    if (first_stopped_) {
      first_stopped_ = false;
      has_ref_ = sig_commit;
      changes_ = 0;
      if (sig_commit) {
        ref_ = sigma;
        ++cover.ref_taken;
      } else {
        ++cover.ref_none;
      }
    } else if (sig_commit && has_ref_) {
      if (std::abs(sigma - ref_) > b.prev.stop_sig) {
        changes_ = std::min(changes_ + 1, CHANGES_END);
        ++cover.change_counted;
      } else {
        if (changes_ > 0) ++cover.changes_cleared;
        if (sigma != ref_) ++cover.ref_followed;
        if (stop_count_ == 0) ++cover.kept_waiting;
        changes_ = 0;
        ref_ = sigma;
      }
    }
    if (stop_count_ == 0 && wait_) {
      const bool off = b.prev.stop_sig == 0 || b.prev.run_lim == 0;
      if (!has_ref_ || changes_ == CHANGES_END || off) {
        wait_ = false;
        if (off) {
          ++cover.released_off;
        } else if (!has_ref_) {
          ++cover.released_no_ref;
        } else {
          ++cover.released_change;
        }
      }
    }
  }

  std::array<Coef, M> cur_{};
  std::array<Coef, M> snap_{};
  std::array<int64_t, M> zref_{};
  int hold_ = 0;
  int64_t stop_count_ = 0;
  int stop_exp_ = 0;
  int stop_clean_ = 0;
  bool wait_ = false;
  bool has_ref_ = false;
  int ref_ = 0;
  int changes_ = 0;  // signature commits in a row past STOP_SIG
  bool first_stopped_ = true;  // no stopped commit since the event
  int wcount_ = 0;
  bool wmark_ = false;
  int qref_ = 0;
  int lref_ = 0;
  bool qref_valid_ = false;
  bool over_flag_ = false;
  int level_count_ = 0;  // level moves in a row
  std::array<Coef, M> qsnap_{};  // quality snapshot, channels 2 to M
  bool stop_qual_ = false;
};

// HARNESS

// Random trim unit: moves that keep the code in range, flags passed through.
struct TrimPolicy {
  int zero_pct = 70;
  int one_pct = 20;
  int jump_max = 40;
  int flag_pct = 5;
};

// Where a reset cuts into a block, if at all
enum class Cut { NONE, BEFORE_DECIDE, AFTER_DECIDE, AFTER_MOVE };

class Bench {
 public:
  Bench(tb::Checker& check, uint32_t seed) : check_(check), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmth_guard_tb>(context_.get());
    top_->i_clk = 0;
    idle_inputs();
    reset(3);
  }

  ~Bench() { top_->final(); }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    idle_inputs();
    for (int i = 0; i < cycles; ++i) {
      top_->eval();
      check_.expect(all_trim_zero(), "o_trim_code not zero during reset");
      tick();
    }
    top_->i_rst_n = 1;
    model_.reset();
    stat_seen_ = false;
  }

  const Model& model() const { return model_; }
  Cover& cover() { return cover_; }
  long blocks() const { return blocks_; }

  // One block end: results, decision, trim moves, commit. A cut resets the
  // design in the given phase instead of finishing the block.
  void block(const BlockEnd& b, const TrimPolicy& trim, Cut cut = Cut::NONE,
             const Moves* forced = nullptr) {
    ++blocks_;
    drive_cfg(b);

    // The statistics come at least QUAL_LEAD cycles before i_decide, so that
    // the quality figure is ready for the runaway flag.
    const int pre = uniform(QUAL_LEAD, 12);
    const int step_at = uniform(0, pre - 1);
    const int stat_at = uniform(0, pre - QUAL_LEAD);
    const int det_at = uniform(0, pre - 1);
    const int fact_at = uniform(0, pre + DECIDE_TO_COMMIT - 1);
    for (int t = 0; t < pre; ++t) {
      if (b.give_step && t == step_at) drive_step(b);
      if (b.give_stat && t == stat_at) drive_stat(b);
      if (b.give_det && t == det_at) drive_det(b);
      if (t == fact_at) drive_fact(b);
      if (cut == Cut::BEFORE_DECIDE && t == pre - 1) {
        abort_block();
        return;
      }
      tick();
      top_->i_step_valid = 0;
      top_->i_stat_valid = 0;
      top_->i_det_valid = 0;
    }

    // Decision
    const Decision d = model_.decide(b);
    if (pre == fact_at) drive_fact(b);
    top_->i_decide = 1;
    tick();
    top_->i_decide = 0;
    int t = 1;  // cycles since i_decide
    for (; t < PROP_LAT; ++t) {
      check_.expect(!top_->o_prop_valid, "o_prop_valid %d cycles after i_decide", t);
      if (pre + t == fact_at) drive_fact(b);
      tick();
    }
    check_.expect(top_->o_prop_valid, "o_prop_valid missing %d cycles after i_decide", PROP_LAT);
    check_.expect(top_->o_skew_adapt == d.skew_adapt(), "o_skew_adapt %d, expected %d",
                  top_->o_skew_adapt, d.skew_adapt());
    check_.expect(top_->o_rollback == d.drift, "o_rollback %d, expected %d", top_->o_rollback,
                  d.drift);
    if (d.skew_adapt()) {
      for (int c = 0; c < M; ++c) {
        const int64_t seen =
            tb::sign_extend(tb::get(top_->o_prop_state, c * STATE_W, STATE_W), STATE_W);
        check_.expect(seen == d.state_p[c], "o_prop_state[%d] %lld, expected %lld", c,
                      static_cast<long long>(seen), static_cast<long long>(d.state_p[c]));
      }
    }
    if (cut == Cut::AFTER_DECIDE) {
      abort_block();
      return;
    }

    // Trim moves
    Moves mv = forced ? *forced : random_moves(d, trim);
    if (!d.skew_adapt()) mv = Moves{};
    const int move_at = uniform(PROP_LAT, DECIDE_TO_COMMIT - 1);
    for (; t < DECIDE_TO_COMMIT; ++t) {
      if (t == move_at) drive_moves(mv);
      if (pre + t == fact_at) drive_fact(b);
      if (cut == Cut::AFTER_MOVE && t > move_at) {
        abort_block();
        return;
      }
      tick();
      top_->i_move_valid = 0;
    }

    // Commit cycle
    top_->i_commit = 1;
    top_->eval();
    const Report expected = model_.commit(b, d, mv, cover_);
    if (trace_) {
      std::printf("block %ld: mode %d est %d load %d entry %d run %x drift %d hold %d z1 %lld\n",
                  blocks_, b.prev.mode, b.prev.est, b.load, b.track_entry, d.run, d.drift,
                  model_.hold(), static_cast<long long>(Model::static_skew(model_.current()[1])));
    }
    check_report(expected);
    check_signature(b);
    check_quality(b);
    tick();
    top_->i_commit = 0;
    check_.expect(top_->o_st_hold == (model_.hold() > 0),
                  "status hold %d after the commit, expected %d", top_->o_st_hold,
                  model_.hold() > 0);
    check_.expect(top_->o_st_stop == model_.stopped(),
                  "status stop %d after the commit, expected %d", top_->o_st_stop,
                  model_.stopped());
    check_.expect(top_->o_st_stop_wait == model_.stop_wait(),
                  "stop wait %d after the commit, expected %d", top_->o_st_stop_wait,
                  model_.stop_wait());
    check_.expect(top_->o_st_stop_count == model_.stop_count(),
                  "stop count %u after the commit, expected %lld", top_->o_st_stop_count,
                  static_cast<long long>(model_.stop_count()));
    check_.expect(top_->o_st_stop_exp == static_cast<unsigned>(model_.stop_exp()),
                  "stop exponent %u after the commit, expected %d", top_->o_st_stop_exp,
                  model_.stop_exp());
    check_.expect(top_->o_st_stop_qual == model_.stop_qual(),
                  "stop quality flag %d after the commit, expected %d", top_->o_st_stop_qual,
                  model_.stop_qual());
    check_.expect(top_->o_qref_valid == model_.qref_valid(),
                  "quality reference valid %d after the commit, expected %d", top_->o_qref_valid,
                  model_.qref_valid());
    check_.expect(over_flag() == model_.over_flag(), "over flag %d after the commit, expected %d",
                  over_flag(), model_.over_flag());
    check_.expect(level_count() == model_.level_count(),
                  "level count %d after the commit, expected %d", level_count(),
                  model_.level_count());
    if (model_.qref_valid()) {
      check_.expect(qref() == model_.qref(), "quality reference %d after the commit, expected %d",
                    qref(), model_.qref());
      check_.expect(lref() == model_.lref(), "level reference %d after the commit, expected %d",
                    lref(), model_.lref());
    }
    check_set("after commit");

    // The trim unit clears its moves after the commit.
    drive_moves_idle();
    tick();
    check_trim_code();
    tick();
  }

  // DUT outcome of the last commit and its set, for the directed checks
  const Report& seen() const { return seen_; }
  tb::Checker& checker() { return check_; }
  int64_t state_of(int c) {
    return tb::sign_extend(tb::get(top_->o_dt_state, c * STATE_W, STATE_W), STATE_W);
  }
  int64_t code_of(int c) {
    return tb::sign_extend(tb::get(top_->o_code, c * TRIM_W, TRIM_W), TRIM_W);
  }
  unsigned stop_count() { return top_->o_st_stop_count; }
  unsigned stop_exp() { return top_->o_st_stop_exp; }
  bool stop_wait() { return top_->o_st_stop_wait; }
  bool stop_qual() { return top_->o_st_stop_qual; }
  int qref() {
    return static_cast<int>(tb::sign_extend(tb::get(top_->o_qref, 0, SIGMA_OUT_W), SIGMA_OUT_W));
  }
  int lref() { return static_cast<int>(tb::get(top_->o_lref, 0, SIGMA_OUT_W)); }
  bool qref_valid() { return top_->o_qref_valid; }
  bool over_flag() { return top_->o_over_flag; }
  int level_count() { return top_->o_level_count; }
  int sigma() {
    return static_cast<int>(tb::sign_extend(tb::get(top_->o_sigma, 0, SIGMA_OUT_W), SIGMA_OUT_W));
  }
  int log_table(int f) {
    return static_cast<int>(tb::get(top_->o_log, f * LOG_ENTRY_W, LOG_ENTRY_W));
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  int64_t uniform64(int64_t lo, int64_t hi) {
    return std::uniform_int_distribution<int64_t>(lo, hi)(rng_);
  }
  bool chance(int pct) { return uniform(0, 99) < pct; }

 private:
  void abort_block() {
    ++cover_.resets;
    reset(uniform(1, 3));
    drive_moves_idle();
  }

  Moves random_moves(const Decision& d, const TrimPolicy& trim) {
    Moves mv;
    if (!d.skew_adapt()) return mv;
    for (int c = 1; c < M; ++c) {
      const int draw = uniform(0, 99);
      int64_t s = 0;
      if (draw < trim.zero_pct) {
        s = 0;
      } else if (draw < trim.zero_pct + trim.one_pct) {
        s = chance(50) ? 1 : -1;
      } else {
        s = uniform(-trim.jump_max, trim.jump_max);
      }
      const int64_t code = model_.current()[c].code;
      mv.move[c] = clamp(code + s, -64, 63) - code;
      if (chance(trim.flag_pct)) mv.end_stop |= bit(c);
      if (chance(trim.flag_pct)) mv.reverse |= bit(c);
    }
    return mv;
  }

  void idle_inputs() {
    top_->i_decide = 0;
    top_->i_commit = 0;
    top_->i_step_valid = 0;
    top_->i_stat_valid = 0;
    top_->i_det_valid = 0;
    top_->i_move_valid = 0;
    top_->i_load = 0;
    top_->i_track_entry = 0;
    top_->i_acq_entry = 0;
    top_->i_trim_en = 0;
    top_->i_run_lim = 0;
    top_->i_stop_hold = 0;
    top_->i_stop_cap = 0;
    top_->i_stop_clean = 0;
    top_->i_stop_sig = 0;
    top_->i_qual_lim = 0;
    top_->i_rss = 0;
    top_->i_q1 = 0;
    top_->i_u = 0;
    top_->i_jumped = 0;
    top_->i_prev_mode = MODE_BYPASS;
    top_->i_prev_phase = PHASE_NONE;
    top_->i_prev_est = 0;
    top_->i_why = 0;
    top_->i_hits = 0;
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_step, c * STATE_W, STATE_W, 0);
      tb::put(top_->i_ofs_step, c * OFS_STEP_W, OFS_STEP_W, 0);
      tb::put(top_->i_gain_step, c * GAIN_STEP_W, GAIN_STEP_W, 0);
    }
    drive_moves_idle();
  }

  void drive_moves_idle() {
    for (int c = 0; c < M; ++c) tb::put(top_->i_move, c * MOVE_W, MOVE_W, 0);
    top_->i_end_stop = 0;
    top_->i_reverse = 0;
  }

  void drive_cfg(const BlockEnd& b) {
    top_->i_load = b.load;
    top_->i_track_entry = b.track_entry;
    top_->i_acq_entry = b.acq_entry;
    top_->i_trim_en = b.prev.trim_en;
    top_->i_run_lim = b.prev.run_lim;
    top_->i_stop_hold = b.prev.stop_hold;
    top_->i_stop_cap = b.prev.stop_cap;
    top_->i_stop_clean = b.prev.stop_clean;
    top_->i_stop_sig = b.prev.stop_sig;
    top_->i_qual_lim = b.prev.qual_lim;
    tb::put(top_->i_rss, 0, RSS_W, static_cast<uint64_t>(b.rss));
    tb::put(top_->i_q1, 0, RSS_W, b.q1);
    tb::put(top_->i_u, 0, U_W, b.u);
    top_->i_jumped = b.jumped;
    top_->i_prev_mode = b.prev.mode;
    top_->i_prev_phase = b.prev.phase;
    top_->i_prev_est = b.prev.est;
    top_->i_step_lim = static_cast<uint32_t>(b.prev.step_lim);
    top_->i_drift_lim = static_cast<uint32_t>(b.prev.drift_lim);
    top_->i_window = b.prev.window;
    top_->i_hold = b.prev.hold;
  }

  void drive_step(const BlockEnd& b) {
    top_->i_step_valid = 1;
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_step, c * STATE_W, STATE_W, static_cast<uint64_t>(c ? b.step[c] : 0));
    }
  }

  void drive_stat(const BlockEnd& b) {
    top_->i_stat_valid = 1;
    stat_seen_ = true;
    stat_q1_ = b.q1;
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_ofs_step, c * OFS_STEP_W, OFS_STEP_W,
              static_cast<uint64_t>(c ? b.ofs[c] : 0));
      tb::put(top_->i_gain_step, c * GAIN_STEP_W, GAIN_STEP_W,
              static_cast<uint64_t>(c ? b.gain[c] : 0));
    }
  }

  void drive_det(const BlockEnd& b) {
    top_->i_det_valid = 1;
    top_->i_why = b.why & DETECTOR_REASONS;
    top_->i_hits = b.hits;
  }

  void drive_fact(const BlockEnd& b) {
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_fact_offset, c * OFS_W, OFS_W, static_cast<uint64_t>(b.fact[c].offset));
      tb::put(top_->i_fact_gain, c * GAIN_W, GAIN_W, static_cast<uint64_t>(b.fact[c].gain));
      tb::put(top_->i_fact_dt, c * DT_W, DT_W, static_cast<uint64_t>(b.fact[c].dt));
      tb::put(top_->i_fact_code, c * TRIM_W, TRIM_W, static_cast<uint64_t>(b.fact[c].code));
    }
  }

  void drive_moves(const Moves& mv) {
    top_->i_move_valid = 1;
    for (int c = 0; c < M; ++c) {
      tb::put(top_->i_move, c * MOVE_W, MOVE_W, static_cast<uint64_t>(mv.move[c]));
    }
    top_->i_end_stop = mv.end_stop;
    top_->i_reverse = mv.reverse;
  }

  void check_report(const Report& e) {
    check_.expect(top_->o_rep_valid, "report not valid in the commit cycle");
    check_.expect(top_->o_rep_est == e.est, "report est %d, expected %d", top_->o_rep_est, e.est);
    check_.expect(top_->o_rep_mode == static_cast<unsigned>(e.mode), "report mode %d, expected %d",
                  top_->o_rep_mode, e.mode);
    check_.expect(top_->o_rep_phase == static_cast<unsigned>(e.phase),
                  "report phase %d, expected %d", top_->o_rep_phase, e.phase);
    check_.expect(top_->o_rep_allowed == e.allowed, "allowed %x, expected %x", top_->o_rep_allowed,
                  e.allowed);
    check_.expect(top_->o_rep_adapted == e.adapted, "adapted %x, expected %x", top_->o_rep_adapted,
                  e.adapted);
    check_.expect(top_->o_rep_why == e.why, "reasons %02x, expected %02x", top_->o_rep_why, e.why);
    check_.expect(top_->o_rep_frozen == e.frozen, "frozen %d, expected %d", top_->o_rep_frozen,
                  e.frozen);
    check_.expect(top_->o_rep_load == e.load, "load %d, expected %d", top_->o_rep_load, e.load);
    check_.expect(top_->o_rep_rollback == e.rollback, "rollback %d, expected %d",
                  top_->o_rep_rollback, e.rollback);
    check_.expect(top_->o_rep_runaway == e.runaway, "runaway %d, expected %d", top_->o_rep_runaway,
                  e.runaway);
    check_.expect(top_->o_rep_stopped == e.stopped, "stopped %d, expected %d", top_->o_rep_stopped,
                  e.stopped);
    check_.expect(top_->o_rep_clamp == e.clamp, "clamp %d, expected %d", top_->o_rep_clamp,
                  e.clamp);
    check_.expect(top_->o_rep_max_ofs == e.max_ofs, "max offset step %u, expected %llu",
                  top_->o_rep_max_ofs, static_cast<unsigned long long>(e.max_ofs));
    check_.expect(top_->o_rep_max_gain == e.max_gain, "max gain step %u, expected %llu",
                  top_->o_rep_max_gain, static_cast<unsigned long long>(e.max_gain));
    check_.expect(top_->o_rep_max_skew == e.max_skew, "max skew step %u, expected %llu",
                  top_->o_rep_max_skew, static_cast<unsigned long long>(e.max_skew));
    check_.expect(top_->o_st_clamp == e.st_clamp, "status clamp %04x, expected %04x",
                  top_->o_st_clamp, e.st_clamp);
    check_.expect(top_->o_st_sat == e.st_sat, "status sat %04x, expected %04x", top_->o_st_sat,
                  e.st_sat);
    check_.expect(top_->o_st_dtsat == e.st_dtsat, "status dtsat %04x, expected %04x",
                  top_->o_st_dtsat, e.st_dtsat);
    check_.expect(top_->o_st_end_stop == e.st_end_stop, "status end stop %04x, expected %04x",
                  top_->o_st_end_stop, e.st_end_stop);
    check_.expect(top_->o_st_reverse == e.st_reverse, "status reverse %04x, expected %04x",
                  top_->o_st_reverse, e.st_reverse);
    check_.expect(top_->o_st_moved == e.st_moved, "status moved %04x, expected %04x",
                  top_->o_st_moved, e.st_moved);
    check_.expect(top_->o_st_hits == e.st_hits, "status hits %04x, expected %04x", top_->o_st_hits,
                  e.st_hits);
    check_.expect(top_->o_st_hold == e.st_hold, "status hold %d in the commit cycle, expected %d",
                  top_->o_st_hold, e.st_hold);
    check_.expect(top_->o_st_stop == e.st_stop, "status stop %d in the commit cycle, expected %d",
                  top_->o_st_stop, e.st_stop);
    check_.expect(top_->o_st_stop_wait == e.st_stop_wait,
                  "stop wait %d in the commit cycle, expected %d", top_->o_st_stop_wait,
                  e.st_stop_wait);
    check_.expect(top_->o_st_stop_count == e.st_stop_count,
                  "stop count %u in the commit cycle, expected %u", top_->o_st_stop_count,
                  e.st_stop_count);
    check_.expect(top_->o_st_stop_exp == e.st_stop_exp,
                  "stop exponent %u in the commit cycle, expected %u", top_->o_st_stop_exp,
                  e.st_stop_exp);
    check_.expect(top_->o_st_stop_qual == e.st_stop_qual,
                  "stop quality flag %d in the commit cycle, expected %d", top_->o_st_stop_qual,
                  e.st_stop_qual);
    seen_.runaway = top_->o_rep_runaway;
    seen_.stopped = top_->o_rep_stopped;
    seen_.rollback = top_->o_rep_rollback;
    seen_.adapted = top_->o_rep_adapted;
    seen_.st_sat = top_->o_st_sat;
    seen_.st_dtsat = top_->o_st_dtsat;
  }

  // σ of the block that ended, in every block once statistics came. λ(Q_1)
  // is the quality pipeline's, so it is that of the last statistics.
  void check_signature(const BlockEnd& b) {
    if (!stat_seen_) return;
    BlockEnd read = b;
    read.q1 = stat_q1_;
    const bool valid = Model::has_signature(read);
    check_.expect(top_->o_sigma_valid == valid, "signature valid %d, expected %d",
                  top_->o_sigma_valid, valid);
    if (valid) {
      check_.expect(sigma() == Model::signature(read),
                    "sigma %d, expected %d (R'ss %lld, Q_1 %llu)", sigma(),
                    Model::signature(read), static_cast<long long>(read.rss),
                    static_cast<unsigned long long>(read.q1));
    }
  }

  // V of a block that gave statistics
  void check_quality(const BlockEnd& b) {
    if (!b.give_stat) return;
    const bool valid = Model::has_quality(b);
    check_.expect(top_->o_quality_valid == valid, "quality valid %d, expected %d",
                  top_->o_quality_valid, valid);
    if (valid) {
      const int seen =
          static_cast<int>(tb::sign_extend(tb::get(top_->o_quality, 0, SIGMA_OUT_W), SIGMA_OUT_W));
      check_.expect(seen == Model::quality(b), "V %d, expected %d (U %llu, Q_1 %llu)", seen,
                    Model::quality(b), static_cast<unsigned long long>(b.u),
                    static_cast<unsigned long long>(b.q1));
    }
  }

  void check_set(const char* when) {
    const auto& cur = model_.current();
    for (int c = 0; c < M; ++c) {
      const int64_t offset = tb::sign_extend(tb::get(top_->o_offset, c * OFS_W, OFS_W), OFS_W);
      const int64_t ofs_state = tb::sign_extend(
          tb::get(top_->o_ofs_state, c * OFS_STATE_W, OFS_STATE_W), OFS_STATE_W);
      const int64_t gain = static_cast<int64_t>(tb::get(top_->o_gain, c * GAIN_W, GAIN_W));
      const int64_t state =
          tb::sign_extend(tb::get(top_->o_dt_state, c * STATE_W, STATE_W), STATE_W);
      const int64_t dt = tb::sign_extend(tb::get(top_->o_dt, c * DT_W, DT_W), DT_W);
      const int64_t code = tb::sign_extend(tb::get(top_->o_code, c * TRIM_W, TRIM_W), TRIM_W);
      check_.expect(ofs_state == cur[c].ofs_state, "%s: offset state[%d] %lld, expected %lld", when,
                    c, static_cast<long long>(ofs_state), static_cast<long long>(cur[c].ofs_state));
      check_.expect(offset == Model::offset_of(cur[c].ofs_state),
                    "%s: offset[%d] %lld, expected %lld", when, c, static_cast<long long>(offset),
                    static_cast<long long>(Model::offset_of(cur[c].ofs_state)));
      check_.expect(gain == cur[c].gain, "%s: gain[%d] %lld, expected %lld", when, c,
                    static_cast<long long>(gain), static_cast<long long>(cur[c].gain));
      check_.expect(state == cur[c].state, "%s: state[%d] %lld, expected %lld", when, c,
                    static_cast<long long>(state), static_cast<long long>(cur[c].state));
      check_.expect(dt == Model::dt_of(cur[c].state), "%s: dt[%d] %lld, expected %lld", when, c,
                    static_cast<long long>(dt), static_cast<long long>(Model::dt_of(cur[c].state)));
      check_.expect(code == cur[c].code, "%s: code[%d] %lld, expected %lld", when, c,
                    static_cast<long long>(code), static_cast<long long>(cur[c].code));
    }
  }

  void check_trim_code() {
    const auto& cur = model_.current();
    for (int c = 0; c < M; ++c) {
      const int64_t code = tb::sign_extend(tb::get(top_->o_trim_code, c * TRIM_W, TRIM_W), TRIM_W);
      check_.expect(code == cur[c].code, "o_trim_code[%d] %lld, expected %lld", c,
                    static_cast<long long>(code), static_cast<long long>(cur[c].code));
    }
  }

  bool all_trim_zero() {
    for (int c = 0; c < M; ++c) {
      if (tb::get(top_->o_trim_code, c * TRIM_W, TRIM_W) != 0) return false;
    }
    return true;
  }

  // Inputs settle while the clock is low, so no input changes on the edge.
  void tick() {
    top_->eval();
    const bool running = top_->i_rst_n;
    const bool commit = top_->i_commit;
    if (running) {
      check_.expect(top_->o_rep_valid == commit, "report valid %d with commit %d",
                    top_->o_rep_valid, commit);
    }
    std::array<uint64_t, M> code_before{};
    for (int c = 0; c < M; ++c) code_before[c] = tb::get(top_->o_code, c * TRIM_W, TRIM_W);
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
    top_->i_clk = 0;
    top_->eval();
    if (running && top_->i_rst_n) {
      check_.expect(top_->o_set_valid == commit, "o_set_valid %d at cycle %ld, commit %d",
                    top_->o_set_valid, cycle_, commit);
      for (int c = 0; c < M; ++c) {
        check_.expect(tb::get(top_->o_trim_code, c * TRIM_W, TRIM_W) == code_before[c],
                      "o_trim_code[%d] is not o_code of the cycle before", c);
      }
    }
  }

  tb::Checker& check_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_guard_tb> top_;
  Model model_;
  Cover cover_;
  Report seen_;
  long cycle_ = 0;
  long blocks_ = 0;
  bool stat_seen_ = false;  // statistics came since the last reset
  uint64_t stat_q1_ = 0;
  bool trace_ = Verilated::commandArgsPlusMatch("trace")[0] != 0;
};

// STIMULUS

int64_t signed_magnitude(Bench& bench, int lo_bits, int hi_bits) {
  const int bits = bench.uniform(lo_bits, hi_bits);
  const int64_t size = bench.uniform64(0, (int64_t{1} << bits) - 1);
  return bench.chance(50) ? size : -size;
}

void random_proposals(Bench& bench, BlockEnd& b) {
  for (int c = 1; c < M; ++c) {
    const int draw = bench.uniform(0, 99);
    if (draw < 55) {
      b.step[c] = signed_magnitude(bench, 4, 14);
    } else if (draw < 85) {
      b.step[c] = signed_magnitude(bench, 14, 20);
    } else if (draw < 95) {
      b.step[c] = signed_magnitude(bench, 20, 23);
    } else {
      b.step[c] = bench.chance(50) ? -(int64_t{1} << 23) : (int64_t{1} << 23) - 1;
    }
    b.ofs[c] = bench.chance(75) ? signed_magnitude(bench, 0, 14)
                                : bench.uniform64(-(int64_t{1} << 25), (int64_t{1} << 25) - 1);
    if (bench.chance(75)) {
      b.gain[c] = signed_magnitude(bench, 4, 16);
    } else {
      b.gain[c] = bench.uniform64(-(int64_t{1} << 24), (int64_t{1} << 24) - 1);
    }
  }
}

void random_fact(Bench& bench, BlockEnd& b) {
  for (int c = 0; c < M; ++c) {
    b.fact[c].offset = bench.uniform64(-(int64_t{1} << 19), (int64_t{1} << 19) - 1);
    b.fact[c].gain = bench.uniform64(0, (int64_t{1} << 24) - 1);
    b.fact[c].dt = bench.chance(10) ? (bench.chance(50) ? -(1 << 17) : (1 << 17) - 1)
                                    : bench.uniform64(-(1 << 17), (1 << 17) - 1);
    b.fact[c].code = bench.uniform(-64, 63);
  }
}

BlockCfg random_loop_cfg(Bench& bench) {
  BlockCfg cfg;
  const int lim = bench.uniform(0, 99);
  if (lim < 35) {
    cfg.step_lim = 0;
  } else if (lim < 70) {
    cfg.step_lim = bench.uniform64(1, 1 << 12);
  } else if (lim < 90) {
    cfg.step_lim = bench.uniform64(1 << 12, 1 << 18);
  } else {
    cfg.step_lim = bench.uniform64(1 << 18, (1 << 24) - 1);
  }
  const int drift = bench.uniform(0, 99);
  if (drift < 25) {
    cfg.drift_lim = 0;
  } else if (drift < 75) {
    cfg.drift_lim = bench.uniform64(1 << 12, 1 << 19);
  } else if (drift < 95) {
    cfg.drift_lim = bench.uniform64(1 << 19, 1 << 23);
  } else {
    cfg.drift_lim = (1 << 24) - 1;
  }
  cfg.window = bench.chance(85) ? bench.uniform(0, 5) : bench.uniform(6, 255);
  cfg.hold = bench.chance(85) ? bench.uniform(0, 4) : bench.uniform(5, 255);
  cfg.trim_en = bench.chance(30);
  const int run = bench.uniform(0, 99);
  cfg.run_lim = run < 25 ? 0 : run < 70 ? bench.uniform(1, 8) : bench.uniform(9, 255);
  const int length = bench.uniform(0, 99);
  cfg.stop_hold = length < 10 ? 0 : length < 85 ? bench.uniform(1, 4) : bench.uniform(5, 255);
  cfg.stop_cap = bench.uniform(0, 7);
  cfg.stop_clean = bench.chance(60) ? bench.uniform(0, 6) : bench.uniform(7, 255);
  const int sig = bench.uniform(0, 99);
  cfg.stop_sig = sig < 40 ? 0 : sig < 88 ? bench.uniform(1, 12) : bench.uniform(13, 31);
  const int qual = bench.uniform(0, 99);
  cfg.qual_lim = qual < 20 ? 0 : qual < 85 ? bench.uniform(1, 24) : bench.uniform(25, 255);
  return cfg;
}

// Mode and phase sequence of the sequencer, block by block
class Sequence {
 public:
  explicit Sequence(Bench& bench) : bench_(bench) { loop_ = random_loop_cfg(bench); }

  void restart() {
    cur_ = BlockCfg{};
    cur_.step_lim = loop_.step_lim;
    cur_.drift_lim = loop_.drift_lim;
    cur_.window = loop_.window;
    cur_.hold = loop_.hold;
    cur_.trim_en = loop_.trim_en;
    cur_.run_lim = loop_.run_lim;
    cur_.stop_hold = loop_.stop_hold;
    cur_.stop_cap = loop_.stop_cap;
    cur_.stop_clean = loop_.stop_clean;
    cur_.stop_sig = loop_.stop_sig;
    cur_.qual_lim = loop_.qual_lim;
    phase_blocks_ = 0;
  }

  // Next block end: the current block ends and a new one starts.
  BlockEnd next() {
    BlockEnd b;
    b.prev = cur_;
    if (bench_.chance(3)) loop_ = random_loop_cfg(bench_);

    BlockCfg next = loop_;
    next.mode = cur_.mode;
    next.phase = cur_.phase;
    if (bench_.chance(6)) {
      const int draw = bench_.uniform(0, 99);
      next.mode = draw < 35   ? MODE_ACQUIRE
                  : draw < 75 ? MODE_TRACK
                  : draw < 88 ? MODE_BYPASS
                              : MODE_HOLD;
      next.phase = next.mode == MODE_ACQUIRE ? PHASE_OFFSET : PHASE_NONE;
      b.acq_entry = next.mode == MODE_ACQUIRE;
      phase_blocks_ = 0;
    } else if (next.mode == MODE_ACQUIRE && next.phase != PHASE_SKEW && ++phase_blocks_ > 3) {
      next.phase = next.phase == PHASE_OFFSET ? PHASE_GAIN : PHASE_SKEW;
      phase_blocks_ = 0;
    }
    next.est = next.mode == MODE_ACQUIRE || (next.mode == MODE_TRACK && bench_.chance(60));
    b.track_entry = next.mode == MODE_TRACK && cur_.mode != MODE_TRACK;
    b.load = bench_.chance(3);
    cur_ = next;

    if (b.prev.est) {
      b.give_stat = true;
      b.give_det = true;
      b.give_step = !bench_.chance(5);
      random_proposals(bench_, b);
      for (int r = QUIET; r < REASONS; ++r) {
        if (r != HOLD && bench_.chance(5)) b.why |= bit(r);
      }
      if (bench_.chance(8)) b.hits = bench_.uniform(0, (1 << M) - 1);
      input_signature(b);
      input_quality(b);
      b.jumped = bench_.chance(25);
    }
    random_fact(bench_, b);
    return b;
  }

 private:
  // The input mostly stays, with a little block-to-block spread, and now
  // and then moves a little, changes or reads zero.
  void input_signature(BlockEnd& b) {
    const int draw = bench_.uniform(0, 99);
    const int64_t top = int64_t{1} << 44;
    if (q1_ == 0 || draw < 6) {
      q1_ = bench_.uniform64(int64_t{1} << 20, int64_t{1} << 43);
      rss_ = bench_.uniform64(1, q1_ * 2);
      if (bench_.chance(50)) rss_ = -rss_;
    } else if (draw < 14) {
      rss_ = clamp(rss_ + rss_ / 64 * bench_.uniform(-20, 20), -top, top);
      if (rss_ == 0) rss_ = 1;
    } else if (draw < 30) {
      rss_ = clamp(rss_ + rss_ / 256 * bench_.uniform(-8, 8), -top, top);
      if (rss_ == 0) rss_ = 1;
    }
    if (bench_.chance(30)) level_ = 1 << bench_.uniform(0, 2);
    b.q1 = static_cast<uint64_t>(q1_) * level_;
    b.rss = (rss_ + rss_ / 256 * bench_.uniform(-1, 1)) * level_;
    if (bench_.chance(4)) b.rss = 0;
    if (bench_.chance(2)) b.q1 = 0;
    if (bench_.chance(1)) b.rss = -(int64_t{1} << (RSS_W - 1));
    if (bench_.chance(1)) b.q1 = (uint64_t{1} << RSS_W) - 1;
  }

  // V mostly drifts by a few units, now and then steps up, as a wrong skew
  // step does, by about QUAL_LIM or more, steps down or moves anywhere. U is
  // rarely zero or at its top.
  void input_quality(BlockEnd& b) {
    const int draw = bench_.uniform(0, 99);
    const int lim = std::max(b.prev.qual_lim, 2);
    if (draw < 5) {
      v_ = bench_.uniform(-400, 400);
    } else if (draw < 15) {
      v_ += bench_.uniform(10, 60);
    } else if (draw < 30) {
      v_ += bench_.uniform(lim / 2, lim + 2);
    } else if (draw < 45) {
      v_ -= bench_.uniform(lim / 2, lim / 2 + 60);
    } else {
      v_ += bench_.uniform(-3, 3);
    }
    v_ = static_cast<int>(clamp(v_, -600, 600));
    b.u = value_with_log(v_ + (b.q1 ? log_code(b.q1) : 64 * 40));
    if (bench_.chance(3)) b.u = 0;
    if (bench_.chance(1)) b.u = U_MAX;
    if (bench_.chance(1)) b.u = uint64_t{1} << 52;
  }

  Bench& bench_;
  BlockCfg loop_;
  BlockCfg cur_;
  int phase_blocks_ = 0;
  int64_t rss_ = 0;
  int64_t q1_ = 0;
  int level_ = 1;  // input level, a factor of Q_1
  int v_ = 0;
};

// DIRECTED SEQUENCES

BlockCfg est_cfg(int mode, int phase) {
  BlockCfg cfg;
  cfg.mode = mode;
  cfg.phase = phase;
  cfg.est = true;
  cfg.step_lim = 0;
  cfg.drift_lim = 0;
  cfg.window = 2;
  cfg.hold = 3;
  return cfg;
}

BlockEnd est_block(Bench& bench, const BlockCfg& prev) {
  BlockEnd b;
  b.prev = prev;
  b.give_step = b.give_stat = b.give_det = true;
  random_proposals(bench, b);
  random_fact(bench, b);
  return b;
}

void small_steps(Bench& bench, BlockEnd& b, int bits) {
  for (int c = 1; c < M; ++c) b.step[c] = signed_magnitude(bench, bits - 2, bits);
}

// Every freeze reason alone, in an acquire skew block and in a track block
void directed_freeze(Bench& bench, const TrimPolicy& trim) {
  const int modes[2][2] = {{MODE_ACQUIRE, PHASE_SKEW}, {MODE_TRACK, PHASE_NONE}};
  for (const auto& mp : modes) {
    for (int r = QUIET; r < REASONS; ++r) {
      if (r == HOLD) continue;
      BlockEnd b = est_block(bench, est_cfg(mp[0], mp[1]));
      b.why = bit(r);
      bench.block(b, trim);
    }
    BlockEnd b = est_block(bench, est_cfg(mp[0], mp[1]));
    b.why = bit(DET_EVEN) | bit(OFS_IMPL);
    bench.block(b, trim);
    b = est_block(bench, est_cfg(mp[0], mp[1]));
    bench.block(b, trim);
  }

  // Offset and gain phases, with a reason that leaves the offset loop running
  for (int phase : {PHASE_OFFSET, PHASE_GAIN}) {
    BlockEnd b = est_block(bench, est_cfg(MODE_ACQUIRE, phase));
    b.why = bit(DET_EVEN);
    bench.block(b, trim);
    b = est_block(bench, est_cfg(MODE_ACQUIRE, phase));
    b.why = bit(RSS_LOW) | bit(FRAMES);
    bench.block(b, trim);
    b = est_block(bench, est_cfg(MODE_ACQUIRE, phase));
    b.why = bit(CLIPPED);
    bench.block(b, trim);
  }

  // Idle track block and a hold block commit nothing
  BlockCfg idle = est_cfg(MODE_TRACK, PHASE_NONE);
  idle.est = false;
  BlockEnd b;
  b.prev = idle;
  bench.block(b, trim);
  b.prev.mode = MODE_HOLD;
  bench.block(b, trim);
}

// Step clamp, then a stale solver result
void directed_clamp(Bench& bench, const TrimPolicy& trim) {
  BlockCfg cfg = est_cfg(MODE_ACQUIRE, PHASE_SKEW);
  cfg.step_lim = 1000;
  BlockEnd b = est_block(bench, cfg);
  for (int c = 1; c < M; ++c) b.step[c] = (c % 3 == 0) ? 5000 : (c % 3 == 1) ? -5000 : 999;
  bench.block(b, trim);
  b.step[1] = -1000;
  b.step[M - 1] = 1001;
  bench.block(b, trim);
  b.give_step = false;
  bench.block(b, trim);
}

// Factory load of a moderate set, far from every saturation
void clean_load(Bench& bench, const TrimPolicy& trim) {
  BlockEnd b;
  b.prev.mode = MODE_HOLD;
  b.load = true;
  for (int c = 0; c < M; ++c) {
    b.fact[c].dt = c ? bench.uniform(-1000, 1000) : 0;
    b.fact[c].code = c ? bench.uniform(-5, 5) : 0;
  }
  bench.block(b, trim);
}

void same_steps(BlockEnd& b, int64_t step) {
  for (int c = 1; c < M; ++c) b.step[c] = step;
}

// Track entry, a full unmarked window, a marked window, drift, rollback and
// hold. The marked window moves z_ref away from the snapshot, so the blocks
// after the hold only pass the drift check against the restarted reference.
void directed_drift(Bench& bench, const TrimPolicy& trim, int hold) {
  clean_load(bench, trim);
  BlockEnd entry = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_SKEW));
  small_steps(bench, entry, 10);
  entry.track_entry = true;
  bench.block(entry, trim);

  BlockCfg track = est_cfg(MODE_TRACK, PHASE_NONE);
  track.window = 2;
  track.hold = hold;
  track.drift_lim = 40000;
  track.step_lim = 15000;

  // Unmarked window: the snapshot moves
  for (int k = 0; k < 2; ++k) {
    BlockEnd b = est_block(bench, track);
    same_steps(b, 1000);
    bench.block(b, trim);
  }

  // Marked window: z_ref moves by two clamped steps, the snapshot stays
  for (int k = 0; k < 2; ++k) {
    BlockEnd b = est_block(bench, track);
    same_steps(b, 20000);
    bench.block(b, trim);
  }

  // Drift in the next window
  track.step_lim = 0;
  BlockEnd b = est_block(bench, track);
  same_steps(b, 1000);
  b.step[1] = 300000;
  bench.block(b, trim);

  // Hold: frozen estimation blocks with an idle block between them
  for (int k = 0; k <= hold; ++k) {
    BlockCfg cfg = track;
    cfg.est = (k != 1);
    BlockEnd h = cfg.est ? est_block(bench, cfg) : BlockEnd{};
    h.prev = cfg;
    bench.block(h, trim);
  }

  // Window restarted after the hold
  for (int k = 0; k < 3; ++k) {
    BlockEnd w = est_block(bench, track);
    same_steps(w, -15000);
    bench.block(w, trim);
  }
}

// Rollback with a zero HOLD after a marked window. z_ref must follow the
// snapshot, or the next block is taken as a second drift.
void directed_drift_no_hold(Bench& bench, const TrimPolicy& trim) {
  clean_load(bench, trim);
  BlockEnd entry = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_SKEW));
  same_steps(entry, 0);
  entry.track_entry = true;
  bench.block(entry, trim);

  BlockCfg track = est_cfg(MODE_TRACK, PHASE_NONE);
  track.window = 2;
  track.hold = 0;
  track.drift_lim = 40000;
  track.step_lim = 15000;
  const int64_t steps[] = {1000, 1000, 20000, 20000, 300000, -15000, -15000};
  for (int64_t step : steps) {
    BlockEnd b = est_block(bench, track);
    same_steps(b, step > 100000 ? 0 : step);
    if (step > 100000) {
      b.step[1] = step;
      b.prev.step_lim = 0;
    }
    bench.block(b, trim);
  }
}

// A clamp early in a window marks the whole window, so the snapshot stays at
// the track entry and the rollback after it restores the entry set.
void directed_mark_carry(Bench& bench, const TrimPolicy& trim) {
  clean_load(bench, trim);
  BlockEnd entry = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_SKEW));
  same_steps(entry, 0);
  entry.track_entry = true;
  bench.block(entry, trim);

  BlockCfg track = est_cfg(MODE_TRACK, PHASE_NONE);
  track.window = 3;
  track.hold = 0;
  track.drift_lim = 100000;
  track.step_lim = 15000;
  const int64_t steps[] = {20000, 1000, 1000, 1000, 300000};
  for (int64_t step : steps) {
    BlockEnd b = est_block(bench, track);
    same_steps(b, step > 100000 ? 0 : step);
    if (step > 100000) {
      b.step[1] = step;
      b.prev.step_lim = 0;
    }
    bench.block(b, trim);
  }
}

// Drift exactly at the limit and one LSB past it, both signs
void directed_drift_edge(Bench& bench, const TrimPolicy& trim) {
  for (int sign : {1, -1}) {
    clean_load(bench, trim);
    BlockEnd entry = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_SKEW));
    same_steps(entry, 0);
    entry.track_entry = true;
    bench.block(entry, trim);

    BlockCfg track = est_cfg(MODE_TRACK, PHASE_NONE);
    track.window = 8;
    track.drift_lim = 5000;
    BlockEnd b = est_block(bench, track);
    same_steps(b, 0);
    b.step[M - 1] = sign * 5000;
    bench.block(b, trim);
    b.step[M - 1] = sign;
    bench.block(b, trim);
  }
}

// Factory loads in several states, and a load that meets a track entry
void directed_load(Bench& bench, const TrimPolicy& trim) {
  BlockEnd b = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_GAIN));
  b.load = true;
  bench.block(b, trim);

  BlockCfg track = est_cfg(MODE_TRACK, PHASE_NONE);
  track.drift_lim = 1000;
  track.hold = 5;
  b = est_block(bench, track);
  b.step[1] = 500000;
  bench.block(b, trim);  // drift, hold starts
  b = est_block(bench, track);
  b.load = true;
  bench.block(b, trim);  // load clears the hold
  b = est_block(bench, track);
  small_steps(bench, b, 8);
  bench.block(b, trim);

  b = est_block(bench, est_cfg(MODE_ACQUIRE, PHASE_SKEW));
  b.load = true;
  b.track_entry = true;
  bench.block(b, trim);

  BlockEnd idle;
  idle.prev.mode = MODE_BYPASS;
  idle.load = true;
  random_fact(bench, idle);
  bench.block(idle, trim);
}

// Trim moves, jumps to the end stops and state saturation
void directed_moves(Bench& bench, const TrimPolicy& trim) {
  BlockCfg cfg = est_cfg(MODE_ACQUIRE, PHASE_SKEW);
  for (int k = 0; k < 4; ++k) {
    BlockEnd b = est_block(bench, cfg);
    for (int c = 1; c < M; ++c) b.step[c] = (c % 2 ? 1 : -1) * ((int64_t{1} << 23) - 1);
    Moves mv;
    for (int c = 1; c < M; ++c) {
      const int64_t code = bench.model().current()[c].code;
      const int64_t want = (c % 2 ? 1 : -1) * 30 * (k + 1);
      mv.move[c] = clamp(code + want, -64, 63) - code;
      if (mv.move[c] != want) mv.end_stop |= bit(c);
    }
    bench.block(b, trim, Cut::NONE, &mv);
  }
  BlockEnd b = est_block(bench, cfg);
  small_steps(bench, b, 8);
  bench.block(b, trim);
}


// RUNAWAY STOP

// Factory load of dt and code per channel, with level states at their reset
void load_set(Bench& bench, const TrimPolicy& trim, const std::array<int64_t, M>& dt,
              const std::array<int64_t, M>& code) {
  BlockEnd b;
  b.prev.mode = MODE_HOLD;
  b.load = true;
  for (int c = 0; c < M; ++c) {
    b.fact[c].dt = dt[c];
    b.fact[c].code = code[c];
  }
  bench.block(b, trim);
}

BlockCfg stop_cfg(int run_lim, int hold, int cap, int clean, bool trim_en) {
  BlockCfg cfg = est_cfg(MODE_ACQUIRE, PHASE_SKEW);
  cfg.run_lim = run_lim;
  cfg.stop_hold = hold;
  cfg.stop_cap = cap;
  cfg.stop_clean = clean;
  cfg.trim_en = trim_en;
  return cfg;
}

// Skew block with zero steps except on the last channel
BlockEnd skew_block(Bench& bench, const BlockCfg& cfg, int64_t last_step) {
  BlockEnd b = est_block(bench, cfg);
  b.why = 0;
  same_steps(b, 0);
  b.step[M - 1] = last_step;
  return b;
}

void expect_outcome(Bench& bench, const char* what, bool runaway, bool stopped, unsigned count,
                    unsigned exp) {
  const Report& r = bench.seen();
  tb::Checker& check = bench.checker();
  check.expect(r.runaway == runaway, "%s: runaway %d, expected %d", what, r.runaway, runaway);
  check.expect(r.stopped == stopped, "%s: stopped %d, expected %d", what, r.stopped, stopped);
  check.expect(bench.stop_count() == count, "%s: stop count %u, expected %u", what,
               bench.stop_count(), count);
  check.expect(bench.stop_exp() == exp, "%s: stop exponent %u, expected %u", what,
               bench.stop_exp(), exp);
}

void expect_channel(Bench& bench, const char* what, int c, int64_t state, int64_t code) {
  tb::Checker& check = bench.checker();
  check.expect(bench.state_of(c) == state, "%s: state[%d] %lld, expected %lld", what, c,
               static_cast<long long>(bench.state_of(c)), static_cast<long long>(state));
  check.expect(bench.code_of(c) == code, "%s: code[%d] %lld, expected %lld", what, c,
               static_cast<long long>(bench.code_of(c)), static_cast<long long>(code));
}

// DTSAT SOURCES

void expect_saturation(Bench& bench, const char* what, unsigned sat, unsigned dtsat) {
  const Report& r = bench.seen();
  tb::Checker& check = bench.checker();
  check.expect(r.st_sat == sat, "%s: sat %04x, expected %04x", what, r.st_sat, sat);
  check.expect(r.st_dtsat == dtsat, "%s: dtsat %04x, expected %04x", what, r.st_dtsat, dtsat);
}

// Channel 1 is loaded at the negative limit and channel 2 64 LSBs below the
// positive one. Only a nonzero step or move of channel 2 that leaves its
// state at the limit sets its DTSAT bit.
void directed_dtsat(Bench& bench, const TrimPolicy& trim) {
  const int64_t top = (int64_t{1} << (STATE_W - 1)) - 1;
  const unsigned both = bit(0) | bit(1);
  std::array<int64_t, M> dt{};
  dt[0] = -(int64_t{1} << (DT_W - 1));
  dt[1] = (int64_t{1} << (DT_W - 1)) - 1;
  load_set(bench, trim, dt, std::array<int64_t, M>{});
  expect_saturation(bench, "load onto the limit", bit(0), 0);

  BlockCfg cfg = est_cfg(MODE_ACQUIRE, PHASE_SKEW);
  cfg.trim_en = true;
  const Moves none;
  auto step_block = [&](int64_t step) {
    BlockEnd b = est_block(bench, cfg);
    same_steps(b, 0);
    b.step[1] = step;
    return b;
  };

  bench.block(step_block(63), trim, Cut::NONE, &none);
  expect_saturation(bench, "step onto the limit", both, bit(1));
  bench.block(step_block(0), trim, Cut::NONE, &none);
  expect_saturation(bench, "zero step at the limit", both, 0);
  bench.block(step_block(1000), trim, Cut::NONE, &none);
  expect_saturation(bench, "step clipped at the limit", both, bit(1));
  BlockEnd frozen = step_block(1000);
  frozen.why = bit(QUIET);
  bench.block(frozen, trim, Cut::NONE, &none);
  expect_saturation(bench, "frozen at the limit", both, 0);
  bench.block(step_block(-64), trim, Cut::NONE, &none);
  expect_saturation(bench, "step off the limit", bit(0), 0);
  expect_channel(bench, "step off the limit", 1, top - 64, 0);

  Moves up;
  up.move[1] = 1;
  bench.block(step_block(0), trim, Cut::NONE, &up);
  expect_saturation(bench, "move into the limit", both, bit(1));
  expect_channel(bench, "move into the limit", 1, top, 1);

  bench.block(step_block(-top), trim, Cut::NONE, &none);
  expect_saturation(bench, "step to zero", bit(0), 0);
  bench.block(step_block(-top - 1), trim, Cut::NONE, &none);
  expect_saturation(bench, "step onto the negative limit", both, bit(1));
  expect_channel(bench, "step onto the negative limit", 1, -top - 1, 1);
}

// With TRIM_EN clear the codes stay, and each state takes channel 1's state
// plus its code difference. Codes 5 LSBs apart pass a limit of 4 with zero
// steps.
void directed_runaway_trim_off(Bench& bench, const TrimPolicy& trim) {
  std::array<int64_t, M> dt{};
  std::array<int64_t, M> code{};
  code[0] = 3;
  for (int c = 1; c < M; ++c) code[c] = (c % 2) ? -2 : 5;
  load_set(bench, trim, dt, code);

  const BlockCfg cfg = stop_cfg(4, 2, 4, 255, false);
  bench.block(skew_block(bench, cfg, 0), trim);
  expect_outcome(bench, "trim off event", true, false, 2, 1);
  bench.checker().expect(bench.seen().rollback, "trim off event: rollback not reported");
  expect_channel(bench, "trim off event", 0, 0, 3);
  for (int c = 1; c < M; ++c) {
    expect_channel(bench, "trim off event", c, TRIM_STATE_LSB * (code[c] - 3), code[c]);
  }

  // Two stopped blocks, then the loop adapts from the relative zero
  bench.block(skew_block(bench, cfg, 100000), trim);
  expect_outcome(bench, "trim off stop 1", false, true, 1, 1);
  bench.block(skew_block(bench, cfg, 100000), trim);
  expect_outcome(bench, "trim off stop 2", false, true, 0, 1);
  bench.block(skew_block(bench, cfg, 1000), trim);
  expect_outcome(bench, "trim off adapt", false, false, 0, 1);
  bench.checker().expect((bench.seen().adapted & LOOP_SKEW) != 0,
                         "trim off adapt: skew loop did not adapt after the stop");
}

// A proposed state at its saturation is an event even below RUN_LIM, as when
// a loaded code difference takes part of the state's range.
void directed_runaway_saturation(Bench& bench, const TrimPolicy& trim) {
  std::array<int64_t, M> dt{};
  std::array<int64_t, M> code{};
  code[M - 1] = 40;
  load_set(bench, trim, dt, code);

  const BlockCfg cfg = stop_cfg(96, 1, 4, 255, false);
  const int64_t top = (int64_t{1} << (STATE_W - 1)) - 1;
  bench.block(skew_block(bench, cfg, top), trim);
  expect_outcome(bench, "saturated state", true, false, 1, 1);
  expect_channel(bench, "saturated state", M - 1, TRIM_STATE_LSB * 40, 40);
}

// Channel 1 loaded at code -30: with TRIM_EN set every channel takes its
// code and state.
void directed_runaway_reference(Bench& bench, const TrimPolicy& trim) {
  std::array<int64_t, M> dt{};
  std::array<int64_t, M> code{};
  dt[0] = 1000;
  code[0] = -30;
  for (int c = 1; c < M; ++c) {
    dt[c] = -500 + 7 * c;
    code[c] = 10 - c;
  }
  load_set(bench, trim, dt, code);
  bench.block(skew_block(bench, stop_cfg(8, 3, 4, 255, true), 0), trim);
  expect_outcome(bench, "reference event", true, false, 3, 1);
  for (int c = 0; c < M; ++c) expect_channel(bench, "reference event", c, 64000, -30);
}

// A code that walks one LSB a block while the state stays at one trim LSB
// passes a limit of 5 at the sixth block.
void directed_code_walk(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = stop_cfg(5, 2, 4, 255, true);
  for (int k = 1; k <= 6; ++k) {
    Moves mv;
    mv.move[M - 1] = 1;
    bench.block(skew_block(bench, cfg, -TRIM_STATE_LSB), trim, Cut::NONE, &mv);
    if (k < 6) {
      expect_outcome(bench, "code walk", false, false, 0, 0);
      expect_channel(bench, "code walk", M - 1, 0, k);
    } else {
      expect_outcome(bench, "code walk event", true, false, 2, 1);
      expect_channel(bench, "code walk event", M - 1, 0, 0);
    }
  }
}

// A whole correction exactly at the limit passes, one LSB past it is an
// event, in both signs.
void directed_limit_edge(Bench& bench, const TrimPolicy& trim) {
  for (int sign : {1, -1}) {
    load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
    const BlockCfg cfg = stop_cfg(3, 1, 4, 255, sign > 0);
    bench.block(skew_block(bench, cfg, sign * 3 * TRIM_STATE_LSB), trim);
    expect_outcome(bench, "at the limit", false, false, 0, 0);
    bench.block(skew_block(bench, cfg, sign), trim);
    expect_outcome(bench, "past the limit", true, false, 1, 1);
  }
}

// Stops of STOP_HOLD, 2, 4 and 4 times STOP_HOLD with STOP_CAP 2, each
// event following the end of the stop before it
void directed_stop_length(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = stop_cfg(1, 2, 2, 255, true);
  const unsigned lengths[] = {2, 4, 8, 8};
  const unsigned exps[] = {1, 2, 2, 2};
  for (int n = 0; n < 4; ++n) {
    bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), trim);
    expect_outcome(bench, "stop length event", true, false, lengths[n], exps[n]);
    for (unsigned k = 1; k <= lengths[n]; ++k) {
      bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), trim);
      expect_outcome(bench, "stop length", false, true, lengths[n] - k, exps[n]);
    }
  }

  // An idle block in a stop neither counts nor adapts
  bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), trim);
  expect_outcome(bench, "stop before idle", true, false, 8, 2);
  BlockCfg idle = cfg;
  idle.mode = MODE_TRACK;
  idle.phase = PHASE_NONE;
  idle.est = false;
  BlockEnd b;
  b.prev = idle;
  bench.block(b, trim);
  expect_outcome(bench, "idle in stop", false, false, 8, 2);

  // A zero STOP_HOLD gives no stop, and a running stop ends as it began.
  BlockCfg none = cfg;
  none.stop_hold = 0;
  for (unsigned k = 1; k <= 8; ++k) {
    bench.block(skew_block(bench, none, 0), trim);
    expect_outcome(bench, "stop with zero hold", false, true, 8 - k, 2);
  }
  bench.block(skew_block(bench, none, 2 * TRIM_STATE_LSB), trim);
  expect_outcome(bench, "zero hold event", true, false, 0, 2);
  bench.block(skew_block(bench, none, 0), trim);
  expect_outcome(bench, "zero hold adapts", false, false, 0, 2);
}

// STOP_CLEAN adapting commits after a stop clear the exponent, one fewer
// does not.
void directed_clean(Bench& bench, const TrimPolicy& trim) {
  const TrimPolicy still{100, 0, 0, 0};
  const TrimPolicy step{0, 100, 0, 0};
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = stop_cfg(1, 1, 4, 3, true);
  bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), still);
  expect_outcome(bench, "clean event 1", true, false, 1, 1);
  bench.block(skew_block(bench, cfg, 0), still);
  expect_outcome(bench, "clean stop 1", false, true, 0, 1);
  for (int k = 0; k < 2; ++k) {
    bench.block(skew_block(bench, cfg, 1000), still);
    expect_outcome(bench, "two clean commits", false, false, 0, 1);
  }
  bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), still);
  expect_outcome(bench, "clean event 2", true, false, 2, 2);
  for (int k = 0; k < 2; ++k) bench.block(skew_block(bench, cfg, 0), still);
  for (int k = 0; k < 2; ++k) {
    bench.block(skew_block(bench, cfg, -1000), still);
    expect_outcome(bench, "clean commits", false, false, 0, 2);
  }
  bench.block(skew_block(bench, cfg, -1000), still);
  expect_outcome(bench, "third clean commit", false, false, 0, 0);
  bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), still);
  expect_outcome(bench, "clean event 3", true, false, 1, 1);
  bench.block(skew_block(bench, cfg, 0), still);

  // A code move, or a channel past half the limit, is not a clean commit
  for (int k = 0; k < 3; ++k) {
    bench.block(skew_block(bench, cfg, 0), step);
    expect_outcome(bench, "commits with a move", false, false, 0, 1);
  }
  for (int k = 0; k < 3; ++k) {
    bench.block(skew_block(bench, cfg, k == 0 ? 40000 : 0), still);
    expect_outcome(bench, "commits past half the limit", false, false, 0, 1);
  }
}

// An event at the commit of an acquire entry writes its set and reports,
// and the entry clears the stop it would start.
void directed_acq_entry(Bench& bench, const TrimPolicy& trim) {
  for (bool trim_en : {false, true}) {
    load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
    const BlockCfg cfg = stop_cfg(1, 2, 4, 255, trim_en);
    bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), trim);
    bench.block(skew_block(bench, cfg, 0), trim);
    bench.block(skew_block(bench, cfg, 0), trim);
    expect_outcome(bench, "before entry", false, true, 0, 1);

    BlockEnd entry = skew_block(bench, cfg, 2 * TRIM_STATE_LSB);
    entry.acq_entry = true;
    bench.block(entry, trim);
    expect_outcome(bench, "entry event", true, false, 0, 0);
    bench.checker().expect(bench.seen().rollback, "entry event: rollback not reported");
    expect_channel(bench, "entry event", M - 1, 0, 0);
    bench.block(skew_block(bench, cfg, 1000), trim);
    expect_outcome(bench, "after entry", false, false, 0, 0);
    bench.checker().expect((bench.seen().adapted & LOOP_SKEW) != 0,
                           "after entry: skew loop did not adapt");
  }
}

// A load in a stop clears it, and an event a load meets does not occur. A
// track entry keeps the stop.
void directed_stop_load(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = stop_cfg(1, 3, 4, 255, true);
  bench.block(skew_block(bench, cfg, 2 * TRIM_STATE_LSB), trim);
  expect_outcome(bench, "load stop event", true, false, 3, 1);
  BlockEnd track = skew_block(bench, cfg, 0);
  track.track_entry = true;
  bench.block(track, trim);
  expect_outcome(bench, "track entry in stop", false, true, 2, 1);

  BlockCfg in_track = cfg;
  in_track.mode = MODE_TRACK;
  in_track.phase = PHASE_NONE;
  BlockEnd b = skew_block(bench, in_track, 2 * TRIM_STATE_LSB);
  b.load = true;
  bench.block(b, trim);
  expect_outcome(bench, "load in stop", false, true, 0, 0);

  b = skew_block(bench, in_track, 0);
  for (int c = 0; c < M; ++c) b.fact[c] = Fact{};
  b.fact[M - 1].dt = 10000;
  b.load = true;
  b.step[M - 1] = 2 * TRIM_STATE_LSB;
  bench.block(b, trim);
  expect_outcome(bench, "load with an event", false, false, 0, 0);
  expect_channel(bench, "load with an event", M - 1, 640000, 0);
}

// RELEASE ON AN INPUT CHANGE

// Q_1 at λ = 64·40 + LOG[0]
const uint64_t Q_REF = log_value(40, 0);
constexpr int Q_LEVEL = 40;
constexpr int RSS_TOP_E = 46;  // |R'ss| below 2^47

struct SigInput {
  int64_t rss = 0;
  uint64_t q1 = 0;
};

uint64_t random_fill(Bench& bench) {
  return static_cast<uint64_t>(bench.uniform64(0, INT64_MAX)) << 1;
}

// R'ss and Q_1 whose σ is the given value, with Q_1's leading one at the
// given level, and a random sign, mantissa pair and fill below the mantissas
SigInput sig_input(Bench& bench, int sigma, int level = Q_LEVEL) {
  const int start = bench.uniform(0, LOG_ENTRIES - 1);
  for (int n = 0; n < LOG_ENTRIES; ++n) {
    const int fq = (start + n) % LOG_ENTRIES;
    const int target = sigma + 64 * level + log_entry(fq);
    const int er = (target - 1) / 64;
    if (target < 1 || er > RSS_TOP_E) continue;
    for (int fr = 0; fr < LOG_ENTRIES; ++fr) {
      if (64 * er + log_entry(fr) != target) continue;
      SigInput in;
      in.q1 = log_value(level, fq, random_fill(bench));
      in.rss = static_cast<int64_t>(log_value(er, fr, random_fill(bench)));
      if (bench.chance(50)) in.rss = -in.rss;
      return in;
    }
  }
  bench.checker().expect(false, "no R'ss and Q_1 give sigma %d", sigma);
  return SigInput{};
}

BlockCfg release_cfg(int hold, int sig) {
  BlockCfg cfg = stop_cfg(1, hold, 4, 255, true);
  cfg.stop_sig = sig;
  return cfg;
}

// One block end with the given signature inputs and reasons, then the stop
// state that the specification gives for it
void sig_step(Bench& bench, const TrimPolicy& trim, const BlockCfg& cfg, const char* what,
              int64_t rss, uint64_t q1, unsigned why, bool stopped, unsigned count, unsigned exp,
              bool wait) {
  BlockEnd b = skew_block(bench, cfg, 0);
  b.rss = rss;
  b.q1 = q1;
  b.why = why;
  bench.block(b, trim);
  expect_outcome(bench, what, false, stopped, count, exp);
  bench.checker().expect(bench.stop_wait() == wait, "%s: stop wait %d, expected %d", what,
                         bench.stop_wait(), wait);
  if (stopped) {
    bench.checker().expect((bench.seen().adapted & LOOP_SKEW) == 0,
                           "%s: skew loop adapted in a stop", what);
  }
}

void sig_at(Bench& bench, const TrimPolicy& trim, const BlockCfg& cfg, const char* what, int sigma,
            unsigned why, bool stopped, unsigned count, unsigned exp, bool wait) {
  const SigInput in = sig_input(bench, sigma);
  sig_step(bench, trim, cfg, what, in.rss, in.q1, why, stopped, count, exp, wait);
}

void release_event(Bench& bench, const TrimPolicy& trim, const BlockCfg& cfg, const char* what,
                   unsigned count, unsigned exp, bool wait) {
  BlockEnd b = skew_block(bench, cfg, 2 * TRIM_STATE_LSB);
  const SigInput in = sig_input(bench, 0);
  b.rss = in.rss;
  b.q1 = in.q1;
  bench.block(b, trim);
  expect_outcome(bench, what, true, false, count, exp);
  bench.checker().expect(bench.stop_wait() == wait, "%s: stop wait %d, expected %d", what,
                         bench.stop_wait(), wait);
}

void expect_adapts(Bench& bench, const TrimPolicy& trim, const BlockCfg& cfg, const char* what,
                   unsigned exp) {
  sig_at(bench, trim, cfg, what, 0, 0, false, 0, exp, false);
  bench.checker().expect((bench.seen().adapted & LOOP_SKEW) != 0,
                         "%s: skew loop did not adapt after the stop", what);
}

int rounded_log(double value) {
  return static_cast<int>(std::floor(64.0 * std::log2(value) + 0.5));
}

// LOG against its definition, and σ for every mantissa of R'ss and of Q_1
// and at the ends of both ranges
void directed_log_table(Bench& bench, const TrimPolicy& trim) {
  tb::Checker& check = bench.checker();
  std::array<int, LOG_ENTRIES> table{};
  for (int f = 0; f < LOG_ENTRIES; ++f) {
    table[f] = rounded_log(1.0 + (f + 0.5) / 64.0);
    check.expect(bench.log_table(f) == table[f], "LOG[%d] %d, expected %d", f, bench.log_table(f),
                 table[f]);
  }
  check.expect(table[0] == 1 && table[LOG_ENTRIES - 1] == 64, "LOG[0] %d and LOG[63] %d",
               table[0], table[LOG_ENTRIES - 1]);

  // Q_1 reaches σ through the quality pipeline, so every block gives statistics.
  BlockEnd b;
  b.prev.mode = MODE_HOLD;
  b.give_stat = true;
  for (int f = 0; f < LOG_ENTRIES; ++f) {
    b.rss = static_cast<int64_t>(log_value(38, f, random_fill(bench)));
    if (bench.chance(50)) b.rss = -b.rss;
    b.q1 = log_value(40, 0, random_fill(bench));
    bench.block(b, trim);
    check.expect(bench.sigma() == 64 * 38 + table[f] - 64 * 40 - table[0],
                 "sigma %d for R'ss mantissa %d", bench.sigma(), f);
    b.rss = static_cast<int64_t>(log_value(41, 0, random_fill(bench)));
    b.q1 = log_value(40, f, random_fill(bench));
    bench.block(b, trim);
    check.expect(bench.sigma() == 64 * 41 + table[0] - 64 * 40 - table[f],
                 "sigma %d for Q_1 mantissa %d", bench.sigma(), f);
  }

  struct Edge {
    int64_t rss;
    uint64_t q1;
    int sigma;
  } edges[] = {
      {-(int64_t{1} << 47), (uint64_t{1} << 48) - 1, 64 * 47 + table[0] - 64 * 47 - table[63]},
      {(int64_t{1} << 47) - 1, 1, 64 * 46 + table[63] - table[0]},
      {1, (uint64_t{1} << 48) - 1, table[0] - 64 * 47 - table[63]},
      {-1, 1, 0},
      {-3, 2, 64 + table[32] - 64 - table[0]},
  };
  for (const Edge& edge : edges) {
    b.rss = edge.rss;
    b.q1 = edge.q1;
    bench.block(b, trim);
    check.expect(bench.sigma() == edge.sigma, "sigma %d for R'ss %lld and Q_1 %llu, expected %d",
                 bench.sigma(), static_cast<long long>(edge.rss),
                 static_cast<unsigned long long>(edge.q1), edge.sigma);
  }
}

// The same ratio |R'ss|/Q_1 at levels over 25 octaves reads 64·log2 of the
// ratio to within 3 units
void directed_level(Bench& bench, const TrimPolicy& trim) {
  tb::Checker& check = bench.checker();
  const double ratios[] = {1.7, 0.999, 0.3, 0.0123, 0.00271};
  const uint64_t scales[] = {1, 3, 5, 7, 11, 13, 100, 997};
  BlockEnd b;
  b.prev.mode = MODE_HOLD;
  b.give_stat = true;
  for (double ratio : ratios) {
    int low = 1 << 20;
    int high = -(1 << 20);
    for (int octave = 16; octave <= 36; octave += 5) {
      for (uint64_t scale : scales) {
        b.q1 = (uint64_t{1} << octave) * scale + static_cast<uint64_t>(bench.uniform(0, 255));
        b.rss = std::llround(ratio * static_cast<double>(b.q1));
        if (bench.chance(50)) b.rss = -b.rss;
        bench.block(b, trim);
        const double exact = 64.0 * std::log2(static_cast<double>(magnitude(b.rss)) / b.q1);
        check.expect(std::fabs(bench.sigma() - exact) <= 3.0,
                     "sigma %d for the ratio %g at Q_1 %llu, exactly %.2f", bench.sigma(), ratio,
                     static_cast<unsigned long long>(b.q1), exact);
        low = std::min(low, bench.sigma());
        high = std::max(high, bench.sigma());
      }
    }
    check.expect(high - low <= 3, "sigma of the ratio %g spreads from %d to %d over the levels",
                 ratio, low, high);
  }
}

// Reference, steps up to STOP_SIG followed, a change only past it, and only
// signature commits count
void directed_release_change(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = release_cfg(2, 8);
  release_event(bench, trim, cfg, "change event", 2, 1, true);
  sig_at(bench, trim, cfg, "reference", 0, 0, true, 1, 1, true);
  sig_at(bench, trim, cfg, "step of 8", 8, 0, true, 0, 1, true);
  const SigInput other = sig_input(bench, 8, 30);
  sig_step(bench, trim, cfg, "another level", other.rss, other.q1, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "step of -8", 0, bit(OFS_IMPL), true, 0, 1, true);
  sig_at(bench, trim, cfg, "change while clipped", 60, bit(CLIPPED), true, 0, 1, true);
  sig_at(bench, trim, cfg, "change while quiet", 60, bit(QUIET), true, 0, 1, true);
  sig_at(bench, trim, cfg, "change with det_even", 60, bit(DET_EVEN), true, 0, 1, true);
  sig_step(bench, trim, cfg, "R'ss zero", 0, Q_REF, 0, true, 0, 1, true);
  sig_step(bench, trim, cfg, "Q_1 zero", -static_cast<int64_t>(Q_REF), 0, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "change of 9", 9, bit(OFS_IMPL), true, 0, 1, true);
  sig_at(bench, trim, cfg, "change of -9", -9, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "third change", 60, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "fourth change", 9, 0, true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after the release", 1);

  // A new event clears the reference and the change count.
  release_event(bench, trim, cfg, "second event", 4, 2, true);
  sig_at(bench, trim, cfg, "second reference", 9, 0, true, 3, 2, true);
  for (unsigned count : {2u, 1u, 0u}) {
    sig_at(bench, trim, cfg, "second, same input", 9, 0, true, count, 2, true);
  }
  sig_at(bench, trim, cfg, "second, first change", 40, 0, true, 0, 2, true);
}

// A first stopped commit that is not a signature commit leaves no reference,
// and the stop ends at its counter whatever the input does.
void directed_release_no_reference(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = release_cfg(4, 16);
  release_event(bench, trim, cfg, "blind event", 4, 1, true);
  sig_at(bench, trim, cfg, "clipped first commit", 0, bit(CLIPPED), true, 3, 1, true);
  sig_at(bench, trim, cfg, "blind change", 200, 0, true, 2, 1, true);
  sig_at(bench, trim, cfg, "blind change back", -200, 0, true, 1, 1, true);
  sig_at(bench, trim, cfg, "blind at zero", 0, 0, true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after the blind stop", 1);

  release_event(bench, trim, cfg, "zero event", 8, 2, true);
  sig_step(bench, trim, cfg, "R'ss zero first", 0, Q_REF, 0, true, 7, 2, true);
  for (unsigned count = 6; count > 0; --count) {
    sig_at(bench, trim, cfg, "same input", 0, 0, true, count, 2, true);
  }
  sig_at(bench, trim, cfg, "R'ss zero at zero", 0, 0, true, 0, 2, false);
  expect_adapts(bench, trim, cfg, "after the R'ss zero stop", 2);

  // STOP_SIG zero never waits.
  const BlockCfg no_wait = release_cfg(1, 0);
  release_event(bench, trim, no_wait, "no-wait event", 4, 3, false);
  for (unsigned count : {3u, 2u, 1u}) {
    sig_at(bench, trim, no_wait, "no-wait", 0, 0, true, count, 3, false);
  }
  sig_at(bench, trim, no_wait, "no-wait end", 0, 0, true, 0, 3, false);
  expect_adapts(bench, trim, no_wait, "after the no-wait stop", 3);
}

// Steps of exactly STOP_SIG are followed for as long as they come, and one
// step back within STOP_SIG clears a run of changes.
void directed_release_follow(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const int sig = 16;
  const BlockCfg cfg = release_cfg(2, sig);
  release_event(bench, trim, cfg, "follow event", 2, 1, true);
  int sigma = -100;
  sig_at(bench, trim, cfg, "follow reference", sigma, 0, true, 1, 1, true);
  for (int n = 0; n < 24; ++n) {
    sigma += (n % 6 == 5) ? -sig : sig;
    sig_at(bench, trim, cfg, "step of STOP_SIG", sigma, 0, true, 0, 1, true);
  }
  sig_at(bench, trim, cfg, "step of 17", sigma + sig + 1, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "step back within", sigma - sig, 0, true, 0, 1, true);
  sigma -= sig;
  for (int n = 0; n < 3; ++n) {
    sig_at(bench, trim, cfg, "change from the followed reference", sigma - sig - 1, 0, true, 0, 1,
           true);
  }
  sig_at(bench, trim, cfg, "fourth change", sigma - sig - 1, 0, true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after the follow", 1);
}

// Four changes in a row end the stop, non-signature commits between them do
// not break the run, and three changes then one input within STOP_SIG do not
// end it.
void directed_release_four(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = release_cfg(1, 8);
  release_event(bench, trim, cfg, "four event", 1, 1, true);
  sig_at(bench, trim, cfg, "four reference", -50, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "first change", -20, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "second change", 100, bit(OFS_IMPL), true, 0, 1, true);
  sig_at(bench, trim, cfg, "third change", -35, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "quiet after three", 300, bit(QUIET), true, 0, 1, true);
  sig_at(bench, trim, cfg, "one within", -53, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "change after the within", -20, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "change of 83", 30, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "change of -17", -70, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "frames after three", -53, bit(FRAMES), true, 0, 1, true);
  sig_at(bench, trim, cfg, "fourth change", -100, 0, true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after four changes", 1);
}

// Changes during the back-off end the stop at the commit that takes the
// counter to zero, whatever that commit is, unless the input came back.
void directed_release_back_off(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  BlockCfg cfg = release_cfg(8, 16);
  release_event(bench, trim, cfg, "back-off event", 8, 1, true);
  sig_at(bench, trim, cfg, "back-off reference", 0, 0, true, 7, 1, true);
  for (unsigned count = 6; count > 0; --count) {
    sig_at(bench, trim, cfg, "change in the back-off", 200, 0, true, count, 1, true);
  }
  sig_at(bench, trim, cfg, "quiet at zero", 0, bit(QUIET), true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after the back-off", 1);

  cfg = release_cfg(2, 16);
  release_event(bench, trim, cfg, "return event", 4, 2, true);
  sig_at(bench, trim, cfg, "return reference", 0, 0, true, 3, 2, true);
  sig_at(bench, trim, cfg, "change", 200, 0, true, 2, 2, true);
  sig_at(bench, trim, cfg, "change again", 200, 0, true, 1, 2, true);
  sig_at(bench, trim, cfg, "input back at zero", 5, 0, true, 0, 2, true);
  sig_at(bench, trim, cfg, "still back", 0, 0, true, 0, 2, true);
  for (int n = 0; n < 3; ++n) sig_at(bench, trim, cfg, "change at last", -200, 0, true, 0, 2, true);
  sig_at(bench, trim, cfg, "fourth at last", -200, 0, true, 0, 2, false);
  expect_adapts(bench, trim, cfg, "after the return", 2);
}

// STOP_SIG or RUN_LIM zero in the block of a stopped commit ends the wait at
// a zero counter, with or without a signature.
void directed_release_off(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = release_cfg(3, 16);
  BlockCfg no_sig = cfg;
  no_sig.stop_sig = 0;
  BlockCfg no_lim = cfg;
  no_lim.run_lim = 0;
  release_event(bench, trim, cfg, "off event", 3, 1, true);
  sig_at(bench, trim, cfg, "off reference", 0, 0, true, 2, 1, true);
  sig_at(bench, trim, no_sig, "STOP_SIG zero while counting", 0, 0, true, 1, 1, true);
  sig_at(bench, trim, cfg, "off counter at zero", 0, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "off waiting", 5, 0, true, 0, 1, true);
  sig_at(bench, trim, no_sig, "STOP_SIG written zero", 5, 0, true, 0, 1, false);
  expect_adapts(bench, trim, cfg, "after STOP_SIG zero", 1);

  release_event(bench, trim, cfg, "limit event", 6, 2, true);
  sig_at(bench, trim, cfg, "limit reference", 0, 0, true, 5, 2, true);
  sig_at(bench, trim, no_lim, "RUN_LIM zero while counting", 0, 0, true, 4, 2, true);
  for (unsigned count : {3u, 2u, 1u, 0u}) {
    sig_at(bench, trim, cfg, "limit same input", 0, 0, true, count, 2, true);
  }
  sig_at(bench, trim, no_lim, "RUN_LIM written zero", 0, bit(CLIPPED), true, 0, 2, false);
  expect_adapts(bench, trim, cfg, "after RUN_LIM zero", 2);
}

// In track with DUTY above zero an idle block follows the event, and the
// first stopped commit comes after it. One clean commit after the release
// clears the exponent.
void directed_release_track(Bench& bench) {
  const TrimPolicy still{100, 0, 0, 0};
  load_set(bench, still, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  BlockCfg cfg = release_cfg(2, 8);
  cfg.mode = MODE_TRACK;
  cfg.phase = PHASE_NONE;
  cfg.stop_clean = 1;
  for (int round = 0; round < 2; ++round) {
    release_event(bench, still, cfg, "track event", 2, 1, true);
    BlockCfg idle = cfg;
    idle.est = false;
    BlockEnd b;
    b.prev = idle;
    const SigInput in = sig_input(bench, 100);
    b.rss = in.rss;
    b.q1 = in.q1;
    bench.block(b, still);
    expect_outcome(bench, "idle after the event", false, false, 2, 1);
    sig_at(bench, still, cfg, "track reference", 0, 0, true, 1, 1, true);
    for (int n = 0; n < 3; ++n) sig_at(bench, still, cfg, "track change", 100, 0, true, 0, 1, true);
    sig_at(bench, still, cfg, "fourth track change", 100, 0, true, 0, 1, false);
    expect_adapts(bench, still, cfg, "track after the release", 0);
  }
}

// A load or an acquire entry clears the wait and the reference, and an
// event at an acquire entry leaves no wait.
void directed_release_clear(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = release_cfg(1, 8);
  release_event(bench, trim, cfg, "clear event", 1, 1, true);
  sig_at(bench, trim, cfg, "reference at zero", 0, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "quiet at zero", 50, bit(QUIET), true, 0, 1, true);
  sig_at(bench, trim, cfg, "first change", 50, 0, true, 0, 1, true);
  sig_at(bench, trim, cfg, "second change", 50, 0, true, 0, 1, true);

  BlockEnd b = skew_block(bench, cfg, 0);
  SigInput in = sig_input(bench, 50);
  b.rss = in.rss;
  b.q1 = in.q1;
  b.load = true;
  for (int c = 0; c < M; ++c) b.fact[c] = Fact{};
  bench.block(b, trim);
  expect_outcome(bench, "load in a wait", false, true, 0, 0);
  bench.checker().expect(!bench.stop_wait(), "load in a wait: stop still waits");
  expect_adapts(bench, trim, cfg, "after the load", 0);

  release_event(bench, trim, cfg, "entry event", 1, 1, true);
  sig_at(bench, trim, cfg, "entry reference", 0, 0, true, 0, 1, true);
  b = skew_block(bench, cfg, 0);
  in = sig_input(bench, 0);
  b.rss = in.rss;
  b.q1 = in.q1;
  b.acq_entry = true;
  bench.block(b, trim);
  expect_outcome(bench, "entry in a wait", false, true, 0, 0);
  bench.checker().expect(!bench.stop_wait(), "entry in a wait: stop still waits");

  // An event at the entry commit leaves no wait either.
  b = skew_block(bench, cfg, 2 * TRIM_STATE_LSB);
  in = sig_input(bench, 0);
  b.rss = in.rss;
  b.q1 = in.q1;
  b.acq_entry = true;
  bench.block(b, trim);
  expect_outcome(bench, "event at an entry", true, false, 0, 0);
  bench.checker().expect(!bench.stop_wait(), "event at an entry: stop waits");
  expect_adapts(bench, trim, cfg, "after the entry", 0);
}

// QUALITY CHECK

BlockCfg quality_cfg(int mode, int run_lim, int hold, int lim) {
  BlockCfg cfg = stop_cfg(run_lim, hold, 4, 255, false);
  cfg.mode = mode;
  cfg.phase = mode == MODE_ACQUIRE ? PHASE_SKEW : PHASE_NONE;
  cfg.qual_lim = lim;
  return cfg;
}

struct QualInput {
  uint64_t u = 0;
  uint64_t q1 = 0;
  int level = 0;  // λ(Q_1)
};

// U and Q_1 whose V is the given value and whose λ(Q_1) lies in [low, high],
// the lowest such level first, with a random fill below the mantissas
QualInput quality_input(Bench& bench, int v, int low, int high) {
  for (int level = std::max(low, 1); level <= high; ++level) {
    const int eq = (level - 1) / 64;
    const int target = v + level;
    const int eu = (target - 1) / 64;
    if (target < 1 || eu > U_W - 2 || eq > RSS_W - 2) continue;
    for (int fq = 0; fq < LOG_ENTRIES; ++fq) {
      if (64 * eq + log_entry(fq) != level) continue;
      for (int fu = 0; fu < LOG_ENTRIES; ++fu) {
        if (64 * eu + log_entry(fu) != target) continue;
        QualInput in;
        in.q1 = log_value(eq, fq, random_fill(bench));
        in.u = log_value(eu, fu, random_fill(bench));
        in.level = level;
        return in;
      }
    }
  }
  bench.checker().expect(false, "no U and Q_1 give V %d at a level in [%d, %d]", v, low, high);
  return QualInput{};
}

// Skew block whose U and Q_1 give V, with a random R'ss
BlockEnd quality_block(Bench& bench, const BlockCfg& cfg, const QualInput& in,
                       int64_t last_step = 0) {
  BlockEnd b = skew_block(bench, cfg, last_step);
  b.q1 = in.q1;
  b.u = in.u;
  b.rss = static_cast<int64_t>(log_value(38, bench.uniform(0, LOG_ENTRIES - 1)));
  if (bench.chance(50)) b.rss = -b.rss;
  return b;
}

// Q_1 at λ 64·40 + LOG[f] for some f
BlockEnd quality_block(Bench& bench, const BlockCfg& cfg, int v, int64_t last_step = 0) {
  const int start = 64 * Q_LEVEL + log_entry(bench.uniform(0, LOG_ENTRIES / 2));
  return quality_block(bench, cfg, quality_input(bench, v, start, 64 * Q_LEVEL + 64), last_step);
}

struct QualState {
  bool stop_qual = false;  // STOP_STAT.QUAL
  bool valid = false;  // reference set
  int qref = 0;
  bool over = false;  // over flag
};

void expect_quality(Bench& bench, const char* what, const QualState& q) {
  tb::Checker& check = bench.checker();
  check.expect(bench.stop_qual() == q.stop_qual, "%s: STOP_STAT.QUAL %d, expected %d", what,
               bench.stop_qual(), q.stop_qual);
  check.expect(bench.qref_valid() == q.valid, "%s: reference valid %d, expected %d", what,
               bench.qref_valid(), q.valid);
  check.expect(bench.over_flag() == q.over, "%s: over flag %d, expected %d", what,
               bench.over_flag(), q.over);
  if (q.valid) {
    check.expect(bench.qref() == q.qref, "%s: reference %d, expected %d", what, bench.qref(),
                 q.qref);
  }
}

void quality_step(Bench& bench, const TrimPolicy& trim, const BlockEnd& b, const char* what,
                  bool runaway, bool stopped, unsigned count, unsigned exp, const QualState& q) {
  bench.block(b, trim);
  expect_outcome(bench, what, runaway, stopped, count, exp);
  expect_quality(bench, what, q);
}

constexpr QualState CLEARED_BY_LIMIT{false, false, 0, false};
constexpr QualState CLEARED_BY_QUALITY{true, false, 0, false};

// Reference taken and lowered to QUAL_LIM above the best figure, the over
// flag across checked commits, an event at the second commit over the limit
// and at one past twice the limit, a reference that follows the stopped
// loop, and the limit test with and without the quality check
void directed_quality_track(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = quality_cfg(MODE_TRACK, 0, 1, 16);
  quality_step(bench, trim, quality_block(bench, cfg, 100), "first quality block", false, false, 0,
               0, {false, true, 100, false});
  quality_step(bench, trim, quality_block(bench, cfg, 116), "at the limit", false, false, 0, 0,
               {false, true, 100, false});
  quality_step(bench, trim, quality_block(bench, cfg, 60), "better", false, false, 0, 0,
               {false, true, 76, false});
  quality_step(bench, trim, quality_block(bench, cfg, 93), "once over", false, false, 0, 0,
               {false, true, 76, true});
  quality_step(bench, trim, quality_block(bench, cfg, 92), "back at the limit", false, false, 0, 0,
               {false, true, 76, false});
  quality_step(bench, trim, quality_block(bench, cfg, 100), "over again", false, false, 0, 0,
               {false, true, 76, true});
  quality_step(bench, trim, quality_block(bench, cfg, 101), "second over", true, false, 1, 1,
               CLEARED_BY_QUALITY);
  quality_step(bench, trim, quality_block(bench, cfg, 150), "stopped, clear reference", false,
               true, 0, 1, {true, true, 150, false});
  quality_step(bench, trim, quality_block(bench, cfg, 183), "past twice the limit", true, false, 2,
               2, CLEARED_BY_QUALITY);
  quality_step(bench, trim, quality_block(bench, cfg, 150), "second stop", false, true, 1, 2,
               {true, true, 150, false});
  quality_step(bench, trim, quality_block(bench, cfg, 140), "stopped, followed", false, true, 0, 2,
               {true, true, 140, false});
  quality_step(bench, trim, quality_block(bench, cfg, 172), "at twice the limit", false, false, 0,
               2, {true, true, 140, true});
  quality_step(bench, trim, quality_block(bench, cfg, 130), "under after over", false, false, 0, 2,
               {true, true, 140, false});

  // A block that is no quality block keeps the over flag.
  quality_step(bench, trim, quality_block(bench, cfg, 157), "over before frames", false, false, 0,
               2, {true, true, 140, true});
  BlockEnd b = quality_block(bench, cfg, 300);
  b.why = bit(FRAMES);
  quality_step(bench, trim, b, "frames", false, false, 0, 2, {true, true, 140, true});
  quality_step(bench, trim, quality_block(bench, cfg, 157), "over after frames", true, false, 4, 3,
               CLEARED_BY_QUALITY);
  quality_step(bench, trim, quality_block(bench, cfg, 0), "third stop", false, true, 3, 3,
               {true, true, 0, false});
  for (unsigned count : {2u, 1u, 0u}) {
    quality_step(bench, trim, quality_block(bench, cfg, 0), "third stop", false, true, count, 3,
                 {true, true, 0, false});
  }

  // The limit test alone, then both at one commit, clear STOP_STAT.QUAL.
  BlockCfg limit = cfg;
  limit.run_lim = 1;
  quality_step(bench, trim, quality_block(bench, limit, 0, 2 * TRIM_STATE_LSB), "limit event",
               true, false, 8, 4, CLEARED_BY_LIMIT);
  for (unsigned count = 7; count != ~0u; --count) {
    quality_step(bench, trim, quality_block(bench, limit, 0), "limit stop", false, true, count, 4,
                 {false, true, 0, false});
  }
  quality_step(bench, trim, quality_block(bench, limit, 33), "quality after the limit", true, false,
               16, 4, CLEARED_BY_QUALITY);
  for (unsigned count = 15; count != ~0u; --count) {
    quality_step(bench, trim, quality_block(bench, limit, 0), "quality stop", false, true, count, 4,
                 {true, true, 0, false});
  }
  quality_step(bench, trim, quality_block(bench, limit, 40, 2 * TRIM_STATE_LSB), "both tests",
               true, false, 16, 4, CLEARED_BY_LIMIT);
}

// After a jump of the acquire skew phase, with QUAL_LIM zero and after
// blocks that are no quality blocks, nothing is checked or lowered, and the
// over flag stays. A clipped block freezes the skew loop and is no quality
// block, and a block with an implausible offset is one.
void directed_quality_skip(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = quality_cfg(MODE_ACQUIRE, 0, 1, 16);
  quality_step(bench, trim, quality_block(bench, cfg, 0), "acquire reference", false, false, 0, 0,
               {false, true, 0, false});
  BlockEnd b = quality_block(bench, cfg, 100);
  b.jumped = true;
  quality_step(bench, trim, b, "after a jump", false, false, 0, 0, {false, true, 0, false});
  b = quality_block(bench, cfg, -100);
  b.jumped = true;
  quality_step(bench, trim, b, "better after a jump", false, false, 0, 0, {false, true, 0, false});
  quality_step(bench, trim, quality_block(bench, cfg, 100), "no jump", true, false, 1, 1,
               CLEARED_BY_QUALITY);
  quality_step(bench, trim, quality_block(bench, cfg, 0), "acquire stop", false, true, 0, 1,
               {true, true, 0, false});

  // The jumps count in the acquire skew phase only.
  const BlockCfg track = quality_cfg(MODE_TRACK, 0, 1, 16);
  b = quality_block(bench, track, 33);
  b.jumped = true;
  quality_step(bench, trim, b, "track ignores jumps", true, false, 2, 2, CLEARED_BY_QUALITY);
  for (unsigned count : {1u, 0u}) {
    quality_step(bench, trim, quality_block(bench, track, 0), "track stop", false, true, count, 2,
                 {true, true, 0, false});
  }

  BlockCfg off = track;
  off.qual_lim = 0;
  quality_step(bench, trim, quality_block(bench, off, 300), "QUAL_LIM zero", false, false, 0, 2,
               {true, true, 0, false});
  quality_step(bench, trim, quality_block(bench, track, 20), "over before the skips", false, false,
               0, 2, {true, true, 0, true});
  b = quality_block(bench, track, 300);
  b.why = bit(CLIPPED);
  quality_step(bench, trim, b, "clipped block", false, false, 0, 2, {true, true, 0, true});
  bench.checker().expect((bench.seen().adapted & LOOP_SKEW) == 0,
                         "clipped block: the skew loop adapted");
  b = quality_block(bench, track, 300);
  b.u = 0;
  quality_step(bench, trim, b, "U zero", false, false, 0, 2, {true, true, 0, true});
  b = quality_block(bench, track, 300);
  b.q1 = 0;
  quality_step(bench, trim, b, "Q_1 zero", false, false, 0, 2, {true, true, 0, true});
  b = quality_block(bench, track, 300);
  b.give_step = false;
  quality_step(bench, trim, b, "stale step", false, false, 0, 2, {true, true, 0, true});
  b = quality_block(bench, track, -50);
  b.why = bit(FRAMES);
  quality_step(bench, trim, b, "frames", false, false, 0, 2, {true, true, 0, true});
  quality_step(bench, trim, quality_block(bench, off, 300), "QUAL_LIM zero while over", false,
               false, 0, 2, {true, true, 0, true});
  b = quality_block(bench, track, 17);
  b.why = bit(OFS_IMPL);
  quality_step(bench, trim, b, "implausible offset", true, false, 4, 3, CLEARED_BY_QUALITY);

  // U has no saturation test, so one at the top of its range reads as a
  // large V.
  for (unsigned count : {3u, 2u, 1u, 0u}) {
    quality_step(bench, trim, quality_block(bench, track, 0), "fourth stop", false, true, count, 3,
                 {true, true, 0, false});
  }
  b = quality_block(bench, track, 0);
  b.u = U_MAX;
  quality_step(bench, trim, b, "U at the top", true, false, 8, 4, CLEARED_BY_QUALITY);
}

// A load, a drift event and an acquire entry clear the reference, and a
// track entry keeps it.
void directed_quality_clear(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = quality_cfg(MODE_ACQUIRE, 0, 1, 16);
  // STOP_STAT.QUAL keeps the cause of the last event through a load.
  quality_step(bench, trim, quality_block(bench, cfg, 30), "reference before a load", false, false,
               0, 0, {true, true, 30, false});
  BlockEnd b = quality_block(bench, cfg, 200);
  b.load = true;
  for (int c = 0; c < M; ++c) b.fact[c] = Fact{};
  quality_step(bench, trim, b, "load", false, false, 0, 0, {true, false, 0, false});

  quality_step(bench, trim, quality_block(bench, cfg, 30), "reference before track", false, false,
               0, 0, {true, true, 30, false});
  b = quality_block(bench, cfg, 47);
  b.track_entry = true;
  quality_step(bench, trim, b, "track entry", false, false, 0, 0, {true, true, 30, true});

  const BlockCfg track = quality_cfg(MODE_TRACK, 0, 1, 16);
  b = quality_block(bench, track, 63);
  b.acq_entry = true;
  quality_step(bench, trim, b, "event at an acquire entry", true, false, 0, 0, CLEARED_BY_QUALITY);
  quality_step(bench, trim, quality_block(bench, cfg, 200), "after the entry", false, false, 0, 0,
               {true, true, 200, false});
  b = quality_block(bench, cfg, 217);
  b.acq_entry = true;
  quality_step(bench, trim, b, "acquire entry", false, false, 0, 0, {true, false, 0, false});

  // A drift event clears the reference and the over flag, and the hold
  // blocks after it are no quality blocks.
  BlockCfg drift = track;
  drift.drift_lim = 40000;
  quality_step(bench, trim, quality_block(bench, drift, 0), "before the drift", false, false, 0, 0,
               {true, true, 0, false});
  quality_step(bench, trim, quality_block(bench, drift, 20), "over before the drift", false, false,
               0, 0, {true, true, 0, true});
  b = quality_block(bench, drift, 0, 300000);
  b.prev.qual_lim = 0;
  quality_step(bench, trim, b, "drift event", false, false, 0, 0, {true, false, 0, false});
  for (int k = 0; k < drift.hold; ++k) {
    quality_step(bench, trim, quality_block(bench, drift, 0), "hold", false, false, 0, 0,
                 {true, false, 0, false});
  }
  quality_step(bench, trim, quality_block(bench, drift, 20), "after the hold", false, false, 0, 0,
               {true, true, 20, false});
}

// A block whose level is more than 64 from L_ref is a level move. It is not
// checked, changes nothing but the level count, and the fourth in a row
// takes the reference. A quality block at the reference level clears the
// count, and a level 64 away is still checked.
void directed_quality_level(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  const BlockCfg cfg = quality_cfg(MODE_TRACK, 0, 1, 16);
  tb::Checker& check = bench.checker();
  auto expect_count = [&](const char* what, int count) {
    check.expect(bench.level_count() == count, "%s: level count %d, expected %d", what,
                 bench.level_count(), count);
  };
  const int base = 64 * Q_LEVEL + 1;
  QualInput in = quality_input(bench, 0, base, base + 63);
  quality_step(bench, trim, quality_block(bench, cfg, in), "level reference", false, false, 0, 0,
               {true, true, 0, false});
  check.expect(bench.lref() == in.level, "level reference %d, expected %d", bench.lref(), in.level);
  const int level = in.level;

  in = quality_input(bench, 300, level + LEVEL_LIM + 1, level + LEVEL_LIM + 40);
  quality_step(bench, trim, quality_block(bench, cfg, in), "first level move", false, false, 0, 0,
               {true, true, 0, false});
  expect_count("first level move", 1);
  in = quality_input(bench, 17, level - 20, level + 20);
  quality_step(bench, trim, quality_block(bench, cfg, in), "over at the reference level", false,
               false, 0, 0, {true, true, 0, true});
  expect_count("over at the reference level", 0);

  // Four moves in a row, up and down, keep the over flag until the fourth.
  const int moves[4][3] = {{300, 1, 40}, {-200, 1, 40}, {300, -40, -1}, {250, 1, 40}};
  int moved_level = 0;
  for (int k = 0; k < 4; ++k) {
    const int low = moves[k][1] > 0 ? level + LEVEL_LIM + moves[k][1]
                                    : level - LEVEL_LIM + moves[k][1];
    in = quality_input(bench, moves[k][0], low, low + 39);
    if (k < 3) {
      quality_step(bench, trim, quality_block(bench, cfg, in), "level move while over", false,
                   false, 0, 0, {true, true, 0, true});
      expect_count("level move while over", k + 1);
    } else {
      quality_step(bench, trim, quality_block(bench, cfg, in), "fourth level move", false, false, 0,
                   0, {true, true, 250, false});
      expect_count("fourth level move", 0);
      check.expect(bench.lref() == in.level, "level reference %d after four moves, expected %d",
                   bench.lref(), in.level);
      moved_level = in.level;
    }
  }

  in = quality_input(bench, 267, moved_level + LEVEL_LIM - 30, moved_level + LEVEL_LIM);
  quality_step(bench, trim, quality_block(bench, cfg, in), "over within the level limit", false,
               false, 0, 0, {true, true, 250, true});
  in = quality_input(bench, 267, moved_level - LEVEL_LIM, moved_level - LEVEL_LIM + 30);
  quality_step(bench, trim, quality_block(bench, cfg, in), "second over within the level limit",
               true, false, 1, 1, CLEARED_BY_QUALITY);
  expect_count("event", 0);
}

// A quality event alone writes the quality snapshot, the set before the
// commit that took or last lowered the reference. With TRIM_EN set the
// channels take its codes and states, and with TRIM_EN clear they keep
// their codes and take its states moved by the code difference.
void directed_quality_snapshot(Bench& bench) {
  const TrimPolicy still{100, 0, 0, 0};
  for (bool trim_en : {true, false}) {
    std::array<int64_t, M> dt{};
    std::array<int64_t, M> code{};
    for (int c = 0; c < M; ++c) {
      dt[c] = 100 * c - 150;
      code[c] = c % 3 - 1;
    }
    load_set(bench, still, dt, code);
    BlockCfg cfg = quality_cfg(MODE_TRACK, 0, 2, 16);
    cfg.trim_en = trim_en;
    const int64_t steps[3] = {3000, 5000, 7000};
    const int64_t shifts[3] = {1, 1, -2};
    const int values[3] = {100, 60, 70};
    const QualState after[3] = {{true, true, 100, false}, {true, true, 76, false},
                                {true, true, 76, false}};
    for (int k = 0; k < 3; ++k) {
      Moves mv;
      for (int c = 1; c < M; ++c) mv.move[c] = shifts[k];
      bench.block(quality_block(bench, cfg, values[k], steps[k]), still, Cut::NONE, &mv);
      expect_outcome(bench, "snapshot run", false, false, 0, 0);
      expect_quality(bench, "snapshot run", after[k]);
    }
    // The set after the first commit, which the second took as the snapshot
    bench.block(quality_block(bench, cfg, 120), still);
    expect_outcome(bench, "snapshot event", true, false, 2, 1);
    expect_quality(bench, "snapshot event", CLEARED_BY_QUALITY);
    expect_channel(bench, "snapshot event", 0, 64 * dt[0], code[0]);
    for (int c = 1; c < M; ++c) {
      const int64_t step = c == M - 1 ? steps[0] : 0;
      const int64_t state = 64 * dt[c] + step + TRIM_STATE_LSB;
      if (trim_en) {
        expect_channel(bench, "snapshot event", c, state, code[c] + 1);
      } else {
        expect_channel(bench, "snapshot event", c, state - TRIM_STATE_LSB, code[c]);
      }
    }
  }
}

// With STOP_SIG set, a stop after a quality event alone ends at its counter,
// and a stop after a limit event waits for a change of the input.
void directed_quality_wait(Bench& bench, const TrimPolicy& trim) {
  load_set(bench, trim, std::array<int64_t, M>{}, std::array<int64_t, M>{});
  BlockCfg cfg = quality_cfg(MODE_TRACK, 0, 2, 16);
  cfg.stop_sig = 16;
  const int base = 64 * Q_LEVEL + 1;
  const int64_t rss = static_cast<int64_t>(log_value(38, 20));
  auto block = [&](const BlockCfg& c, int v, int64_t last_step) {
    BlockEnd b = quality_block(bench, c, quality_input(bench, v, base, base + 63), last_step);
    b.rss = rss;
    return b;
  };
  tb::Checker& check = bench.checker();
  bench.block(block(cfg, 0, 0), trim);
  bench.block(block(cfg, 40, 0), trim);
  expect_outcome(bench, "quality event with STOP_SIG", true, false, 2, 1);
  check.expect(!bench.stop_wait(), "quality event with STOP_SIG: the stop waits");
  bench.block(block(cfg, 0, 0), trim);
  expect_outcome(bench, "quality stop", false, true, 1, 1);
  bench.block(block(cfg, 0, 0), trim);
  expect_outcome(bench, "quality stop ends", false, true, 0, 1);
  check.expect(!bench.stop_wait(), "quality stop ends: the stop waits");
  bench.block(block(cfg, 0, 0), trim);
  expect_outcome(bench, "after the quality stop", false, false, 0, 1);
  check.expect((bench.seen().adapted & LOOP_SKEW) != 0,
               "after the quality stop: the skew loop did not adapt");

  BlockCfg limit = cfg;
  limit.run_lim = 1;
  limit.qual_lim = 0;
  bench.block(block(limit, 0, 2 * TRIM_STATE_LSB), trim);
  expect_outcome(bench, "limit event with STOP_SIG", true, false, 4, 2);
  check.expect(bench.stop_wait(), "limit event with STOP_SIG: the stop does not wait");
  for (unsigned count = 3; count != ~0u; --count) {
    bench.block(block(limit, 0, 0), trim);
    expect_outcome(bench, "limit stop", false, true, count, 2);
  }
  bench.block(block(limit, 0, 0), trim);
  expect_outcome(bench, "limit stop waits", false, true, 0, 2);
  check.expect(bench.stop_wait(), "limit stop waits: the wait ended on a stationary input");
}

// A checked commit that is not over counts as clean past half the limit,
// so a loop that settles there clears the exponent. With the check off the
// same commits are not clean.
void directed_quality_clean(Bench& bench) {
  const TrimPolicy still{100, 0, 0, 0};
  for (bool checked : {true, false}) {
    load_set(bench, still, std::array<int64_t, M>{}, std::array<int64_t, M>{});
    BlockCfg cfg = quality_cfg(MODE_TRACK, 4, 1, 16);
    cfg.stop_clean = 3;
    // The first round follows the limit event of the wait case.
    quality_step(bench, still, quality_block(bench, cfg, 0), "clean reference", false, false, 0, 0,
                 {!checked, true, 0, false});
    quality_step(bench, still, quality_block(bench, cfg, 40), "clean event", true, false, 1, 1,
                 CLEARED_BY_QUALITY);
    quality_step(bench, still, quality_block(bench, cfg, 0), "clean stop", false, true, 0, 1,
                 {true, true, 0, false});
    BlockCfg run = cfg;
    if (!checked) run.qual_lim = 0;
    for (int k = 0; k < 3; ++k) {
      bench.block(quality_block(bench, run, 0, k == 0 ? 3 * TRIM_STATE_LSB : 0), still);
      const unsigned exp = (checked && k == 2) ? 0 : 1;
      expect_outcome(bench, checked ? "checked past half" : "unchecked past half", false, false, 0,
                     exp);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  tb::Checker check;
  uint32_t seed = 0x6a4d0000u + M;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed = static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 0));
  Bench bench(check, seed);
  TrimPolicy trim;

  directed_freeze(bench, trim);
  directed_clamp(bench, trim);
  for (int hold : {3, 1, 2}) directed_drift(bench, trim, hold);
  directed_drift_no_hold(bench, trim);
  directed_mark_carry(bench, trim);
  directed_drift_edge(bench, trim);
  directed_load(bench, trim);
  directed_moves(bench, trim);
  directed_dtsat(bench, trim);
  directed_runaway_trim_off(bench, trim);
  directed_runaway_reference(bench, trim);
  directed_runaway_saturation(bench, trim);
  directed_code_walk(bench, trim);
  directed_limit_edge(bench, trim);
  directed_stop_length(bench, trim);
  directed_clean(bench, trim);
  directed_acq_entry(bench, trim);
  directed_stop_load(bench, trim);
  directed_log_table(bench, trim);
  directed_level(bench, trim);
  directed_release_change(bench, trim);
  directed_release_no_reference(bench, trim);
  directed_release_follow(bench, trim);
  directed_release_four(bench, trim);
  directed_release_back_off(bench, trim);
  directed_release_off(bench, trim);
  directed_release_track(bench);
  directed_release_clear(bench, trim);
  directed_quality_track(bench, trim);
  directed_quality_skip(bench, trim);
  directed_quality_clear(bench, trim);
  directed_quality_level(bench, trim);
  directed_quality_snapshot(bench);
  directed_quality_wait(bench, trim);
  directed_quality_clean(bench);

  // Random block ends, with resets cut into some of them
  Sequence seq(bench);
  seq.restart();
  // Every other stretch moves few codes, so that commits with no move on
  // any channel, which the clean count needs, also occur for M = 8 and 16.
  const TrimPolicy calm{97, 3, 0, 5};
  const int RANDOM_BLOCKS = 6000;
  for (int n = 0; n < RANDOM_BLOCKS; ++n) {
    BlockEnd b = seq.next();
    Cut cut = Cut::NONE;
    if (bench.chance(1)) {
      const int draw = bench.uniform(0, 2);
      cut = draw == 0 ? Cut::BEFORE_DECIDE : draw == 1 ? Cut::AFTER_DECIDE : Cut::AFTER_MOVE;
    }
    bench.block(b, (n / 500) % 2 ? calm : trim, cut);
    if (cut != Cut::NONE) seq.restart();
  }

  // Coverage goals
  const Cover& cv = bench.cover();
  const char* names[REASONS] = {"quiet",  "det_odd", "det_even", "ofs_implausible",
                                "rss_low", "frames", "hold",     "clipped"};
  for (int r = 0; r < REASONS; ++r) {
    check.expect(cv.reason[r] >= 3, "cover: reason %s seen %ld times", names[r], cv.reason[r]);
  }
  struct Goal {
    const char* name;
    long seen;
    long need;
  } goals[] = {
      {"det_even with plausible offsets", cv.det_even_plausible, 3},
      {"det_even with an implausible offset", cv.det_even_implausible, 3},
      {"clamp", cv.clamp, 20},
      {"rollback", cv.rollback, 10},
      {"rollback that changes the set", cv.rollback_changed, 5},
      {"runaway event", cv.runaway, 5},
      {"runaway event with TRIM_EN clear", cv.runaway_trim_off, 5},
      {"runaway event at an acquire entry", cv.runaway_acq_entry, 2},
      {"stopped commit", cv.stopped, 20},
      {"stop expired", cv.stop_expired, 5},
      {"stop cleared by a load or an acquire entry", cv.stop_cleared, 3},
      {"event at the stop exponent cap", cv.stop_capped, 3},
      // Random blocks rarely keep all fifteen channels of M = 16 inside half
      // the limit, so the directed clean-count case is what reaches this.
      {"exponent cleared by clean commits", cv.exp_cleaned, M < 16 ? 3 : 1},
      {"stop that waits", cv.stop_waits, 20},
      {"reference taken", cv.ref_taken, 10},
      {"first stopped commit with no signature", cv.ref_none, 5},
      {"wait kept on a stationary input", cv.kept_waiting, 10},
      {"reference that follows a step", cv.ref_followed, 5},
      {"change counted", cv.change_counted, 10},
      {"changes cleared by an input within STOP_SIG", cv.changes_cleared, 3},
      {"stop released by four changes", cv.released_change, 3},
      {"stop released with no reference", cv.released_no_ref, 3},
      {"stop released with STOP_SIG or RUN_LIM zero", cv.released_off, 2},
      {"wait cleared by a load or an acquire entry", cv.wait_cleared, 2},
      {"quality event past twice the limit", cv.quality_single, 10},
      {"quality event at a second commit over the limit", cv.quality_second, 5},
      {"quality and limit event at one commit", cv.quality_with_limit, 3},
      {"quality event alone with TRIM_EN clear", cv.quality_trim_off, 3},
      {"checked commit", cv.quality_checked, 100},
      {"quality check skipped after a jump", cv.quality_jumped, 10},
      {"quality check off", cv.quality_off, 10},
      {"quality block with U at 2^52 or more", cv.u_large, 3},
      {"over flag set", cv.over_set, 10},
      {"over flag cleared by a checked commit", cv.over_cleared, 3},
      {"over flag kept over an unchecked commit", cv.over_kept, 5},
      {"over flag kept over a level move", cv.over_kept_level, 3},
      {"level move counted", cv.level_counted, 5},
      {"quality reference taken at the fourth level move", cv.level_taken, 2},
      {"level count cleared", cv.level_count_cleared, 3},
      {"checked commit at another level", cv.level_kept, 20},
      {"checked commit at a level 64 away", cv.level_edge, 2},
      {"quality reference taken", cv.qref_taken, 20},
      {"quality reference lowered", cv.qref_lowered, 10},
      {"quality snapshot moved", cv.qsnap_moved, 10},
      {"clean commit past half the limit that the check passed", cv.clean_by_quality, 1},
      {"quality stop with STOP_SIG set and no wait", cv.no_wait_quality, 3},
      {"quality reference following a stop", cv.qref_stopped, 10},
      {"quality reference cleared", cv.qref_cleared, 20},
      {"quality reference cleared by a drift event", cv.qref_drift, 2},
      {"STOP_STAT.QUAL set", cv.stop_qual_set, 5},
      {"STOP_STAT.QUAL cleared", cv.stop_qual_cleared, 5},
      {"hold reaching zero", cv.hold_done, 4},
      {"window with snapshot", cv.window_snapshot, 10},
      {"marked window", cv.window_marked, 5},
      {"factory load", cv.load, 10},
      {"track entry", cv.track_entry, 10},
      {"trim move", cv.moves, 50},
      {"trim move into saturation", cv.move_sat, 2},
      {"saturated state", cv.sat, 5},
      {"DTSAT from a step landing on the limit", cv.dtsat_exact, 2},
      {"DTSAT from a clipped step or move", cv.dtsat_clipped, 5},
      {"DTSAT from a move alone", cv.dtsat_move, 1},
      {"state kept at the limit without a step", cv.limit_kept, 2},
      {"factory load onto the limit", cv.limit_loaded, 2},
      {"offset saturation", cv.ofs_sat, 5},
      {"gain clamp", cv.gain_clamp, 5},
      {"stale solver result", cv.stale_step, 3},
      {"reset in a block", cv.resets, 5},
  };
  for (const Goal& g : goals) {
    check.expect(g.seen >= g.need, "cover: %s seen %ld times, need %ld", g.name, g.seen, g.need);
  }

  std::printf("cover: commits %ld rollbacks %ld holds %ld windows %ld/%ld loads %ld entries %ld"
              " moves %ld resets %ld\n",
              cv.commits, cv.rollback, cv.hold_done, cv.window_snapshot, cv.window_marked, cv.load,
              cv.track_entry, cv.moves, cv.resets);
  std::printf("cover: runaways %ld (trim off %ld, acquire entry %ld) stopped %ld expired %ld"
              " cleared %ld capped %ld cleaned %ld\n",
              cv.runaway, cv.runaway_trim_off, cv.runaway_acq_entry, cv.stopped, cv.stop_expired,
              cv.stop_cleared, cv.stop_capped, cv.exp_cleaned);
  std::printf("cover: waits %ld references %ld none %ld kept %ld followed %ld changes %ld"
              " cleared %ld\n",
              cv.stop_waits, cv.ref_taken, cv.ref_none, cv.kept_waiting, cv.ref_followed,
              cv.change_counted, cv.changes_cleared);
  std::printf("cover: released on four changes %ld with no reference %ld switched off %ld,"
              " waits cleared %ld\n",
              cv.released_change, cv.released_no_ref, cv.released_off, cv.wait_cleared);
  std::printf("cover: quality events %ld single %ld second %ld with limit %ld trim off %ld,"
              " checked %ld after a jump %ld off %ld\n",
              cv.quality_single + cv.quality_second, cv.quality_single, cv.quality_second,
              cv.quality_with_limit, cv.quality_trim_off, cv.quality_checked, cv.quality_jumped,
              cv.quality_off);
  std::printf("cover: over flag set %ld cleared %ld kept %ld over level moves %ld, level moves"
              " %ld fourth %ld cleared %ld, other levels %ld at 64 %ld, U large %ld\n",
              cv.over_set, cv.over_cleared, cv.over_kept, cv.over_kept_level, cv.level_counted,
              cv.level_taken, cv.level_count_cleared, cv.level_kept, cv.level_edge, cv.u_large);
  std::printf("cover: references taken %ld lowered %ld stopped %ld cleared %ld by drift %ld,"
              " snapshots moved %ld, clean by the check %ld, quality stops without wait %ld\n",
              cv.qref_taken, cv.qref_lowered, cv.qref_stopped, cv.qref_cleared, cv.qref_drift,
              cv.qsnap_moved, cv.clean_by_quality, cv.no_wait_quality);
  std::printf("%s: %ld blocks, %ld checks, %ld failures\n", check.failures ? "FAIL" : "PASS",
              bench.blocks(), check.checks, check.failures);
  return check.failures ? 1 : 0;
}
