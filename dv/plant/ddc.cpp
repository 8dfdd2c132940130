#include "ddc.h"

#include <cmath>
#include <stdexcept>
#include <string>

namespace mth {

namespace {

constexpr double kTwoPi = 6.283185307179586;

// Folds a frequency into [-1/2, 1/2)
double wrap(double f) { return f - std::floor(f + 0.5); }

void fft(std::vector<std::complex<double>>* data) {
  std::vector<std::complex<double>>& a = *data;
  const size_t n = a.size();

  // Bit-reversed order
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }

  // Butterflies, with every twiddle computed directly
  for (size_t len = 2; len <= n; len <<= 1) {
    for (size_t k = 0; k < len / 2; ++k) {
      const double turn = static_cast<double>(k) / static_cast<double>(len);
      const std::complex<double> w = std::polar(1.0, -kTwoPi * turn);
      for (size_t i = 0; i < n; i += len) {
        const std::complex<double> u = a[i + k];
        const std::complex<double> v = a[i + k + len / 2] * w;
        a[i + k] = u + v;
        a[i + k + len / 2] = u - v;
      }
    }
  }
}

int bin_of(double freq, int decimation, size_t n) {
  const double exact = freq * decimation * static_cast<double>(n);
  const double bin = std::round(exact);
  if (std::fabs(exact - bin) > 1e-6) {
    throw std::runtime_error("baseband frequency " + std::to_string(freq) +
                             " is not on a bin of the record");
  }
  const int64_t size = static_cast<int64_t>(n);
  return static_cast<int>(((static_cast<int64_t>(bin) % size) + size) % size);
}

}  // namespace

Ddc::Ddc(double centre) : centre_(centre) {
  // CIC impulse response, a boxcar of CIC_RATIO taps convolved CIC_ORDER times
  cic_ = {1.0};
  for (int stage = 0; stage < CIC_ORDER; ++stage) {
    std::vector<double> next(cic_.size() + CIC_RATIO - 1, 0.0);
    for (size_t i = 0; i < cic_.size(); ++i) {
      for (int j = 0; j < CIC_RATIO; ++j) next[i + j] += cic_[i];
    }
    cic_ = next;
  }
  for (double& c : cic_) c /= std::pow(CIC_RATIO, CIC_ORDER);

  // Half-band FIR, a Blackman-windowed sinc cut at a quarter of its input rate
  fir_.assign(FIR_TAPS, 0.0);
  double sum = 0.0;
  const double middle = (FIR_TAPS - 1) / 2.0;
  for (int i = 0; i < FIR_TAPS; ++i) {
    const double x = i - middle;
    const double sinc = x == 0.0 ? 0.5 : std::sin(kTwoPi * 0.25 * x) / (kTwoPi / 2.0 * x);
    const double phase = kTwoPi * i / (FIR_TAPS - 1);
    const double window = 0.42 - 0.5 * std::cos(phase) + 0.08 * std::cos(2.0 * phase);
    fir_[i] = sinc * window;
    sum += fir_[i];
  }
  for (double& c : fir_) c /= sum;

  mixed_.assign(cic_.size(), 0.0);
  mid_.assign(FIR_TAPS, 0.0);
}

// The CIC runs as its impulse response, because integrators in floating
// point accumulate rounding error without bound.
bool Ddc::push(double x, std::complex<double>* out) {
  const double phase = std::fmod(centre_ * static_cast<double>(count_), 1.0);
  ++count_;
  mixed_.erase(mixed_.begin());
  mixed_.push_back(x * std::polar(1.0, -kTwoPi * phase));
  if (count_ % CIC_RATIO != 0) return false;

  std::complex<double> cic = 0.0;
  const size_t taps = cic_.size();
  for (size_t i = 0; i < taps; ++i) cic += cic_[i] * mixed_[taps - 1 - i];
  ++mid_count_;
  mid_.erase(mid_.begin());
  mid_.push_back(cic);
  if (mid_count_ % FIR_RATIO != 0) return false;

  std::complex<double> y = 0.0;
  for (int i = 0; i < FIR_TAPS; ++i) y += fir_[i] * mid_[FIR_TAPS - 1 - i];
  *out = y;
  return true;
}

int Ddc::settle() const {
  const int reach = static_cast<int>(cic_.size()) + (FIR_TAPS - 1) * CIC_RATIO;
  return (reach + decimation() - 1) / decimation() + 1;
}

double Ddc::response(double freq) const {
  std::complex<double> cic = 0.0;
  for (size_t i = 0; i < cic_.size(); ++i) {
    cic += cic_[i] * std::polar(1.0, -kTwoPi * freq * static_cast<double>(i));
  }
  std::complex<double> fir = 0.0;
  for (int i = 0; i < FIR_TAPS; ++i) {
    fir += fir_[i] * std::polar(1.0, -kTwoPi * freq * CIC_RATIO * i);
  }
  return std::abs(cic) * std::abs(fir);
}

double ddc_image(const Ddc& ddc, double freq, int m) {
  std::vector<double> found;
  for (int k = 0; k < m; ++k) {
    for (const int sign : {1, -1}) {
      if (k == 0 && sign == 1) continue;
      const double base = wrap(static_cast<double>(k) / m + sign * freq - ddc.centre());
      if (std::fabs(base) <= ddc.band()) found.push_back(base);
    }
  }
  if (found.size() != 1) {
    throw std::runtime_error(std::to_string(found.size()) + " spurs of the tone lie in the band");
  }
  return found[0];
}

DdcFigures ddc_figures(const Ddc& ddc, const std::vector<std::complex<double>>& record,
                       double carrier, double image) {
  const size_t n = record.size();
  if (n < 64 || (n & (n - 1)) != 0) throw std::runtime_error("record length is not a power of two");
  std::vector<std::complex<double>> spectrum = record;
  fft(&spectrum);

  DdcFigures f;
  f.carrier = carrier;
  f.image = image;
  f.carrier_bin = bin_of(carrier, ddc.decimation(), n);
  f.image_bin = bin_of(image, ddc.decimation(), n);
  if (f.carrier_bin == f.image_bin) throw std::runtime_error("the image falls on the carrier bin");

  // Bins within the band, a quarter of the output rate either side of zero
  const int64_t edge = static_cast<int64_t>(n / 4);
  const double power = std::norm(spectrum[f.carrier_bin]);
  double other = 0.0;
  for (size_t b = 0; b < n; ++b) {
    const int64_t offset = static_cast<int64_t>(b) - (b < n / 2 ? 0 : static_cast<int64_t>(n));
    if (std::llabs(offset) > edge || static_cast<int>(b) == f.carrier_bin) continue;
    other += std::norm(spectrum[b]);
  }
  f.cir_db = 10.0 * std::log10(power / std::norm(spectrum[f.image_bin]));
  f.sndr_db = 10.0 * std::log10(power / other);
  return f;
}

}  // namespace mth
