// Bit-accurate model of the gain and offset statistics, the freeze checks and the trim rules.
#ifndef MTH_LOOP_MODEL_H
#define MTH_LOOP_MODEL_H

#include <cstdint>
#include <vector>

#include "mth_est_model.h"

namespace mth {

// LOOP CONFIGURATION
// Software fields of LOOP_CFG to TRIM_CFG, RUN_CFG and QUAL_CFG, with their reset
// values. The reset of run_lim depends on the build, see run_lim_reset.
struct LoopCfg {
  int k_off = 2;
  int k_gain = 3;
  int duty = 4;
  bool auto_track = false;
  bool trim_en = false;
  int settle_k = 4;
  int timeout = 64;
  int settle_ofs = 1024;
  int settle_gain = 256;
  int settle_skew = 65536;
  int32_t quiet_thr = 256;  // signed
  int det_thr = 1024;        // LSB 2^-16
  int rss_thr = 0;
  int ofs_plaus = 128;
  int step_lim = 0x20000;
  int drift_lim = 0;
  int window = 16;
  int hold = 8;
  int acq_wait = 8;
  int trim_thr = 512;
  int trim_count = 4;
  int trim_holdoff = 16;
  int run_lim = 96;  // trim LSBs, 0 off
  int stop_hold = 64;
  int stop_cap = 4;
  int stop_clean = 255;
  int stop_sig = 16;  // 1/64 octave of |R'ss|/Q_1, 0 off
  int qual_lim = 8;   // 1/64 octave of U/Q_1, 0 off
};

// Loop indices of settle counters, flags and masks
enum Loop { kLoopOffset = 0, kLoopGain = 1, kLoopSkew = 2 };

// Acquire phases, as SEQ_STATUS.PHASE
enum Phase { kPhaseOffset = 0, kPhaseGain = 1, kPhaseSkew = 2, kPhaseNone = 3 };

// GAIN AND OFFSET STATISTICS
struct StatSums {
  std::vector<int64_t> sum;  // S_c, channel 1 first
  std::vector<int64_t> alt;  // A_c
  std::vector<int64_t> sq;   // Q_c
  int64_t frames = 0;        // N
  std::vector<int64_t> half_sum[2];  // S_c,h
  std::vector<int64_t> half_sq[2];   // Q_c,h
  int64_t half_frames[2] = {0, 0};   // N_h
};

class StatModel {
 public:
  explicit StatModel(int m);
  void reset();
  // One tap cycle of 2M lanes. Returns true when the cycle closed a block.
  bool cycle(const int32_t* y, const uint8_t* ovr, const TapSide& side);
  const StatSums& block() const { return block_; }

 private:
  void clear(StatSums* s) const;

  int m_;
  StatSums run_;
  StatSums block_;
};

// PROPOSALS
constexpr int kOfsStateW = 26;  // offset loop state, 2^-10 output LSB
int32_t offset_step(int64_t sum_c, int64_t sum_1, int llog, int k_off);
// Applied offset of an offset loop state
int32_t offset_of_state(int64_t state);
int32_t gain_step(int64_t sq_1, int64_t sq_c, int k_gain);
int leading_one(unsigned __int128 v);

// FREEZE CHECKS
struct Freeze {
  bool quiet = false;
  bool det_odd = false;
  bool det_even = false;
  bool ofs_implausible = false;
  bool rss_low = false;
  bool frames = false;
  bool clipped = false;
  bool hold = false;

  // FREEZE_STAT.WHY, with clipped above hold in bit 7
  uint32_t bits() const;
};

struct Checks {
  Freeze why;
  uint32_t hits = 0;  // bit k-1 for k
  std::vector<__int128> energy;  // E'_k, entry k-1
  int64_t power = 0;  // P'
  __int128 ac[2] = {0, 0};  // sum over c of N_h Q_c,h - S_c,h^2
  bool quiet_half[2] = {false, false};
};

// TW[j] = round(256 cos(pi j / 16))
int twiddle(int j);
// E_k of the scaled channel values V'_c, k = 1 to M
__int128 detector_energy(int m, int k, const std::vector<int64_t>& scaled);
bool counts_unbalanced(const std::vector<uint32_t>& cnt);
Checks freeze_checks(int m, const StatSums& s, const BlockSums& x, int llog, const LoopCfg& cfg);

// TRIM ARITHMETIC
int32_t dt_of_state(int64_t state);
// Acquire jump s = -trunc(dt_p / 1024)
int trim_jump(int32_t dt_p);
// Applied move after the end stops; *limited when the clamp shortened it
int end_stop_move(int code, int move, bool* limited);

// RUNAWAY STOP
constexpr int kTrimStateLsb = 65536;  // loop-state LSBs per trim code
constexpr int kStopRunsMax = 255;
constexpr int kStopCleanMax = 255;
constexpr int kStopChanges = 4;  // signature commits in a row that end a waiting stop

int run_lim_reset(int taps);
// w_c, the static skew of a channel relative to channel 1, with the codes
// from before the commit
int64_t relative_skew(int64_t state_p, int32_t code, int32_t state_1, int32_t code_1);
// Whether the proposed states of channels 2 to M make a runaway event:
// w_c past the limit or a state at its saturation
bool runaway_event(const std::vector<int64_t>& state_p, const std::vector<int32_t>& code,
                   int32_t state_1, int run_lim);
// Whether an adapting commit without an event counts as clean: no code
// moves and every w_c within half the limit
bool clean_commit(const std::vector<int64_t>& state_p, const std::vector<int32_t>& code,
                  int32_t state_1, int run_lim, bool moved);

// Loop state and code that a runaway event writes to a channel 2 to M
struct RunawaySet {
  int32_t state;
  int32_t code;
};
RunawaySet runaway_set(bool trim_en, int32_t state_1, int32_t code_1, int32_t code_c);

struct StopState {
  int count = 0;         // estimation commits left in the stop
  int exp = 0;           // doublings of the next stop
  int clean = 0;         // adapting commits since the last event, saturating
  bool wait = false;     // the stop waits for a change of the input signature
  bool first = false;    // the next stopped commit is the first after the event
  bool has_ref = false;  // a reference signature was taken
  int ref = 0;
  int changes = 0;  // signature commits in a row past STOP_SIG, 0 to 4

  bool stopped() const { return count != 0 || wait; }
};

// Signature of a block. lambda(x) = 64 e + LOG[f] for x > 0, e the
// position of the leading one and f the six bits below it, zero-filled.
int log_entry(int f);
int signature_log(uint64_t x);
// sigma = lambda(|R'ss|) - lambda(Q_1), both not zero
int signature(int64_t rss, int64_t q1);

// Inputs of the stop at one commit
struct StopCommit {
  bool stopped = false;    // a commit after an estimation block with the loop stopped
  bool signature = false;  // stopped, no reason but ofs_implausible, |R'ss| and Q_1 not zero
  int sigma = 0;
  bool event = false;
  bool limit = false;    // the limit test raised the event
  bool adapted = false;  // the skew loop adapted and no event replaced the commit
  bool clean = false;
  bool clear = false;  // a factory load or the commit of an acquire entry, applied last
};

void stop_update(StopState* s, const LoopCfg& cfg, const StopCommit& c);

// QUALITY CHECK
constexpr int kLevelMove = 64;  // |lambda(Q_1) - L_ref| of a level move
constexpr int kLevelMoves = 4;  // level moves in a row that take the reference

// V = lambda(U) - lambda(Q_1), both not zero
int quality_figure(int64_t u, int64_t q1);

// A skew phase in which a jump has been made: some channel 2 to M has JSIGN
// not zero. Entry 0 is channel 1 and is not read.
bool jumped(const std::vector<int>& jsign);

struct QualityState {
  bool set = false;  // V_ref, L_ref and the snapshot are valid
  int ref = 0;       // V_ref
  int level = 0;     // L_ref
  bool over = false;
  int moves = 0;  // level moves in a row, 0 to 4
};

// Inputs of the quality check at one commit
struct QualityCommit {
  bool block = false;  // a quality block, so v and level are valid
  int v = 0;
  int level = 0;          // lambda(Q_1)
  bool adapts = false;    // the skew loop adapts, before any event replaces the commit
  bool stopped = false;   // the skew loop is stopped at this commit
  bool jumped = false;    // a skew-phase block after a jump of the phase
};

struct QualityDecision {
  bool level_move = false;
  bool checked = false;
  bool over = false;
  bool event = false;
};

QualityDecision quality_decide(const QualityState& s, int qual_lim, const QualityCommit& c);
// State after the commit. event is a runaway event of either test, and clear
// a factory load, a drift event or the commit of an acquire entry. Returns
// true when the snapshot takes the set that the block was measured with.
bool quality_update(QualityState* s, int qual_lim, const QualityCommit& c,
                    const QualityDecision& d, bool event, bool clear);

}  // namespace mth

#endif
