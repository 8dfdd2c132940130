// Bit-accurate cycle model of mth_top at its ports.
#include "mth_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace mth {

// ARITHMETIC HELPERS

int64_t floor_shift(int64_t v, int s) { return v >> s; }

int64_t sat_bits(int64_t v, int w) {
  const int64_t hi = (int64_t{1} << (w - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (w - 1));
  return std::min(hi, std::max(lo, v));
}

int trim_latency(int tlat, const std::vector<int>& dly, int lanes) {
  int largest = 0;
  for (int l = 0; l < lanes && l < static_cast<int>(dly.size()); ++l) {
    largest = std::max(largest, dly[l]);
  }
  return std::max(tlat, 2 * (2 + largest));
}

static int64_t sext(uint64_t v, int w) {
  const uint64_t mask = (w >= 64) ? ~uint64_t{0} : ((uint64_t{1} << w) - 1);
  v &= mask;
  if (w < 64 && (v >> (w - 1)) & 1) v |= ~mask;
  return static_cast<int64_t>(v);
}

static uint32_t merge_bytes(uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; ++i) {
    if ((strb >> i) & 1) mask |= 0xFFu << (8 * i);
  }
  return (old & ~mask) | (data & mask);
}

// REGISTER MAP

namespace {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kCmd = 0x00C;
constexpr uint32_t kStatus = 0x010;
constexpr uint32_t kBlockCount = 0x014;
constexpr uint32_t kConfig = 0x018;
constexpr uint32_t kAlign = 0x01C;
constexpr uint32_t kLaneDly0 = 0x020;
constexpr uint32_t kLaneDly1 = 0x024;
constexpr uint32_t kIrqRaw = 0x028;
constexpr uint32_t kIrqEn = 0x02C;
constexpr uint32_t kLoopCfg = 0x030;
constexpr uint32_t kSettleCfg = 0x034;
constexpr uint32_t kSettleThr = 0x038;
constexpr uint32_t kSettleSkew = 0x03C;
constexpr uint32_t kQuietThr = 0x040;
constexpr uint32_t kDetCfg = 0x044;
constexpr uint32_t kOfsPlaus = 0x048;
constexpr uint32_t kStepLim = 0x04C;
constexpr uint32_t kDriftLim = 0x050;
constexpr uint32_t kWindowCfg = 0x054;
constexpr uint32_t kTrimCfg = 0x058;
constexpr uint32_t kSeqStatus = 0x05C;
constexpr uint32_t kFreezeStat = 0x060;
constexpr uint32_t kClampStat = 0x064;
constexpr uint32_t kTrimStat = 0x068;
constexpr uint32_t kCount0 = 0x06C;
constexpr uint32_t kCount1 = 0x070;
constexpr uint32_t kRunCfg = 0x074;
constexpr uint32_t kStopStat = 0x078;
constexpr uint32_t kQualCfg = 0x07C;
constexpr uint32_t kResult = 0x080;
constexpr uint32_t kResultCnt = 0x100;
constexpr uint32_t kFact = 0x200;
constexpr uint32_t kReadback = 0x300;

// Interrupt causes
constexpr uint32_t kIrqBlk = 1u << 0;
constexpr uint32_t kIrqCapt = 1u << 1;
constexpr uint32_t kIrqRoll = 1u << 2;
constexpr uint32_t kIrqDet = 1u << 3;
constexpr uint32_t kIrqEnd = 1u << 4;
constexpr uint32_t kIrqTout = 1u << 5;
constexpr uint32_t kIrqClamp = 1u << 6;
constexpr uint32_t kIrqTrack = 1u << 7;
constexpr uint32_t kIrqDtSat = 1u << 8;
constexpr uint32_t kIrqStop = 1u << 9;
constexpr uint32_t kIrqMask = 0x3FF;

constexpr int kDtHistory = 8192;  // aligned cycles of applied_dt history

uint32_t byte_mask(uint32_t strb) { return merge_bytes(0, ~0u, strb); }

uint32_t saturating_add(uint32_t v, uint32_t inc) { return std::min<uint32_t>(0xFFFF, v + inc); }

bool at_limit(int32_t state) { return state == (1 << 23) - 1 || state == -(1 << 23); }

}  // namespace

int reg_address(const std::string& name, int index) {
  static const std::map<std::string, std::pair<int, int>> table = {
      {"ID", {0x000, 0}},          {"BUILD", {0x004, 0}},       {"CTRL", {0x008, 0}},
      {"CMD", {0x00C, 0}},         {"STATUS", {0x010, 0}},      {"BLOCK_COUNT", {0x014, 0}},
      {"CONFIG", {0x018, 0}},      {"ALIGN", {0x01C, 0}},       {"LANE_DLY0", {0x020, 0}},
      {"LANE_DLY1", {0x024, 0}},   {"IRQ_RAW", {0x028, 0}},     {"IRQ_EN", {0x02C, 0}},
      {"RESULT_LO", {0x080, 8}},   {"RESULT_HI", {0x084, 8}},   {"RESULT_CNT", {0x100, 4}},
      {"FACT_OFFSET", {0x200, 16}}, {"FACT_GAIN", {0x204, 16}}, {"FACT_DT", {0x208, 16}},
      {"FACT_CODE", {0x20C, 16}},  {"RB_OFFSET", {0x300, 16}},  {"RB_GAIN", {0x304, 16}},
      {"RB_DT_STATE", {0x308, 16}}, {"RB_CODE", {0x30C, 16}},
      {"LOOP_CFG", {0x030, 0}},    {"SETTLE_CFG", {0x034, 0}},  {"SETTLE_THR", {0x038, 0}},
      {"SETTLE_SKEW", {0x03C, 0}}, {"QUIET_THR", {0x040, 0}},   {"DET_CFG", {0x044, 0}},
      {"OFS_PLAUS", {0x048, 0}},   {"STEP_LIM", {0x04C, 0}},    {"DRIFT_LIM", {0x050, 0}},
      {"WINDOW_CFG", {0x054, 0}},  {"TRIM_CFG", {0x058, 0}},    {"SEQ_STATUS", {0x05C, 0}},
      {"FREEZE_STAT", {0x060, 0}}, {"CLAMP_STAT", {0x064, 0}},  {"TRIM_STAT", {0x068, 0}},
      {"COUNT0", {0x06C, 0}},      {"COUNT1", {0x070, 0}},      {"RUN_CFG", {0x074, 0}},
      {"STOP_STAT", {0x078, 0}},   {"QUAL_CFG", {0x07C, 0}},
  };
  auto it = table.find(name);
  if (it == table.end()) return -1;
  return it->second.first + it->second.second * index;
}

// MODEL

TopModel::TopModel(const Build& b) : b_(b) {
  coef_ = deriv_table(b.taps);
  xcorr_ = std::make_unique<XcorrModel>(b.m);
  stat_ = std::make_unique<StatModel>(b.m);
  reset();
  time_ = 0;
}

std::shared_ptr<const TopModel::CoefSet> TopModel::make_set(bool x2en) const {
  auto s = std::make_shared<CoefSet>();
  s->x2en = x2en;
  s->ch.resize(b_.m);
  for (int c = 0; c < b_.m; ++c) {
    s->ch[c].offset = bank_[c].offset;
    s->ch[c].gain = bank_[c].gain;
    s->ch[c].dt = static_cast<int32_t>(sat_bits(floor_shift(int64_t{bank_[c].state} + 32, 6), 18));
    s->ch[c].c2 = c2_of(s->ch[c].dt);
  }
  return s;
}

TopModel::Cfg TopModel::reset_cfg() const {
  Cfg c;
  c.loop.run_lim = run_lim_reset(b_.taps);
  return c;
}

void TopModel::reset() {
  ctrl_mode_ = kBypass;
  modep_ = false;
  cfgp_ = loadp_ = captp_ = false;
  shadow_ = reset_cfg();
  shadow_.x2en = b_.deriv2 != 0;
  active_ = reset_cfg();
  irq_raw_ = irq_en_ = 0;
  block_count_ = 0;
  result_.assign(b_.m, 0);
  result_cnt_.assign(b_.m, 0);
  fact_.assign(b_.m, Fact{});
  rb_.assign(b_.m, Bank{});
  freeze_stat_ = clamp_flags_ = sat_flags_ = trim_stat_ = 0;
  count_frz_ = count_clmp_ = count_roll_ = count_move_ = count_runs_ = 0;

  track_index_ = 0;
  clear_settle();
  for (int i = 0; i < 3; ++i) {
    settled_[i] = false;
    timed_out_[i] = false;
  }
  phase_count_ = 0;

  snapshot_.assign(b_.m, Bank{});
  z_ref_.assign(b_.m, 0);
  hold_count_ = 0;
  stop_ = StopState{};
  quality_ = QualityState{};
  quality_set_.assign(b_.m, Bank{});
  stop_qual_ = false;
  window_count_ = 0;
  window_mark_ = false;
  trim_.assign(b_.m, TrimState{});

  blk_cfg_ = reset_cfg();
  prev_cfg_ = reset_cfg();
  blk_cycle_ = 0;

  bank_.assign(b_.m, Bank{});
  trim_out_.assign(b_.m, 0);
  set_valid_ = false;
  step_ready_ = false;
  step_.assign(b_.m, 0);
  xcorr_->reset();
  stat_->reset();

  active_set_ = make_set(true);
  pending_set_ = active_set_;
  inputs_.clear();
  out_.clear();
  dt_history_.clear();

  // Samples before reset count as the level stage's response to zero input
  // with the reset set, which is zero.
  // The dither LFSR holds 1 in the first cycle with reset released
  lfsr_ = 1;
  stream_.clear();
  const int depth = 4 * b_.nb() + 2;
  for (int i = depth; i >= 1; --i) stream_.push_back(zero_aligned(time_ + 1 - i));
  form_aligned(time_ + 1);
  filter_step();
}

TopModel::Aligned TopModel::zero_aligned(int64_t time) const {
  Aligned a;
  a.time = time;
  const int n = b_.lanes();
  a.xs.assign(n, 0);
  a.tag.assign(n, 0);
  a.lvl.assign(n, 0);
  a.lvl_sat.assign(n, 0);
  a.xd.assign(n, 0);
  a.u.assign(n, 0);
  a.x2.assign(n, 0);
  a.set[0] = a.set[1] = active_set_;
  a.done = true;
  return a;
}

int TopModel::window(const Cfg& c) const {
  const int l = 1 << c.llog;
  return c.mode == kTrack ? l : l / 2;
}

bool TopModel::wrap() const {
  return blk_cfg_.mode == kOff || blk_cycle_ == kSettle + window(blk_cfg_) - 1;
}

int32_t TopModel::applied_dt(int ch, int64_t frame) const {
  const int64_t time = frame >> 1;
  if (dt_history_.empty() || time < dt_history_.front().time || time > dt_history_.back().time ||
      ch < 0 || ch >= b_.m) {
    throw std::out_of_range("applied_dt: frame outside the model's history");
  }
  const DtCycle& d = dt_history_[static_cast<size_t>(time - dt_history_.front().time)];
  if (d.time != time) throw std::logic_error("applied_dt: history is not contiguous");
  return d.bypass ? 0 : d.set[frame & 1]->ch[ch].dt;
}

// LANE ARITHMETIC

int32_t TopModel::level(int32_t x, int32_t offset, uint32_t gain, int r, bool* sat) const {
  const int64_t xs = int64_t{x} * (int64_t{1} << (16 - b_.in_w));
  const int64_t v = floor_shift((xs * 16 - offset) * int64_t{gain} + int64_t{r} * (1 << 21), 26);
  const int64_t s = sat_bits(v, 18);
  *sat = s != v;
  return static_cast<int32_t>(s);
}

uint32_t TopModel::lfsr_next(uint32_t s) { return (s >> 1) ^ ((s & 1) ? 0x80200003u : 0u); }

int TopModel::dither(uint32_t s, int lane) {
  auto bit = [s](int i) { return static_cast<int>((s >> (i % 32)) & 1); };
  const int u = 8 * bit(lane + 24) + 4 * bit(lane + 16) + 2 * bit(lane + 8) + bit(lane);
  return 2 * u + 1;
}

uint32_t TopModel::c2_of(int32_t dt) {
  return static_cast<uint32_t>(floor_shift(int64_t{dt} * dt + (int64_t{1} << 14), 15));
}

int32_t TopModel::skew(int32_t lvl, int32_t dt, uint32_t c2, int32_t xd, int32_t x2, bool* sat) {
  const int64_t sum = int64_t{lvl} * (int64_t{1} << 19) - int64_t{dt} * xd +
                      floor_shift(-(int64_t{c2} * x2), 2);
  const int64_t v = floor_shift(sum + (int64_t{1} << 18), 19);
  const int64_t s = sat_bits(v, 16);
  *sat = s != v;
  return static_cast<int32_t>(s);
}

// Differentiator output for one lane of stream_[pos], from lvl or from u.
int32_t TopModel::deriv(size_t pos, int lane, bool second) const {
  const int lanes = b_.lanes();
  int64_t acc = 0;
  const int half = std::min(b_.half(), static_cast<int>(coef_.size()));
  for (int i = 1; i <= half; ++i) {
    const int fwd = lane + i;
    const int back = lane - i;
    const Aligned& af = stream_[pos + fwd / lanes];
    const int64_t bc = back >= 0 ? 0 : (-back + lanes - 1) / lanes;
    const Aligned& ab = stream_[pos - bc];
    const int lb = static_cast<int>(back + bc * lanes);
    const int64_t vf = second ? af.u[fwd % lanes] : af.lvl[fwd % lanes];
    const int64_t vb = second ? ab.u[lb] : ab.lvl[lb];
    acc += int64_t{coef_[i - 1]} * (vf - vb);
  }
  return static_cast<int32_t>(floor_shift(acc + (int64_t{1} << 13), 14));
}

// INGRESS

void TopModel::form_aligned(int64_t time) {
  const int lanes = b_.lanes();
  const Cfg& cfg = blk_cfg_;
  Aligned a = zero_aligned(time);
  a.done = false;
  a.mode = cfg.mode;

  bool valid = cfg.mode != kOff;
  std::vector<int32_t> raw(lanes, 0);
  std::vector<uint8_t> tag(lanes, 0);
  for (int s = 0; s < lanes; ++s) {
    const int l = (s + cfg.rot) % lanes;
    const int back = 1 + cfg.dly[l];  // input cycle time - 2 - DLY
    if (static_cast<int>(inputs_.size()) <= back) {
      valid = false;
      continue;
    }
    const InputCycle& ic = inputs_[inputs_.size() - 1 - back];
    if (!ic.valid) valid = false;
    raw[s] = ic.data[l];
    tag[s] = ic.ovr[l];
  }

  const int bc = blk_cycle_;
  const bool est = cfg.est;
  const int win = window(cfg);
  a.side.valid = valid;
  a.side.clean = false;
  a.side.bypass = cfg.mode == kBypass;
  a.side.est = est;
  if (est && bc >= kSettle) {
    const int w = bc - kSettle;
    if (cfg.mode == kTrack) {
      a.side.acc_g0 = w < win / 2;
      a.side.acc_g1 = w >= win / 2;
    } else {
      a.side.acc_g0 = a.side.acc_g1 = true;
    }
    a.side.late = w >= win / 2;
    a.side.blk_last = w == win - 1;
  }

  // Commit frame: block frame 2*COMMIT_CYCLE + TRIM_LAT
  a.set[0] = a.set[1] = active_set_;
  const int tlat = trim_latency(cfg.tlat, cfg.dly, lanes);
  if (cfg.mode != kOff && bc == kCommitCycle + tlat / 2) {
    const int g = tlat % 2;
    if (g == 0) a.side.commit_g0 = true;
    else a.side.commit_g1 = true;
    active_set_ = pending_set_;
    a.set[g] = active_set_;
    if (g == 0) a.set[1] = active_set_;
  }

  for (int s = 0; s < lanes; ++s) {
    if (valid) {
      a.xs[s] = raw[s] * (1 << (16 - b_.in_w));
      a.tag[s] = tag[s];
    }
    const ChannelSet& cs = a.set[s / b_.m]->ch[s % b_.m];
    const bool identity = cfg.mode == kBypass;
    bool sat = false;
    a.lvl[s] = level(valid ? raw[s] : 0, identity ? 0 : cs.offset, identity ? kGainOne : cs.gain,
                     dither(lfsr_, s), &sat);
    a.lvl_sat[s] = sat;
  }
  stream_.push_back(std::move(a));
}

// Advance the filters after a new aligned cycle entered stream_.
void TopModel::filter_step() {
  const int nb = b_.nb();
  const int lanes = b_.lanes();
  const size_t last = stream_.size() - 1;

  const size_t pd = last - nb;
  for (int s = 0; s < lanes; ++s) {
    stream_[pd].xd[s] = deriv(pd, s, false);
    stream_[pd].u[s] = static_cast<int32_t>(floor_shift(int64_t{stream_[pd].xd[s]} + 4, 3));
  }

  size_t pf = pd;
  if (b_.deriv2) {
    pf = last - 2 * nb;
    for (int s = 0; s < lanes; ++s) stream_[pf].x2[s] = deriv(pf, s, true);
  }
  if (!stream_[pf].done) finish_cycle(stream_[pf]);

  const size_t depth = 4 * nb + 2;
  while (stream_.size() > depth) stream_.pop_front();
}

// Clean rule, skew stage, estimator tap and output register.
void TopModel::finish_cycle(Aligned& a) {
  a.done = true;
  const int lanes = b_.lanes();
  const int w = b_.clean_reach();
  bool clean = a.side.valid;
  for (const Aligned& o : stream_) {
    if (o.time >= a.time - w && o.time <= a.time + w && !o.side.valid) clean = false;
  }
  a.side.clean = clean;

  std::vector<int32_t> y(lanes, 0);
  std::vector<uint8_t> flag(lanes, 0);
  for (int s = 0; s < lanes; ++s) {
    const CoefSet& set = *a.set[s / b_.m];
    const ChannelSet& cs = set.ch[s % b_.m];
    const int32_t x2 = (b_.deriv2 && set.x2en) ? a.x2[s] : 0;
    const bool identity = a.side.bypass;
    bool sat = false;
    y[s] = skew(a.lvl[s], identity ? 0 : cs.dt, identity ? 0 : cs.c2, a.xd[s], x2, &sat);
    flag[s] = a.tag[s] | a.lvl_sat[s] | (sat ? 1 : 0);
  }

  if (a.side.est) used_estimator_ = true;
  if (xcorr_->cycle(y.data(), flag.data(), a.side)) {
    step_ = solve_steps(b_.m, xcorr_->block(), ended_muk_);
    step_ready_ = true;
  }
  stat_->cycle(y.data(), flag.data(), a.side);

  dt_history_.push_back({a.time, a.side.bypass, {a.set[0], a.set[1]}});
  while (dt_history_.size() > kDtHistory) dt_history_.pop_front();

  OutCycle o;
  o.valid = a.side.valid;
  o.data.assign(lanes, 0);
  o.ovr.assign(lanes, 0);
  if (o.valid) {
    for (int s = 0; s < lanes; ++s) {
      o.data[s] = y[s];
      o.ovr[s] = flag[s];
    }
  }
  out_[a.time + b_.latency() - 2] = std::move(o);
}

// APB

bool TopModel::mapped(uint32_t addr) const {
  addr &= 0xFFCu;
  if (addr < kResult) return true;
  if (addr >= kResult && addr < kResult + 8u * b_.m) return true;
  if (addr >= kResultCnt && addr < kResultCnt + 4u * b_.m) return true;
  if (addr >= kFact && addr < kFact + 16u * b_.m) return true;
  if (addr >= kReadback && addr < kReadback + 16u * b_.m) return true;
  return false;
}

bool TopModel::apb_error(const PortIn& in) const {
  if (!mapped(in.paddr)) return true;
  const uint32_t addr = in.paddr & 0xFFCu;
  if (in.pwrite && addr == kCtrl && (in.pstrb & 1) && (in.pwdata & 7) > kHold) return true;
  return false;
}

uint32_t TopModel::read_reg(uint32_t addr) const {
  addr &= 0xFFCu;
  const int m = b_.m;
  switch (addr) {
    case kId:
      return kIdValue;
    case kBuild:
      return uint32_t(m) | uint32_t(b_.in_w) << 8 | uint32_t(b_.taps) << 16 |
             uint32_t(b_.deriv2) << 24 | uint32_t(b_.dly_max()) << 26;
    case kCtrl:
      return uint32_t(ctrl_mode_);
    case kCmd:
      return 0;
    case kStatus:
      return uint32_t(cfgp_) | uint32_t(loadp_) << 1 | uint32_t(captp_) << 2 |
             uint32_t(modep_) << 3 | uint32_t(blk_cfg_.mode) << 4;
    case kBlockCount:
      return block_count_;
    case kConfig:
      return uint32_t(shadow_.llog) | uint32_t(shadow_.muk) << 8 | uint32_t(shadow_.x2en) << 16 |
             uint32_t(shadow_.tlat) << 24;
    case kAlign:
      return uint32_t(shadow_.rot);
    case kLaneDly0:
    case kLaneDly1: {
      const int base = addr == kLaneDly0 ? 0 : 16;
      uint32_t v = 0;
      for (int l = 0; l < 16; ++l) {
        if (base + l < b_.lanes()) v |= uint32_t(shadow_.dly[base + l]) << (2 * l);
      }
      return v;
    }
    case kIrqRaw:
      return irq_raw_;
    case kIrqEn:
      return irq_en_;
    case kSeqStatus:
      return uint32_t(blk_cfg_.phase) | uint32_t(settled_[0]) << 4 | uint32_t(settled_[1]) << 5 |
             uint32_t(settled_[2]) << 6 | uint32_t(timed_out_[0]) << 8 |
             uint32_t(timed_out_[1]) << 9 | uint32_t(timed_out_[2]) << 10 |
             uint32_t(hold_count_ != 0) << 12 | uint32_t(blk_cfg_.est) << 13 |
             uint32_t(stop_.stopped()) << 14;
    case kFreezeStat:
      return freeze_stat_;
    case kClampStat:
      return clamp_flags_ | sat_flags_ << 16;
    case kTrimStat:
      return trim_stat_;
    case kCount0:
      return count_frz_ | count_clmp_ << 16;
    case kCount1:
      return count_roll_ | count_move_ << 16;
    case kStopStat:
      return uint32_t(stop_.count) | uint32_t(stop_.wait) << 15 | uint32_t(stop_.exp) << 16 |
             uint32_t(stop_qual_) << 19 | count_runs_ << 24;
    default:
      break;
  }
  if ((addr >= kLoopCfg && addr <= kTrimCfg) || addr == kRunCfg || addr == kQualCfg) {
    return read_loop_reg(addr);
  }
  if (addr >= kResult && addr < kResult + 8u * m) {
    const int i = (addr - kResult) / 8;
    const int64_t v = result_[i];
    return (addr & 4) ? uint32_t(uint64_t(v) >> 32) : uint32_t(uint64_t(v));
  }
  if (addr >= kResultCnt && addr < kResultCnt + 4u * m) return result_cnt_[(addr - kResultCnt) / 4];
  if (addr >= kFact && addr < kFact + 16u * m) {
    const Fact& f = fact_[(addr - kFact) / 16];
    switch (addr & 0xC) {
      case 0x0:
        return uint32_t(f.offset);
      case 0x4:
        return f.gain;
      case 0x8:
        return uint32_t(f.dt);
      default:
        return uint32_t(f.code);
    }
  }
  if (addr >= kReadback && addr < kReadback + 16u * m) {
    const Bank& r = rb_[(addr - kReadback) / 16];
    switch (addr & 0xC) {
      case 0x0:
        return uint32_t(r.offset);
      case 0x4:
        return r.gain;
      case 0x8:
        return uint32_t(r.state);
      default:
        return uint32_t(r.code);
    }
  }
  return 0;
}

void TopModel::write_reg(uint32_t addr, uint32_t data, uint32_t strb, uint32_t* cmd, uint32_t* w1c) {
  addr &= 0xFFCu;
  const int m = b_.m;
  switch (addr) {
    case kCtrl:
      if (strb & 1) {
        ctrl_mode_ = data & 7;
        modep_ = true;
      }
      return;
    case kCmd:
      if (strb & 1) *cmd = data & 15;
      return;
    case kConfig: {
      const uint32_t old = read_reg(kConfig);
      const uint32_t v = merge_bytes(old, data, strb);
      if (strb & 1) shadow_.llog = std::min(16, std::max(10, int(v & 31)));
      shadow_.muk = (v >> 8) & 15;
      shadow_.x2en = b_.deriv2 && ((v >> 16) & 1);
      shadow_.tlat = (v >> 24) & 127;
      return;
    }
    case kAlign:
      if (strb & 1) shadow_.rot = static_cast<int>(data & 31) % b_.lanes();
      return;
    case kLaneDly0:
    case kLaneDly1: {
      const int base = addr == kLaneDly0 ? 0 : 16;
      const uint32_t v = merge_bytes(read_reg(addr), data, strb);
      for (int l = 0; l < 16; ++l) {
        if (base + l < b_.lanes()) {
          shadow_.dly[base + l] = std::min(b_.dly_max(), static_cast<int>((v >> (2 * l)) & 3));
        }
      }
      return;
    }
    case kIrqRaw:
      *w1c = data & byte_mask(strb) & kIrqMask;
      return;
    case kIrqEn:
      irq_en_ = merge_bytes(irq_en_, data, strb) & kIrqMask;
      return;
    default:
      break;
  }
  if ((addr >= kLoopCfg && addr <= kTrimCfg) || addr == kRunCfg || addr == kQualCfg) {
    write_loop_reg(addr, merge_bytes(read_loop_reg(addr), data, strb));
    return;
  }
  if (addr >= kFact && addr < kFact + 16u * m) {
    Fact& f = fact_[(addr - kFact) / 16];
    const uint32_t v = merge_bytes(read_reg(addr), data, strb);
    switch (addr & 0xC) {
      case 0x0:
        f.offset = int32_t(sext(v, 20));
        break;
      case 0x4:
        f.gain = v & 0xFFFFFFu;
        break;
      case 0x8:
        f.dt = int32_t(sext(v, 18));
        break;
      default:
        f.code = int32_t(sext(v, 7));
        break;
    }
  }
}

// Shadow loop registers, LOOP_CFG to TRIM_CFG, RUN_CFG and QUAL_CFG
uint32_t TopModel::read_loop_reg(uint32_t addr) const {
  const LoopCfg& l = shadow_.loop;
  switch (addr) {
    case kLoopCfg:
      return uint32_t(l.k_off) | uint32_t(l.k_gain) << 4 | uint32_t(l.duty) << 8 |
             uint32_t(l.auto_track) << 12 | uint32_t(l.trim_en) << 13;
    case kSettleCfg:
      return uint32_t(l.settle_k) | uint32_t(l.timeout) << 16;
    case kSettleThr:
      return uint32_t(l.settle_ofs) | uint32_t(l.settle_gain) << 16;
    case kSettleSkew:
      return uint32_t(l.settle_skew);
    case kQuietThr:
      return uint32_t(l.quiet_thr);
    case kDetCfg:
      return uint32_t(l.det_thr) | uint32_t(l.rss_thr) << 16;
    case kOfsPlaus:
      return uint32_t(l.ofs_plaus);
    case kStepLim:
      return uint32_t(l.step_lim);
    case kDriftLim:
      return uint32_t(l.drift_lim);
    case kWindowCfg:
      return uint32_t(l.window) | uint32_t(l.hold) << 8 | uint32_t(l.acq_wait) << 16;
    case kTrimCfg:
      return uint32_t(l.trim_thr) | uint32_t(l.trim_count) << 16 | uint32_t(l.trim_holdoff) << 24;
    case kRunCfg:
      return uint32_t(l.run_lim) | uint32_t(l.stop_hold) << 8 | uint32_t(l.stop_cap) << 16 |
             uint32_t(l.stop_sig) << 19 | uint32_t(l.stop_clean) << 24;
    case kQualCfg:
      return uint32_t(l.qual_lim);
    default:
      return 0;
  }
}

void TopModel::write_loop_reg(uint32_t addr, uint32_t v) {
  LoopCfg& l = shadow_.loop;
  switch (addr) {
    case kLoopCfg:
      l.k_off = std::min(6u, v & 15);
      l.k_gain = std::max(2u, (v >> 4) & 15);
      l.duty = (v >> 8) & 7;
      l.auto_track = (v >> 12) & 1;
      l.trim_en = (v >> 13) & 1;
      break;
    case kSettleCfg:
      l.settle_k = v & 0xFF;
      l.timeout = (v >> 16) & 0xFFFF;
      break;
    case kSettleThr:
      l.settle_ofs = v & 0xFFFF;
      l.settle_gain = (v >> 16) & 0xFFFF;
      break;
    case kSettleSkew:
      l.settle_skew = v & 0xFFFFFF;
      break;
    case kQuietThr:
      l.quiet_thr = static_cast<int32_t>(v);
      break;
    case kDetCfg:
      l.det_thr = v & 0xFFFF;
      l.rss_thr = (v >> 16) & 0x3FF;
      break;
    case kOfsPlaus:
      l.ofs_plaus = v & 0xFFFF;
      break;
    case kStepLim:
      l.step_lim = v & 0xFFFFFF;
      break;
    case kDriftLim:
      l.drift_lim = v & 0xFFFFFF;
      break;
    case kWindowCfg:
      l.window = v & 0xFF;
      l.hold = (v >> 8) & 0xFF;
      l.acq_wait = (v >> 16) & 0xFF;
      break;
    case kTrimCfg:
      l.trim_thr = v & 0xFFFF;
      l.trim_count = (v >> 16) & 0xFF;
      l.trim_holdoff = (v >> 24) & 0xFF;
      break;
    case kRunCfg:
      l.run_lim = v & 0xFF;
      l.stop_hold = (v >> 8) & 0xFF;
      l.stop_cap = (v >> 16) & 7;
      l.stop_sig = (v >> 19) & 31;
      l.stop_clean = (v >> 24) & 0xFF;
      break;
    case kQualCfg:
      l.qual_lim = v & 0xFF;
      break;
    default:
      break;
  }
}

PortOut TopModel::outputs(const PortIn& in) const {
  PortOut o;
  const int lanes = b_.lanes();
  o.data.assign(lanes, 0);
  o.ovr.assign(lanes, 0);
  o.trim.assign(b_.m, 0);
  o.pready = in.rst_n;
  if (!in.rst_n) return o;

  auto it = out_.find(time_);
  if (it != out_.end() && it->second.valid) {
    o.valid = true;
    o.data = it->second.data;
    o.ovr = it->second.ovr;
  }
  o.trim = trim_out_;
  o.irq = (irq_raw_ & irq_en_) != 0;
  if (in.psel && in.penable) {
    o.pslverr = apb_error(in);
    if (!in.pwrite && !o.pslverr) o.prdata = read_reg(in.paddr);
  }
  return o;
}

// SEQUENCER

// Configuration of the block that follows this boundary cycle.
TopModel::Cfg TopModel::sequence(uint32_t* hw_set) {
  Cfg c = cfgp_ ? shadow_ : active_;
  int mode = blk_cfg_.mode;
  int phase = blk_cfg_.phase;
  c.track_entry = false;
  c.acquire_entry = false;

  if (modep_) {
    mode = ctrl_mode_;
    c.track_entry = mode == kTrack && blk_cfg_.mode != kTrack;
    if (mode == kAcquire) {
      phase = kPhaseOffset;
      c.acquire_entry = true;
      clear_settle();
      for (int i = 0; i < 3; ++i) {
        settled_[i] = false;
        timed_out_[i] = false;
      }
      phase_count_ = 0;
    }
  } else if (mode == kAcquire) {
    if (phase == kPhaseOffset && settled_[kLoopOffset]) {
      phase = kPhaseGain;
    } else if (phase == kPhaseGain && settled_[kLoopGain]) {
      phase = kPhaseSkew;
    } else if (phase == kPhaseSkew && c.loop.auto_track && settled_[kLoopOffset] &&
               settled_[kLoopGain] && (settled_[kLoopSkew] || stop_.stopped())) {
      mode = kTrack;
      c.track_entry = true;
      *hw_set |= kIrqTrack;
    }
  }
  if (mode != kAcquire) phase = kPhaseNone;
  if (phase != blk_cfg_.phase) phase_count_ = 0;
  if (mode != blk_cfg_.mode) clear_settle();

  // Duty cycle of track
  track_index_ = c.track_entry ? 0 : (track_index_ + 1) & 127;
  c.mode = mode;
  c.phase = phase;
  c.est = mode == kAcquire || (mode == kTrack && track_index_ % (1 << c.loop.duty) == 0);
  c.load = loadp_ && mode != kOff;
  c.capture = captp_ && mode != kOff;
  return c;
}

// COMMIT

int64_t TopModel::static_skew(const Bank& bank) const {
  return int64_t{bank.state} - kTrimStateLsb * bank.code;
}

void TopModel::restart_window() {
  window_count_ = 0;
  window_mark_ = false;
}

void TopModel::clear_settle() {
  for (int i = 0; i < 3; ++i) {
    settle_count_[i] = 0;
    settle_sum_[i].assign(b_.m, 0);
    settle_budget_[i] = 0;
    settle_mark_[i] = false;
  }
}

// Block-end work of the block that ended, written at the end of block
// cycle COMMIT_CYCLE - 2.
void TopModel::commit(uint32_t* hw_set, Counts* inc) {
  const int m = b_.m;
  const Cfg& ended = prev_cfg_;
  const LoopCfg& lc = ended.loop;
  const bool load = blk_cfg_.load;
  const bool est = ended.est;
  const bool track = ended.mode == kTrack;
  const bool skew_phase = ended.mode == kAcquire && ended.phase == kPhaseSkew;
  const std::vector<Bank> old = bank_;

  // Loops allowed by mode and phase
  bool allowed[3] = {false, false, false};
  if (est) {
    allowed[kLoopOffset] = true;
    allowed[kLoopGain] = track || ended.phase != kPhaseOffset;
    allowed[kLoopSkew] = track || ended.phase == kPhaseSkew;
  }

  // Freeze reasons
  Checks checks;
  bool frozen[3] = {false, false, false};
  const bool stopped = est && stop_.stopped();
  if (est) {
    checks = freeze_checks(m, stat_->block(), xcorr_->block(), ended.llog, lc);
    checks.why.hold = hold_count_ != 0;
    const Freeze& f = checks.why;
    const bool all = f.quiet || f.det_odd || f.hold;
    frozen[kLoopOffset] = all || f.clipped || (f.det_even && f.ofs_implausible);
    frozen[kLoopGain] = all || f.clipped || f.det_even;
    frozen[kLoopSkew] = all || f.clipped || f.det_even || f.rss_low || f.frames || stopped;
  }
  bool frozen_any = false;
  bool adapt[3];
  for (int i = 0; i < 3; ++i) {
    frozen_any = frozen_any || (allowed[i] && frozen[i]);
    adapt[i] = allowed[i] && !frozen[i] && !load;
  }
  adapt[kLoopSkew] = adapt[kLoopSkew] && step_ready_;

  // Step clamp and drift check
  std::vector<int64_t> skew_step(m, 0);
  std::vector<int64_t> state_p(m);
  uint32_t clamp = 0;
  for (int c = 0; c < m; ++c) state_p[c] = old[c].state;
  if (adapt[kLoopSkew]) {
    for (int c = 1; c < m; ++c) {
      int64_t st = step_[c];
      if (lc.step_lim != 0 && std::llabs(st) > lc.step_lim) {
        st = st < 0 ? -int64_t{lc.step_lim} : int64_t{lc.step_lim};
        clamp |= 1u << c;
      }
      skew_step[c] = st;
      state_p[c] = sat_bits(old[c].state + st, kDtStateW);
    }
  }
  bool rollback = false;
  if (adapt[kLoopSkew] && track && lc.drift_lim != 0) {
    for (int c = 0; c < m; ++c) {
      const int64_t z = state_p[c] - kTrimStateLsb * old[c].code;
      if (std::llabs(z - z_ref_[c]) > lc.drift_lim) rollback = true;
    }
  }

  // Runaway check, relative to channel 1 with the codes before the commit
  std::vector<int32_t> old_code(m);
  for (int c = 0; c < m; ++c) old_code[c] = old[c].code;
  const bool limit =
      adapt[kLoopSkew] && runaway_event(state_p, old_code, old[0].state, lc.run_lim);

  // Quality check, with the acquire state from before the commit
  const Freeze& why = checks.why;
  const bool plain = !(why.quiet || why.det_odd || why.det_even || why.rss_low || why.frames ||
                       why.clipped || why.hold);
  QualityCommit qc;
  if (est && (skew_phase || track)) {
    const int64_t u = xcorr_->block().u;
    const int64_t q1 = stat_->block().sq[0];
    qc.block = plain && u != 0 && q1 != 0;
    if (qc.block) {
      qc.v = quality_figure(u, q1);
      qc.level = signature_log(static_cast<uint64_t>(q1));
    }
  }
  qc.adapts = adapt[kLoopSkew];
  qc.stopped = stopped;
  if (skew_phase) {
    std::vector<int> jsign(m);
    for (int c = 0; c < m; ++c) jsign[c] = trim_[c].jsign;
    qc.jumped = jumped(jsign);
  }
  const QualityDecision qd = quality_decide(quality_, lc.qual_lim, qc);
  const bool quality = qd.event;

  const bool runaway = limit || quality;
  if (runaway) rollback = false;
  const bool replaced = rollback || runaway;
  if (replaced) {
    for (bool& a : adapt) a = false;
  }

  // Offset and gain proposals
  const StatSums& stats = stat_->block();
  std::vector<int32_t> ofs_step(m, 0);
  std::vector<int32_t> gain_inc(m, 0);
  if (est) {
    for (int c = 1; c < m; ++c) {
      ofs_step[c] = offset_step(stats.sum[c], stats.sum[0], ended.llog, lc.k_off);
      gain_inc[c] = gain_step(stats.sq[0], stats.sq[c], lc.k_gain);
    }
  }

  // Trim clear events
  std::vector<int> move(m, 0);
  uint32_t reverse = 0;
  const int need = std::max(1, lc.trim_count);
  if (load || replaced) {
    trim_.assign(m, TrimState{});
  } else {
    for (TrimState& t : trim_) {
      if (!skew_phase) {
        t.wait = 0;
        t.jsign = 0;
        t.lastj = 0;
        t.bis = false;
        t.width = 0;
      }
      if (ended.mode == kAcquire) {
        t.count = 0;
        t.last = 0;
        t.since = 0;
        t.revl = false;
      } else if (!track || (est && !adapt[kLoopSkew]) || ended.track_entry) {
        t.count = 0;
      }
    }
  }

  // Acquire jumps, bounded by the bracket once a jump reverses
  if (skew_phase && adapt[kLoopSkew]) {
    bool jumped = false;
    std::vector<bool> cut(m, false);
    for (int c = 1; c < m; ++c) {
      TrimState& t = trim_[c];
      const int j = trim_jump(dt_of_state(state_p[c]));
      const bool eligible = lc.trim_en && t.wait >= lc.acq_wait && j != 0;
      int s = 0;
      if (eligible) {
        const int dir = j < 0 ? -1 : 1;
        if (t.jsign != 0 && dir == -t.jsign) {
          t.bis = true;
          t.width = t.lastj;
        } else if (t.bis && dir == t.jsign) {
          // A channel whose bracket has closed stays eligible without jumping,
          // so the width would go on falling. Stop it at zero.
          t.width = std::max(t.width - t.lastj, 0);
        }
        s = t.bis ? std::clamp(j, -(t.width / 2), t.width / 2) : j;
      }
      bool limited = false;
      const int applied = end_stop_move(old[c].code, s, &limited);
      move[c] = s;
      if (applied != 0) {
        t.jsign = applied < 0 ? -1 : 1;
        t.lastj = std::abs(applied);
        jumped = true;
      }
      cut[c] = eligible && limited && applied == 0;
    }

    // Any jump restarts every wait
    for (int c = 1; c < m; ++c) {
      TrimState& t = trim_[c];
      t.wait = jumped || cut[c] ? 0 : std::min(t.wait + 1, 255);
    }
  }

  // Track moves
  if (track && est && adapt[kLoopSkew]) {
    for (int c = 1; c < m; ++c) {
      TrimState& t = trim_[c];
      t.since = std::min(t.since + 1, 255);
      if (!lc.trim_en) {
        t.count = 0;
        continue;
      }
      const int32_t dt_p = dt_of_state(state_p[c]);
      if (std::abs(dt_p) > lc.trim_thr) {
        const bool negative = dt_p < 0;
        t.count = t.count > 0 && t.cneg == negative ? std::min(t.count + 1, need) : 1;
        t.cneg = negative;
      } else {
        t.count = 0;
      }
      if (t.count < need) continue;

      // No second move back until a forward move clears REVL
      const int s = t.cneg ? 1 : -1;
      const bool back = t.last != 0 && s == -t.last;
      const bool blocked =
          back && (lc.trim_holdoff == 255 || t.since < lc.trim_holdoff || t.revl);
      if (blocked) {
        reverse |= 1u << c;
      } else {
        move[c] = s;
        t.count = 0;
        t.last = s;
        t.since = 0;
        t.revl = back;
      }
    }
  }

  // Normal update. DTSAT needs a step or move of this commit that leaves the
  // state at either limit, whether the add clipped or landed there exactly.
  std::vector<Bank> next = old;
  uint32_t end_stop = 0;
  uint32_t moved = 0;
  bool saturated = false;
  for (int c = 1; c < m; ++c) {
    if (adapt[kLoopOffset]) {
      next[c].ofs_state =
          static_cast<int32_t>(sat_bits(int64_t{old[c].ofs_state} + ofs_step[c], kOfsStateW));
      next[c].offset = offset_of_state(next[c].ofs_state);
    }
    if (adapt[kLoopGain]) {
      const int64_t g = int64_t{old[c].gain} + gain_inc[c];
      next[c].gain = static_cast<uint32_t>(std::clamp<int64_t>(g, 0, (1 << 24) - 1));
    }
    if (adapt[kLoopSkew]) {
      bool limited = false;
      const int applied = end_stop_move(old[c].code, move[c], &limited);
      if (limited) end_stop |= 1u << c;
      if (applied != 0) moved |= 1u << c;
      const int64_t shifted = state_p[c] + kTrimStateLsb * applied;
      next[c].state = static_cast<int32_t>(sat_bits(shifted, kDtStateW));
      next[c].code = old[c].code + applied;
      if ((skew_step[c] != 0 || applied != 0) && at_limit(next[c].state)) saturated = true;
    }
  }

  // Commit order: factory load, rollback, normal update
  const bool held = est && checks.why.hold;
  if (load) {
    for (int c = 0; c < m; ++c) {
      bank_[c].offset = fact_[c].offset;
      bank_[c].ofs_state = fact_[c].offset * 64;
      bank_[c].gain = fact_[c].gain;
      bank_[c].state = fact_[c].dt * 64;
      bank_[c].code = fact_[c].code;
    }
  } else if (rollback) {
    bank_ = snapshot_;
  } else if (runaway) {
    // A quality event alone goes back to the quality snapshot
    bank_ = old;
    for (int c = 1; c < m; ++c) {
      const Bank& base = limit ? old[0] : quality_set_[c];
      const RunawaySet set = runaway_set(lc.trim_en, base.state, base.code, old[c].code);
      bank_[c].state = set.state;
      bank_[c].code = set.code;
    }
  } else {
    bank_ = next;
  }

  // Guard state
  if (load) {
    snapshot_ = bank_;
    for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
    hold_count_ = 0;
    restart_window();
  } else if (rollback) {
    for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
    hold_count_ = lc.hold;
    restart_window();
  } else if (runaway) {
    snapshot_ = bank_;
    for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
    restart_window();
  } else {
    if (held) {
      --hold_count_;
      if (hold_count_ == 0) {
        for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
        restart_window();
      }
    }
    if (track && adapt[kLoopSkew]) {
      ++window_count_;
      if (clamp) window_mark_ = true;
      if (window_count_ >= std::max(1, lc.window)) {
        if (!window_mark_) snapshot_ = bank_;
        for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
        restart_window();
      }
    }
    if (blk_cfg_.track_entry) {
      snapshot_ = bank_;
      for (int c = 0; c < m; ++c) z_ref_[c] = static_skew(bank_[c]);
      hold_count_ = 0;
      restart_window();
    }
  }
  // Runaway stop, with the signature of the block that ended
  StopCommit sc;
  sc.stopped = stopped;
  if (stopped) {
    const int64_t rss = xcorr_->block().r;
    const int64_t q1 = stat_->block().sq[0];
    sc.signature = plain && rss != 0 && q1 != 0;
    if (sc.signature) sc.sigma = signature(rss, q1);
  }
  sc.event = runaway;
  sc.limit = limit;
  sc.adapted = adapt[kLoopSkew];
  sc.clean = clean_commit(state_p, old_code, old[0].state, lc.run_lim, moved != 0) ||
             (moved == 0 && qd.checked && !qd.over);
  sc.clear = load || blk_cfg_.acquire_entry;
  stop_update(&stop_, lc, sc);
  if (runaway) stop_qual_ = !limit;
  const bool snapshot =
      quality_update(&quality_, lc.qual_lim, qc, qd, runaway, sc.clear || rollback);
  if (snapshot) quality_set_ = old;

  // Settle windows, on steps scaled by the inverse step size. Only a block of
  // the present mode and phase counts, so not the one before an entry. A
  // load or a rollback writes a set that no block has measured, so it
  // restarts every window and clears every flag.
  const bool present = ended.mode == blk_cfg_.mode && ended.phase == blk_cfg_.phase &&
                       !blk_cfg_.acquire_entry;
  const int shift[3] = {lc.k_off, lc.k_gain, ended.muk};
  const int64_t threshold[3] = {lc.settle_ofs, lc.settle_gain, lc.settle_skew};
  const int window_blocks = std::max(1, lc.settle_k);
  if (load || replaced) {
    clear_settle();
    for (bool& s : settled_) s = false;
  }
  for (int i = 0; i < 3; ++i) {
    if (!adapt[i] || !present) continue;
    for (int c = 1; c < m; ++c) {
      const int64_t step = i == kLoopOffset ? ofs_step[c]
                           : i == kLoopGain ? gain_inc[c]
                                            : skew_step[c];
      const int64_t scaled = step * (int64_t{1} << shift[i]);
      settle_sum_[i][c] += scaled;
      if (std::llabs(scaled) > 16 * threshold[i]) settle_mark_[i] = true;
    }
    if (i == kLoopSkew && clamp != 0) settle_mark_[i] = true;
    settle_budget_[i] += threshold[i];
    if (++settle_count_[i] < window_blocks) continue;

    bool small = !settle_mark_[i];
    for (int c = 1; c < m; ++c) {
      if (std::llabs(settle_sum_[i][c]) > settle_budget_[i]) small = false;
    }
    settled_[i] = small;
    settle_count_[i] = 0;
    settle_sum_[i].assign(m, 0);
    settle_budget_[i] = 0;
    settle_mark_[i] = false;
  }

  // Phase counter and timeout. A frozen commit counts as well, so a phase
  // that its input keeps frozen times out.
  if (present && est && !load && !replaced && blk_cfg_.mode == kAcquire &&
      blk_cfg_.phase != kPhaseNone) {
    const int p = blk_cfg_.phase;
    const bool counted = phase_count_ < 0xFFFF;
    if (counted) ++phase_count_;
    if (counted && phase_count_ == lc.timeout && !settled_[p]) {
      timed_out_[p] = true;
      *hw_set |= kIrqTout;
    }
  }

  // Status, counters and causes
  if (load || replaced) trim_stat_ = 0;
  if (est) {
    const uint32_t adapted = uint32_t(adapt[0]) | uint32_t(adapt[1]) << 1 | uint32_t(adapt[2]) << 2;
    freeze_stat_ = checks.why.bits() | adapted << 8 | checks.hits << 16;
    clamp_flags_ = clamp;
    trim_stat_ = end_stop | reverse << 16;
    if (frozen_any) inc->frz = 1;
    if (checks.hits) *hw_set |= kIrqDet;
  }
  sat_flags_ = 0;
  for (int c = 0; c < m; ++c) {
    if (at_limit(bank_[c].state)) sat_flags_ |= 1u << c;
  }
  if (clamp) {
    inc->clmp = 1;
    *hw_set |= kIrqClamp;
  }
  if (replaced) inc->roll = 1;
  if (rollback) *hw_set |= kIrqRoll;
  if (runaway) {
    inc->runs = 1;
    *hw_set |= kIrqStop;
  }
  if (end_stop) *hw_set |= kIrqEnd;
  if (saturated) *hw_set |= kIrqDtSat;
  inc->move = static_cast<uint32_t>(__builtin_popcount(moved));

  // Record
  BlockRecord rec;
  rec.time = time_;
  rec.mode = ended.mode;
  rec.phase = ended.phase;
  rec.r = 0;
  if (est) {
    rec.d = xcorr_->block().d;
    rec.r = xcorr_->block().r;
  }
  for (const Bank& bk : bank_) {
    rec.state.push_back(bk.state);
    rec.code.push_back(bk.code);
    rec.offset.push_back(bk.offset);
    rec.gain.push_back(bk.gain);
  }
  rec.rollback = replaced;
  rec.runaway = runaway;
  rec.stopped = stopped;
  rec.signature = sc.signature;
  rec.sigma = sc.sigma;
  rec.frozen = frozen_any;
  rec.quality = qc.block;
  rec.v = qc.v;
  rec.jumped = qc.jumped;
  rec.level_move = qd.level_move;
  rec.checked = qd.checked;
  rec.over = qd.over;
  rec.quality_event = quality;
  rec.ref_set = quality_.set;
  rec.ref = quality_.ref;
  rec.over_flag = quality_.over;
  rec.moves = quality_.moves;
  rec.snapshot = snapshot;
  blocks_.push_back(std::move(rec));

  step_ready_ = false;
  pending_set_ = make_set(blk_cfg_.x2en);
  set_valid_ = true;
}

// CLOCK EDGE

void TopModel::clock(const PortIn& in) {
  if (!in.rst_n) {
    reset();
    ++time_;
    return;
  }

  const bool access = in.psel && in.penable;
  const bool err = access && apb_error(in);
  const bool boundary = wrap();
  const bool running = blk_cfg_.mode != kOff;
  const bool result_req = running && blk_cycle_ == kResultCycle;
  const bool commit_req = running && blk_cycle_ == kCommitCycle - 2;
  const bool set_valid = set_valid_;
  std::vector<int32_t> code_now(b_.m);
  for (int c = 0; c < b_.m; ++c) code_now[c] = bank_[c].code;

  // Results and capture
  uint32_t hw_set = 0;
  if (result_req && prev_cfg_.est) {
    const BlockSums& bs = xcorr_->block();
    result_[0] = bs.r;
    result_cnt_[0] = bs.cnt[b_.m - 1];
    for (int i = 1; i < b_.m; ++i) {
      result_[i] = bs.d[i - 1];
      result_cnt_[i] = bs.cnt[i - 1];
    }
    hw_set |= kIrqBlk;
  }
  if (set_valid && blk_cfg_.capture) {
    rb_ = bank_;
    hw_set |= kIrqCapt;
  }

  set_valid_ = false;
  Counts inc;
  if (commit_req) commit(&hw_set, &inc);
  trim_out_ = code_now;

  // Block timer and sequencer
  if (boundary) {
    const Cfg next = sequence(&hw_set);
    if (cfgp_) active_ = shadow_;
    if (next.mode != kOff) ++block_count_;
    if (blk_cfg_.mode != kOff) ended_muk_ = blk_cfg_.muk;
    prev_cfg_ = blk_cfg_;
    blk_cfg_ = next;
    blk_cycle_ = 0;
    modep_ = false;
  } else {
    ++blk_cycle_;
  }

  // APB write, after the boundary has taken the old values
  uint32_t cmd = 0;
  uint32_t w1c = 0;
  if (access && in.pwrite && !err) write_reg(in.paddr, in.pwdata, in.pstrb, &cmd, &w1c);
  const bool serve = boundary && blk_cfg_.mode != kOff;
  cfgp_ = (cfgp_ && !boundary) || (cmd & 1);
  loadp_ = (loadp_ && !serve) || (cmd & 2);
  captp_ = (captp_ && !serve) || (cmd & 4);
  irq_raw_ = (irq_raw_ & ~w1c) | hw_set;

  // Counters, where an increment in the cycle of CMD.CLR is kept
  const bool clear = cmd & 8;
  count_frz_ = saturating_add(clear ? 0 : count_frz_, inc.frz);
  count_clmp_ = saturating_add(clear ? 0 : count_clmp_, inc.clmp);
  count_roll_ = saturating_add(clear ? 0 : count_roll_, inc.roll);
  count_move_ = saturating_add(clear ? 0 : count_move_, inc.move);
  count_runs_ = std::min<uint32_t>(kStopRunsMax, (clear ? 0 : count_runs_) + inc.runs);

  // Stream
  InputCycle ic;
  ic.valid = in.valid;
  ic.data = in.data;
  ic.ovr = in.ovr;
  inputs_.push_back(std::move(ic));
  while (inputs_.size() > 6) inputs_.pop_front();

  ++time_;
  lfsr_ = lfsr_next(lfsr_);
  form_aligned(time_);
  filter_step();
  while (!out_.empty() && out_.begin()->first < time_) out_.erase(out_.begin());
}

}  // namespace mth
