// Unit testbench of the acquire phase counter and timeout of mth_pwrseq.
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vmth_pwrseq_tb.h"
#include "tb_bits.h"
#include "verilated.h"

#ifndef TB_M
#error "TB_M must give the channel count"
#endif

namespace {

constexpr int M = TB_M;
constexpr uint32_t COUNT_MAX = 0xFFFF;

enum Mode { MODE_OFF = 0, MODE_BYPASS = 1, MODE_ACQUIRE = 2, MODE_TRACK = 3, MODE_HOLD = 4 };
enum Phase { PHASE_OFFSET = 0, PHASE_GAIN = 1, PHASE_SKEW = 2, PHASE_NONE = 3 };
constexpr int LOOPS = 3;
const char* const PHASE_NAME[4] = {"offset", "gain", "skew", "none"};

// Loops of the commit report, bit positions of FREEZE_STAT.ADAPT
constexpr unsigned ADAPT_OFFSET = 1;
constexpr unsigned ADAPT_GAIN = 2;
constexpr unsigned ADAPT_SKEW = 4;

// SEQ_STATUS and IRQ_RAW fields
constexpr int SEQ_PHASE_LSB = 0;
constexpr int SEQ_SETTLED_LSB = 4;
constexpr int SEQ_TIMEOUT_LSB = 8;
constexpr int SEQ_EST_BIT = 13;
constexpr int IRQ_TOUT_BIT = 5;

// Block cycles of the bench. The settle sweep needs M + 1 cycles after the
// decide cycle before the commit may take its result, and the guard clock
// stays open for two cycles after the commit, inside the block.
constexpr int DECIDE_AT = 1;
constexpr int COMMIT_AT = DECIDE_AT + M + 3;
constexpr int BLOCK_CYCLES = COMMIT_AT + 4;

// Software view of one block's configuration
struct BlockCfg {
  int mode = MODE_BYPASS;
  int phase = PHASE_NONE;
  bool est = false;
  bool acq_entry = false;
  uint32_t timeout = 64;
  int settle_k = 4;
};

// What the guard reports at a commit
struct Report {
  unsigned adapted = 0;
  bool frozen = true;
  bool load = false;
  bool rollback = false;
  bool stopped = false;
};

// Reference of the sequencing rules for commits of zero steps, so every
// window that ends is settled
struct Model {
  BlockCfg blk;
  BlockCfg prev;
  std::array<int, LOOPS> window{};
  std::array<bool, LOOPS> settled{};
  std::array<bool, LOOPS> timeout{};
  uint32_t count = 0;
  bool cause = false;

  void boundary(const BlockCfg& sw, bool request) {
    BlockCfg next = sw;
    next.mode = request ? sw.mode : blk.mode;
    next.acq_entry = request && sw.mode == MODE_ACQUIRE;
    next.phase = PHASE_NONE;
    if (next.acq_entry) {
      next.phase = PHASE_OFFSET;
    } else if (next.mode == MODE_ACQUIRE) {
      next.phase = blk.phase;
      if (blk.phase == PHASE_OFFSET && settled[0]) next.phase = PHASE_GAIN;
      if (blk.phase == PHASE_GAIN && settled[1]) next.phase = PHASE_SKEW;
    }
    next.est = next.mode == MODE_ACQUIRE;

    if (next.acq_entry) {
      window.fill(0);
      settled.fill(false);
      timeout.fill(false);
      count = 0;
    } else {
      if (next.mode != blk.mode) window.fill(0);
      if (next.mode == MODE_ACQUIRE && next.phase != blk.phase) count = 0;
    }
    prev = blk;
    blk = next;
  }

  // Returns whether the commit sets the TIMEOUT cause
  bool commit(const Report& r) {
    const bool restart = r.load || r.rollback;
    const bool counts = prev.est && !restart && !blk.acq_entry && prev.mode == blk.mode &&
                        prev.phase == blk.phase;
    if (counts) {
      const int k = prev.settle_k == 0 ? 1 : prev.settle_k;
      for (int loop = 0; loop < LOOPS; ++loop) {
        if (!((r.adapted >> loop) & 1)) continue;
        if (window[loop] + 1 >= k) {
          window[loop] = 0;
          settled[loop] = true;
        } else {
          ++window[loop];
        }
      }
    }
    if (restart) {
      window.fill(0);
      settled.fill(false);
    }
    bool set = false;
    if (counts && blk.mode == MODE_ACQUIRE && blk.phase != PHASE_NONE && count != COUNT_MAX) {
      ++count;
      set = count == prev.timeout && !settled[blk.phase];
    }
    if (set) {
      timeout[blk.phase] = true;
      cause = true;
    }
    return set;
  }
};

struct Cover {
  std::array<long, LOOPS> timeouts{};  // causes set, by phase
  std::array<long, LOOPS> saturated{};  // counted commits with the counter at 0xFFFF
  long blocks = 0;
  long commits = 0;
  long cause_clears = 0;
};

class Bench {
 public:
  Bench() : dut_(new Vmth_pwrseq_tb) {}
  ~Bench() { dut_->final(); }

  tb::Checker check;
  Cover cover;
  long timeouts_seen = 0;  // TIMEOUT causes set by the design

  const Model& model() const { return model_; }
  long cycles() const { return cycle_; }

  void reset() {
    model_ = Model{};
    sw_ = BlockCfg{};
    request_ = false;
    clear_cause_ = false;
    dut_->i_rst_n = 0;
    drive_idle();
    for (int i = 0; i < 4; ++i) {
      dut_->i_clk = 0;
      dut_->eval();
      dut_->i_clk = 1;
      dut_->eval();
      ++cycle_;
    }
    dut_->i_rst_n = 1;
    compare();
  }

  // Software writes: a mode request, the active TIMEOUT and SETTLE_K, and a
  // write-one-to-clear of the TOUT cause
  void request(int mode) {
    sw_.mode = mode;
    request_ = true;
  }
  void set_timeout(uint32_t timeout) { sw_.timeout = timeout; }
  void set_settle_k(int k) { sw_.settle_k = k; }
  void clear_cause() { clear_cause_ = true; }

  // One block whose commit reports r on the block before, which the guard
  // makes consistent with that block
  void block(Report r, bool stop = false) {
    if (!model_.prev.est) {
      r.adapted = 0;
      r.frozen = false;
      r.stopped = false;
    }
    if (r.load || r.rollback) r.adapted = 0;
    if (r.stopped) r.adapted &= ~ADAPT_SKEW;

    for (int c = 0; c < BLOCK_CYCLES; ++c) {
      drive_idle();
      dut_->i_mode_req = request_;
      dut_->i_stop = stop;
      if (c == 0 && clear_cause_) {
        dut_->i_irq_raw_write = 1;
        dut_->i_irq_clear = 1u << IRQ_TOUT_BIT;
      }
      dut_->i_decide = c == DECIDE_AT;
      const bool commit = c == COMMIT_AT;
      const bool wrap = c == BLOCK_CYCLES - 1;
      if (commit) {
        dut_->i_commit = 1;
        dut_->i_est = model_.prev.est;
        dut_->i_adapted = r.adapted;
        dut_->i_frozen = r.frozen;
        dut_->i_load = r.load;
        dut_->i_rollback = r.rollback;
        dut_->i_stopped = r.stopped;
      }
      dut_->i_blk_wrap = wrap;
      dut_->i_clk = 0;
      dut_->eval();

      // The cause is set from the commit cycle itself
      bool set = false;
      if (commit) {
        const bool counts_at_max = model_.count == COUNT_MAX && model_.prev.est && !r.load &&
                                   !r.rollback && !model_.blk.acq_entry &&
                                   model_.prev.mode == MODE_ACQUIRE &&
                                   model_.blk.mode == MODE_ACQUIRE &&
                                   model_.prev.phase == model_.blk.phase;
        if (counts_at_max) ++cover.saturated[model_.blk.phase];
        const int phase = model_.blk.phase;
        set = model_.commit(r);
        ++cover.commits;
        if (set) ++cover.timeouts[phase];
      }
      if (c == 0 && clear_cause_) {
        model_.cause = false;
        clear_cause_ = false;
        ++cover.cause_clears;
      }
      check.expect(dut_->o_timeout_set == set, "cycle %ld: TIMEOUT set %d, expected %d", cycle_,
                   dut_->o_timeout_set, set);
      if (dut_->o_timeout_set) ++timeouts_seen;
      if (wrap) {
        model_.boundary(sw_, request_);
        request_ = false;
      }

      dut_->i_clk = 1;
      dut_->eval();
      ++cycle_;
      compare();
    }
    ++cover.blocks;
  }

  void blocks(long n, const Report& r, bool stop = false) {
    for (long i = 0; i < n; ++i) block(r, stop);
  }

 private:
  void drive_idle() {
    dut_->i_blk_wrap = 0;
    dut_->i_decide = 0;
    dut_->i_commit = 0;
    dut_->i_mode = sw_.mode;
    dut_->i_mode_req = 0;
    dut_->i_timeout = sw_.timeout;
    dut_->i_settle_k = sw_.settle_k;
    dut_->i_irq_raw_write = 0;
    dut_->i_irq_clear = 0;
    dut_->i_est = 0;
    dut_->i_adapted = 0;
    dut_->i_frozen = 0;
    dut_->i_load = 0;
    dut_->i_rollback = 0;
    dut_->i_stopped = 0;
    dut_->i_stop = 0;
  }

  void compare() {
    const Model& m = model_;
    const uint32_t seq = dut_->o_seq_status_word;
    const uint32_t settled = m.settled[0] | (m.settled[1] << 1) | (m.settled[2] << 2);
    const uint32_t timeout = m.timeout[0] | (m.timeout[1] << 1) | (m.timeout[2] << 2);
    check.expect(dut_->o_mode == static_cast<uint32_t>(m.blk.mode),
                 "cycle %ld: mode %d, expected %d", cycle_, dut_->o_mode, m.blk.mode);
    check.expect(dut_->o_acq_entry == m.blk.acq_entry, "cycle %ld: acquire entry %d, expected %d",
                 cycle_, dut_->o_acq_entry, m.blk.acq_entry);
    check.expect(tb::get(seq, SEQ_PHASE_LSB, 2) == static_cast<uint64_t>(m.blk.phase),
                 "cycle %ld: SEQ_STATUS.PHASE %u, expected %d", cycle_,
                 static_cast<unsigned>(tb::get(seq, SEQ_PHASE_LSB, 2)), m.blk.phase);
    check.expect(tb::get(seq, SEQ_EST_BIT, 1) == m.blk.est,
                 "cycle %ld: SEQ_STATUS.EST %u, expected %d", cycle_,
                 static_cast<unsigned>(tb::get(seq, SEQ_EST_BIT, 1)), m.blk.est);
    check.expect(tb::get(seq, SEQ_SETTLED_LSB, 3) == settled,
                 "cycle %ld: SEQ_STATUS settled flags 0x%x, expected 0x%x", cycle_,
                 static_cast<unsigned>(tb::get(seq, SEQ_SETTLED_LSB, 3)), settled);
    check.expect(tb::get(seq, SEQ_TIMEOUT_LSB, 3) == timeout,
                 "cycle %ld: SEQ_STATUS timeout flags 0x%x, expected 0x%x", cycle_,
                 static_cast<unsigned>(tb::get(seq, SEQ_TIMEOUT_LSB, 3)), timeout);
    check.expect(tb::get(dut_->o_irq_raw_word, IRQ_TOUT_BIT, 1) == m.cause,
                 "cycle %ld: IRQ_RAW.TOUT %u, expected %d", cycle_,
                 static_cast<unsigned>(tb::get(dut_->o_irq_raw_word, IRQ_TOUT_BIT, 1)), m.cause);
    check.expect(dut_->o_phase_count == m.count, "cycle %ld: phase counter %u, expected %u",
                 cycle_, dut_->o_phase_count, m.count);
  }

  std::unique_ptr<Vmth_pwrseq_tb> dut_;
  Model model_;
  BlockCfg sw_;
  bool request_ = false;
  bool clear_cause_ = false;
  long cycle_ = 0;
};

bool report(tb::Checker& check, long before, const char* name) {
  const bool ok = check.failures == before;
  std::printf("%-44s %s\n", name, ok ? "pass" : "FAIL");
  return ok;
}

Report frozen() { return Report{}; }

Report adapting(unsigned loops) {
  Report r;
  r.adapted = loops;
  r.frozen = false;
  return r;
}

Report stopped() {
  Report r;
  r.adapted = ADAPT_OFFSET | ADAPT_GAIN;
  r.frozen = true;
  r.stopped = true;
  return r;
}

Report restart(bool load) {
  Report r;
  r.frozen = false;
  r.load = load;
  r.rollback = !load;
  return r;
}

// Frozen commits until the counter has stayed at 0xFFFF for extra commits,
// with a rollback and a load now and then, which count nowhere
void run_to_saturation(Bench& bench, const Report& hold, bool stop, long extra) {
  long n = 0;
  while (bench.model().count != COUNT_MAX && n < 2 * 0x10000) {
    if (n % 4099 == 4098) {
      bench.block(restart(n % 2 == 0), stop);
    } else {
      bench.block(hold, stop);
    }
    ++n;
  }
  bench.check.expect(bench.model().count == COUNT_MAX, "counter at 0xFFFF after %ld blocks", n);
  bench.blocks(extra, hold, stop);
}

// Blocks until the phase of the current block is the one given
void settle_into(Bench& bench, int phase) {
  for (int n = 0; bench.model().blk.phase != phase && n < 16; ++n) {
    const int now = bench.model().blk.phase;
    bench.block(adapting(now == PHASE_OFFSET ? ADAPT_OFFSET : ADAPT_OFFSET | ADAPT_GAIN));
  }
  bench.check.expect(bench.model().blk.phase == phase, "%s phase reached",
                     PHASE_NAME[phase]);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  tb::Checker& check = bench.check;
  long before = 0;
  long seen = 0;
  constexpr long EXTRA = 300;

  bench.reset();
  bench.blocks(3, frozen());
  report(check, before, "reset and bypass");

  // SHORT TIMEOUTS
  // TIMEOUT 5 is reached at the fifth counted commit. Raised to 20 above the
  // counter it is reached again, lowered to 10 below it never.
  before = check.failures;
  seen = bench.timeouts_seen;
  bench.set_timeout(5);
  bench.request(MODE_ACQUIRE);
  bench.blocks(4, frozen());
  bench.block(restart(true));
  bench.block(restart(false));
  bench.blocks(4, frozen());
  check.expect(bench.timeouts_seen - seen == 1, "one TIMEOUT at 5, seen %ld",
               bench.timeouts_seen - seen);
  bench.set_timeout(20);
  bench.blocks(20, frozen());
  bench.clear_cause();
  bench.set_timeout(10);
  bench.blocks(40, frozen());
  check.expect(bench.timeouts_seen - seen == 2, "TIMEOUT at 5 and 20 only, seen %ld",
               bench.timeouts_seen - seen);
  report(check, before, "short timeouts in the offset phase");

  // OFFSET PHASE, TIMEOUT 0xFFFF
  // The cause is set once, at the commit that takes the counter from 0xFFFE
  // to 0xFFFF. Once cleared it stays clear at any TIMEOUT.
  before = check.failures;
  seen = bench.timeouts_seen;
  bench.set_timeout(COUNT_MAX);
  bench.set_settle_k(4);
  bench.request(MODE_ACQUIRE);
  run_to_saturation(bench, frozen(), false, EXTRA);
  check.expect(bench.timeouts_seen - seen == 1,
               "one TIMEOUT at 0xFFFF in the offset phase, seen %ld", bench.timeouts_seen - seen);
  bench.clear_cause();
  bench.blocks(EXTRA, frozen());
  for (uint32_t timeout : {1u, 3u, 0x8000u, COUNT_MAX - 1, COUNT_MAX, 0u}) {
    bench.set_timeout(timeout);
    bench.blocks(EXTRA, frozen());
  }
  check.expect(bench.timeouts_seen - seen == 1, "no TIMEOUT from a saturated counter, seen %ld",
               bench.timeouts_seen - 1 - seen);
  report(check, before, "offset phase to 0xFFFF, TIMEOUT 0xFFFF");

  // GAIN PHASE, TIMEOUT LOWERED BELOW THE COUNTER
  before = check.failures;
  seen = bench.timeouts_seen;
  bench.set_timeout(COUNT_MAX);
  bench.set_settle_k(1);
  bench.request(MODE_ACQUIRE);
  bench.block(frozen());
  settle_into(bench, PHASE_GAIN);
  for (long n = 0; n < 20000; ++n) bench.block(n % 2 ? frozen() : adapting(ADAPT_OFFSET));
  bench.set_timeout(10000);
  run_to_saturation(bench, frozen(), false, EXTRA);
  bench.set_timeout(COUNT_MAX);
  bench.blocks(EXTRA, frozen());
  check.expect(bench.timeouts_seen == seen, "no TIMEOUT in the gain phase, seen %ld",
               bench.timeouts_seen - seen);
  report(check, before, "gain phase to 0xFFFF, TIMEOUT lowered");

  // SKEW PHASE, TIMEOUT 0
  // The runaway stop keeps the skew loop frozen in every other commit.
  before = check.failures;
  seen = bench.timeouts_seen;
  bench.set_timeout(0);
  bench.request(MODE_ACQUIRE);
  bench.block(frozen());
  settle_into(bench, PHASE_SKEW);
  for (long n = 0; n < 1000; ++n) bench.block(n % 2 ? stopped() : frozen(), true);
  run_to_saturation(bench, stopped(), true, EXTRA);
  for (uint32_t timeout : {COUNT_MAX, 1u, 0u}) {
    bench.set_timeout(timeout);
    bench.blocks(EXTRA, stopped(), true);
  }
  check.expect(bench.timeouts_seen == seen, "no TIMEOUT with TIMEOUT 0, seen %ld",
               bench.timeouts_seen - seen);
  report(check, before, "skew phase to 0xFFFF, TIMEOUT 0");

  // EVERY PHASE AFTER AN ACQUIRE ENTRY
  // The entry clears the saturated counter, and each phase times out at its
  // third counted commit before its loop settles.
  before = check.failures;
  seen = bench.timeouts_seen;
  bench.set_timeout(3);
  bench.request(MODE_ACQUIRE);
  bench.blocks(5, frozen());
  settle_into(bench, PHASE_GAIN);
  bench.blocks(4, adapting(ADAPT_OFFSET));
  settle_into(bench, PHASE_SKEW);
  bench.blocks(4, stopped(), true);
  check.expect(bench.timeouts_seen - seen == 3, "one TIMEOUT in each phase, seen %ld",
               bench.timeouts_seen - seen);
  const auto& flags = bench.model().timeout;
  check.expect(flags[0] && flags[1] && flags[2], "reference timeout flags of every phase");
  bench.request(MODE_BYPASS);
  bench.blocks(3, frozen());
  report(check, before, "every phase after an acquire entry");

  // COVERAGE
  const Cover& cv = bench.cover;
  for (int p = 0; p < LOOPS; ++p) {
    std::printf("cover: %-6s phase timeouts %ld, commits at 0xFFFF %ld\n", PHASE_NAME[p],
                cv.timeouts[p], cv.saturated[p]);
    check.expect(cv.timeouts[p] >= (p == PHASE_OFFSET ? 4 : 1), "cover: %s phase timeouts %ld",
                 PHASE_NAME[p], cv.timeouts[p]);
  }
  for (int p = 0; p < LOOPS; ++p) {
    check.expect(cv.saturated[p] >= EXTRA, "cover: %s phase commits at 0xFFFF %ld",
                 PHASE_NAME[p], cv.saturated[p]);
  }
  check.expect(cv.cause_clears >= 2, "cover: TOUT cleared %ld times", cv.cause_clears);
  std::printf("cover: blocks %ld, commits %ld, TOUT clears %ld\n", cv.blocks, cv.commits,
              cv.cause_clears);

  std::printf("%s: %ld cycles, %ld checks, %ld failures\n", check.failures ? "FAIL" : "PASS",
              bench.cycles(), check.checks, check.failures);
  return check.failures ? 1 : 0;
}
