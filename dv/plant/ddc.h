#ifndef MTH_DDC_H
#define MTH_DDC_H

#include <complex>
#include <cstdint>
#include <vector>

namespace mth {

// Downstream DDC in double precision. An NCO mixes the real stream down by
// the centre frequency, a CIC decimates by CIC_RATIO and a half-band FIR by
// two more. Frequencies are in fs of the input stream.
class Ddc {
 public:
  static constexpr int CIC_ORDER = 6;
  static constexpr int CIC_RATIO = 4;
  static constexpr int FIR_TAPS = 31;
  static constexpr int FIR_RATIO = 2;

  explicit Ddc(double centre);

  // Takes one input sample and gives a baseband sample on every
  // decimation-th call
  bool push(double x, std::complex<double>* out);

  double centre() const { return centre_; }
  int decimation() const { return CIC_RATIO * FIR_RATIO; }
  // Band edge, a quarter of the output rate
  double band() const { return 0.25 / decimation(); }
  // Output samples that still carry the start-up transient of the filters
  int settle() const;
  // Magnitude response at a baseband frequency
  double response(double freq) const;

 private:
  double centre_;
  int64_t count_ = 0;
  int64_t mid_count_ = 0;
  std::vector<double> cic_;
  std::vector<double> fir_;
  std::vector<std::complex<double>> mixed_;  // newest last
  std::vector<std::complex<double>> mid_;    // CIC output, newest last
};

struct DdcFigures {
  double carrier;  // baseband frequencies
  double image;
  int carrier_bin;
  int image_bin;
  double cir_db;   // carrier-to-image ratio
  double sndr_db;  // carrier against every other bin within the band
};

// Baseband frequency of the one mismatch spur of a tone at freq that falls
// in the band of an M-way interleaved stream, a line at k/M ± freq
double ddc_image(const Ddc& ddc, double freq, int m);

// Figures of a coherent record of baseband samples, whose length is a power
// of two
DdcFigures ddc_figures(const Ddc& ddc, const std::vector<std::complex<double>>& record,
                       double carrier, double image);

}  // namespace mth

#endif
