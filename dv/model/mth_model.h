// Bit-accurate cycle model of mth_top at its ports.
#ifndef MTH_MODEL_H
#define MTH_MODEL_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "mth_est_model.h"
#include "mth_loop_model.h"

namespace mth {

// BUILD
struct Build {
  int m = 8;
  int in_w = 12;
  int taps = 23;
  int deriv2 = 1;

  int lanes() const { return 2 * m; }
  int half() const { return (taps - 1) / 2; }
  int nb() const { return (half() + lanes() - 1) / lanes(); }
  int latency() const { return 2 + 3 + (nb() + 4) * (1 + deriv2) + 4 + 1; }
  int clean_reach() const { return nb() * (1 + deriv2); }
  int dly_max() const { return std::min(3, 24 - latency()); }
};

// PORTS
struct PortIn {
  bool rst_n = false;
  bool valid = false;
  std::vector<int32_t> data;  // LANES, sign-extended IN_W codes
  std::vector<uint8_t> ovr;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct PortOut {
  bool valid = false;
  std::vector<int32_t> data;  // LANES, signed 16-bit
  std::vector<uint8_t> ovr;
  std::vector<int32_t> trim;  // M, signed 7-bit
  bool irq = false;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// MODES AND CONSTANTS
enum Mode { kOff = 0, kBypass = 1, kAcquire = 2, kTrack = 3, kHold = 4 };

constexpr int kSettle = 512;
constexpr int kResultCycle = 63;
constexpr int kCommitCycle = 320;
constexpr uint32_t kIdValue = 0x4D544810u;  // MTH, release 1.0
constexpr uint32_t kGainOne = 1u << 22;

// Register address from a name of the interface specification and the
// map's index, or -1 when the name is unknown.
int reg_address(const std::string& name, int index);

// Coefficients C_1..C_HALF of the differentiator table for a tap count,
// empty when the build has no table.
std::vector<int32_t> deriv_table(int taps);

int64_t floor_shift(int64_t v, int s);
int64_t sat_bits(int64_t v, int w);

// TRIM_LAT of a block: CONFIG.TLAT, at least 2 (2 + largest DLY of its lanes)
int trim_latency(int tlat, const std::vector<int>& dly, int lanes);

// One entry per commit, with the set that the commit wrote
struct BlockRecord {
  int64_t time;  // model cycle of block cycle COMMIT_CYCLE - 2
  int mode;      // mode and phase of the block that ended
  int phase;
  std::vector<int64_t> d;  // block sums of an estimation block, else empty
  int64_t r;
  std::vector<int32_t> state;
  std::vector<int32_t> code;
  std::vector<int32_t> offset;
  std::vector<uint32_t> gain;
  bool rollback;  // drift or runaway event
  bool runaway;
  bool stopped;    // skew loop frozen by the stop (counter or wait flag)
  bool signature;  // a stopped commit that reads the block's signature
  int sigma;
  bool frozen;  // an allowed loop was frozen
  bool quality;        // a quality block, with its figure v
  int v;
  bool jumped;         // a skew-phase block after a jump of the phase
  bool level_move;
  bool checked;        // the quality check judged the commit
  bool over;
  bool quality_event;  // the check fired, with or without the limit test
  bool ref_set;        // quality state after the commit
  int ref;
  bool over_flag;
  int moves;
  bool snapshot;  // the quality snapshot took the set before this commit
};

class TopModel {
 public:
  explicit TopModel(const Build& b);

  // Outputs of the current cycle for these inputs.
  PortOut outputs(const PortIn& in) const;
  // Clock edge at the end of the current cycle.
  void clock(const PortIn& in);

  // Whether an access with these inputs would see PSLVERR.
  bool apb_error(const PortIn& in) const;

  using BlockRecord = mth::BlockRecord;

  int64_t now() const { return time_; }
  int block_cycle() const { return blk_cycle_; }
  int block_mode() const { return blk_cfg_.mode; }
  bool wrap() const;
  bool used_estimator() const { return used_estimator_; }
  const Build& build() const { return b_; }

  // Δt at the skew stage for channel ch (0-based) on aggregate frame
  // 2a + g, zero in bypass. Throws std::out_of_range outside the history.
  int32_t applied_dt(int ch, int64_t frame) const;
  int32_t code(int ch) const { return bank_[ch].code; }
  int32_t state(int ch) const { return bank_[ch].state; }
  const std::vector<BlockRecord>& blocks() const { return blocks_; }

  // Differentiator coefficients may be replaced for a self-check.
  void set_coefficients(const std::vector<int32_t>& c) { coef_ = c; }
  const std::vector<int32_t>& coefficients() const { return coef_; }

  // Arithmetic of one lane, exposed for the model self-check.
  int32_t level(int32_t x, int32_t offset, uint32_t gain, int r, bool* sat) const;
  // Dither LFSR step and the rounding constant r of an aligned lane
  static uint32_t lfsr_next(uint32_t s);
  static int dither(uint32_t s, int lane);
  static uint32_t c2_of(int32_t dt);
  static int32_t skew(int32_t lvl, int32_t dt, uint32_t c2, int32_t xd, int32_t x2, bool* sat);

 private:
  struct Cfg {
    int mode = kBypass;
    int phase = kPhaseNone;
    bool est = false;
    bool track_entry = false;
    bool acquire_entry = false;
    LoopCfg loop;
    int llog = 13;
    int muk = 6;
    int tlat = 0;
    bool x2en = true;
    int rot = 0;
    std::vector<int> dly = std::vector<int>(32, 0);
    bool load = false;
    bool capture = false;
  };

  struct ChannelSet {
    int32_t offset = 0;
    uint32_t gain = kGainOne;
    int32_t dt = 0;
    uint32_t c2 = 0;
  };

  struct CoefSet {
    std::vector<ChannelSet> ch;
    bool x2en = true;
  };

  struct Bank {
    int32_t offset = 0;     // applied, from ofs_state
    int32_t ofs_state = 0;
    uint32_t gain = kGainOne;
    int32_t state = 0;
    int32_t code = 0;
  };

  struct Fact {
    int32_t offset = 0;
    uint32_t gain = kGainOne;
    int32_t dt = 0;
    int32_t code = 0;
  };

  struct Aligned {
    int64_t time = 0;
    TapSide side{};
    int mode = kOff;
    std::vector<int32_t> xs;
    std::vector<uint8_t> tag;
    std::vector<int32_t> lvl;
    std::vector<uint8_t> lvl_sat;
    std::vector<int32_t> xd;
    std::vector<int32_t> u;
    std::vector<int32_t> x2;
    std::shared_ptr<const CoefSet> set[2];  // per group
    bool done = false;
  };

  struct InputCycle {
    bool valid = false;
    std::vector<int32_t> data;
    std::vector<uint8_t> ovr;
  };

  struct OutCycle {
    bool valid = false;
    std::vector<int32_t> data;
    std::vector<uint8_t> ovr;
  };

  struct DtCycle {
    int64_t time;
    bool bypass;
    std::shared_ptr<const CoefSet> set[2];
  };

  struct TrimState {
    // Acquire skew phase
    int wait = 0;    // adapting commits since the phase start or the last jump
    int jsign = 0;   // direction of the last jump of the phase
    int lastj = 0;   // |last jump|
    bool bis = false;  // jumps bounded by the bracket
    int width = 0;   // bracket width in codes, valid with bis
    // Track
    int count = 0;   // track blocks past the threshold
    bool cneg = false;
    int last = 0;    // last track move, 0 when forgotten
    int since = 0;   // adapting track blocks since that move
    bool revl = false;  // the last move was a reverse move
  };

  // Counter increments of one cycle
  struct Counts {
    uint32_t frz = 0;
    uint32_t clmp = 0;
    uint32_t roll = 0;
    uint32_t move = 0;
    uint32_t runs = 0;
  };

  void reset();
  Cfg reset_cfg() const;
  Cfg sequence(uint32_t* hw_set);
  void commit(uint32_t* hw_set, Counts* inc);
  int64_t static_skew(const Bank& bank) const;
  void restart_window();
  void clear_settle();
  int window(const Cfg& c) const;
  uint32_t read_reg(uint32_t addr) const;
  bool mapped(uint32_t addr) const;
  void write_reg(uint32_t addr, uint32_t data, uint32_t strb, uint32_t* cmd, uint32_t* w1c);
  uint32_t read_loop_reg(uint32_t addr) const;
  void write_loop_reg(uint32_t addr, uint32_t v);
  void form_aligned(int64_t time);
  void filter_step();
  Aligned zero_aligned(int64_t time) const;
  int32_t deriv(size_t pos, int lane, bool second) const;
  void finish_cycle(Aligned& a);
  std::shared_ptr<const CoefSet> make_set(bool x2en) const;

  Build b_;
  std::vector<int32_t> coef_;
  int64_t time_ = 0;
  uint32_t lfsr_ = 1;  // dither state of the newest aligned cycle

  // Register file
  int ctrl_mode_ = kBypass;
  bool modep_ = false;
  bool cfgp_ = false;
  bool loadp_ = false;
  bool captp_ = false;
  Cfg shadow_;
  Cfg active_;
  uint32_t irq_raw_ = 0;
  uint32_t irq_en_ = 0;
  uint32_t block_count_ = 0;
  std::vector<int64_t> result_;
  std::vector<uint32_t> result_cnt_;
  std::vector<Fact> fact_;
  std::vector<Bank> rb_;
  uint32_t freeze_stat_ = 0;
  uint32_t clamp_flags_ = 0;
  uint32_t sat_flags_ = 0;
  uint32_t trim_stat_ = 0;
  uint32_t count_frz_ = 0;
  uint32_t count_clmp_ = 0;
  uint32_t count_roll_ = 0;
  uint32_t count_move_ = 0;
  uint32_t count_runs_ = 0;

  // Sequencer
  int track_index_ = 0;
  int settle_count_[3] = {0, 0, 0};   // adapting commits of the window
  std::vector<int64_t> settle_sum_[3];  // per channel, scaled steps of the window
  int64_t settle_budget_[3] = {0, 0, 0};  // THR summed over the window's commits
  bool settle_mark_[3] = {false, false, false};  // a scaled step above 16 THR or a clamp
  bool settled_[3] = {false, false, false};
  int phase_count_ = 0;
  bool timed_out_[3] = {false, false, false};

  // Guard and trim
  std::vector<Bank> snapshot_;
  std::vector<int64_t> z_ref_;
  int hold_count_ = 0;
  StopState stop_;
  QualityState quality_;
  std::vector<Bank> quality_set_;  // snapshot of the quality check
  bool stop_qual_ = false;         // STOP_STAT.QUAL
  int window_count_ = 0;
  bool window_mark_ = false;
  std::vector<TrimState> trim_;

  // Block timer
  Cfg blk_cfg_;
  Cfg prev_cfg_;
  int blk_cycle_ = 0;

  // Bank
  std::vector<Bank> bank_;
  std::vector<int32_t> trim_out_;
  bool set_valid_ = false;
  bool step_ready_ = false;
  std::vector<int32_t> step_;
  bool blk_ready_ = false;
  BlockSums blk_sums_;

  // Datapath
  std::shared_ptr<const CoefSet> active_set_;
  std::shared_ptr<const CoefSet> pending_set_;
  std::deque<InputCycle> inputs_;  // newest at the back
  std::deque<Aligned> stream_;     // newest at the back
  std::map<int64_t, OutCycle> out_;
  std::unique_ptr<XcorrModel> xcorr_;
  std::unique_ptr<StatModel> stat_;
  std::deque<DtCycle> dt_history_;
  std::vector<BlockRecord> blocks_;
  int ended_muk_ = 6;
  bool used_estimator_ = false;
};

}  // namespace mth

#endif
