// Top-level harness: plant, RTL and model in lockstep, driven by a case file.
#include <cctype>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmth_top.h"
#include "Vmth_top___024root.h"
#include "ddc.h"
#include "mth_model.h"
#include "mth_plant.h"
#include "tb_port.h"
#include "verilated.h"

#ifndef MTH_M
#error "MTH_M, MTH_IN_W, MTH_TAPS and MTH_DERIV2 come from the build's file list"
#endif

namespace {

using mth::Build;
using mth::PortIn;
using mth::PortOut;

struct Failure : std::runtime_error {
  explicit Failure(const std::string& s) : std::runtime_error(s) {}
};

struct Figure {
  std::string check;
  double figure;
  double low;
  double high;
};

// Measured figures outside their limits, one or more from the same record.
// The runner can excuse this failure, and only this one, for a test whose
// known-failure lines name every check that missed.
struct Miss : Failure {
  Miss(const std::string& s, const std::string& check, double figure, double low, double high)
      : Failure(s), figures{{check, figure, low, high}} {}
  Miss(const std::string& s, const std::vector<Figure>& figures) : Failure(s), figures(figures) {}
  std::vector<Figure> figures;
};

std::string fmt(const char* f, ...) __attribute__((format(printf, 1, 2)));
std::string fmt(const char* f, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, f);
  vsnprintf(buf, sizeof buf, f, ap);
  va_end(ap);
  return buf;
}

int64_t parse_int(const std::string& s) {
  size_t pos = 0;
  const int64_t v = std::stoll(s, &pos, 0);
  if (pos != s.size()) throw Failure("bad number '" + s + "'");
  return v;
}

double parse_real(const std::string& s) {
  const size_t slash = s.find('/');
  if (slash != std::string::npos) {
    return std::stod(s.substr(0, slash)) / std::stod(s.substr(slash + 1));
  }
  size_t pos = 0;
  const double v = std::stod(s, &pos);
  if (pos != s.size()) throw Failure("bad number '" + s + "'");
  return v;
}

// Δt of a loop state, as the skew stage takes it
int32_t dt_of_state(int64_t state) {
  return static_cast<int32_t>(mth::sat_bits(mth::floor_shift(state + 32, 6), 18));
}

class Harness {
 public:
  Harness(const std::string& root, const std::string& out, uint64_t seed)
      : root_(root), out_(out), model_(build()), plant_(MTH_M, MTH_IN_W, seed), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    // An RTL assertion is reported with the cycle instead of ending the run
    ctx_->fatalOnError(false);
    dut_ = std::make_unique<Vmth_top>(ctx_.get());
    dut_->i_clk = 0;
    dut_->eval();
    if (static_cast<int>(model_.coefficients().size()) != b_.half()) {
      throw Failure("differentiator table for TAPS=" + std::to_string(b_.taps) + " missing");
    }
  }

  static Build build() {
    Build b;
    b.m = MTH_M;
    b.in_w = MTH_IN_W;
    b.taps = MTH_TAPS;
    b.deriv2 = MTH_DERIV2;
    return b;
  }

  void set_timeout(int64_t c) { timeout_ = c; }
  void set_test_mode(bool on) { test_mode_ = on; }
  mth::Plant& plant() { return plant_; }
  int64_t now() const { return t_; }

  // ONE CLOCK CYCLE
  void cycle() {
    const int lanes = b_.lanes();
    PortIn in = apb_;
    in.rst_n = rst_n_;

    std::vector<int> codes(b_.m);
    for (int c = 0; c < b_.m; ++c) {
      codes[c] = static_cast<int>(tbport::sext(tbport::get(dut_->o_trim_code, 7 * c, 7), 7));
    }
    if (!plant_.observe_trim(t_, codes)) {
      throw Failure(fmt("cycle %lld: trim latency too short for the plant to apply the code",
                        static_cast<long long>(t_)));
    }
    plant_.drive(t_, &in.valid, &in.data, &in.ovr);

    dut_->i_rst_n = in.rst_n;
    dut_->i_test_mode = test_mode_;
    dut_->i_valid = in.valid;
    for (int l = 0; l < lanes; ++l) {
      tbport::put(dut_->i_data, b_.in_w * l, b_.in_w, static_cast<uint64_t>(in.data[l]));
      tbport::put(dut_->i_ovr, l, 1, in.ovr[l]);
    }
    dut_->i_psel = in.psel;
    dut_->i_penable = in.penable;
    dut_->i_pwrite = in.pwrite;
    dut_->i_paddr = in.paddr & 0xFFF;
    dut_->i_pwdata = in.pwdata;
    dut_->i_pstrb = in.pstrb;
    dut_->i_pprot = static_cast<uint8_t>(rng_() & 7);
    dut_->i_clk = 0;
    ctx_->timeInc(1);
    dut_->eval();
    rtl_errors();

    reset_run_ = in.rst_n ? 0 : reset_run_ + 1;
    if (in.rst_n && first_high_ < 0 && reset_seen_) first_high_ = t_;
    const PortOut exp = model_.outputs(in);
    compare(in, exp, !in.rst_n && reset_run_ == 1);
    seen_valid_ = dut_->o_valid;
    seen_prdata_ = dut_->o_prdata;
    seen_pslverr_ = dut_->o_pslverr;
    if (in.rst_n) checks();
    watch_codes(codes, in.rst_n);
    settle_handoffs();
    if (model_.wrap() && model_.block_mode() != mth::kOff) ++boundaries_;

    dut_->i_clk = 1;
    ctx_->timeInc(1);
    dut_->eval();
    rtl_errors();
    watch_gates(in.rst_n);
    model_.clock(in);
    ++t_;
    if (t_ > timeout_) throw Failure(fmt("watchdog: %lld cycles", static_cast<long long>(t_)));
  }

  void run(int64_t n) {
    for (int64_t i = 0; i < n; ++i) cycle();
  }

  void reset(int n) {
    rst_n_ = false;
    run(n);
    rst_n_ = true;
    reset_seen_ = true;
    first_high_ = -1;
    first_valid_ = -1;
    load_until_ = -1;
    records_from_ = model_.blocks().size();
    records_seen_ = records_from_;
    last_move_.assign(b_.m, 0);
  }

  // APB4 ACCESS
  uint32_t apb(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool* err) {
    apb_.psel = true;
    apb_.penable = false;
    apb_.pwrite = write;
    apb_.paddr = addr;
    apb_.pwdata = write ? data : static_cast<uint32_t>(rng_());
    apb_.pstrb = write ? strb : 0;
    cycle();
    apb_.penable = true;
    cycle();
    apb_ = PortIn{};
    *err = seen_pslverr_;
    // A served factory load moves the codes without a handoff. It is served
    // by the commit of the next block, or of the one after when the write
    // falls on a boundary.
    if (write && !*err && (addr & 0xFFC) == 0x00C && (strb & 1) && (data & 2)) {
      load_until_ = boundaries_ + 3;
    }
    return seen_prdata_;
  }

  void wait_block(int bc) {
    while (model_.block_mode() == mth::kOff || model_.block_cycle() != bc) cycle();
  }

  void wait_boundary(int n) {
    for (int i = 0; i < n;) {
      if (model_.wrap()) ++i;
      cycle();
    }
  }

  // Reads a register once a block, from the present cycle on, until its
  // masked value is the given one
  void wait_reg(uint32_t addr, uint32_t mask, uint32_t want, int limit) {
    uint32_t seen = 0;
    for (int i = 0; i <= limit; ++i) {
      bool err = false;
      seen = apb(false, addr, 0, 0, &err) & mask;
      if (err) throw Failure(fmt("PSLVERR on a read of 0x%03x", addr));
      if (seen == want) return;
      wait_boundary(1);
    }
    throw Failure(fmt("masked value 0x%08x not read within %d blocks, 0x%08x at the last read", want,
                      limit, seen));
  }

  // Runs to the first block whose acquire phase (SEQ_STATUS.PHASE) is the
  // given one, reading the register after every boundary
  void wait_phase(int phase, int limit) {
    int seen = -1;
    for (int i = 0; i <= limit; ++i) {
      bool err = false;
      const uint32_t v = apb(false, 0x05C, 0, 0, &err);
      if (err) throw Failure("PSLVERR on a read of SEQ_STATUS");
      seen = static_cast<int>(v & 3);
      if (seen == phase) return;
      wait_boundary(1);
    }
    throw Failure(fmt("acquire phase %d not reached within %d blocks, phase %d at the last read",
                      phase, limit, seen));
  }

  void random_apb(int n, bool with_estimator) {
    const int m = b_.m;
    for (int i = 0; i < n; ++i) {
      run(rng_() % 4);
      uint32_t addr;
      const int pick = static_cast<int>(rng_() % 16);
      if (pick < 4) {
        // BUILD is left to the reset-value test, so that a fault in it does
        // not hide the rest of the traffic
        addr = static_cast<uint32_t>(rng_() % 12) * 4;
        if (addr == 0x004) addr = 0x000;
      } else if (pick < 8) {
        addr = 0x200 + static_cast<uint32_t>(rng_() % (16 * (m + 1))) / 4 * 4;
      } else if (pick < 10) {
        addr = 0x300 + static_cast<uint32_t>(rng_() % (16 * (m + 1))) / 4 * 4;
      } else if (pick < 12) {
        addr = 0x080 + static_cast<uint32_t>(rng_() % (0x100 + 4 * (m + 1) - 0x80)) / 4 * 4;
      } else if (pick < 13) {
        addr = 0x400 + static_cast<uint32_t>(rng_() % 0xC00) / 4 * 4;
      } else if (pick < 14) {
        addr = 0x030 + static_cast<uint32_t>(rng_() % 0x50) / 4 * 4;
      } else {
        addr = static_cast<uint32_t>(rng_() % 12) * 4;
        if (addr == 0x004) addr = 0x010;
      }
      addr |= static_cast<uint32_t>(rng_() & 3);
      const bool write = rng_() % 2;
      uint32_t data = static_cast<uint32_t>(rng_());
      uint32_t strb = (rng_() % 3) ? 0xF : static_cast<uint32_t>(rng_() & 0xF);
      const uint32_t word = addr & 0xFFC;
      if (word == 0x008) {
        // Estimation modes only with the estimator model
        static const uint32_t modes[] = {0, 1, 4, 4, 5, 7, 2, 3};
        const uint32_t mode = modes[rng_() % (with_estimator ? 8 : 6)];
        data = (data & ~7u) | mode;
      }
      if (word == 0x00C && rng_() % 2) data &= ~7u;
      bool err = false;
      apb(write, addr, data, strb, &err);
    }
  }

  // CHECK CONTROLS
  void check_bypass(bool on) { chk_bypass_ = on; }
  void check_full(bool on) { chk_full_ = on; }
  void check_ideal(double tol, bool on) {
    chk_ideal_ = on;
    ideal_tol_ = tol;
    if (on) {
      ideal_max_ = 0.0;
      ideal_skipped_ = 0;
    } else {
      std::printf("METRIC ideal_max_error %.2f\n", ideal_max_);
      std::printf("METRIC ideal_skipped %lld\n", static_cast<long long>(ideal_skipped_));
    }
  }

  void check_latency() {
    if (!reset_seen_) throw Failure("check_latency needs a reset first");
    const int64_t start = t_;
    while (!seen_valid_ || first_valid_ < 0) {
      cycle();
      if (t_ - start > 200) throw Failure("check_latency: no valid output within 200 cycles");
    }
    const int64_t lat = first_valid_ - first_high_;
    std::printf("METRIC latency %lld\n", static_cast<long long>(lat));
    if (lat != b_.latency()) {
      throw Failure(fmt("latency %lld cycles, the formula gives %d", static_cast<long long>(lat),
                        b_.latency()));
    }
    if (b_.latency() > 24) throw Failure(fmt("LAT %d exceeds 24", b_.latency()));
  }

  void expect_irq(int v) {
    if (static_cast<int>(dut_->o_irq) != v) {
      throw Failure(fmt("o_irq expected %d seen %d", v, dut_->o_irq));
    }
  }

  void check_reverse(bool on) {
    chk_reverse_ = on;
    last_move_.assign(b_.m, 0);
  }

  void note_trim_model(int tlat) { trim_tlat_ = tlat; }

  // The estimator clock must run in every estimation block and in the
  // COMMIT_CYCLE + 1 cycles after it, and nowhere else. The guard and trim
  // clock runs with it and in block cycles DECIDE_CYCLE to COMMIT_CYCLE of
  // every block. DUTY is the case's, because the harness cannot see it.
  void check_gates(int duty, bool on) {
    if (on) {
      if (gate_off_seen_) throw Failure("check_gates cannot follow a block in off");
      gate_duty_ = duty;
      gate_cycles_ = 0;
      gate_est_open_ = 0;
      gate_ctl_open_ = 0;
      gate_idle_blocks_ = 0;
      gate_idle_open_ = false;
    } else if (chk_gates_) {
      if (gate_idle_blocks_ == 0) throw Failure("check_gates saw no block with the estimator idle");
      const double cycles = static_cast<double>(gate_cycles_);
      std::printf("METRIC gate_cycles %lld\n", static_cast<long long>(gate_cycles_));
      std::printf("METRIC est_clock_pct %.2f\n", 100.0 * gate_est_open_ / cycles);
      std::printf("METRIC ctl_clock_pct %.2f\n", 100.0 * gate_ctl_open_ / cycles);
      std::printf("METRIC idle_blocks %lld\n", static_cast<long long>(gate_idle_blocks_));
    }
    chk_gates_ = on;
  }

  // Handoffs still waiting for their frame to pass the skew stage
  void finish_handoffs() {
    const int64_t start = t_;
    while (!handoffs_.empty()) {
      if (t_ - start > 400) throw Failure("trim handoff frame never reached the skew stage");
      cycle();
    }
    if (handoff_count_ + handoff_skipped_ > 0) {
      std::printf("METRIC handoffs %lld\n", static_cast<long long>(handoff_count_));
      std::printf("METRIC handoffs_skipped %lld\n", static_cast<long long>(handoff_skipped_));
    }
    if (handoff_count_ > 0) std::printf("METRIC handoff_worst_excess_T %.3e\n", handoff_excess_);
  }

  // One line per commit record of the model, for reading a run afterwards
  void write_blocks(const std::string& name) const {
    const std::string path = out_ + "/" + name + ".blocks";
    std::ofstream f(path);
    f << "time mode phase rollback frozen stopped sigma state code offset gain v ref checked "
         "event\n";
    for (const mth::BlockRecord& r : model_.blocks()) {
      f << r.time << " " << r.mode << " " << r.phase << " " << r.rollback << " " << r.frozen << " "
        << r.stopped << " ";
      if (r.signature) {
        f << r.sigma;
      } else {
        f << "-";
      }
      for (const int32_t v : r.state) f << " s" << v;
      for (const int32_t v : r.code) f << " c" << v;
      for (const int32_t v : r.offset) f << " o" << v;
      for (const uint32_t v : r.gain) f << " g" << v;
      f << " " << (r.quality ? std::to_string(r.v) : "-") << " "
        << (r.ref_set ? std::to_string(r.ref) : "-") << " " << r.checked << " "
        << r.quality_event << "\n";
    }
  }

  void expect_trim(int ch, int v) {
    const int seen =
        static_cast<int>(tbport::sext(tbport::get(dut_->o_trim_code, 7 * (ch - 1), 7), 7));
    if (seen != v) throw Failure(fmt("o_trim_code channel %d expected %d seen %d", ch, v, seen));
  }

  // SFDR or SNDR of a recorded stretch of output, as spectrum.py measures it
  double measure(const std::string& figure, int n, const std::string& name) {
    record_.clear();
    recording_ = true;
    while (static_cast<int>(record_.size()) < n) cycle();
    recording_ = false;
    const std::string path = out_ + "/" + name + ".rec";
    {
      std::ofstream f(path);
      for (int i = 0; i < n; ++i) f << record_[i] << "\n";
      if (!f) throw Failure("cannot write " + path);
    }
    std::string tones;
    for (const mth::Tone& tn : plant_.tones()) {
      tones += (tones.empty() ? "" : ",") + fmt("%.17g", tn.freq);
    }
    const std::string cmd =
        "python3 " + root_ + "/dv/scripts/spectrum.py " + path + " --tones " + tones;
    FILE* p = popen(cmd.c_str(), "r");
    if (!p) throw Failure("cannot run spectrum.py");
    char line[512];
    double value = NAN;
    const std::string key = figure == "sfdr" ? "SFDR %lf" : "SNDR %lf";
    while (std::fgets(line, sizeof line, p)) {
      std::printf("%s", line);
      double v;
      if (std::sscanf(line, key.c_str(), &v) == 1) value = v;
    }
    const int rc = pclose(p);
    if (rc != 0 || std::isnan(value)) throw Failure("spectrum.py failed");
    return value;
  }

  // With above_bypass the SNDR must also be no lower than the bypass SNDR
  // measured earlier in the run, less margin dB, and both misses are
  // reported together.
  void spectrum(const std::string& figure, int n, double low, double high,
                const std::string& name, bool above_bypass, double margin) {
    if (above_bypass && std::isnan(bypass_sndr_)) {
      throw Failure("no bypass SNDR was measured before this check");
    }
    const double value = measure(figure, n, name);
    std::printf("METRIC %s_db %.2f\n", figure.c_str(), value);
    std::vector<Figure> misses;
    std::string text;
    if (value < low || value > high) {
      text = fmt("%s %.2f dB outside %.2f to %.2f dB", figure == "sfdr" ? "SFDR" : "SNDR", value,
                 low, high);
      misses.push_back({figure, std::round(value * 100.0) / 100.0, low, high});
    }
    if (above_bypass) {
      const double over = std::round((value - bypass_sndr_) * 100.0) / 100.0;
      std::printf("METRIC sndr_over_bypass_db %.2f\n", over);
      if (over < -margin) {
        text += fmt("%sSNDR %.2f dB more than %.2f dB below the bypass SNDR %.2f dB",
                    text.empty() ? "" : ", ", value, margin, bypass_sndr_);
        misses.push_back({"bypass", over, -margin, 200.0});
      }
    }
    if (!misses.empty()) throw Miss(text, misses);
  }

  // Carrier-to-image ratio and in-band SNDR of the output after the DDC. The
  // carrier is the one plant tone in the DDC band. A record taken in bypass
  // is kept as the reference of a later image_fall check at the same centre.
  void ddc_spectrum(double centre, int n, double cir_low, double cir_high, double sndr_low,
                    double sndr_high, double fall, const std::string& name) {
    if (n < 64 || (n & (n - 1)) != 0) throw Failure("the DDC record length is not a power of two");
    mth::Ddc ddc(centre);
    double carrier = NAN;
    for (const mth::Tone& tn : plant_.tones()) {
      const double base = tn.freq - centre - std::floor(tn.freq - centre + 0.5);
      if (std::fabs(base) > ddc.band()) continue;
      if (!std::isnan(carrier)) throw Failure("more than one tone in the DDC band");
      carrier = base;
    }
    if (std::isnan(carrier)) throw Failure("no tone in the DDC band");
    if (fall > 0.0 && (std::isnan(ddc_bypass_cir_) || ddc_bypass_centre_ != centre ||
                       ddc_bypass_carrier_ != carrier)) {
      throw Failure("no DDC record in bypass at this centre and carrier before this check");
    }

    const bool bypass = model_.block_mode() == mth::kBypass;
    const int64_t count = int64_t{n + ddc.settle()} * ddc.decimation();
    record_.clear();
    recording_ = true;
    while (static_cast<int64_t>(record_.size()) < count) cycle();
    recording_ = false;
    std::vector<std::complex<double>> baseband;
    for (int64_t i = 0; i < count; ++i) {
      std::complex<double> y;
      if (ddc.push(static_cast<double>(record_[i]), &y)) baseband.push_back(y);
    }
    baseband.erase(baseband.begin(), baseband.begin() + ddc.settle());
    baseband.resize(n);

    const std::string path = out_ + "/" + name + fmt(".%d.ddc", ++ddc_records_);
    {
      std::ofstream f(path);
      for (const std::complex<double>& y : baseband) f << fmt("%.17g %.17g\n", y.real(), y.imag());
      if (!f) throw Failure("cannot write " + path);
    }

    mth::DdcFigures figures;
    try {
      const double image = mth::ddc_image(ddc, carrier + centre, b_.m);
      figures = mth::ddc_figures(ddc, baseband, carrier, image);
    } catch (const std::runtime_error& e) {
      throw Failure(e.what());
    }
    std::printf("DDC centre %.6f fs, carrier %+.6f fs (bin %d), image %+.6f fs (bin %d) of %d\n",
                centre, figures.carrier, figures.carrier_bin, figures.image, figures.image_bin, n);
    std::printf("DDC response at the carrier %.2f dB\n", 20.0 * std::log10(ddc.response(carrier)));
    std::printf("METRIC ddc_cir_db %.2f\n", figures.cir_db);
    std::printf("METRIC ddc_sndr_db %.2f\n", figures.sndr_db);

    std::vector<Figure> misses;
    std::string text;
    auto judge = [&](const char* what, double value, double low, double high) {
      if (value >= low && value <= high) return;
      text += fmt("%s%s %.2f dB outside %.2f to %.2f dB", text.empty() ? "" : ", ", what, value,
                  low, high);
      misses.push_back({"ddc", std::round(value * 100.0) / 100.0, low, high});
    };
    judge("DDC carrier-to-image ratio", figures.cir_db, cir_low, cir_high);
    judge("DDC in-band SNDR", figures.sndr_db, sndr_low, sndr_high);
    if (fall > 0.0) {
      const double gained = figures.cir_db - ddc_bypass_cir_;
      std::printf("METRIC ddc_image_fall_db %.2f\n", gained);
      judge("DDC image fall from bypass", gained, fall, 200.0);
    }
    if (bypass && model_.block_mode() == mth::kBypass) {
      ddc_bypass_cir_ = figures.cir_db;
      ddc_bypass_centre_ = centre;
      ddc_bypass_carrier_ = carrier;
    }
    if (!misses.empty()) throw Miss(text, misses);
  }

  // SNDR of the uncorrected output. Every sample of the record is compared
  // with the plant as well as with the model, and the figure must agree with
  // the case's own computation of it.
  void bypass_spectrum(int n, double low, double high, const std::string& name) {
    if (model_.block_mode() != mth::kBypass) throw Failure("the block is not in bypass");
    // The DAC model takes the codes seen before reset clears them, so the
    // record starts after the last code change has landed.
    auto last_change = [this] {
      const std::vector<int64_t> frames = plant_.trim_frames();
      return frames.empty() ? int64_t{0} : frames.back() * b_.m;
    };
    auto output_sample = [this] { return int64_t{b_.lanes()} * (t_ - (b_.latency() - 2)); };
    const bool was = chk_bypass_;
    chk_bypass_ = true;
    const int64_t start = t_;
    while (!seen_valid_ || output_sample() < last_change()) {
      cycle();
      if (t_ - start > 400) throw Failure("no output clear of trim changes within 400 cycles");
    }
    const int64_t first = output_sample();
    bypass_sndr_ = measure("sndr", n, name + ".bypass");
    chk_bypass_ = was;
    // A block is longer than the record, so one mode in both ends is one mode throughout
    if (model_.block_mode() != mth::kBypass) throw Failure("the block left bypass in the record");
    if (last_change() > first) throw Failure("a trim code changed in the bypass record");
    std::printf("METRIC bypass_sndr_db %.2f\n", bypass_sndr_);
    if (bypass_sndr_ < low || bypass_sndr_ > high) {
      throw Failure(fmt("bypass SNDR %.2f dB outside %.2f to %.2f dB", bypass_sndr_, low, high));
    }
  }

 private:
  struct Handoff {
    int64_t seen;   // cycle in which o_trim_code changed
    int64_t frame;  // frame on which the DAC model applies it
    std::vector<int> before;
    std::vector<int> after;
    std::vector<int32_t> state;       // loop state of the commit
    std::vector<int32_t> state_prev;  // loop state of the commit before it
  };

  // Every change of o_trim_code that is not a factory load or a rollback is
  // a trim move, and its handoff is checked once its frame has been corrected.
  void watch_codes(const std::vector<int>& codes, bool rst_n) {
    // An acquire commit, a rollback and a factory load forget the last move
    const std::vector<mth::BlockRecord>& all = model_.blocks();
    for (; records_seen_ < all.size(); ++records_seen_) {
      const mth::BlockRecord& r = all[records_seen_];
      if (r.mode == mth::kAcquire || r.rollback || boundaries_ <= load_until_) {
        last_move_.assign(b_.m, 0);
      }
    }
    if (codes == last_codes_) return;
    const std::vector<int> before = last_codes_;
    last_codes_ = codes;
    if (!rst_n) return;

    const std::vector<mth::BlockRecord>& records = model_.blocks();
    if (records.size() <= records_from_) {
      throw Failure(fmt("cycle %lld: o_trim_code changed without a commit in the model",
                        static_cast<long long>(t_)));
    }
    const size_t last = records.size() - 1;
    const mth::BlockRecord& record = records[last];
    for (int c = 0; c < b_.m; ++c) {
      if (static_cast<int>(record.code.at(c)) != codes[c]) {
        throw Failure(fmt("cycle %lld: the model's last commit shows code %d on channel %d, "
                          "o_trim_code shows %d",
                          static_cast<long long>(t_), record.code.at(c), c + 1, codes[c]));
      }
    }
    if (record.rollback || boundaries_ <= load_until_) {
      ++handoff_skipped_;
      return;
    }

    if (trim_tlat_ < 0) {
      throw Failure(fmt("cycle %lld: a trim code moved, but the case has no trim DAC model "
                        "(trim command), so its handoff cannot be checked",
                        static_cast<long long>(t_)));
    }
    for (int c = 0; c < b_.m && chk_reverse_ && record.mode == mth::kTrack; ++c) {
      const int move = codes[c] - before[c];
      if (move == 0) continue;
      if ((move > 0 && last_move_[c] < 0) || (move < 0 && last_move_[c] > 0)) {
        throw Failure(fmt("cycle %lld: channel %d code moved %+d after a move of %+d",
                          static_cast<long long>(t_), c + 1, move, last_move_[c]));
      }
      last_move_[c] = move;
    }

    Handoff h;
    h.seen = t_;
    h.frame = 2 * t_ + trim_tlat_;
    h.before = before;
    h.after = codes;
    h.state = record.state;
    h.state_prev = last > records_from_ ? records[last - 1].state
                                        : std::vector<int32_t>(b_.m, 0);
    handoffs_.push_back(h);
  }

  // Total applied skew of a channel is the DAC delay of the code in force
  // plus the plant skew, less the digital Δt. A handoff may change it only
  // by the step of the DAC's nonlinearity, so the loop's own step of the
  // same commit is taken out by comparing with the state less the move.
  void settle_handoffs() {
    while (!handoffs_.empty() && t_ >= handoffs_.front().frame / 2 + b_.latency() + 2) {
      const Handoff h = handoffs_.front();
      handoffs_.erase(handoffs_.begin());
      const int64_t f = h.frame;
      for (int c = 0; c < b_.m; ++c) {
        const int move = h.after[c] - h.before[c];
        if (move == 0) continue;
        const std::string where = fmt("cycle %lld: handoff of channel %d, code %d to %d on frame %lld",
                                      static_cast<long long>(h.seen), c + 1, h.before[c],
                                      h.after[c], static_cast<long long>(f));
        if (plant_.trim_at(c, f - 1) != h.before[c] || plant_.trim_at(c, f) != h.after[c]) {
          throw Failure(where + fmt(": the DAC model has code %d then %d", plant_.trim_at(c, f - 1),
                                    plant_.trim_at(c, f)));
        }
        const int32_t dt_before = model_.applied_dt(c, f - 1);
        const int32_t dt_after = model_.applied_dt(c, f);
        if (dt_before != dt_of_state(h.state_prev[c]) || dt_after != dt_of_state(h.state[c])) {
          throw Failure(where + fmt(": Δt %d then %d, the commits give %d then %d", dt_before,
                                    dt_after, dt_of_state(h.state_prev[c]),
                                    dt_of_state(h.state[c])));
        }
        const int32_t dt_unmoved = dt_of_state(int64_t{h.state[c]} - 65536 * int64_t{move});
        const double inl_step = plant_.inl(h.after[c]) - plant_.inl(h.before[c]);
        const double change =
            (move + inl_step) / 512.0 - static_cast<double>(dt_after - dt_unmoved) / 524288.0;
        const double bound = std::fabs(inl_step) / 512.0 + 1.0 / 524288.0;
        handoff_excess_ = std::max(handoff_excess_, std::fabs(change) - bound);
        if (std::fabs(change) > bound + 1e-12) {
          throw Failure(where + fmt(": total skew changed by %.3e T, the DAC's step allows %.3e T",
                                    change, bound));
        }
      }
      ++handoff_count_;
    }
  }

  // CLOCK GATES
  bool block_estimates(int mode, int64_t index) const {
    return mode == mth::kAcquire ||
           (mode == mth::kTrack && index % (int64_t{1} << gate_duty_) == 0);
  }

  // Compares the enables latched for the rising edge that ends this cycle
  // with the specification's clock rules. The block's estimation attribute
  // follows the sequencer's rule: every acquire block, and a track block
  // whose index since the track entry is a multiple of 2^DUTY.
  void watch_gates(bool rst_n) {
    const int mode = model_.block_mode();
    const int bc = model_.block_cycle();
    if (!rst_n) {
      gate_new_block_ = true;
      gate_mode_ = mth::kBypass;
      gate_index_ = 0;
      gate_prev_mode_ = mth::kBypass;
      gate_prev_index_ = 0;
      return;
    }
    if (mode == mth::kOff) {
      gate_off_seen_ = true;
      if (chk_gates_) throw Failure(fmt("cycle %lld: check_gates in off", (long long)t_));
      return;
    }
    if (gate_new_block_) {
      if (chk_gates_ && !gate_idle_open_ && !block_estimates(gate_mode_, gate_index_) &&
          !block_estimates(gate_prev_mode_, gate_prev_index_) && gate_cycles_ > 0) {
        ++gate_idle_blocks_;
      }
      gate_prev_mode_ = gate_mode_;
      gate_prev_index_ = gate_index_;
      gate_index_ = (mode == mth::kTrack && gate_mode_ == mth::kTrack) ? gate_index_ + 1 : 0;
      gate_mode_ = mode;
      gate_idle_open_ = false;
    }
    gate_new_block_ = model_.wrap();
    if (!chk_gates_ || test_mode_) return;

    const bool est = block_estimates(gate_mode_, gate_index_) ||
                     (block_estimates(gate_prev_mode_, gate_prev_index_) &&
                      bc <= mth::kCommitCycle);
    const bool ctl = est || (bc >= kDecideCycle && bc <= mth::kCommitCycle);
    const bool est_seen = dut_->rootp->mth_top__DOT__u_est_gate__DOT__enable_r;
    const bool ctl_seen = dut_->rootp->mth_top__DOT__u_ctl_gate__DOT__enable_r;
    if (est_seen != est || ctl_seen != ctl) {
      throw Failure(fmt("cycle %lld: estimator clock %d and guard clock %d, expected %d and %d "
                        "(block cycle %d, mode %d, track index %lld, DUTY %d)",
                        (long long)t_, est_seen, ctl_seen, est, ctl, bc, mode,
                        (long long)gate_index_, gate_duty_));
    }
    ++gate_cycles_;
    gate_est_open_ += est_seen;
    gate_ctl_open_ += ctl_seen;
    if (est_seen) gate_idle_open_ = true;
  }

  void rtl_errors() {
    if (ctx_->gotError() || ctx_->gotFinish()) {
      throw Failure(fmt("cycle %lld: RTL assertion or $stop, see the log above",
                        static_cast<long long>(t_)));
    }
  }

  // A sample whose x' and x'' reach across an analog trim change mixes
  // instants from both codes, so no bound on its distance to the ideal
  // sample holds. The model comparison still covers it.
  bool spans_trim_change(int64_t n) const {
    const int64_t reach = int64_t{b_.half()} * (1 + b_.deriv2);
    for (const int64_t frame : plant_.trim_frames()) {
      const int64_t first = frame * b_.m;
      if (n >= first - reach && n < first + reach) return true;
    }
    return false;
  }

  // Aligned cycle offset and lane of the plant sample on every output lane
  std::string lane_origins() {
    std::string text;
    const int64_t k0 = t_ - (b_.latency() - 2);
    for (int l = 0; l < b_.lanes(); ++l) {
      const int64_t d = tbport::sext(tbport::get(dut_->o_data, 16 * l, 16), 16);
      std::string where = "?";
      for (int64_t k = k0 - 5; k <= k0 + 5 && where == "?"; ++k) {
        for (int s = 0; s < b_.lanes() && where == "?"; ++s) {
          int32_t code;
          uint8_t tag;
          if (plant_.sample(k, s, &code, &tag) && int64_t{code} * (1 << (16 - b_.in_w)) == d) {
            where = fmt("%+lld/%d", static_cast<long long>(k - k0), s);
          }
        }
      }
      text += (l ? " " : "") + where;
    }
    return text;
  }

  void mismatch(const char* what, int lane, int64_t exp, int64_t seen) {
    throw Failure(fmt("cycle %lld: %s%s expected %lld seen %lld%s (block cycle %d, mode %d)",
                      static_cast<long long>(t_), what,
                      lane >= 0 ? fmt(" lane %d", lane).c_str() : "", static_cast<long long>(exp),
                      static_cast<long long>(seen), hint_.c_str(), model_.block_cycle(),
                      model_.block_mode()));
  }

  // The registered outputs may still show their old values in the first
  // cycle of a reset pulse, because they clear at its first rising edge.
  void compare(const PortIn& in, const PortOut& e, bool first_reset_cycle) {
    if (dut_->o_pready != e.pready) mismatch("o_pready", -1, e.pready, dut_->o_pready);
    if (!first_reset_cycle) compare_registered(e);
    const bool access = in.rst_n && in.psel && in.penable;
    if (access) {
      if (dut_->o_pslverr != e.pslverr) {
        mismatch(fmt("o_pslverr at 0x%03x", in.paddr).c_str(), -1, e.pslverr, dut_->o_pslverr);
      }
      if (!in.pwrite && dut_->o_prdata != e.prdata) {
        mismatch(fmt("o_prdata at 0x%03x", in.paddr).c_str(), -1, e.prdata, dut_->o_prdata);
      }
    }
    if (!(access && !in.pwrite) && dut_->o_prdata != 0) {
      mismatch("o_prdata outside a read access", -1, 0, dut_->o_prdata);
    }
  }

  void compare_registered(const PortOut& e) {
    const int lanes = b_.lanes();
    if (dut_->o_valid != e.valid) {
      hint_ = ", lanes carry " + lane_origins();
      mismatch("o_valid", -1, e.valid, dut_->o_valid);
    }
    for (int l = 0; l < lanes; ++l) {
      const int64_t d = tbport::sext(tbport::get(dut_->o_data, 16 * l, 16), 16);
      if (d != e.data[l]) {
        // Name the plant sample that matches, which shows a lane or cycle slip
        std::string hint;
        const int64_t k0 = t_ - (b_.latency() - 2);
        for (int64_t k = k0 - 5; k <= k0 + 5 && hint.empty(); ++k) {
          for (int s = 0; s < lanes && hint.empty(); ++s) {
            int32_t code;
            uint8_t tag;
            if (plant_.sample(k, s, &code, &tag) && int64_t{code} * (1 << (16 - b_.in_w)) == d) {
              hint = fmt(", the plant's scaled sample of aligned cycle %+lld lane %d",
                         static_cast<long long>(k - k0), s);
            }
          }
        }
        hint_ = hint;
        mismatch("o_data", l, e.data[l], d);
      }
      const int64_t o = static_cast<int64_t>(tbport::get(dut_->o_ovr, l, 1));
      if (o != e.ovr[l]) mismatch("o_ovr", l, e.ovr[l], o);
    }
    for (int c = 0; c < b_.m; ++c) {
      const int64_t v = tbport::sext(tbport::get(dut_->o_trim_code, 7 * c, 7), 7);
      if (v != e.trim[c]) mismatch("o_trim_code channel", c + 1, e.trim[c], v);
    }
    if (dut_->o_irq != e.irq) mismatch("o_irq", -1, e.irq, dut_->o_irq);
  }

  void checks() {
    const int lanes = b_.lanes();
    const bool valid = dut_->o_valid;
    if (valid && first_valid_ < 0 && first_high_ >= 0) first_valid_ = t_;
    if (chk_full_ && !valid) throw Failure(fmt("cycle %lld: o_valid low", (long long)t_));
    const int64_t k = t_ - (b_.latency() - 2);
    for (int s = 0; s < lanes && valid; ++s) {
      const int64_t d = tbport::sext(tbport::get(dut_->o_data, 16 * s, 16), 16);
      const int o = static_cast<int>(tbport::get(dut_->o_ovr, s, 1));
      if (chk_bypass_) {
        int32_t code;
        uint8_t tag;
        if (!plant_.sample(k, s, &code, &tag)) {
          throw Failure(fmt("cycle %lld lane %d: no plant sample at LAT", (long long)t_, s));
        }
        const int64_t want = int64_t{code} * (1 << (16 - b_.in_w));
        if (d != want || o != tag) {
          throw Failure(fmt("cycle %lld lane %d: bypass expected %lld/%d seen %lld/%d",
                            (long long)t_, s, (long long)want, tag, (long long)d, o));
        }
      }
      if (chk_ideal_ && spans_trim_change(int64_t{lanes} * k + s)) {
        ++ideal_skipped_;
      } else if (chk_ideal_) {
        const double want = plant_.ideal(int64_t{lanes} * k + s) * 32768.0;
        const double err = std::fabs(static_cast<double>(d) - want);
        if (err > ideal_max_) ideal_max_ = err;
        if (err > ideal_tol_) {
          throw Failure(fmt("cycle %lld lane %d: %.1f LSB from the ideal sample %.1f, seen %lld",
                            (long long)t_, s, err, want, (long long)d));
        }
      }
    }
    if (recording_) {
      if (!valid) throw Failure(fmt("cycle %lld: invalid cycle in a record", (long long)t_));
      for (int s = 0; s < lanes; ++s) {
        record_.push_back(
            static_cast<int32_t>(tbport::sext(tbport::get(dut_->o_data, 16 * s, 16), 16)));
      }
    }
  }

  std::string root_;
  std::string out_;
  Build b_ = build();
  mth::TopModel model_;
  mth::Plant plant_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmth_top> dut_;
  PortIn apb_;
  bool rst_n_ = false;
  bool test_mode_ = false;
  int reset_run_ = 0;
  bool reset_seen_ = false;
  int64_t first_high_ = -1;
  int64_t first_valid_ = -1;
  int64_t t_ = 0;
  int64_t timeout_ = 200000;
  bool seen_valid_ = false;
  uint32_t seen_prdata_ = 0;
  bool seen_pslverr_ = false;
  bool chk_bypass_ = false;
  bool chk_full_ = false;
  bool chk_ideal_ = false;
  double ideal_tol_ = 0.0;
  double ideal_max_ = 0.0;
  int64_t ideal_skipped_ = 0;
  bool recording_ = false;
  double bypass_sndr_ = NAN;
  double ddc_bypass_cir_ = NAN;
  double ddc_bypass_centre_ = NAN;
  double ddc_bypass_carrier_ = NAN;
  int ddc_records_ = 0;
  std::vector<int32_t> record_;
  std::string hint_;
  std::vector<int> last_codes_ = std::vector<int>(MTH_M, 0);
  int64_t boundaries_ = 0;
  int64_t load_until_ = -1;
  size_t records_from_ = 0;
  size_t records_seen_ = 0;
  int trim_tlat_ = -1;
  std::vector<Handoff> handoffs_;
  int64_t handoff_count_ = 0;
  int64_t handoff_skipped_ = 0;
  double handoff_excess_ = -1.0;
  bool chk_reverse_ = false;
  std::vector<int> last_move_ = std::vector<int>(MTH_M, 0);
  static constexpr int kDecideCycle = 300;
  bool chk_gates_ = false;
  int gate_duty_ = 4;
  bool gate_off_seen_ = false;
  bool gate_new_block_ = true;
  int gate_mode_ = mth::kBypass;  // block of this cycle
  int64_t gate_index_ = 0;        // its index since the track entry
  int gate_prev_mode_ = mth::kBypass;
  int64_t gate_prev_index_ = 0;
  bool gate_idle_open_ = false;   // the estimator clock ran in this block
  int64_t gate_cycles_ = 0;
  int64_t gate_est_open_ = 0;
  int64_t gate_ctl_open_ = 0;
  int64_t gate_idle_blocks_ = 0;
};

// CASE FILE

struct Line {
  int number;
  std::vector<std::string> words;
};

std::vector<Line> read_case(const std::string& path) {
  std::ifstream f(path);
  if (!f) throw Failure("cannot open " + path);
  std::vector<Line> lines;
  std::string text;
  int number = 0;
  while (std::getline(f, text)) {
    ++number;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream ss(text);
    Line l{number, {}};
    std::string w;
    while (ss >> w) l.words.push_back(w);
    if (!l.words.empty()) lines.push_back(l);
  }
  return lines;
}

uint32_t parse_reg(const std::string& s) {
  if (s.rfind("0x", 0) == 0 || std::isdigit(static_cast<unsigned char>(s[0]))) {
    return static_cast<uint32_t>(parse_int(s));
  }
  std::string name = s;
  int index = 0;
  const size_t br = s.find('[');
  if (br != std::string::npos) {
    if (s.back() != ']') throw Failure("bad register '" + s + "'");
    name = s.substr(0, br);
    index = static_cast<int>(parse_int(s.substr(br + 1, s.size() - br - 2)));
  }
  const int a = mth::reg_address(name, index);
  if (a < 0) throw Failure("unknown register '" + s + "'");
  return static_cast<uint32_t>(a);
}

int run_case(const std::string& path, const std::string& root, const std::string& out) {
  const std::vector<Line> lines = read_case(path);
  std::string name = path.substr(path.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));

  // Header
  int64_t seed = -1;
  int64_t timeout = 200000;
  bool needs_est = false;
  std::string variant;
  size_t i = 0;
  for (; i < lines.size(); ++i) {
    const std::vector<std::string>& w = lines[i].words;
    if (w[0] == "build" && w.size() == 2) variant = w[1];
    else if (w[0] == "suite" && w.size() == 2) continue;
    else if (w[0] == "seed" && w.size() == 2) seed = parse_int(w[1]);
    else if (w[0] == "timeout" && w.size() == 2) timeout = parse_int(w[1]);
    else if (w[0] == "needs" && w.size() == 2 && w[1] == "estimator") needs_est = true;
    else break;
  }
  if (seed < 0) throw Failure("case has no seed");
  if (variant != MTH_VARIANT) throw Failure("case is for build '" + variant + "'");

  Harness h(root, out, static_cast<uint64_t>(seed));
  h.set_timeout(timeout);
  mth::Plant& p = h.plant();

  // A figure outside its limits does not end the case, so the checks after
  // it still run and the runner sees every miss.
  std::vector<Figure> misses;
  std::string first_miss;

  for (; i < lines.size(); ++i) {
    const std::vector<std::string>& w = lines[i].words;
    const std::string& c = w[0];
    const size_t n = w.size();
    auto need = [&](size_t lo, size_t hi) {
      if (n < lo || n > hi) throw Failure(fmt("line %d: '%s' takes %zu to %zu words", lines[i].number,
                                              c.c_str(), lo - 1, hi - 1));
    };
    auto ch = [&](const std::string& s) {
      const int v = static_cast<int>(parse_int(s));
      if (v < 1 || v > MTH_M) throw Failure(fmt("line %d: no channel %d", lines[i].number, v));
      return v - 1;
    };
    try {
      if (c == "tone") {
        need(3, 4);
        p.add_tone({parse_real(w[1]), parse_real(w[2]), n > 3 ? parse_real(w[3]) : 0.0});
      } else if (c == "clear_tones") {
        p.clear_tones();
      } else if (c == "random_data") {
        need(1, 2);
        p.set_random(true, n > 1 ? parse_real(w[1]) : 0.0);
      } else if (c == "skew") {
        need(3, 3);
        p.set_skew(ch(w[1]), parse_real(w[2]));
      } else if (c == "gain") {
        need(3, 3);
        p.set_gain(ch(w[1]), parse_real(w[2]));
      } else if (c == "offset") {
        need(3, 3);
        p.set_offset(ch(w[1]), parse_real(w[2]));
      } else if (c == "noise") {
        need(2, 2);
        p.set_noise(parse_real(w[1]));
      } else if (c == "gaps") {
        need(2, 2);
        p.set_gap_prob(parse_real(w[1]));
      } else if (c == "gap") {
        need(2, 2);
        p.gap(h.now(), static_cast<int>(parse_int(w[1])));
      } else if (c == "overrange") {
        need(3, 3);
        p.overrange(h.now(), ch(w[1]), static_cast<int>(parse_int(w[2])));
      } else if (c == "misalign") {
        need(2, 2 + 2 * MTH_M);
        std::vector<int> d;
        for (size_t j = 2; j < n; ++j) d.push_back(static_cast<int>(parse_int(w[j])));
        p.set_misalign(static_cast<int>(parse_int(w[1])), d);
      } else if (c == "trim") {
        need(3, 3);
        p.enable_trim(static_cast<int>(parse_int(w[1])), static_cast<uint64_t>(parse_int(w[2])));
        h.note_trim_model(static_cast<int>(parse_int(w[1])));
      } else if (c == "test_mode") {
        need(2, 2);
        h.set_test_mode(parse_int(w[1]) != 0);
      } else if (c == "reset") {
        need(2, 2);
        h.reset(static_cast<int>(parse_int(w[1])));
      } else if (c == "run") {
        need(2, 2);
        h.run(parse_int(w[1]));
      } else if (c == "wait_block") {
        need(2, 2);
        h.wait_block(static_cast<int>(parse_int(w[1])));
      } else if (c == "wait_boundary") {
        need(2, 2);
        h.wait_boundary(static_cast<int>(parse_int(w[1])));
      } else if (c == "wait_phase") {
        need(3, 3);
        h.wait_phase(static_cast<int>(parse_int(w[1])), static_cast<int>(parse_int(w[2])));
      } else if (c == "wait_reg") {
        need(7, 7);
        if (w[2] != "&" || w[4] != "=") throw Failure("wait_reg takes REG & MASK = V N");
        h.wait_reg(parse_reg(w[1]), static_cast<uint32_t>(parse_int(w[3])),
                   static_cast<uint32_t>(parse_int(w[5])), static_cast<int>(parse_int(w[6])));
      } else if (c == "write") {
        need(3, 5);
        const uint32_t addr = parse_reg(w[1]);
        const uint32_t data = static_cast<uint32_t>(parse_int(w[2]));
        uint32_t strb = 0xF;
        bool want_err = false;
        for (size_t j = 3; j < n; ++j) {
          if (w[j] == "err") want_err = true;
          else strb = static_cast<uint32_t>(parse_int(w[j]));
        }
        bool err = false;
        h.apb(true, addr, data, strb, &err);
        if (err != want_err) throw Failure(fmt("PSLVERR %d, expected %d", err, want_err));
      } else if (c == "read") {
        need(2, 6);
        const uint32_t addr = parse_reg(w[1]);
        bool err = false;
        uint32_t v = h.apb(false, addr, 0, 0, &err);
        const bool want_err = n == 3 && w[2] == "err";
        if (err != want_err) throw Failure(fmt("PSLVERR %d, expected %d", err, want_err));
        // An optional mask, "read REG & MASK = V", compares only some fields
        size_t e = 2;
        if (n == 6 && w[2] == "&") {
          v &= static_cast<uint32_t>(parse_int(w[3]));
          e = 4;
        }
        if (n == e + 2 && w[e] == "=") {
          const uint32_t want = static_cast<uint32_t>(parse_int(w[e + 1]));
          if (v != want) throw Failure(fmt("read 0x%08x, expected 0x%08x", v, want));
        } else if (n == 5 && w[2] == "~") {
          const int64_t want = parse_int(w[3]);
          const int64_t tol = parse_int(w[4]);
          const int64_t got = static_cast<int32_t>(v);
          std::printf("METRIC %s %lld\n", w[1].c_str(), static_cast<long long>(got));
          if (std::llabs(got - want) > tol) {
            throw Miss(fmt("read %lld, expected %lld within %lld", static_cast<long long>(got),
                           static_cast<long long>(want), static_cast<long long>(tol)),
                       "read", static_cast<double>(got), static_cast<double>(want - tol),
                       static_cast<double>(want + tol));
          }
        } else if (n != 2 && !want_err) {
          throw Failure("bad read expectation");
        }
      } else if (c == "apb_random") {
        need(2, 2);
        h.random_apb(static_cast<int>(parse_int(w[1])), needs_est);
      } else if (c == "check_bypass") {
        need(2, 2);
        h.check_bypass(w[1] == "on");
      } else if (c == "check_full") {
        need(2, 2);
        h.check_full(w[1] == "on");
      } else if (c == "check_ideal") {
        need(3, 3);
        h.check_ideal(parse_real(w[1]), w[2] == "on");
      } else if (c == "check_latency") {
        h.check_latency();
      } else if (c == "sfdr" || c == "sndr") {
        need(4, 6);
        // "sndr N LOW HIGH above_bypass [MARGIN]" allows MARGIN dB below bypass
        const bool above_bypass = n >= 5 && c == "sndr" && w[4] == "above_bypass";
        if (n >= 5 && !above_bypass) throw Failure("unknown option '" + w[4] + "'");
        const double margin = n == 6 ? parse_real(w[5]) : 0.0;
        if (margin < 0.0) throw Failure("negative bypass margin");
        h.spectrum(c, static_cast<int>(parse_int(w[1])), parse_real(w[2]), parse_real(w[3]),
                   name, above_bypass, margin);
      } else if (c == "bypass_sndr") {
        need(4, 4);
        h.bypass_spectrum(static_cast<int>(parse_int(w[1])), parse_real(w[2]), parse_real(w[3]),
                          name);
      } else if (c == "ddc") {
        // "ddc FC N CIR_LOW CIR_HIGH SNDR_LOW SNDR_HIGH [image_fall DB]"
        need(7, 9);
        double fall = 0.0;
        if (n > 7) {
          if (n != 9 || w[7] != "image_fall") throw Failure("unknown option '" + w[7] + "'");
          fall = parse_real(w[8]);
          if (fall <= 0.0) throw Failure("image_fall takes a positive margin");
        }
        h.ddc_spectrum(parse_real(w[1]), static_cast<int>(parse_int(w[2])), parse_real(w[3]),
                       parse_real(w[4]), parse_real(w[5]), parse_real(w[6]), fall, name);
      } else if (c == "expect_trim") {
        need(3, 3);
        h.expect_trim(ch(w[1]) + 1, static_cast<int>(parse_int(w[2])));
      } else if (c == "expect_irq") {
        need(2, 2);
        h.expect_irq(static_cast<int>(parse_int(w[1])));
      } else if (c == "check_gates") {
        need(3, 3);
        h.check_gates(static_cast<int>(parse_int(w[1])), w[2] == "on");
      } else if (c == "check_reverse") {
        need(2, 2);
        h.check_reverse(w[1] == "on");
      } else {
        throw Failure("unknown command '" + c + "'");
      }
    } catch (const Miss& f) {
      if (first_miss.empty()) first_miss = fmt("line %d (%s): %s", lines[i].number, c.c_str(), f.what());
      misses.insert(misses.end(), f.figures.begin(), f.figures.end());
    } catch (const Failure& f) {
      h.write_blocks(name);
      throw Failure(fmt("line %d (%s): %s", lines[i].number, c.c_str(), f.what()));
    } catch (const std::invalid_argument&) {
      throw Failure(fmt("line %d: cannot parse '%s'", lines[i].number, c.c_str()));
    }
  }
  h.finish_handoffs();
  h.write_blocks(name);
  std::printf("METRIC cycles %lld\n", static_cast<long long>(h.now()));
  if (!misses.empty()) {
    const size_t more = misses.size() - 1;
    throw Miss(more ? fmt("%s, and %zu more figures", first_miss.c_str(), more) : first_miss, misses);
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string root = ".";
  std::string out = ".";
  std::string path;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--root" && i + 1 < argc) root = argv[++i];
    else if (a == "--out" && i + 1 < argc) out = argv[++i];
    else if (a.rfind("+", 0) == 0) continue;
    else path = a;
  }
  try {
    if (path.empty()) throw Failure("no case file");
    run_case(path, root, out);
  } catch (const Miss& e) {
    for (const Figure& f : e.figures) {
      std::printf("MISS %s %.10g %.10g %.10g\n", f.check.c_str(), f.figure, f.low, f.high);
    }
    std::printf("FAIL: %s\n", e.what());
    std::fflush(stdout);
    return 1;
  } catch (const std::exception& e) {
    std::printf("FAIL: %s\n", e.what());
    std::fflush(stdout);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
