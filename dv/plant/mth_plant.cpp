// Sub-ADC plant: tones sampled at skewed instants, quantized per channel.
#include "mth_plant.h"

#include <algorithm>
#include <cmath>

namespace mth {

namespace {

constexpr int kRing = 64;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

}  // namespace

Plant::Plant(int m, int in_w, uint64_t seed)
    : m_(m), lanes_(2 * m), in_w_(in_w), seed_(seed) {
  skew_.assign(m, 0.0);
  gain_.assign(m, 1.0);
  offset_.assign(m, 0.0);
  ovr_until_.assign(m, -1);
  dly_.assign(lanes_, 0);
  last_codes_.assign(m, 0);
  inl_.assign(128, 0.0);
  ring_.resize(kRing);
  for (Slot& s : ring_) {
    s.code.assign(lanes_, 0);
    s.tag.assign(lanes_, 0);
    s.made.assign(lanes_, 0);
  }
}

double Plant::uniform(uint64_t a, uint64_t b) const {
  const uint64_t h = mix(seed_ ^ mix(a ^ mix(b)));
  return (static_cast<double>(h >> 11) + 0.5) / 9007199254740992.0;
}

double Plant::gauss(uint64_t a, uint64_t b) const {
  const double u1 = uniform(a, b * 2 + 1);
  const double u2 = uniform(a, b * 2 + 2);
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
}

void Plant::set_random(bool on, double ovr_prob) {
  random_ = on;
  random_ovr_ = ovr_prob;
}

void Plant::overrange(int64_t now, int ch, int n) { ovr_until_[ch] = now + 2 + n; }

void Plant::set_misalign(int rot, const std::vector<int>& dly) {
  rot_ = rot % lanes_;
  dly_.assign(lanes_, 0);
  for (size_t i = 0; i < dly.size() && i < dly_.size(); ++i) dly_[i] = dly[i];
}

void Plant::enable_trim(int tlat, uint64_t inl_seed) {
  trim_on_ = true;
  tlat_ = tlat;
  // Fixed INL per code, up to half a trim step either way. The table depends
  // on the INL seed alone, so a DAC keeps its INL across stimulus seeds.
  for (int c = 0; c < 128; ++c) {
    const uint64_t h = mix(0x1A1Eull ^ mix(inl_seed ^ mix(static_cast<uint64_t>(c))));
    inl_[c] = inl_seed == 0 ? 0.0 : (static_cast<double>(h >> 11) + 0.5) / 9007199254740992.0 - 0.5;
  }
}

double Plant::inl(int code) const { return inl_[code & 127]; }

// Changes are kept in the order of their frames, so the search runs from the newest
int Plant::trim_at(int ch, int64_t frame) const {
  for (auto it = trims_.rbegin(); it != trims_.rend(); ++it) {
    if (it->frame <= frame) return it->codes[ch];
  }
  return 0;
}

std::vector<int64_t> Plant::trim_frames() const {
  std::vector<int64_t> frames;
  for (const TrimChange& c : trims_) frames.push_back(c.frame);
  return frames;
}

bool Plant::observe_trim(int64_t t, const std::vector<int>& codes) {
  if (!trim_on_ || codes == last_codes_) return true;
  last_codes_ = codes;
  const int64_t frame = 2 * t + tlat_;
  trims_.push_back({frame, codes});
  return frame > driven_frame_;
}

double Plant::ideal(int64_t n) const {
  double v = 0.0;
  for (const Tone& t : tones_) {
    v += t.amp * std::sin(6.283185307179586 * std::fmod(t.freq * static_cast<double>(n), 1.0) +
                          t.phase);
  }
  return v;
}

void Plant::make(int64_t k, int s, int32_t* code, uint8_t* tag) {
  const int ch = s % m_;
  const int64_t n = static_cast<int64_t>(lanes_) * k + s;
  const int64_t frame = 2 * k + s / m_;
  const double fs = std::ldexp(1.0, in_w_ - 1);
  const int64_t hi = (int64_t{1} << (in_w_ - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (in_w_ - 1));
  if (frame > driven_frame_) driven_frame_ = frame;

  if (random_) {
    const double u = uniform(n, 7);
    *code = static_cast<int32_t>(lo + static_cast<int64_t>(u * static_cast<double>(hi - lo + 1)));
    *tag = uniform(n, 8) < random_ovr_ ? 1 : 0;
    return;
  }

  // Sampling instant of this channel in T
  double inst = skew_[ch];
  if (trim_on_) {
    const int tc = trim_at(ch, frame);
    inst += (tc + inl(tc)) / 512.0;
  }
  double v = 0.0;
  for (const Tone& t : tones_) {
    const double ph = std::fmod(t.freq * static_cast<double>(n), 1.0) + t.freq * inst;
    v += t.amp * std::sin(6.283185307179586 * ph + t.phase);
  }
  double lsb = gain_[ch] * v * fs + offset_[ch];
  if (noise_ > 0.0) lsb += noise_ * gauss(n, 3);
  if (k < ovr_until_[ch]) lsb = (lsb >= 0.0 ? 4.0 : -4.0) * fs;

  int64_t q = static_cast<int64_t>(std::floor(lsb + 0.5));
  *tag = 0;
  if (q > hi) {
    q = hi;
    *tag = 1;
  } else if (q < lo) {
    q = lo;
    *tag = 1;
  }
  *code = static_cast<int32_t>(q);
}

void Plant::drive(int64_t t, bool* valid, std::vector<int32_t>* data, std::vector<uint8_t>* ovr) {
  now_ = t;
  data->assign(lanes_, 0);
  ovr->assign(lanes_, 0);
  const bool gap = t <= gap_until_ || (gap_prob_ > 0.0 && uniform(t, 11) < gap_prob_);
  *valid = !gap;
  for (int l = 0; l < lanes_; ++l) {
    const int64_t k = t + 2 + dly_[l];
    const int s = ((l - rot_) % lanes_ + lanes_) % lanes_;
    Slot& slot = ring_[static_cast<size_t>(k % kRing)];
    if (slot.k != k) {
      slot.k = k;
      std::fill(slot.made.begin(), slot.made.end(), 0);
    }
    if (!slot.made[s]) {
      make(k, s, &slot.code[s], &slot.tag[s]);
      slot.made[s] = 1;
    }
    if (gap) {
      // Gap cycles carry unrelated codes, so zeroing is visible
      (*data)[l] = static_cast<int32_t>(uniform(t, 100 + l) * 2000.0) - 1000;
      (*ovr)[l] = uniform(t, 200 + l) < 0.5 ? 1 : 0;
    } else {
      (*data)[l] = slot.code[s];
      (*ovr)[l] = slot.tag[s];
    }
  }
}

bool Plant::sample(int64_t k, int s, int32_t* code, uint8_t* tag) const {
  const Slot& slot = ring_[static_cast<size_t>(((k % kRing) + kRing) % kRing)];
  if (slot.k != k || !slot.made[s]) return false;
  *code = slot.code[s];
  *tag = slot.tag[s];
  return true;
}

}  // namespace mth
