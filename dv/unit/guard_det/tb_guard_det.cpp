// Unit testbench of the gain and offset statistics and the freeze checks against the specification.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "Vmth_guard_det_tb.h"
#include "tb_bits.h"
#include "verilated.h"

#ifndef TB_M
#error "TB_M must give the channel count"
#endif

namespace {

constexpr int M = TB_M;
constexpr int LANES = 2 * M;
constexpr int LOG2M = (M == 4) ? 2 : (M == 8) ? 3 : 4;
constexpr int OUT_W = 16;
constexpr int STAT_SUM_W = 33;
constexpr int STAT_SQ_W = 48;
constexpr int ACC_W = 48;
constexpr int CNT_W = 17;
constexpr int OFS_STEP_W = 26;
constexpr int OFS_STEP_FRAC = 10;
constexpr int KOFF_MAX = 6;
constexpr int GAIN_STEP_W = 25;
constexpr int SETTLE = 512;
constexpr int DECIDE_CYCLE = 300;
constexpr int DECIDE_MARGIN = 24;
constexpr int STAT_LATENCY = 40;
constexpr int CORRELATOR_LATENCY = 5;  // cycles from the last window cycle to new R'ss and counts
constexpr uint32_t QUIET_THR_RESET = 256;
constexpr uint32_t OFS_PLAUS_RESET = 128;

// Freeze reasons in the bit order of o_freeze
enum Why { QUIET = 0, DET_ODD, DET_EVEN, OFS_IMPL, RSS_LOW, FRAMES, CLIPPED, HOLD };
constexpr int CHECKED_REASONS = 7;

using i128 = __int128;

// ARITHMETIC
i128 floor_shift(i128 value, int shift) {
  const i128 divisor = i128{1} << shift;
  i128 quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

i128 saturate(i128 value, int width) {
  const i128 top = (i128{1} << (width - 1)) - 1;
  const i128 bottom = -(i128{1} << (width - 1));
  return value > top ? top : value < bottom ? bottom : value;
}

i128 magnitude(i128 value) { return value < 0 ? -value : value; }

int twiddle(int j) { return static_cast<int>(std::floor(256.0 * std::cos(M_PI * j / 16.0) + 0.5)); }

int leading_one(i128 value) {
  int position = 0;
  for (int i = 0; i < 127; i++) {
    if ((value >> i) & 1) position = i;
  }
  return position;
}

// RANDOM SOURCE
std::mt19937_64 rng;
uint64_t below(uint64_t n) { return n ? rng() % n : 0; }
double unit_interval() { return static_cast<double>(rng() >> 11) * (1.0 / 9007199254740992.0); }

// STIMULUS
struct Cycle {
  int16_t y[LANES];
  bool ovr[LANES];
  bool clean;
  bool acc0;
  bool acc1;
  bool late;
  bool last;
};

struct Block {
  bool est = false;
  bool track = false;
  int l = 10;
  std::vector<Cycle> cycles;  // settle then window, as seen at the tap
  int reset_at = -1;          // first cycle of a two-cycle reset
};

struct Config {
  int l = 10;
  int k_off = 0;
  int k_gain = 0;
  uint32_t quiet = 0;
  uint32_t det = 0;
  uint32_t rss = 0;
  uint32_t plaus = 0;
};

enum Scenario {
  PLAIN = 0,
  QUIET_HALF,
  RAIL,
  DEAD_CHANNEL,
  EXTRA,
  NOISY_DC,
  EMPTY_HALF,
  FULL_SCALE,
  SCENARIOS
};

Block make_block(bool est, int scenario) {
  Block block;
  block.est = est;
  block.track = below(3) == 0;
  block.l = 10 + static_cast<int>(below(3));
  if (below(6) == 0) block.l = 13;
  if (scenario == FULL_SCALE) block.l = 16;
  const int length = 1 << block.l;
  const int window = block.track ? length : length / 2;

  // SIGNAL
  const double amplitude = 50 + unit_interval() * 20000;
  const double frequency = unit_interval() * 0.5;
  const double phase = unit_interval() * 6.283;
  const double critical_amplitude = below(2) == 0 ? unit_interval() * 8000 : 0;
  const int critical_k = 1 + static_cast<int>(below(M));
  double offset[M];
  double gain[M];
  for (int c = 0; c < M; c++) {
    offset[c] = below(3) == 0 ? (unit_interval() - 0.5) * 4000 : (unit_interval() - 0.5) * 40;
    gain[c] = 1 + (unit_interval() - 0.5) * 0.2;
  }

  // FAULTS
  static const double OVERRANGE_RATES[] = {0, 1e-4, 3e-3, 0.03};
  static const double GAP_RATES[] = {0, 1e-3, 1e-2};
  const double overrange_rate = OVERRANGE_RATES[below(4)];
  const double gap_rate = GAP_RATES[below(3)];
  const int quiet_half = scenario == QUIET_HALF ? static_cast<int>(below(2)) : -1;
  const int rail_channel = scenario == RAIL ? static_cast<int>(below(M)) : -1;
  const int rail_value = below(2) ? 32767 : -32768;
  const bool rail_opposite = below(2);
  const double first_scale = scenario == DEAD_CHANNEL ? (below(2) ? 0.0 : 0.0002) : 1.0;

  // A DC level with a fraction and little noise, of either sign
  const double dc_level = (unit_interval() - 0.5) * 60000;
  const int empty_half = scenario == EMPTY_HALF ? static_cast<int>(below(2)) : -1;

  // Rail samples, each channel at the negative rail or with its own share of positive ones
  double rail_share[M];
  for (int c = 0; c < M; c++) rail_share[c] = below(2) ? 0.0 : unit_interval();

  int gap_left = 0;
  long frame = 0;
  const int total = SETTLE + window;
  for (int t = 0; t < total; t++) {
    Cycle cycle{};
    const bool in_window = est && t >= SETTLE;
    const int w = t - SETTLE;
    if (gap_left > 0) {
      gap_left--;
      cycle.clean = false;
    } else if (unit_interval() < gap_rate) {
      gap_left = static_cast<int>(below(5));
      cycle.clean = false;
    } else {
      cycle.clean = true;
    }

    // Track accumulates group 0 in the first half and group 1 in the second.
    const bool late = in_window && w >= window / 2;
    if (in_window && (late ? 1 : 0) == empty_half) cycle.clean = false;
    cycle.acc0 = in_window && !(block.track && late);
    cycle.acc1 = in_window && !(block.track && !late);
    cycle.late = late;
    cycle.last = est && t == total - 1;

    for (int g = 0; g < 2; g++) {
      for (int c = 0; c < M; c++) {
        const long n = (frame + g) * M + c;
        double v =
            amplitude * std::sin(6.283185307179586 * frequency * n + phase) * gain[c] + offset[c];
        v += critical_amplitude * std::cos(M_PI * critical_k * n / M);
        v += (unit_interval() - 0.5) * 6;
        if (c == 0) v *= first_scale;
        if (quiet_half >= 0 && in_window && (late ? 1 : 0) == quiet_half) v = 1234 + 5 * c;
        if (c == rail_channel) v = rail_value;
        if (c == 0 && rail_channel > 0 && rail_opposite) v = -rail_value;
        if (scenario == NOISY_DC) v = dc_level + (unit_interval() - 0.5) * 2;
        if (scenario == FULL_SCALE) v = unit_interval() < rail_share[c] ? 32767 : -32768;
        long sample = std::lround(v);
        if (sample > 32767) sample = 32767;
        if (sample < -32768) sample = -32768;
        cycle.y[g * M + c] = static_cast<int16_t>(sample);
        cycle.ovr[g * M + c] = unit_interval() < overrange_rate;
      }
    }
    frame += 2;
    block.cycles.push_back(cycle);
  }
  return block;
}

// REFERENCE MODEL
struct Expect {
  i128 sum[M];
  i128 alt[M];
  i128 sq[M];
  i128 half_sum[M][2];
  i128 half_sq[M][2];
  int64_t frames = 0;
  int64_t half_frames[2] = {0, 0};
  int64_t ofs_step[M];
  int64_t gain_step[M];
  int freeze = 0;
  uint32_t hits = 0;
  int64_t r_ss = 0;
  int64_t count[M];
  long last_cycle = 0;
  bool got_stat = false;
  bool got_step = false;
  bool got_det = false;
};

void statistics(const Block& block, Expect& expect) {
  for (int c = 0; c < M; c++) expect.sum[c] = expect.alt[c] = expect.sq[c] = 0;
  for (int c = 0; c < M; c++) {
    for (int h = 0; h < 2; h++) expect.half_sum[c][h] = expect.half_sq[c][h] = 0;
  }
  expect.frames = 0;
  expect.half_frames[0] = expect.half_frames[1] = 0;
  for (size_t t = 0; t < block.cycles.size(); t++) {
    // A reset in the window clears everything accumulated before its end.
    if (block.reset_at >= 0 && static_cast<int>(t) <= block.reset_at + 1) continue;
    const Cycle& cycle = block.cycles[t];
    for (int g = 0; g < 2; g++) {
      const bool accumulated = g ? cycle.acc1 : cycle.acc0;
      if (!accumulated || !block.est) continue;
      bool whole = cycle.clean;
      for (int c = 0; c < M; c++) whole = whole && !cycle.ovr[g * M + c];
      if (!whole) continue;
      expect.frames++;
      expect.half_frames[cycle.late]++;
      for (int c = 0; c < M; c++) {
        const i128 y = cycle.y[g * M + c];
        expect.sum[c] += y;
        expect.alt[c] += g ? -y : y;
        expect.sq[c] += y * y;
        expect.half_sum[c][cycle.late] += y;
        expect.half_sq[c][cycle.late] += y * y;
      }
    }
  }
}

void proposals(const Config& config, Expect& expect) {
  expect.ofs_step[0] = expect.gain_step[0] = 0;
  for (int c = 1; c < M; c++) {
    const int shift = config.l + config.k_off - OFS_STEP_FRAC;
    const i128 sum_difference = expect.sum[c] - expect.sum[0];
    const i128 rounded =
        shift == 0 ? sum_difference
                   : floor_shift(sum_difference + (i128{1} << (shift - 1)), shift);
    expect.ofs_step[c] = static_cast<int64_t>(saturate(rounded, OFS_STEP_W));
    if (expect.sq[0] == 0) {
      expect.gain_step[c] = 0;
      continue;
    }
    const int s = leading_one(expect.sq[0]) + config.k_gain - 22;
    const i128 difference = expect.sq[0] - expect.sq[c];
    const i128 step =
        s > 0 ? floor_shift(difference + (i128{1} << (s - 1)), s) : difference * (i128{1} << (-s));
    expect.gain_step[c] = static_cast<int64_t>(saturate(step, GAIN_STEP_W));
  }
}

// N_h times the summed AC power of half h, sum of N_h Q_c,h - S_c,h^2
i128 ac_total(const Expect& expect, int h) {
  const i128 frames = expect.half_frames[h];
  i128 total = 0;
  for (int c = 0; c < M; c++)
    total += frames * expect.half_sq[c][h] - expect.half_sum[c][h] * expect.half_sum[c][h];
  return total;
}

bool half_quiet(const Expect& expect, uint32_t threshold, int h) {
  const i128 frames = expect.half_frames[h];
  return frames == 0 || ac_total(expect, h) < M * static_cast<i128>(threshold) * frames * frames;
}

// Smallest floor of the mean AC power over the halves that hold frames, -1 when none do
i128 ac_floor_min(const Expect& expect) {
  i128 least = -1;
  for (int h = 0; h < 2; h++) {
    const i128 frames = expect.half_frames[h];
    if (frames == 0) continue;
    const i128 mean = ac_total(expect, h) / (M * frames * frames);
    if (least < 0 || mean < least) least = mean;
  }
  return least;
}

i128 detector_energy(const Expect& expect, int l, int k) {
  i128 re = 0;
  i128 im = 0;
  for (int c = 0; c < M; c++) {
    const i128 v = floor_shift((k % 2) ? expect.alt[c] : expect.sum[c], l);
    const int j = (k * c * (16 / M)) % 32;
    re += v * twiddle(j);
    im += v * twiddle((j + 24) % 32);
  }
  const i128 energy = re * re + im * im;
  return k == M ? energy / 2 : energy;
}

i128 detector_power(const Expect& expect, int l) {
  i128 total = 0;
  for (int c = 0; c < M; c++) total += expect.sq[c];
  return floor_shift(total, l);
}

void freeze_checks(const Config& config, Expect& expect) {
  const int l = config.l;
  int freeze = 0;

  // QUIET INPUT
  if (config.quiet != 0 && (half_quiet(expect, config.quiet, 0) || half_quiet(expect, config.quiet, 1)))
    freeze |= 1 << QUIET;

  // CRITICAL FREQUENCIES
  const i128 limit =
      static_cast<i128>(config.det) * detector_power(expect, l) * (i128{1} << (LOG2M - 1));
  expect.hits = 0;
  for (int k = 1; k <= M; k++) {
    if (config.det != 0 && detector_energy(expect, l, k) > limit) {
      expect.hits |= 1u << (k - 1);
      freeze |= (k % 2) ? 1 << DET_ODD : 1 << DET_EVEN;
    }
  }

  // PLAUSIBLE OFFSETS
  for (int c = 0; c < M; c++) {
    if (magnitude(expect.sum[c] - expect.sum[0]) >
        static_cast<i128>(config.plaus) * (i128{1} << l)) {
      freeze |= 1 << OFS_IMPL;
    }
  }

  // LOW R'SS
  if (config.rss != 0 &&
      magnitude(expect.r_ss) * 1024 < static_cast<i128>(config.rss) * expect.sq[0]) {
    freeze |= 1 << RSS_LOW;
  }

  // FRAME BALANCE
  int64_t count_min = expect.count[0];
  int64_t count_max = expect.count[0];
  for (int c = 1; c < M; c++) {
    count_min = std::min(count_min, expect.count[c]);
    count_max = std::max(count_max, expect.count[c]);
  }
  if (count_min < count_max - count_max / 8 || count_max == 0) freeze |= 1 << FRAMES;

  // CLIPPING
  const int64_t length = int64_t{1} << l;
  if (expect.frames < length - length / 64) freeze |= 1 << CLIPPED;

  expect.freeze = freeze;
}

// THRESHOLDS
// Most thresholds are placed on or next to the compare boundary of the block's own statistics.
void pick_thresholds(Config& config, Expect& expect, bool negative_rss) {
  const int l = config.l;

  // One below, on and one above the floor of the smaller mean AC power
  const i128 ac_min = ac_floor_min(expect);
  switch (below(6)) {
    case 0:
      config.quiet = 0;
      break;
    case 1:
      config.quiet = static_cast<uint32_t>(rng());
      break;
    case 2:
      config.quiet = QUIET_THR_RESET;
      break;
    default: {
      i128 quiet = ac_min + static_cast<i128>(below(3)) - 1;
      if (quiet < 1) quiet = 1 + below(2);
      if (quiet > 0xFFFFFFFFll) quiet = 0xFFFFFFFFll;
      config.quiet = static_cast<uint32_t>(quiet);
    }
  }

  const i128 denominator = detector_power(expect, l) * (i128{1} << (LOG2M - 1));
  switch (below(5)) {
    case 0:
      config.det = 0;
      break;
    case 1:
      config.det = static_cast<uint32_t>(below(65536));
      break;
    default: {
      const int k = 1 + static_cast<int>(below(M));
      const i128 energy = detector_energy(expect, l, k);
      i128 det = denominator ? energy / denominator + static_cast<i128>(below(2))
                             : static_cast<i128>(below(65536));
      if (det < 1) det = 1;
      if (det > 65535) det = 65535;
      config.det = static_cast<uint32_t>(det);
    }
  }

  // Both signs of R'ss reach the boundary, including the most negative value.
  const int64_t r_max = (int64_t{1} << (ACC_W - 1)) - 1;
  switch (negative_rss ? 2 : below(4)) {
    case 0:
      expect.r_ss = below(2) ? r_max : -r_max - 1;
      break;
    case 1:
      expect.r_ss = tb::sign_extend(rng(), ACC_W);
      break;
    default: {
      // The smallest |R'ss| that is not low, then one below or above it
      const uint32_t rss = 1 + static_cast<uint32_t>(below(1023));
      const i128 bound = (static_cast<i128>(rss) * expect.sq[0] + 1023) / 1024;
      i128 size = bound + static_cast<i128>(below(3)) - 1;
      if (size < 0) size = 0;
      if (size > r_max) size = r_max;
      const bool negative = negative_rss || below(2) == 0;
      expect.r_ss = negative ? -static_cast<int64_t>(size) : static_cast<int64_t>(size);
      config.rss = rss;
    }
  }
  if (!negative_rss && below(4) == 0) {
    config.rss = 0;
  } else if (!negative_rss && below(4) == 0) {
    config.rss = static_cast<uint32_t>(below(1024));
  }

  i128 spread_max = 0;
  for (int c = 0; c < M; c++)
    spread_max = std::max(spread_max, magnitude(expect.sum[c] - expect.sum[0]));
  switch (below(5)) {
    case 0:
      config.plaus = 0;
      break;
    case 1:
      config.plaus = static_cast<uint32_t>(below(65536));
      break;
    case 2:
      config.plaus = OFS_PLAUS_RESET;
      break;
    default: {
      i128 plaus = (spread_max >> l) - static_cast<i128>(below(2));
      if (plaus < 0) plaus = 0;
      if (plaus > 65535) plaus = 65535;
      config.plaus = static_cast<uint32_t>(plaus);
    }
  }

  // Counts may sit exactly on the one-eighth limit.
  const int64_t base = below(8) == 0 ? 0 : static_cast<int64_t>(below(65537));
  const int64_t spread = base / (below(2) ? 6 : 40);
  for (int c = 0; c < M; c++) expect.count[c] = base - static_cast<int64_t>(below(spread + 1));
  if (below(2)) {
    int64_t largest = 0;
    for (int c = 0; c < M; c++) largest = std::max(largest, expect.count[c]);
    expect.count[below(M)] = largest - largest / 8 - static_cast<int64_t>(below(2));
    for (int c = 0; c < M; c++) expect.count[c] = std::max<int64_t>(expect.count[c], 0);
  }
}

// HARNESS
class Bench {
 public:
  explicit Bench(tb::Checker& check) : check_(check), top_(new Vmth_guard_det_tb) {}
  ~Bench() { delete top_; }

  void reset() {
    top_->i_rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->i_rst_n = 1;
  }

  void run_block(const Block& block, const Config& config, Expect& expect) {
    for (size_t t = 0; t < block.cycles.size(); t++) {
      drive(block.cycles[t], block.est);

      // The ended block's configuration appears shortly before its last
      // window cycle reaches the tap, as it does behind ingress.
      if (block.est && t + 12 == block.cycles.size()) apply(config);

      const bool in_reset = block.reset_at >= 0 && (static_cast<int>(t) == block.reset_at ||
                                                    static_cast<int>(t) == block.reset_at + 1);
      top_->i_rst_n = !in_reset;

      if (block.cycles[t].last) {
        finish();
        expect.last_cycle = cycle_;
        pending_ = &expect;
      }
      tick();
    }
  }

  void drain(int cycles) {
    const Cycle idle{};
    for (int t = 0; t < cycles; t++) {
      drive(idle, false);
      tick();
    }
    finish();
  }

  void close() { top_->final(); }

  long stat_checked = 0;
  long step_checked = 0;
  long det_checked = 0;

 private:
  void apply(const Config& config) {
    top_->i_l_log2 = config.l;
    top_->i_k_off = config.k_off;
    top_->i_k_gain = config.k_gain;
    top_->i_quiet_thr = config.quiet;
    top_->i_det_thr = config.det;
    top_->i_rss_thr = config.rss;
    top_->i_ofs_plaus = config.plaus;
  }

  void drive(const Cycle& cycle, bool est) {
    for (int s = 0; s < LANES; s++) {
      tb::put(top_->i_y, s * OUT_W, OUT_W, static_cast<uint16_t>(cycle.y[s]));
      tb::put(top_->i_ovr, s, 1, cycle.ovr[s]);
    }
    top_->i_clean = cycle.clean;
    top_->i_est = est;
    top_->i_acc_g0 = cycle.acc0;
    top_->i_acc_g1 = cycle.acc1;
    top_->i_late = cycle.late;
    top_->i_blk_last = cycle.last;
  }

  void tick() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    check_outputs();

    // The correlators' block registers change together with o_stat_done.
    if (pending_ && cycle_ - pending_->last_cycle == CORRELATOR_LATENCY) {
      top_->i_r = static_cast<uint64_t>(pending_->r_ss) & ((uint64_t{1} << ACC_W) - 1);
      for (int c = 0; c < M; c++)
        tb::put(top_->i_cnt, c * CNT_W, CNT_W, static_cast<uint64_t>(pending_->count[c]));
    }
  }

  void finish() {
    if (!pending_) return;
    check_.expect(pending_->got_stat && pending_->got_step && pending_->got_det,
                  "cycle %ld: missing result (stat %d step %d det %d)", cycle_, pending_->got_stat,
                  pending_->got_step, pending_->got_det);
    pending_ = nullptr;
  }

  void check_outputs() {
    if (top_->o_stat_done) check_statistics();
    if (top_->o_step_done) check_steps();
    if (top_->o_det_done) check_freeze();
  }

  void check_statistics() {
    if (!check_.expect(pending_ && !pending_->got_stat, "cycle %ld: unexpected o_stat_done",
                       cycle_))
      return;
    Expect& expect = *pending_;
    expect.got_stat = true;
    stat_checked++;
    for (int c = 0; c < M; c++) {
      const int64_t sum =
          tb::sign_extend(tb::get(top_->o_sum, c * STAT_SUM_W, STAT_SUM_W), STAT_SUM_W);
      const int64_t alt =
          tb::sign_extend(tb::get(top_->o_alt, c * STAT_SUM_W, STAT_SUM_W), STAT_SUM_W);
      const uint64_t sq = tb::get(top_->o_sq, c * STAT_SQ_W, STAT_SQ_W);
      check_.expect(sum == static_cast<int64_t>(expect.sum[c]), "S[%d] %lld, expected %lld", c,
                    static_cast<long long>(sum), static_cast<long long>(expect.sum[c]));
      check_.expect(alt == static_cast<int64_t>(expect.alt[c]), "A[%d] %lld, expected %lld", c,
                    static_cast<long long>(alt), static_cast<long long>(expect.alt[c]));
      check_.expect(sq == static_cast<uint64_t>(expect.sq[c]), "Q[%d] %llu, expected %llu", c,
                    static_cast<unsigned long long>(sq),
                    static_cast<unsigned long long>(expect.sq[c]));
    }
    // The unit keeps the first half, the second is the block sum minus it.
    for (int c = 0; c < M; c++) {
      const int64_t sum =
          tb::sign_extend(tb::get(top_->o_half_sum, c * STAT_SUM_W, STAT_SUM_W), STAT_SUM_W);
      const uint64_t sq = tb::get(top_->o_half_sq, c * STAT_SQ_W, STAT_SQ_W);
      check_.expect(sum == static_cast<int64_t>(expect.half_sum[c][0]),
                    "S[%d]_0 %lld, expected %lld", c, static_cast<long long>(sum),
                    static_cast<long long>(expect.half_sum[c][0]));
      check_.expect(sq == static_cast<uint64_t>(expect.half_sq[c][0]),
                    "Q[%d]_0 %llu, expected %llu", c, static_cast<unsigned long long>(sq),
                    static_cast<unsigned long long>(expect.half_sq[c][0]));
    }
    check_.expect(static_cast<int64_t>(top_->o_frames) == expect.frames, "N %lld, expected %lld",
                  static_cast<long long>(top_->o_frames), static_cast<long long>(expect.frames));
    check_.expect(static_cast<int64_t>(top_->o_half_frames) == expect.half_frames[0],
                  "N_0 %lld, expected %lld", static_cast<long long>(top_->o_half_frames),
                  static_cast<long long>(expect.half_frames[0]));
    check_.expect(cycle_ - expect.last_cycle <= STAT_LATENCY,
                  "o_stat_done %ld cycles after the last window cycle", cycle_ - expect.last_cycle);
  }

  void check_steps() {
    if (!check_.expect(pending_ && pending_->got_stat && !pending_->got_step,
                       "cycle %ld: unexpected o_step_done", cycle_)) {
      return;
    }
    Expect& expect = *pending_;
    expect.got_step = true;
    step_checked++;
    for (int c = 0; c < M; c++) {
      const int64_t ofs =
          tb::sign_extend(tb::get(top_->o_ofs_step, c * OFS_STEP_W, OFS_STEP_W), OFS_STEP_W);
      const int64_t gain =
          tb::sign_extend(tb::get(top_->o_gain_step, c * GAIN_STEP_W, GAIN_STEP_W), GAIN_STEP_W);
      check_.expect(ofs == expect.ofs_step[c], "step_ofs[%d] %lld, expected %lld", c,
                    static_cast<long long>(ofs), static_cast<long long>(expect.ofs_step[c]));
      check_.expect(gain == expect.gain_step[c], "step_gain[%d] %lld, expected %lld", c,
                    static_cast<long long>(gain), static_cast<long long>(expect.gain_step[c]));
    }
    check_.expect(cycle_ - expect.last_cycle + DECIDE_MARGIN < DECIDE_CYCLE,
                  "o_step_done %ld cycles after the last", cycle_ - expect.last_cycle);
  }

  void check_freeze() {
    if (!check_.expect(pending_ && pending_->got_stat && !pending_->got_det,
                       "cycle %ld: unexpected o_done", cycle_)) {
      return;
    }
    Expect& expect = *pending_;
    expect.got_det = true;
    det_checked++;
    const int freeze = top_->o_freeze;
    const uint32_t hits = static_cast<uint32_t>(tb::get(top_->o_hits, 0, M));
    check_.expect(freeze == expect.freeze, "cycle %ld: freeze 0x%02x, expected 0x%02x", cycle_,
                  freeze, expect.freeze);
    check_.expect(hits == expect.hits, "cycle %ld: hits 0x%04x, expected 0x%04x", cycle_, hits,
                  expect.hits);
    check_.expect(cycle_ - expect.last_cycle + DECIDE_MARGIN < DECIDE_CYCLE,
                  "o_done %ld cycles after the last", cycle_ - expect.last_cycle);
  }

  tb::Checker& check_;
  Vmth_guard_det_tb* top_;
  long cycle_ = 0;
  Expect* pending_ = nullptr;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int blocks = 24;
  uint32_t seed = 1;
  const char* blocks_arg = Verilated::commandArgsPlusMatch("blocks=");
  if (blocks_arg[0]) blocks = std::atoi(blocks_arg + 8);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed = static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 0));
  rng.seed(seed * 7919 + M);

  tb::Checker check;
  Bench bench(check);
  bench.reset();

  // BLOCKS
  // Every fifth block runs without estimation, and one block after the sixth
  // has a reset in its window. Every third block puts a negative R'ss on the
  // RSS_THR boundary, where the two's-complement magnitude must be exact.
  long est_blocks = 0;
  bool reset_placed = false;
  int cover_freeze[CHECKED_REASONS][2] = {};
  int cover_hits[16][2] = {};
  int cover_ofs_sat = 0;
  int cover_gain_sat = 0;
  int cover_q1_zero = 0;
  int cover_left_shift = 0;
  std::vector<Expect> results(blocks);
  for (int index = 0; index < blocks; index++) {
    const bool est = index % 5 != 4;
    const int scenario = static_cast<int>(below(SCENARIOS));
    Block block = make_block(est, scenario);
    if (est && !reset_placed && index >= 6) {
      block.reset_at = SETTLE + static_cast<int>(below(block.cycles.size() - SETTLE - 8));
      reset_placed = true;
    }

    Config config;
    config.l = block.l;
    config.k_off = static_cast<int>(below(KOFF_MAX + 1));
    config.k_gain = static_cast<int>(below(16));
    if (scenario == RAIL && below(2)) config.k_off = 0;

    Expect& expect = results[index];
    statistics(block, expect);
    pick_thresholds(config, expect, index % 3 == 1);
    proposals(config, expect);
    freeze_checks(config, expect);

    bench.run_block(block, config, expect);

    if (!est) continue;
    est_blocks++;
    for (int i = 0; i < CHECKED_REASONS; i++) cover_freeze[i][(expect.freeze >> i) & 1]++;
    for (int k = 0; k < M; k++) cover_hits[k][(expect.hits >> k) & 1]++;
    for (int c = 1; c < M; c++) {
      if (magnitude(expect.ofs_step[c]) >= (i128{1} << (OFS_STEP_W - 1)) - 1) cover_ofs_sat++;
      if (expect.gain_step[c] == 16777215 || expect.gain_step[c] == -16777216) cover_gain_sat++;
    }
    if (expect.sq[0] == 0) {
      cover_q1_zero++;
    } else if (leading_one(expect.sq[0]) + config.k_gain - 22 <= 0) {
      cover_left_shift++;
    }
    std::printf("block %2d l=%d %s N=%lld freeze=0x%02x hits=0x%04x%s\n", index, block.l,
                block.track ? "track" : "full ", static_cast<long long>(expect.frames),
                expect.freeze, expect.hits, block.reset_at >= 0 ? " reset" : "");
  }
  bench.drain(600);
  bench.close();

  // SUMMARY
  std::printf("cover: freeze reasons clear/set");
  for (int i = 0; i < CHECKED_REASONS; i++)
    std::printf(" %d/%d", cover_freeze[i][0], cover_freeze[i][1]);
  std::printf(", hits k=1..M clear/set");
  for (int k = 0; k < M; k++) std::printf(" %d/%d", cover_hits[k][0], cover_hits[k][1]);
  std::printf(
      "\ncover: saturated offset steps %d, saturated gain steps %d, Q_1 zero %d, s <= 0 %d\n",
      cover_ofs_sat, cover_gain_sat, cover_q1_zero, cover_left_shift);
  check.expect(est_blocks > 0 && bench.stat_checked == est_blocks &&
                   bench.step_checked == est_blocks && bench.det_checked == est_blocks,
               "results: %ld estimation blocks, %ld statistics, %ld steps, %ld freeze results",
               est_blocks, bench.stat_checked, bench.step_checked, bench.det_checked);
  std::printf("%s: %ld blocks, %ld checks, %ld failures\n", check.failures ? "FAIL" : "PASS",
              est_blocks, check.checks, check.failures);
  return check.failures ? 1 : 0;
}
