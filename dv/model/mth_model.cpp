// Bit-accurate cycle model of mth_top at its ports.
#include "mth_model.h"

#include <algorithm>
#include <stdexcept>

namespace mth {

// ARITHMETIC HELPERS

int64_t floor_shift(int64_t v, int s) { return v >> s; }

int64_t sat_bits(int64_t v, int w) {
  const int64_t hi = (int64_t{1} << (w - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (w - 1));
  return std::min(hi, std::max(lo, v));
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
constexpr uint32_t kResult = 0x080;
constexpr uint32_t kResultCnt = 0x100;
constexpr uint32_t kFact = 0x200;
constexpr uint32_t kReadback = 0x300;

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
  };
  auto it = table.find(name);
  if (it == table.end()) return -1;
  return it->second.first + it->second.second * index;
}

// MODEL

TopModel::TopModel(const Build& b) : b_(b) {
  coef_ = deriv_table(b.taps);
  xcorr_ = std::make_unique<XcorrModel>(b.m);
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

void TopModel::reset() {
  ctrl_mode_ = kBypass;
  cfgp_ = loadp_ = captp_ = false;
  shadow_ = Cfg{};
  shadow_.x2en = b_.deriv2 != 0;
  active_ = Cfg{};
  irq_raw_ = irq_en_ = 0;
  block_count_ = 0;
  result_.assign(b_.m, 0);
  result_cnt_.assign(b_.m, 0);
  fact_.assign(b_.m, Fact{});
  rb_.assign(b_.m, Bank{});

  blk_cfg_ = Cfg{};
  prev_cfg_ = Cfg{};
  blk_cycle_ = 0;

  bank_.assign(b_.m, Bank{});
  trim_out_.assign(b_.m, 0);
  set_valid_ = false;
  step_ready_ = false;
  step_.assign(b_.m, 0);
  xcorr_->reset();

  active_set_ = make_set(true);
  pending_set_ = active_set_;
  inputs_.clear();
  out_.clear();

  // Samples before reset count as the level stage's response to zero input
  // with the reset set, which is zero.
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

TopModel::Cfg TopModel::cfg_next() const {
  Cfg c = cfgp_ ? shadow_ : active_;
  c.mode = ctrl_mode_;
  c.load = loadp_ && c.mode != kOff;
  c.capture = captp_ && c.mode != kOff;
  return c;
}

// LANE ARITHMETIC

int32_t TopModel::level(int32_t x, int32_t offset, uint32_t gain, bool* sat) const {
  const int64_t xs = int64_t{x} * (int64_t{1} << (16 - b_.in_w));
  const int64_t v = floor_shift((xs - offset) * int64_t{gain} + (int64_t{1} << 21), 22);
  const int64_t s = sat_bits(v, 18);
  *sat = s != v;
  return static_cast<int32_t>(s);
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
  const bool est = cfg.mode == kAcquire || cfg.mode == kTrack;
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
    a.side.blk_last = w == win - 1;
  }

  // Commit frame: block frame 2*COMMIT_CYCLE + TRIM_LAT
  a.set[0] = a.set[1] = active_set_;
  if (cfg.mode != kOff && bc == kCommitCycle + cfg.tlat / 2) {
    const int g = cfg.tlat % 2;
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
                     &sat);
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
  if (addr < kResult) return true;  // the reserved range is mapped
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
             uint32_t(blk_cfg_.mode) << 4;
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
    default:
      break;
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
      if (strb & 1) ctrl_mode_ = data & 7;
      return;
    case kCmd:
      if (strb & 1) *cmd = data & 7;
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
      if (strb & 1) *w1c = data & 3;
      return;
    case kIrqEn:
      if (strb & 1) irq_en_ = data & 3;
      return;
    default:
      break;
  }
  if (addr >= kFact && addr < kFact + 16u * m) {
    Fact& f = fact_[(addr - kFact) / 16];
    const uint32_t v = merge_bytes(read_reg(addr), data, strb);
    switch (addr & 0xC) {
      case 0x0:
        f.offset = int32_t(sext(v, 16));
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
  const Cfg next = cfg_next();
  const bool running = blk_cfg_.mode != kOff;
  const bool result_req = running && blk_cycle_ == kResultCycle;
  const bool commit_req = running && blk_cycle_ == kCommitCycle - 2;
  const bool prev_est = prev_cfg_.mode == kAcquire || prev_cfg_.mode == kTrack;
  const bool set_valid = set_valid_;
  std::vector<int32_t> code_now(b_.m);
  for (int c = 0; c < b_.m; ++c) code_now[c] = bank_[c].code;

  // Results and interrupt causes
  uint32_t hw_set = 0;
  if (result_req && prev_est) {
    const BlockSums& bs = xcorr_->block();
    result_[0] = bs.r;
    result_cnt_[0] = bs.cnt[b_.m - 1];
    for (int i = 1; i < b_.m; ++i) {
      result_[i] = bs.d[i - 1];
      result_cnt_[i] = bs.cnt[i - 1];
    }
    hw_set |= 1;
  }
  if (set_valid && blk_cfg_.capture) {
    rb_ = bank_;
    hw_set |= 2;
  }

  // Coefficient state at the commit, in priority order
  set_valid_ = false;
  if (commit_req) {
    if (blk_cfg_.load) {
      for (int c = 0; c < b_.m; ++c) {
        bank_[c].offset = fact_[c].offset;
        bank_[c].gain = fact_[c].gain;
        bank_[c].state = fact_[c].dt * 64;
        bank_[c].code = fact_[c].code;
      }
    } else if (prev_est && step_ready_) {
      for (int c = 1; c < b_.m; ++c) {
        bank_[c].state = static_cast<int32_t>(sat_bits(int64_t{bank_[c].state} + step_[c], 24));
      }
    }
    step_ready_ = false;
    pending_set_ = make_set(blk_cfg_.x2en);
    set_valid_ = true;
  }
  trim_out_ = code_now;

  // Block timer
  if (boundary) {
    if (cfgp_) active_ = shadow_;
    if (next.mode != kOff) ++block_count_;
    if (blk_cfg_.mode != kOff) ended_muk_ = blk_cfg_.muk;
    prev_cfg_ = blk_cfg_;
    blk_cfg_ = next;
    blk_cycle_ = 0;
  } else {
    ++blk_cycle_;
  }

  // APB write, after the boundary has taken the old values
  uint32_t cmd = 0;
  uint32_t w1c = 0;
  if (access && in.pwrite && !err) write_reg(in.paddr, in.pwdata, in.pstrb, &cmd, &w1c);
  const bool serve = boundary && next.mode != kOff;
  cfgp_ = (cfgp_ && !boundary) || (cmd & 1);
  loadp_ = (loadp_ && !serve) || (cmd & 2);
  captp_ = (captp_ && !serve) || (cmd & 4);
  irq_raw_ = (irq_raw_ & ~w1c) | hw_set;

  // Stream
  InputCycle ic;
  ic.valid = in.valid;
  ic.data = in.data;
  ic.ovr = in.ovr;
  inputs_.push_back(std::move(ic));
  while (inputs_.size() > 6) inputs_.pop_front();

  ++time_;
  form_aligned(time_);
  filter_step();
  while (!out_.empty() && out_.begin()->first < time_) out_.erase(out_.begin());
}

}  // namespace mth
