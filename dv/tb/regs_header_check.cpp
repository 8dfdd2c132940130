#include <cstdint>
#include <cstdio>
#include <string>

#include "mth_model.h"
#include "mth_regs.h"

namespace {

int failures = 0;
int checked = 0;

void expect(const std::string& what, uint64_t seen, uint64_t want) {
  ++checked;
  if (seen == want) return;
  std::printf("FAIL: %s is 0x%llX, expected 0x%llX\n", what.c_str(),
              static_cast<unsigned long long>(seen), static_cast<unsigned long long>(want));
  ++failures;
}

uint32_t bits(int hi, int lo) {
  const uint64_t width = static_cast<uint64_t>(hi - lo + 1);
  return static_cast<uint32_t>(((uint64_t{1} << width) - 1) << lo);
}

constexpr int kNoShift = -1;

// BUILDS
struct BuildCase {
  const char* name;
  int m, in_w, taps, deriv2;
};

const BuildCase kBuilds[] = {
    {"default", 8, 12, 23, 1}, {"m4", 4, 12, 31, 1},      {"m16", 16, 12, 31, 1},
    {"m4_w13", 4, 13, 23, 1},  {"m8_t15", 8, 14, 15, 0},  {"m4_t15", 4, 12, 15, 0},
    {"m8_t27", 8, 13, 27, 1},  {"m16_t19", 16, 14, 19, 0}, {"m4_t23", 4, 12, 23, 1},
};

int dly_max(const BuildCase& b) {
  const int lanes = 2 * b.m;
  const int half = (b.taps - 1) / 2;
  const int nb = (half + lanes - 1) / lanes;
  const int lat = 2 + 3 + (nb + 4) * (1 + b.deriv2) + 4 + 1;
  return 24 - lat < 3 ? 24 - lat : 3;
}

// REGISTER MAP
struct Reg {
  const char* name;
  uint32_t base;
  uint32_t stride;  // 0 for a single register
  uint32_t header;  // header address of index 0
  uint32_t header_next;  // header address of index 1
};

const Reg kRegs[] = {
    {"ID", 0x000, 0, MTH_ID_OFFSET, MTH_ID_OFFSET},
    {"BUILD", 0x004, 0, MTH_BUILD_OFFSET, MTH_BUILD_OFFSET},
    {"CTRL", 0x008, 0, MTH_CTRL_OFFSET, MTH_CTRL_OFFSET},
    {"CMD", 0x00C, 0, MTH_CMD_OFFSET, MTH_CMD_OFFSET},
    {"STATUS", 0x010, 0, MTH_STATUS_OFFSET, MTH_STATUS_OFFSET},
    {"BLOCK_COUNT", 0x014, 0, MTH_BLOCK_COUNT_OFFSET, MTH_BLOCK_COUNT_OFFSET},
    {"CONFIG", 0x018, 0, MTH_CONFIG_OFFSET, MTH_CONFIG_OFFSET},
    {"ALIGN", 0x01C, 0, MTH_ALIGN_OFFSET, MTH_ALIGN_OFFSET},
    {"LANE_DLY0", 0x020, 0, MTH_LANE_DLY0_OFFSET, MTH_LANE_DLY0_OFFSET},
    {"LANE_DLY1", 0x024, 0, MTH_LANE_DLY1_OFFSET, MTH_LANE_DLY1_OFFSET},
    {"IRQ_RAW", 0x028, 0, MTH_IRQ_RAW_OFFSET, MTH_IRQ_RAW_OFFSET},
    {"IRQ_EN", 0x02C, 0, MTH_IRQ_EN_OFFSET, MTH_IRQ_EN_OFFSET},
    {"LOOP_CFG", 0x030, 0, MTH_LOOP_CFG_OFFSET, MTH_LOOP_CFG_OFFSET},
    {"SETTLE_CFG", 0x034, 0, MTH_SETTLE_CFG_OFFSET, MTH_SETTLE_CFG_OFFSET},
    {"SETTLE_THR", 0x038, 0, MTH_SETTLE_THR_OFFSET, MTH_SETTLE_THR_OFFSET},
    {"SETTLE_SKEW", 0x03C, 0, MTH_SETTLE_SKEW_OFFSET, MTH_SETTLE_SKEW_OFFSET},
    {"QUIET_THR", 0x040, 0, MTH_QUIET_THR_OFFSET, MTH_QUIET_THR_OFFSET},
    {"DET_CFG", 0x044, 0, MTH_DET_CFG_OFFSET, MTH_DET_CFG_OFFSET},
    {"OFS_PLAUS", 0x048, 0, MTH_OFS_PLAUS_OFFSET, MTH_OFS_PLAUS_OFFSET},
    {"STEP_LIM", 0x04C, 0, MTH_STEP_LIM_OFFSET, MTH_STEP_LIM_OFFSET},
    {"DRIFT_LIM", 0x050, 0, MTH_DRIFT_LIM_OFFSET, MTH_DRIFT_LIM_OFFSET},
    {"WINDOW_CFG", 0x054, 0, MTH_WINDOW_CFG_OFFSET, MTH_WINDOW_CFG_OFFSET},
    {"TRIM_CFG", 0x058, 0, MTH_TRIM_CFG_OFFSET, MTH_TRIM_CFG_OFFSET},
    {"SEQ_STATUS", 0x05C, 0, MTH_SEQ_STATUS_OFFSET, MTH_SEQ_STATUS_OFFSET},
    {"FREEZE_STAT", 0x060, 0, MTH_FREEZE_STAT_OFFSET, MTH_FREEZE_STAT_OFFSET},
    {"CLAMP_STAT", 0x064, 0, MTH_CLAMP_STAT_OFFSET, MTH_CLAMP_STAT_OFFSET},
    {"TRIM_STAT", 0x068, 0, MTH_TRIM_STAT_OFFSET, MTH_TRIM_STAT_OFFSET},
    {"COUNT0", 0x06C, 0, MTH_COUNT0_OFFSET, MTH_COUNT0_OFFSET},
    {"COUNT1", 0x070, 0, MTH_COUNT1_OFFSET, MTH_COUNT1_OFFSET},
    {"RUN_CFG", 0x074, 0, MTH_RUN_CFG_OFFSET, MTH_RUN_CFG_OFFSET},
    {"STOP_STAT", 0x078, 0, MTH_STOP_STAT_OFFSET, MTH_STOP_STAT_OFFSET},
    {"QUAL_CFG", 0x07C, 0, MTH_QUAL_CFG_OFFSET, MTH_QUAL_CFG_OFFSET},
    {"RESULT_LO", 0x080, 8, MTH_RESULT_LO_OFFSET(0), MTH_RESULT_LO_OFFSET(1)},
    {"RESULT_HI", 0x084, 8, MTH_RESULT_HI_OFFSET(0), MTH_RESULT_HI_OFFSET(1)},
    {"RESULT_CNT", 0x100, 4, MTH_RESULT_CNT_OFFSET(0), MTH_RESULT_CNT_OFFSET(1)},
    {"FACT_OFFSET", 0x200, 16, MTH_FACT_OFFSET_OFFSET(0), MTH_FACT_OFFSET_OFFSET(1)},
    {"FACT_GAIN", 0x204, 16, MTH_FACT_GAIN_OFFSET(0), MTH_FACT_GAIN_OFFSET(1)},
    {"FACT_DT", 0x208, 16, MTH_FACT_DT_OFFSET(0), MTH_FACT_DT_OFFSET(1)},
    {"FACT_CODE", 0x20C, 16, MTH_FACT_CODE_OFFSET(0), MTH_FACT_CODE_OFFSET(1)},
    {"RB_OFFSET", 0x300, 16, MTH_RB_OFFSET_OFFSET(0), MTH_RB_OFFSET_OFFSET(1)},
    {"RB_GAIN", 0x304, 16, MTH_RB_GAIN_OFFSET(0), MTH_RB_GAIN_OFFSET(1)},
    {"RB_DT_STATE", 0x308, 16, MTH_RB_DT_STATE_OFFSET(0), MTH_RB_DT_STATE_OFFSET(1)},
    {"RB_CODE", 0x30C, 16, MTH_RB_CODE_OFFSET(0), MTH_RB_CODE_OFFSET(1)},
};

// FIELDS
// Bits and reset value of every field, then the header's mask and shift.
// A reset of -1 stands for the build's value.
struct Field {
  const char* reg;
  const char* name;
  int hi, lo;
  int64_t reset;
  uint32_t mask;
  int shift;
};

constexpr int64_t kBuildValue = -1;

const Field kFields[] = {
    {"ID", "NAME", 31, 8, 0x4D5448, MTH_ID_NAME_MASK, MTH_ID_NAME_SHIFT},
    {"ID", "MAJOR", 7, 4, 1, MTH_ID_MAJOR_MASK, MTH_ID_MAJOR_SHIFT},
    {"ID", "MINOR", 3, 0, 0, MTH_ID_MINOR_MASK, MTH_ID_MINOR_SHIFT},
    {"BUILD", "M", 4, 0, kBuildValue, MTH_BUILD_M_MASK, MTH_BUILD_M_SHIFT},
    {"BUILD", "IN_W", 12, 8, kBuildValue, MTH_BUILD_IN_W_MASK, MTH_BUILD_IN_W_SHIFT},
    {"BUILD", "TAPS", 20, 16, kBuildValue, MTH_BUILD_TAPS_MASK, MTH_BUILD_TAPS_SHIFT},
    {"BUILD", "D2", 24, 24, kBuildValue, MTH_BUILD_D2_MASK, MTH_BUILD_D2_SHIFT},
    {"BUILD", "DMAX", 27, 26, kBuildValue, MTH_BUILD_DMAX_MASK, MTH_BUILD_DMAX_SHIFT},
    {"BLOCK_COUNT", "COUNT", 31, 0, 0, 0xFFFFFFFFu, kNoShift},
    {"CTRL", "MODE", 2, 0, 1, MTH_CTRL_MODE_MASK, MTH_CTRL_MODE_SHIFT},
    {"CMD", "COMMIT", 0, 0, 0, MTH_CMD_COMMIT_MASK, kNoShift},
    {"CMD", "LOAD", 1, 1, 0, MTH_CMD_LOAD_MASK, kNoShift},
    {"CMD", "CAPT", 2, 2, 0, MTH_CMD_CAPT_MASK, kNoShift},
    {"CMD", "CLR", 3, 3, 0, MTH_CMD_CLR_MASK, kNoShift},
    {"STATUS", "CFGP", 0, 0, 0, MTH_STATUS_CFGP_MASK, kNoShift},
    {"STATUS", "LOADP", 1, 1, 0, MTH_STATUS_LOADP_MASK, kNoShift},
    {"STATUS", "CAPTP", 2, 2, 0, MTH_STATUS_CAPTP_MASK, kNoShift},
    {"STATUS", "MODEP", 3, 3, 0, MTH_STATUS_MODEP_MASK, kNoShift},
    {"STATUS", "BMODE", 6, 4, 1, MTH_STATUS_BMODE_MASK, MTH_STATUS_BMODE_SHIFT},
    {"CONFIG", "LLOG", 4, 0, 13, MTH_CONFIG_LLOG_MASK, MTH_CONFIG_LLOG_SHIFT},
    {"CONFIG", "MUK", 11, 8, 6, MTH_CONFIG_MUK_MASK, MTH_CONFIG_MUK_SHIFT},
    {"CONFIG", "X2EN", 16, 16, kBuildValue, MTH_CONFIG_X2EN_MASK, MTH_CONFIG_X2EN_SHIFT},
    {"CONFIG", "TLAT", 30, 24, 0, MTH_CONFIG_TLAT_MASK, MTH_CONFIG_TLAT_SHIFT},
    {"ALIGN", "ROT", 4, 0, 0, MTH_ALIGN_ROT_MASK, MTH_ALIGN_ROT_SHIFT},
    {"LANE_DLY0", "DLY", 31, 0, 0, 0xFFFFFFFFu, kNoShift},
    {"LANE_DLY1", "DLY", 31, 0, 0, 0xFFFFFFFFu, kNoShift},
    {"IRQ_RAW", "BLK", 0, 0, 0, MTH_IRQ_BLK_MASK, kNoShift},
    {"IRQ_RAW", "CAPT", 1, 1, 0, MTH_IRQ_CAPT_MASK, kNoShift},
    {"IRQ_RAW", "ROLL", 2, 2, 0, MTH_IRQ_ROLL_MASK, kNoShift},
    {"IRQ_RAW", "DET", 3, 3, 0, MTH_IRQ_DET_MASK, kNoShift},
    {"IRQ_RAW", "END", 4, 4, 0, MTH_IRQ_END_MASK, kNoShift},
    {"IRQ_RAW", "TOUT", 5, 5, 0, MTH_IRQ_TOUT_MASK, kNoShift},
    {"IRQ_RAW", "CLAMP", 6, 6, 0, MTH_IRQ_CLAMP_MASK, kNoShift},
    {"IRQ_RAW", "TRACK", 7, 7, 0, MTH_IRQ_TRACK_MASK, kNoShift},
    {"IRQ_RAW", "DTSAT", 8, 8, 0, MTH_IRQ_DTSAT_MASK, kNoShift},
    {"IRQ_RAW", "STOP", 9, 9, 0, MTH_IRQ_STOP_MASK, kNoShift},
    {"IRQ_EN", "EN", 9, 0, 0, MTH_IRQ_ALL_MASK, kNoShift},
    {"LOOP_CFG", "KOFF", 3, 0, 2, MTH_LOOP_CFG_KOFF_MASK, MTH_LOOP_CFG_KOFF_SHIFT},
    {"LOOP_CFG", "KGAIN", 7, 4, 3, MTH_LOOP_CFG_KGAIN_MASK, MTH_LOOP_CFG_KGAIN_SHIFT},
    {"LOOP_CFG", "DUTY", 10, 8, 4, MTH_LOOP_CFG_DUTY_MASK, MTH_LOOP_CFG_DUTY_SHIFT},
    {"LOOP_CFG", "AUTO", 12, 12, 0, MTH_LOOP_CFG_AUTO_MASK, kNoShift},
    {"LOOP_CFG", "TRIM", 13, 13, 0, MTH_LOOP_CFG_TRIM_MASK, kNoShift},
    {"SETTLE_CFG", "K", 7, 0, 4, MTH_SETTLE_CFG_K_MASK, MTH_SETTLE_CFG_K_SHIFT},
    {"SETTLE_CFG", "TOUT", 31, 16, 64, MTH_SETTLE_CFG_TOUT_MASK, MTH_SETTLE_CFG_TOUT_SHIFT},
    {"SETTLE_THR", "OFS", 15, 0, 1024, MTH_SETTLE_THR_OFS_MASK, MTH_SETTLE_THR_OFS_SHIFT},
    {"SETTLE_THR", "GAIN", 31, 16, 256, MTH_SETTLE_THR_GAIN_MASK, MTH_SETTLE_THR_GAIN_SHIFT},
    {"SETTLE_SKEW", "SKEW", 23, 0, 65536, MTH_SETTLE_SKEW_MASK, kNoShift},
    {"QUIET_THR", "THR", 31, 0, 256, MTH_QUIET_THR_MASK, kNoShift},
    {"DET_CFG", "DET", 15, 0, 1024, MTH_DET_CFG_DET_MASK, MTH_DET_CFG_DET_SHIFT},
    {"DET_CFG", "RSS", 25, 16, 0, MTH_DET_CFG_RSS_MASK, MTH_DET_CFG_RSS_SHIFT},
    {"OFS_PLAUS", "OFS", 15, 0, 128, MTH_OFS_PLAUS_MASK, kNoShift},
    {"STEP_LIM", "LIM", 23, 0, 0x20000, MTH_STEP_LIM_MASK, kNoShift},
    {"DRIFT_LIM", "LIM", 23, 0, 0, MTH_DRIFT_LIM_MASK, kNoShift},
    {"WINDOW_CFG", "WIN", 7, 0, 16, MTH_WINDOW_CFG_WIN_MASK, MTH_WINDOW_CFG_WIN_SHIFT},
    {"WINDOW_CFG", "HOLD", 15, 8, 8, MTH_WINDOW_CFG_HOLD_MASK, MTH_WINDOW_CFG_HOLD_SHIFT},
    {"WINDOW_CFG", "WAIT", 23, 16, 8, MTH_WINDOW_CFG_WAIT_MASK, MTH_WINDOW_CFG_WAIT_SHIFT},
    {"TRIM_CFG", "THR", 15, 0, 512, MTH_TRIM_CFG_THR_MASK, MTH_TRIM_CFG_THR_SHIFT},
    {"TRIM_CFG", "COUNT", 23, 16, 4, MTH_TRIM_CFG_COUNT_MASK, MTH_TRIM_CFG_COUNT_SHIFT},
    {"TRIM_CFG", "HOFF", 31, 24, 16, MTH_TRIM_CFG_HOFF_MASK, MTH_TRIM_CFG_HOFF_SHIFT},
    {"SEQ_STATUS", "PHASE", 1, 0, 3, MTH_SEQ_STATUS_PHASE_MASK, MTH_SEQ_STATUS_PHASE_SHIFT},
    {"SEQ_STATUS", "SOFS", 4, 4, 0, MTH_SEQ_STATUS_SOFS_MASK, kNoShift},
    {"SEQ_STATUS", "SGAIN", 5, 5, 0, MTH_SEQ_STATUS_SGAIN_MASK, kNoShift},
    {"SEQ_STATUS", "SSKEW", 6, 6, 0, MTH_SEQ_STATUS_SSKEW_MASK, kNoShift},
    {"SEQ_STATUS", "TOFS", 8, 8, 0, MTH_SEQ_STATUS_TOFS_MASK, kNoShift},
    {"SEQ_STATUS", "TGAIN", 9, 9, 0, MTH_SEQ_STATUS_TGAIN_MASK, kNoShift},
    {"SEQ_STATUS", "TSKEW", 10, 10, 0, MTH_SEQ_STATUS_TSKEW_MASK, kNoShift},
    {"SEQ_STATUS", "HOLD", 12, 12, 0, MTH_SEQ_STATUS_HOLD_MASK, kNoShift},
    {"SEQ_STATUS", "EST", 13, 13, 0, MTH_SEQ_STATUS_EST_MASK, kNoShift},
    {"SEQ_STATUS", "STOP", 14, 14, 0, MTH_SEQ_STATUS_STOP_MASK, kNoShift},
    {"FREEZE_STAT", "WHY", 7, 0, 0, MTH_FREEZE_STAT_WHY_MASK, MTH_FREEZE_STAT_WHY_SHIFT},
    {"FREEZE_STAT", "ADAPT", 10, 8, 0, MTH_FREEZE_STAT_ADAPT_MASK, MTH_FREEZE_STAT_ADAPT_SHIFT},
    {"FREEZE_STAT", "HITS", 31, 16, 0, MTH_FREEZE_STAT_HITS_MASK, MTH_FREEZE_STAT_HITS_SHIFT},
    {"CLAMP_STAT", "CLAMP", 15, 0, 0, MTH_CLAMP_STAT_CLAMP_MASK, MTH_CLAMP_STAT_CLAMP_SHIFT},
    {"CLAMP_STAT", "SAT", 31, 16, 0, MTH_CLAMP_STAT_SAT_MASK, MTH_CLAMP_STAT_SAT_SHIFT},
    {"TRIM_STAT", "END", 15, 0, 0, MTH_TRIM_STAT_END_MASK, MTH_TRIM_STAT_END_SHIFT},
    {"TRIM_STAT", "REV", 31, 16, 0, MTH_TRIM_STAT_REV_MASK, MTH_TRIM_STAT_REV_SHIFT},
    {"COUNT0", "FRZ", 15, 0, 0, MTH_COUNT0_FRZ_MASK, MTH_COUNT0_FRZ_SHIFT},
    {"COUNT0", "CLMP", 31, 16, 0, MTH_COUNT0_CLMP_MASK, MTH_COUNT0_CLMP_SHIFT},
    {"COUNT1", "ROLL", 15, 0, 0, MTH_COUNT1_ROLL_MASK, MTH_COUNT1_ROLL_SHIFT},
    {"COUNT1", "MOVE", 31, 16, 0, MTH_COUNT1_MOVE_MASK, MTH_COUNT1_MOVE_SHIFT},
    {"RUN_CFG", "LIM", 7, 0, kBuildValue, MTH_RUN_CFG_LIM_MASK, MTH_RUN_CFG_LIM_SHIFT},
    {"RUN_CFG", "HOLD", 15, 8, 64, MTH_RUN_CFG_HOLD_MASK, MTH_RUN_CFG_HOLD_SHIFT},
    {"RUN_CFG", "CAP", 18, 16, 4, MTH_RUN_CFG_CAP_MASK, MTH_RUN_CFG_CAP_SHIFT},
    {"RUN_CFG", "SIG", 23, 19, 16, MTH_RUN_CFG_SIG_MASK, MTH_RUN_CFG_SIG_SHIFT},
    {"RUN_CFG", "CLEAN", 31, 24, 255, MTH_RUN_CFG_CLEAN_MASK, MTH_RUN_CFG_CLEAN_SHIFT},
    {"STOP_STAT", "COUNT", 14, 0, 0, MTH_STOP_STAT_COUNT_MASK, MTH_STOP_STAT_COUNT_SHIFT},
    {"STOP_STAT", "WAIT", 15, 15, 0, MTH_STOP_STAT_WAIT_MASK, MTH_STOP_STAT_WAIT_SHIFT},
    {"STOP_STAT", "EXP", 18, 16, 0, MTH_STOP_STAT_EXP_MASK, MTH_STOP_STAT_EXP_SHIFT},
    {"STOP_STAT", "QUAL", 19, 19, 0, MTH_STOP_STAT_QUAL_MASK, MTH_STOP_STAT_QUAL_SHIFT},
    {"STOP_STAT", "RUNS", 31, 24, 0, MTH_STOP_STAT_RUNS_MASK, MTH_STOP_STAT_RUNS_SHIFT},
    {"QUAL_CFG", "LIM", 7, 0, 8, MTH_QUAL_CFG_LIM_MASK, MTH_QUAL_CFG_LIM_SHIFT},
    {"RESULT_LO", "LO", 31, 0, 0, 0xFFFFFFFFu, kNoShift},
    {"RESULT_HI", "HI", 15, 0, 0, MTH_RESULT_HI_MASK, kNoShift},
    {"RESULT_CNT", "CNT", 31, 0, 0, MTH_RESULT_CNT_MASK, kNoShift},
    {"FACT_OFFSET", "OFFSET", 19, 0, 0, MTH_OFFSET_MASK, kNoShift},
    {"FACT_GAIN", "GAIN", 23, 0, 0x400000, MTH_GAIN_MASK, kNoShift},
    {"FACT_DT", "DT", 17, 0, 0, MTH_DT_MASK, kNoShift},
    {"FACT_CODE", "CODE", 6, 0, 0, MTH_CODE_MASK, kNoShift},
    {"RB_OFFSET", "OFFSET", 19, 0, 0, MTH_OFFSET_MASK, kNoShift},
    {"RB_GAIN", "GAIN", 23, 0, 0x400000, MTH_GAIN_MASK, kNoShift},
    {"RB_DT_STATE", "STATE", 23, 0, 0, MTH_DT_STATE_MASK, kNoShift},
    {"RB_CODE", "CODE", 6, 0, 0, MTH_CODE_MASK, kNoShift},
};

// Single bits and constants named in the field meanings
struct Constant {
  const char* name;
  uint32_t header;
  uint32_t spec;
};

const Constant kConstants[] = {
    {"MTH_ID_NAME", MTH_ID_NAME, 0x4D5448},
    {"MTH_RELEASE_MAJOR", MTH_RELEASE_MAJOR, 1},
    {"MTH_RELEASE_MINOR", MTH_RELEASE_MINOR, 0},
    {"MTH_MODE_OFF", MTH_MODE_OFF, 0},
    {"MTH_MODE_BYPASS", MTH_MODE_BYPASS, 1},
    {"MTH_MODE_ACQUIRE", MTH_MODE_ACQUIRE, 2},
    {"MTH_MODE_TRACK", MTH_MODE_TRACK, 3},
    {"MTH_MODE_HOLD", MTH_MODE_HOLD, 4},
    {"MTH_PHASE_OFFSET", MTH_PHASE_OFFSET, 0},
    {"MTH_PHASE_GAIN", MTH_PHASE_GAIN, 1},
    {"MTH_PHASE_SKEW", MTH_PHASE_SKEW, 2},
    {"MTH_PHASE_NONE", MTH_PHASE_NONE, 3},
    {"MTH_LLOG_MIN", MTH_LLOG_MIN, 10},
    {"MTH_LLOG_MAX", MTH_LLOG_MAX, 16},
    {"MTH_KOFF_MAX", MTH_KOFF_MAX, 6},
    {"MTH_KGAIN_MIN", MTH_KGAIN_MIN, 2},
    {"MTH_COUNT_MAX", MTH_COUNT_MAX, 0xFFFF},
    {"MTH_RUNS_MAX", MTH_RUNS_MAX, 0xFF},
    {"MTH_GAIN_ONE", MTH_GAIN_ONE, 0x400000},
    {"MTH_LANE_DLY_LANES", MTH_LANE_DLY_LANES, 16},
    {"MTH_FREEZE_QUIET_MASK", MTH_FREEZE_QUIET_MASK, 1u << 0},
    {"MTH_FREEZE_DET_ODD_MASK", MTH_FREEZE_DET_ODD_MASK, 1u << 1},
    {"MTH_FREEZE_DET_EVEN_MASK", MTH_FREEZE_DET_EVEN_MASK, 1u << 2},
    {"MTH_FREEZE_OFS_IMPL_MASK", MTH_FREEZE_OFS_IMPL_MASK, 1u << 3},
    {"MTH_FREEZE_RSS_LOW_MASK", MTH_FREEZE_RSS_LOW_MASK, 1u << 4},
    {"MTH_FREEZE_FRAMES_MASK", MTH_FREEZE_FRAMES_MASK, 1u << 5},
    {"MTH_FREEZE_HOLD_MASK", MTH_FREEZE_HOLD_MASK, 1u << 6},
    {"MTH_FREEZE_CLIPPED_MASK", MTH_FREEZE_CLIPPED_MASK, 1u << 7},
    {"MTH_ADAPT_OFFSET_MASK", MTH_ADAPT_OFFSET_MASK, 1u << 8},
    {"MTH_ADAPT_GAIN_MASK", MTH_ADAPT_GAIN_MASK, 1u << 9},
    {"MTH_ADAPT_SKEW_MASK", MTH_ADAPT_SKEW_MASK, 1u << 10},
};

// Register reset values of the header, against the spec's fields
struct ResetMacro {
  const char* reg;
  uint32_t header;
};

const ResetMacro kResetMacros[] = {
    {"CTRL", MTH_CTRL_RESET},
    {"STATUS", MTH_STATUS_RESET},
    {"BLOCK_COUNT", MTH_BLOCK_COUNT_RESET},
    {"ALIGN", MTH_ALIGN_RESET},
    {"LANE_DLY0", MTH_LANE_DLY_RESET},
    {"LANE_DLY1", MTH_LANE_DLY_RESET},
    {"IRQ_RAW", MTH_IRQ_RAW_RESET},
    {"IRQ_EN", MTH_IRQ_EN_RESET},
    {"LOOP_CFG", MTH_LOOP_CFG_RESET},
    {"SETTLE_CFG", MTH_SETTLE_CFG_RESET},
    {"SETTLE_THR", MTH_SETTLE_THR_RESET},
    {"SETTLE_SKEW", MTH_SETTLE_SKEW_RESET},
    {"QUIET_THR", MTH_QUIET_THR_RESET},
    {"DET_CFG", MTH_DET_CFG_RESET},
    {"OFS_PLAUS", MTH_OFS_PLAUS_RESET},
    {"STEP_LIM", MTH_STEP_LIM_RESET},
    {"DRIFT_LIM", MTH_DRIFT_LIM_RESET},
    {"WINDOW_CFG", MTH_WINDOW_CFG_RESET},
    {"TRIM_CFG", MTH_TRIM_CFG_RESET},
    {"SEQ_STATUS", MTH_SEQ_STATUS_RESET},
    {"FREEZE_STAT", MTH_FREEZE_STAT_RESET},
    {"CLAMP_STAT", MTH_CLAMP_STAT_RESET},
    {"TRIM_STAT", MTH_TRIM_STAT_RESET},
    {"COUNT0", MTH_COUNT0_RESET},
    {"COUNT1", MTH_COUNT1_RESET},
    {"STOP_STAT", MTH_STOP_STAT_RESET},
    {"QUAL_CFG", MTH_QUAL_CFG_RESET},
    {"RESULT_LO", MTH_RESULT_RESET},
    {"RESULT_HI", MTH_RESULT_RESET},
    {"RESULT_CNT", MTH_RESULT_RESET},
    {"FACT_OFFSET", MTH_FACT_OFFSET_RESET},
    {"FACT_GAIN", MTH_FACT_GAIN_RESET},
    {"FACT_DT", MTH_FACT_DT_RESET},
    {"FACT_CODE", MTH_FACT_CODE_RESET},
    {"RB_OFFSET", MTH_RB_OFFSET_RESET},
    {"RB_GAIN", MTH_RB_GAIN_RESET},
    {"RB_DT_STATE", MTH_RB_DT_STATE_RESET},
    {"RB_CODE", MTH_RB_CODE_RESET},
};

// Runaway limit at reset, from the table of taps in the specification
uint32_t run_lim(int taps) {
  switch (taps) {
    case 15:
    case 17:
    case 19:
      return 120;
    case 21:
      return 112;
    case 23:
    case 25:
      return 104;
    case 27:
    case 29:
      return 96;
    case 31:
      return 88;
    default:
      std::printf("FAIL: no runaway limit for %d taps\n", taps);
      ++failures;
      return 0;
  }
}

// Value of a build-dependent field
uint32_t build_field(const Field& f, const BuildCase& b) {
  const std::string n = f.name;
  if (std::string(f.reg) == "RUN_CFG" && n == "LIM") return run_lim(b.taps);
  if (n == "M") return static_cast<uint32_t>(b.m);
  if (n == "IN_W") return static_cast<uint32_t>(b.in_w);
  if (n == "TAPS") return static_cast<uint32_t>(b.taps);
  if (n == "D2" || n == "X2EN") return static_cast<uint32_t>(b.deriv2);
  if (n == "DMAX") return static_cast<uint32_t>(dly_max(b));
  std::printf("FAIL: no build value for %s.%s\n", f.reg, f.name);
  ++failures;
  return 0;
}

// Reset value of a register from the spec's fields
uint32_t spec_reset(const std::string& reg, const BuildCase& b) {
  uint32_t v = 0;
  bool found = false;
  for (const Field& f : kFields) {
    if (reg != f.reg) continue;
    found = true;
    const uint32_t field =
        f.reset == kBuildValue ? build_field(f, b) : static_cast<uint32_t>(f.reset);
    const uint32_t placed = static_cast<uint32_t>(uint64_t{field} << f.lo);
    if ((placed & ~bits(f.hi, f.lo)) != 0) {
      std::printf("FAIL: reset value %u of %s.%s does not fit bits %d:%d\n", field, f.reg, f.name,
                  f.hi, f.lo);
      ++failures;
    }
    v |= placed;
  }
  if (!found) {
    std::printf("FAIL: %s has no field in the table\n", reg.c_str());
    ++failures;
  }
  return v;
}

// HEADER AGAINST THE SPEC
void check_header() {
  for (const Reg& r : kRegs) {
    expect(std::string(r.name) + " address", r.header, r.base);
    if (r.stride != 0) {
      expect(std::string(r.name) + " address of index 1", r.header_next, r.base + r.stride);
    }
  }
  for (uint32_t i = 0; i < 16; ++i) {
    const std::string n = "[" + std::to_string(i) + "]";
    expect("RESULT_LO" + n + " address", MTH_RESULT_LO_OFFSET(i), 0x080 + 8 * i);
    expect("RESULT_HI" + n + " address", MTH_RESULT_HI_OFFSET(i), 0x084 + 8 * i);
    expect("RESULT_CNT" + n + " address", MTH_RESULT_CNT_OFFSET(i), 0x100 + 4 * i);
    expect("FACT_OFFSET" + n + " address", MTH_FACT_OFFSET_OFFSET(i), 0x200 + 16 * i);
    expect("FACT_GAIN" + n + " address", MTH_FACT_GAIN_OFFSET(i), 0x204 + 16 * i);
    expect("FACT_DT" + n + " address", MTH_FACT_DT_OFFSET(i), 0x208 + 16 * i);
    expect("FACT_CODE" + n + " address", MTH_FACT_CODE_OFFSET(i), 0x20C + 16 * i);
    expect("RB_OFFSET" + n + " address", MTH_RB_OFFSET_OFFSET(i), 0x300 + 16 * i);
    expect("RB_GAIN" + n + " address", MTH_RB_GAIN_OFFSET(i), 0x304 + 16 * i);
    expect("RB_DT_STATE" + n + " address", MTH_RB_DT_STATE_OFFSET(i), 0x308 + 16 * i);
    expect("RB_CODE" + n + " address", MTH_RB_CODE_OFFSET(i), 0x30C + 16 * i);
  }

  for (const Field& f : kFields) {
    const std::string n = std::string(f.reg) + "." + f.name;
    expect(n + " mask", f.mask, bits(f.hi, f.lo));
    if (f.shift != kNoShift) {
      expect(n + " shift", static_cast<uint32_t>(f.shift), static_cast<uint32_t>(f.lo));
    }
  }
  for (unsigned l = 0; l < 32; ++l) {
    const std::string n = "LANE_DLY lane " + std::to_string(l);
    const unsigned lo = 2 * (l % 16);
    expect(n + " register", MTH_LANE_DLY_OFFSET(l), l < 16 ? 0x020u : 0x024u);
    expect(n + " shift", MTH_LANE_DLY_SHIFT(l), lo);
    expect(n + " mask", MTH_LANE_DLY_MASK(l), bits(static_cast<int>(lo) + 1, static_cast<int>(lo)));
  }
  for (unsigned k = 1; k <= 16; ++k) {
    expect("FREEZE_STAT hit " + std::to_string(k), MTH_FREEZE_HIT_MASK(k), 1u << (16 + k - 1));
  }
  for (const Constant& c : kConstants) expect(c.name, c.header, c.spec);

  const BuildCase& def = kBuilds[0];
  expect("ID value", MTH_ID_VALUE, spec_reset("ID", def));
  for (const ResetMacro& r : kResetMacros) {
    expect(std::string(r.reg) + " reset", r.header, spec_reset(r.reg, def));
  }
  for (const BuildCase& b : kBuilds) {
    const std::string n = std::string(" of build ") + b.name;
    expect("BUILD value" + n, MTH_BUILD_VALUE(b.m, b.in_w, b.taps, b.deriv2, dly_max(b)),
           spec_reset("BUILD", b));
    expect("CONFIG reset" + n, MTH_CONFIG_RESET(b.deriv2), spec_reset("CONFIG", b));
    expect("RUN_CFG reset" + n, MTH_RUN_CFG_RESET(b.taps), spec_reset("RUN_CFG", b));
  }
  for (int taps = 15; taps <= 31; taps += 2) {
    expect("RUN_CFG.LIM reset of " + std::to_string(taps) + " taps", MTH_RUN_LIM_RESET(taps),
           run_lim(taps));
  }
}

// MODEL AGAINST THE SPEC
// Every register is read in the access phase that follows a fresh reset, so
// each read sees its reset value whatever the reads before it did.
class ModelBench {
 public:
  explicit ModelBench(const BuildCase& b) : model_(build_of(b)) {
    in_.data.assign(2 * b.m, 0);
    in_.ovr.assign(2 * b.m, 0);
    in_.valid = true;
  }

  bool read(uint32_t addr, uint32_t* data) {
    in_.rst_n = false;
    step();
    step();
    in_.rst_n = true;
    in_.psel = true;
    in_.pwrite = false;
    in_.paddr = addr;
    step();
    in_.penable = true;
    const mth::PortOut o = model_.outputs(in_);
    step();
    in_.psel = in_.penable = false;
    *data = o.prdata;
    return o.pready && !o.pslverr;
  }

 private:
  static mth::Build build_of(const BuildCase& c) {
    mth::Build b;
    b.m = c.m;
    b.in_w = c.in_w;
    b.taps = c.taps;
    b.deriv2 = c.deriv2;
    return b;
  }

  void step() {
    model_.outputs(in_);
    model_.clock(in_);
  }

  mth::TopModel model_;
  mth::PortIn in_;
};

void check_model(const BuildCase& b) {
  ModelBench bench(b);
  const std::string in_build = std::string(" in build ") + b.name;
  for (const Reg& r : kRegs) {
    const int count = r.stride == 0 ? 1 : b.m;
    for (int i = 0; i < count; ++i) {
      std::string n = r.name;
      if (r.stride != 0) n += "[" + std::to_string(i) + "]";
      const uint32_t addr = r.base + r.stride * static_cast<uint32_t>(i);
      expect("model address of " + n, static_cast<uint32_t>(mth::reg_address(r.name, i)), addr);
      uint32_t seen = 0;
      if (!bench.read(addr, &seen)) {
        std::printf("FAIL: model read of %s%s has PSLVERR or no PREADY\n", n.c_str(),
                    in_build.c_str());
        ++failures;
        continue;
      }
      expect("model reset of " + n + in_build, seen, spec_reset(r.name, b));
    }
  }
}

}  // namespace

int main() {
  check_header();
  for (const BuildCase& b : kBuilds) check_model(b);
  std::printf("%d values checked\n", checked);
  std::printf(failures ? "FAIL: %d mismatches\n" : "PASS\n", failures);
  return failures ? 1 : 0;
}
