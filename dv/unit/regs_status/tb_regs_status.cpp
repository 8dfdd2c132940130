// Unit testbench of the saturating event counters of mth_regs_status.
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vmth_regs_status_tb.h"
#include "tb_bits.h"
#include "verilated.h"

#ifndef TB_M
#error "TB_M must give the channel count"
#endif

namespace {

constexpr int M = TB_M;
constexpr uint32_t ALL_CHANNELS = (1u << M) - 1;

// STOP_STAT fields
constexpr int STOP_CNT_W = 15;
constexpr int STOP_WAIT_BIT = 15;
constexpr int STOP_EXP_LSB = 16;
constexpr int STOP_EXP_W = 3;
constexpr int STOP_QUAL_BIT = 19;
constexpr int RUNS_LSB = 24;

enum Field { FRZ, CLMP, ROLL, MOVE, RUNS, FIELDS };
const char* const FIELD_NAME[FIELDS] = {"COUNT0.FRZ", "COUNT0.CLMP", "COUNT1.ROLL", "COUNT1.MOVE",
                                        "STOP_STAT.RUNS"};
constexpr std::array<uint32_t, FIELDS> LIMIT = {0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 255};

// One commit report as the guard gives it. A runaway event is a rollback
// whose codes are not moves, and a load wins over either event.
struct Commit {
  bool est = true;
  bool frozen = false;
  bool load = false;
  bool rollback = false;
  bool runaway = false;
  bool clamp = false;
  uint32_t moved = 0;
};

struct StopState {
  uint32_t count = 0;
  bool wait = false;
  uint32_t exp = 0;
  bool qual = false;
};

std::array<uint32_t, FIELDS> increments(const Commit& c) {
  std::array<uint32_t, FIELDS> inc{};
  inc[FRZ] = c.est && c.frozen;
  inc[CLMP] = c.clamp;
  inc[ROLL] = c.rollback;
  inc[MOVE] = static_cast<uint32_t>(std::bitset<32>(c.moved).count());
  inc[RUNS] = c.runaway;
  return inc;
}

struct Cover {
  std::array<long, FIELDS> reached{};     // limit reached from below
  std::array<long, FIELDS> held{};        // increments dropped at the limit
  std::array<long, FIELDS> cleared_full{};  // CMD.CLR at the limit
  std::array<long, FIELDS> collision{};   // increment in the cycle of CMD.CLR
  long move_exact = 0;                    // MOVE add that lands on 0xFFFF
  long move_over = 0;                     // MOVE add that would pass 0xFFFF
  long commits = 0;
  long clears = 0;
};

class Bench {
 public:
  Bench() : dut_(new Vmth_regs_status_tb) {}
  ~Bench() { dut_->final(); }

  tb::Checker check;
  Cover cover;

  long cycles() const { return cycle_; }
  uint32_t value(Field f) const { return model_[f]; }
  bool full() const {
    for (int f = 0; f < FIELDS; ++f) {
      if (model_[f] != LIMIT[f]) return false;
    }
    return true;
  }

  void reset() {
    model_.fill(0);
    stop_ = StopState{};
    next_stop_ = StopState{};
    dut_->i_stop_count = 0;
    dut_->i_stop_wait = 0;
    dut_->i_stop_exp = 0;
    dut_->i_stop_qual = 0;
    dut_->i_rst_n = 0;
    drive(nullptr, false);
    for (int i = 0; i < 4; ++i) clock();
    dut_->i_rst_n = 1;
    compare();
  }

  // One clock cycle with an optional commit and CMD.CLR
  void step(const Commit* commit, bool clear) {
    drive(commit, clear);
    clock();

    // CMD.CLR first, then the commit's increment
    const auto inc = commit ? increments(*commit) : std::array<uint32_t, FIELDS>{};
    if (clear) {
      ++cover.clears;
      for (int f = 0; f < FIELDS; ++f) {
        if (model_[f] == LIMIT[f]) ++cover.cleared_full[f];
        if (inc[f] != 0) ++cover.collision[f];
        model_[f] = 0;
      }
    }
    if (commit) {
      ++cover.commits;
      for (int f = 0; f < FIELDS; ++f) {
        if (inc[f] == 0) continue;
        const uint32_t sum = model_[f] + inc[f];
        if (model_[f] == LIMIT[f]) ++cover.held[f];
        if (model_[f] < LIMIT[f] && sum >= LIMIT[f]) ++cover.reached[f];
        if (f == MOVE && model_[f] < LIMIT[f] && sum == LIMIT[f]) ++cover.move_exact;
        if (f == MOVE && model_[f] < LIMIT[f] && sum > LIMIT[f]) ++cover.move_over;
        model_[f] = sum > LIMIT[f] ? LIMIT[f] : sum;
      }
      stop_ = next_stop_;
    }
    compare();

    // Inputs are only valid in their cycle
    drive(nullptr, false);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(nullptr, false);
  }

  // The guard's stop status is a register that changes with the commit
  void set_stop(const StopState& next) { next_stop_ = next; }

 private:
  void drive(const Commit* commit, bool clear) {
    const Commit none{};
    const Commit& c = commit ? *commit : none;
    dut_->i_clear_counts = clear;
    dut_->i_commit = commit != nullptr;
    dut_->i_est = c.est;
    dut_->i_frozen = c.frozen;
    dut_->i_load = c.load;
    dut_->i_rollback = c.rollback;
    dut_->i_runaway = c.runaway;
    dut_->i_clamp = c.clamp;
    dut_->i_moved = c.moved;
    if (commit) {
      dut_->i_stop_count = next_stop_.count;
      dut_->i_stop_wait = next_stop_.wait;
      dut_->i_stop_exp = next_stop_.exp;
      dut_->i_stop_qual = next_stop_.qual;
    }
  }

  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  void compare() {
    const uint32_t count0 = dut_->o_count0_word;
    const uint32_t count1 = dut_->o_count1_word;
    const uint32_t stop = dut_->o_stop_stat_word;
    const std::array<uint32_t, FIELDS> seen = {
        static_cast<uint32_t>(tb::get(count0, 0, 16)),
        static_cast<uint32_t>(tb::get(count0, 16, 16)),
        static_cast<uint32_t>(tb::get(count1, 0, 16)),
        static_cast<uint32_t>(tb::get(count1, 16, 16)),
        static_cast<uint32_t>(tb::get(stop, RUNS_LSB, 8)),
    };
    for (int f = 0; f < FIELDS; ++f) {
      check.expect(seen[f] == model_[f], "cycle %ld: %s %u, expected %u", cycle_, FIELD_NAME[f],
                   seen[f], model_[f]);
    }
    const uint32_t low = static_cast<uint32_t>(tb::get(stop, 0, RUNS_LSB));
    const uint32_t expected = stop_.count | (uint32_t{stop_.wait} << STOP_WAIT_BIT) |
                              (stop_.exp << STOP_EXP_LSB) | (uint32_t{stop_.qual} << STOP_QUAL_BIT);
    check.expect(low == expected, "cycle %ld: STOP_STAT bits 23:0 0x%06x, expected 0x%06x",
                 cycle_, low, expected);
  }

  std::unique_ptr<Vmth_regs_status_tb> dut_;
  std::array<uint32_t, FIELDS> model_{};
  StopState stop_;
  StopState next_stop_;
  long cycle_ = 0;
};

uint32_t channels(int n) { return n >= 32 ? ~0u : (1u << n) - 1; }

Commit random_commit(std::mt19937& rng) {
  Commit c;
  c.est = rng() % 8 != 0;
  c.frozen = rng() % 8 != 0;
  c.clamp = rng() % 8 != 0;
  c.moved = rng() & ALL_CHANNELS;
  if (rng() % 32 == 0) {
    c.load = true;
    c.moved = 0;
  } else if (rng() % 48 == 0) {
    c.rollback = true;
    c.runaway = true;
    c.moved = 0;
  } else {
    c.rollback = rng() % 8 != 0;
  }
  return c;
}

StopState random_stop(std::mt19937& rng) {
  StopState s;
  s.count = rng() & channels(STOP_CNT_W);
  s.wait = rng() & 1;
  s.exp = rng() & channels(STOP_EXP_W);
  s.qual = rng() & 1;
  return s;
}

bool report(tb::Checker& check, long before, const char* name) {
  const bool ok = check.failures == before;
  std::printf("%-38s %s\n", name, ok ? "pass" : "FAIL");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  tb::Checker& check = bench.check;
  std::mt19937 rng(11);
  long before = 0;

  bench.reset();
  report(check, before, "reset");

  // RANDOM COMMITS TO SATURATION
  // One to three idle cycles between commits. The run goes on until every
  // field has dropped increments at its limit.
  before = check.failures;
  constexpr long HELD_GOAL = 64;
  constexpr long RANDOM_COMMITS_MAX = 400000;
  for (long n = 0; n < RANDOM_COMMITS_MAX; ++n) {
    bool done = true;
    for (int f = 0; f < FIELDS; ++f) done = done && bench.cover.held[f] >= HELD_GOAL;
    if (done) break;
    const Commit c = random_commit(rng);
    bench.set_stop(random_stop(rng));
    bench.step(&c, false);
    bench.idle(1 + static_cast<int>(rng() % 3));
  }
  report(check, before, "random commits to saturation");

  // CMD.CLR AT THE LIMIT
  before = check.failures;
  check.expect(bench.full(), "every field at its limit before CMD.CLR");
  bench.step(nullptr, true);
  bench.idle(2);
  report(check, before, "CMD.CLR at the limit");

  // EVERY FIELD EVERY COMMIT
  // The skew loop clamps and rolls back at every commit, with a runaway event
  // in every fourth and every channel moving in the others. MOVE then steps
  // by M until one move short of 0xFFFF, where a commit moves exactly the
  // channels that are left.
  before = check.failures;
  for (long n = 0; !bench.full() && n < 0x10000 + 16; ++n) {
    Commit c;
    c.frozen = true;
    c.clamp = true;
    c.rollback = true;
    if (n % 4 == 3) {
      c.runaway = true;
    } else {
      const uint32_t left = LIMIT[MOVE] - bench.value(MOVE);
      c.moved = left >= static_cast<uint32_t>(M) ? ALL_CHANNELS : channels(static_cast<int>(left));
    }
    bench.step(&c, false);
    bench.idle(1);
  }
  check.expect(bench.full(), "every field at its limit after the directed commits");
  for (int i = 0; i < 16; ++i) {
    Commit c;
    c.frozen = true;
    c.clamp = true;
    c.rollback = true;
    c.runaway = i % 2 == 0;
    c.moved = c.runaway ? 0 : ALL_CHANNELS;
    bench.step(&c, false);
  }
  report(check, before, "every field every commit");

  // CMD.CLR WITH A RUNAWAY COMMIT
  // RUNS reads 1, FRZ, CLMP and ROLL read 1, MOVE reads 0.
  before = check.failures;
  {
    Commit c;
    c.frozen = true;
    c.clamp = true;
    c.rollback = true;
    c.runaway = true;
    bench.set_stop(StopState{128, true, 1, true});
    bench.step(&c, true);
    check.expect(bench.value(RUNS) == 1 && bench.value(MOVE) == 0,
                 "reference after CMD.CLR with a runaway commit");
  }
  bench.idle(2);
  report(check, before, "CMD.CLR with a runaway commit");

  // CMD.CLR WITH A MOVE OF EVERY CHANNEL
  before = check.failures;
  for (int n = 0; n < 40; ++n) {
    const Commit c = random_commit(rng);
    bench.step(&c, false);
  }
  {
    Commit c;
    c.est = false;
    c.frozen = true;
    c.moved = ALL_CHANNELS;
    bench.set_stop(StopState{});
    bench.step(&c, true);
    check.expect(bench.value(MOVE) == static_cast<uint32_t>(M) && bench.value(FRZ) == 0,
                 "reference after CMD.CLR with a move of every channel");
  }
  bench.idle(2);
  report(check, before, "CMD.CLR with a move of every channel");

  // MOVE PAST 0xFFFF FROM ZERO
  // 0xFFFF is no multiple of M, so the last move would pass the limit.
  before = check.failures;
  bench.step(nullptr, true);
  for (long n = 0; bench.value(MOVE) != LIMIT[MOVE] && n < 0x10000; ++n) {
    Commit c;
    c.moved = ALL_CHANNELS;
    bench.step(&c, false);
  }
  for (int n = 0; n < 8; ++n) {
    Commit c;
    c.moved = ALL_CHANNELS;
    bench.step(&c, false);
  }
  report(check, before, "MOVE past 0xFFFF in steps of M");

  // RANDOM COMMITS AND CMD.CLR
  before = check.failures;
  for (long n = 0; n < 20000; ++n) {
    const bool clear = rng() % 64 == 0;
    if (rng() % 2) {
      const Commit c = random_commit(rng);
      bench.set_stop(random_stop(rng));
      bench.step(&c, clear);
    } else {
      bench.step(nullptr, clear);
    }
  }
  report(check, before, "random commits and CMD.CLR");

  // RESET WITH COUNTS
  before = check.failures;
  {
    Commit c;
    c.frozen = true;
    c.clamp = true;
    c.rollback = true;
    c.runaway = true;
    bench.step(&c, false);
  }
  bench.reset();
  bench.idle(2);
  report(check, before, "reset with counts");

  // COVERAGE
  const Cover& cv = bench.cover;
  for (int f = 0; f < FIELDS; ++f) {
    check.expect(cv.reached[f] >= 2, "cover: %s reached its limit %ld times, need 2",
                 FIELD_NAME[f], cv.reached[f]);
    check.expect(cv.held[f] >= HELD_GOAL, "cover: %s held %ld increments at its limit, need %ld",
                 FIELD_NAME[f], cv.held[f], HELD_GOAL);
    check.expect(cv.cleared_full[f] >= 2, "cover: %s cleared at its limit %ld times, need 2",
                 FIELD_NAME[f], cv.cleared_full[f]);
    check.expect(cv.collision[f] >= 2, "cover: %s incremented with CMD.CLR %ld times, need 2",
                 FIELD_NAME[f], cv.collision[f]);
    std::printf("cover: %-15s reached %ld held %ld cleared at the limit %ld collisions %ld\n",
                FIELD_NAME[f], cv.reached[f], cv.held[f], cv.cleared_full[f], cv.collision[f]);
  }
  check.expect(cv.move_exact >= 1, "cover: MOVE landed on 0xFFFF %ld times", cv.move_exact);
  check.expect(cv.move_over >= 1, "cover: MOVE passed 0xFFFF %ld times", cv.move_over);
  std::printf("cover: MOVE landed on 0xFFFF %ld, passed it %ld, commits %ld, clears %ld\n",
              cv.move_exact, cv.move_over, cv.commits, cv.clears);

  std::printf("%s: %ld cycles, %ld checks, %ld failures\n", check.failures ? "FAIL" : "PASS",
              bench.cycles(), check.checks, check.failures);
  return check.failures ? 1 : 0;
}
