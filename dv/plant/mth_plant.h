// Sub-ADC plant: tones sampled at skewed instants, quantized per channel.
#ifndef MTH_PLANT_H
#define MTH_PLANT_H

#include <cstdint>
#include <string>
#include <vector>

namespace mth {

struct Tone {
  double freq;   // fraction of fs
  double amp;    // fraction of full scale
  double phase;  // radians
};

class Plant {
 public:
  Plant(int m, int in_w, uint64_t seed);

  // STIMULUS SETTINGS
  void add_tone(const Tone& t) { tones_.push_back(t); }
  void clear_tones() { tones_.clear(); }
  void set_random(bool on, double ovr_prob);
  void set_skew(int ch, double t) { skew_[ch] = t; }
  void set_gain(int ch, double g) { gain_[ch] = g; }
  void set_offset(int ch, double lsb) { offset_[ch] = lsb; }
  void set_noise(double rms) { noise_ = rms; }
  void set_gap_prob(double p) { gap_prob_ = p; }
  void gap(int64_t now, int n) { gap_until_ = now + n; }
  void overrange(int64_t now, int ch, int n);
  void set_misalign(int rot, const std::vector<int>& dly);
  void enable_trim(int tlat, uint64_t inl_seed);

  // Sees o_trim_code of cycle t, before the inputs of cycle t are driven.
  // Returns false when a code would have to change a sample already driven.
  bool observe_trim(int64_t t, const std::vector<int>& codes);

  // Inputs of cycle t.
  void drive(int64_t t, bool* valid, std::vector<int32_t>* data, std::vector<uint8_t>* ovr);

  // The code and tag of aligned cycle k, lane s, once driven.
  bool sample(int64_t k, int s, int32_t* code, uint8_t* tag) const;
  // The ideal tone sum at aggregate sample n, in full scale.
  double ideal(int64_t n) const;
  // Trim code in force for channel ch (0-based) on aggregate frame f.
  int trim_at(int ch, int64_t frame) const;
  double inl(int code) const;
  // Frames on which the trim DAC model applied a new code.
  std::vector<int64_t> trim_frames() const;

  const std::vector<Tone>& tones() const { return tones_; }
  int rot() const { return rot_; }
  const std::vector<int>& dly() const { return dly_; }

 private:
  struct Slot {
    int64_t k = -1;
    std::vector<int32_t> code;
    std::vector<uint8_t> tag;
    std::vector<uint8_t> made;
  };
  struct TrimChange {
    int64_t frame;
    std::vector<int> codes;
  };

  void make(int64_t k, int s, int32_t* code, uint8_t* tag);
  double uniform(uint64_t a, uint64_t b) const;
  double gauss(uint64_t a, uint64_t b) const;

  int m_;
  int lanes_;
  int in_w_;
  uint64_t seed_;
  std::vector<Tone> tones_;
  bool random_ = false;
  double random_ovr_ = 0.0;
  std::vector<double> skew_;
  std::vector<double> gain_;
  std::vector<double> offset_;
  double noise_ = 0.0;
  double gap_prob_ = 0.0;
  int64_t gap_until_ = -1;
  std::vector<int64_t> ovr_until_;
  int64_t now_ = 0;
  int rot_ = 0;
  std::vector<int> dly_;
  bool trim_on_ = false;
  int tlat_ = 0;
  std::vector<double> inl_;
  std::vector<int> last_codes_;
  std::vector<TrimChange> trims_;
  int64_t driven_frame_ = -1;  // highest frame of any driven sample
  std::vector<Slot> ring_;
};

}  // namespace mth

#endif
