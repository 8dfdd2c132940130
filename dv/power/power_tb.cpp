#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmth_top.h"
#include "mth_plant.h"
#include "tb_port.h"
#include "verilated.h"

#include "verilated_vcd_c.h"

#ifndef MTH_M
#error "MTH_M and MTH_IN_W come from the build's file list"
#endif

namespace {

// Half periods of the 320 MHz clock in picoseconds
constexpr uint64_t kHalfLow = 1562;
constexpr uint64_t kHalfHigh = 1563;
constexpr int kTrimW = 7;

// Register words, as in the interface document
const std::map<std::string, uint32_t> kRegisters = {
    {"CTRL", 0x008},        {"CMD", 0x00C},         {"STATUS", 0x010},
    {"CONFIG", 0x018},      {"LOOP_CFG", 0x030},    {"SETTLE_CFG", 0x034},
    {"SETTLE_THR", 0x038},  {"SETTLE_SKEW", 0x03C}, {"QUIET_THR", 0x040},
    {"DET_CFG", 0x044},     {"OFS_PLAUS", 0x048},   {"STEP_LIM", 0x04C},
    {"DRIFT_LIM", 0x050},   {"WINDOW_CFG", 0x054},  {"TRIM_CFG", 0x058},
    {"SEQ_STATUS", 0x05C}};
constexpr uint32_t kCmd = 0x00C;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x010;
constexpr uint32_t kSeqStatus = 0x05C;
constexpr uint32_t kModeTrack = 3;
constexpr uint32_t kEstBit = 13;
constexpr uint32_t kCaptPending = 1u << 2;
constexpr uint32_t kFactBase = 0x200;
constexpr uint32_t kReadbackBase = 0x300;

// Channel set as the FACT registers take it
struct Coefficients {
  uint32_t offset;
  uint32_t gain;
  uint32_t dt;
  uint32_t code;
};

struct Error : std::runtime_error {
  explicit Error(const std::string& s) : std::runtime_error(s) {}
};

double parse_real(const std::string& s) {
  const size_t slash = s.find('/');
  if (slash != std::string::npos) {
    return std::stod(s.substr(0, slash)) / std::stod(s.substr(slash + 1));
  }
  return std::stod(s);
}

class Bench {
 public:
  Bench(uint64_t seed) : plant_(MTH_M, MTH_IN_W, seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    ctx_->traceEverOn(true);
    dut_ = std::make_unique<Vmth_top>(ctx_.get());
    dut_->i_clk = 0;
    dut_->eval();
  }

  ~Bench() {
    if (trace_) trace_->close();
    dut_->final();
  }

  mth::Plant& plant() { return plant_; }
  int64_t now() const { return cycle_; }

  // ONE CLOCK CYCLE
  void cycle() {
    const int lanes = 2 * MTH_M;
    std::vector<int> codes(MTH_M);
    for (int c = 0; c < MTH_M; ++c) {
      codes[c] = static_cast<int>(
          tbport::sext(tbport::get(dut_->o_trim_code, kTrimW * c, kTrimW), kTrimW));
    }
    if (!plant_.observe_trim(cycle_, codes)) {
      throw Error("trim latency too short for the plant at cycle " + std::to_string(cycle_));
    }
    bool valid = false;
    std::vector<int32_t> data;
    std::vector<uint8_t> ovr;
    plant_.drive(cycle_, &valid, &data, &ovr);

    dut_->i_rst_n = rst_n_;
    dut_->i_test_mode = 0;
    dut_->i_valid = valid;
    for (int l = 0; l < lanes; ++l) {
      tbport::put(dut_->i_data, MTH_IN_W * l, MTH_IN_W, static_cast<uint64_t>(data[l]));
      tbport::put(dut_->i_ovr, l, 1, ovr[l]);
    }
    dut_->i_psel = psel_;
    dut_->i_penable = penable_;
    dut_->i_pwrite = pwrite_;
    dut_->i_paddr = paddr_;
    dut_->i_pwdata = pwdata_;
    dut_->i_pstrb = pstrb_;
    dut_->i_pprot = 0;
    dut_->i_clk = 0;
    dut_->eval();
    if (trace_) trace_->dump(ctx_->time());
    ctx_->timeInc(kHalfLow);

    dut_->i_clk = 1;
    dut_->eval();
    if (trace_) trace_->dump(ctx_->time());
    ctx_->timeInc(kHalfHigh);
    ++cycle_;
  }

  void run(int64_t n) {
    for (int64_t i = 0; i < n; ++i) cycle();
  }

  void reset(int n) {
    rst_n_ = false;
    run(n);
    rst_n_ = true;
  }

  // APB4 ACCESS
  uint32_t apb(bool write, uint32_t addr, uint32_t data) {
    psel_ = true;
    penable_ = false;
    pwrite_ = write;
    paddr_ = addr;
    pwdata_ = write ? data : 0;
    pstrb_ = write ? 0xF : 0;
    cycle();
    penable_ = true;
    int wait = 0;
    while (true) {
      dut_->i_penable = 1;
      dut_->i_clk = 0;
      dut_->eval();
      if (dut_->o_pready) break;
      cycle();
      if (++wait > 16) throw Error("o_pready never asserted");
    }
    const bool error = dut_->o_pslverr;
    const uint32_t read = dut_->o_prdata;
    cycle();
    psel_ = penable_ = pwrite_ = false;
    paddr_ = pwdata_ = pstrb_ = 0;
    if (error) throw Error("PSLVERR at address " + std::to_string(addr));
    return read;
  }

  // PORT TRACE
  void open_trace(const std::string& path) {
    trace_ = std::make_unique<VerilatedVcdC>();
    dut_->trace(trace_.get(), 99);
    trace_->open(path.c_str());
  }

  void close_trace() {
    trace_->close();
    trace_.reset();
  }

 private:
  mth::Plant plant_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmth_top> dut_;
  std::unique_ptr<VerilatedVcdC> trace_;
  int64_t cycle_ = 0;
  bool rst_n_ = false;
  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint32_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  uint32_t pstrb_ = 0;
};

struct Settings {
  uint64_t seed = 0;
  bool seeded = false;
  std::vector<std::vector<std::string>> plant;
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  int reset_cycles = 2;
};

// Plant lines and register writes of a case file, up to its first wait
Settings read_case(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw Error("cannot open " + path);
  Settings s;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    text = text.substr(0, text.find('#'));
    std::istringstream stream(text);
    std::vector<std::string> w;
    for (std::string word; stream >> word;) w.push_back(word);
    if (w.empty()) continue;
    const std::string where = path + " line " + std::to_string(number);
    if (w[0] == "build" || w[0] == "suite" || w[0] == "needs" || w[0] == "timeout") continue;
    if (w[0] == "seed" && w.size() == 2) {
      s.seed = std::stoull(w[1], nullptr, 0);
      s.seeded = true;
    } else if (w[0] == "tone" || w[0] == "skew" || w[0] == "gain" || w[0] == "offset" ||
               w[0] == "noise" || w[0] == "trim") {
      s.plant.push_back(w);
    } else if (w[0] == "reset" && w.size() == 2) {
      s.reset_cycles = std::stoi(w[1]);
    } else if (w[0] == "write" && w.size() == 3) {
      const auto reg = kRegisters.find(w[1]);
      if (reg == kRegisters.end()) throw Error(where + ": register " + w[1] + " is not known");
      s.writes.emplace_back(reg->second, static_cast<uint32_t>(std::stoul(w[2], nullptr, 0)));
    } else if (w[0].rfind("wait", 0) == 0) {
      break;
    } else {
      throw Error(where + ": '" + w[0] + "' is not a setup line");
    }
  }
  if (!s.seeded) throw Error(path + " has no seed");
  if (s.writes.empty()) throw Error(path + " writes no register");
  return s;
}

void apply_plant(const Settings& s, mth::Plant& p) {
  for (const std::vector<std::string>& w : s.plant) {
    const auto channel = [&](const std::string& text) {
      const int c = std::stoi(text);
      if (c < 1 || c > MTH_M) throw Error("no channel " + text);
      return c - 1;
    };
    if (w[0] == "tone" && (w.size() == 3 || w.size() == 4)) {
      p.add_tone({parse_real(w[1]), parse_real(w[2]), w.size() == 4 ? parse_real(w[3]) : 0.0});
    } else if (w[0] == "skew" && w.size() == 3) {
      p.set_skew(channel(w[1]), parse_real(w[2]));
    } else if (w[0] == "gain" && w.size() == 3) {
      p.set_gain(channel(w[1]), parse_real(w[2]));
    } else if (w[0] == "offset" && w.size() == 3) {
      p.set_offset(channel(w[1]), parse_real(w[2]));
    } else if (w[0] == "noise" && w.size() == 2) {
      p.set_noise(parse_real(w[1]));
    } else if (w[0] == "trim" && w.size() == 3) {
      p.enable_trim(std::stoi(w[1]), std::stoull(w[2], nullptr, 0));
    } else {
      throw Error("bad plant line '" + w[0] + "'");
    }
  }
}

struct Timing {
  int64_t track_block;
  int64_t acquire_block;
  int duty;
};

uint32_t written(const Settings& s, const std::string& name) {
  for (const auto& [addr, data] : s.writes) {
    if (addr == kRegisters.at(name)) return data;
  }
  throw Error("the case does not write " + name);
}

Timing timing(const Settings& s) {
  const int64_t length = int64_t{1} << (written(s, "CONFIG") & 0x1F);
  const int duty = static_cast<int>((written(s, "LOOP_CFG") >> 8) & 7);
  std::printf("INFO L %lld, DUTY %d, track block %lld cycles\n", static_cast<long long>(length),
              duty, static_cast<long long>(512 + length));
  return {512 + length, 512 + length / 2, duty};
}

uint32_t mode(Bench& bench) { return (bench.apb(false, kStatus, 0) >> 4) & 7; }

bool estimating(Bench& bench) { return (bench.apb(false, kSeqStatus, 0) >> kEstBit) & 1; }

// CONVERGED SET
// The RB registers take the live set at block cycle 319 of the block whose
// boundary clears CAPTP.
std::vector<Coefficients> capture(Bench& bench, const Timing& t) {
  bench.apb(true, kCmd, 0x4);
  const int64_t limit = bench.now() + 2 * t.track_block;
  while (bench.apb(false, kStatus, 0) & kCaptPending) {
    if (bench.now() > limit) throw Error("capture not served within two blocks");
    bench.run(64);
  }
  bench.run(t.track_block / 2);
  std::vector<Coefficients> set(MTH_M);
  for (int c = 0; c < MTH_M; ++c) {
    const uint32_t base = kReadbackBase + 16 * c;
    const int64_t state = static_cast<int64_t>(tbport::sext(bench.apb(false, base + 8, 0), 24));
    const int64_t dt = std::clamp<int64_t>((state + 32) >> 6, -(1 << 17), (1 << 17) - 1);
    set[c] = {bench.apb(false, base, 0) & 0xFFFFF, bench.apb(false, base + 4, 0) & 0xFFFFFF,
              static_cast<uint32_t>(dt) & 0x3FFFF, bench.apb(false, base + 12, 0) & 0x7F};
    std::printf("INFO channel %d offset 0x%05x gain 0x%06x dt 0x%05x code 0x%02x\n", c + 1,
                set[c].offset, set[c].gain, set[c].dt, set[c].code);
  }
  return set;
}

std::vector<Coefficients> converge(const Settings& s, const Timing& t, int acquire_limit) {
  Bench bench(s.seed);
  apply_plant(s, bench.plant());
  bench.reset(s.reset_cycles);
  for (const auto& [addr, data] : s.writes) bench.apb(true, addr, data);
  int polls = 0;
  while (mode(bench) != kModeTrack) {
    if (++polls > acquire_limit) {
      throw Error("no track block within " + std::to_string(acquire_limit) + " acquire blocks");
    }
    bench.run(t.acquire_block);
  }
  std::printf("INFO track at cycle %lld\n", static_cast<long long>(bench.now()));
  bench.run(4 * t.track_block);
  return capture(bench, t);
}

// RECORDED RUN
// A fresh block from reset takes the converged set by a factory load and
// goes straight to track. The trace covers the whole run, because the
// netlist replay starts from reset as well.
int record(const Settings& s, const Timing& t, const std::vector<Coefficients>& set,
           const std::string& trace_path, int window_blocks, int settle_blocks) {
  Bench bench(s.seed);
  apply_plant(s, bench.plant());
  bench.open_trace(trace_path);
  bench.reset(s.reset_cycles);
  for (const auto& [addr, data] : s.writes) {
    if (addr != kCmd && addr != kCtrl) bench.apb(true, addr, data);
  }
  for (int c = 0; c < MTH_M; ++c) {
    const uint32_t base = kFactBase + 16 * c;
    bench.apb(true, base, set[c].offset);
    bench.apb(true, base + 4, set[c].gain);
    bench.apb(true, base + 8, set[c].dt);
    bench.apb(true, base + 12, set[c].code);
  }
  bench.apb(true, kCmd, 0x3);
  bench.apb(true, kCtrl, kModeTrack);

  const int64_t entry_limit = bench.now() + 3 * t.track_block;
  while (mode(bench) != kModeTrack) {
    if (bench.now() > entry_limit) throw Error("track not entered within three blocks");
    bench.run(256);
  }
  std::printf("INFO track from the load at cycle %lld\n", static_cast<long long>(bench.now()));

  // Any 2^DUTY consecutive track blocks hold exactly one estimation block and
  // the work on its results, so the window needs no alignment.
  bench.run(settle_blocks * t.track_block);

  if (window_blocks <= 0) window_blocks = 1 << t.duty;
  const int64_t window = window_blocks * t.track_block;
  const int64_t start = bench.now();
  bench.run(window);
  bench.close_trace();
  std::printf("INFO window cycles %lld to %lld (%d track blocks)\n",
              static_cast<long long>(start), static_cast<long long>(start + window),
              window_blocks);

  // The duty period after the window starts with its one estimation block,
  // which two reads half a block apart must see.
  int estimates = 0;
  for (int i = 0; i < 2 << t.duty; ++i) {
    estimates += estimating(bench);
    bench.run(t.track_block / 2 - 4);
  }
  std::printf("INFO estimating reads after the window %d of %d\n", estimates, 2 << t.duty);
  if (estimates != 2) throw Error("the duty period after the window is not one estimation block");
  if (mode(bench) != kModeTrack) throw Error("track was left");
  std::printf("METRIC window_start %lld\n", static_cast<long long>(start));
  std::printf("METRIC window_cycles %lld\n", static_cast<long long>(window));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string case_path;
  std::string trace_path = "ports.vcd";
  int window_blocks = 0;
  int settle_blocks = 1;
  int acquire_limit = 700;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--trace" && i + 1 < argc) trace_path = argv[++i];
    else if (a == "--blocks" && i + 1 < argc) window_blocks = std::atoi(argv[++i]);
    else if (a == "--settle" && i + 1 < argc) settle_blocks = std::atoi(argv[++i]);
    else if (a == "--acquire-limit" && i + 1 < argc) acquire_limit = std::atoi(argv[++i]);
    else if (a.rfind("+", 0) == 0) continue;
    else case_path = a;
  }
  try {
    if (case_path.empty()) throw Error("no case file");
    const Settings s = read_case(case_path);
    const Timing t = timing(s);
    const std::vector<Coefficients> set = converge(s, t, acquire_limit);
    record(s, t, set, trace_path, window_blocks, settle_blocks);
  } catch (const std::exception& e) {
    std::printf("FAIL: %s\n", e.what());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
