# BUILD AND UNIT
# MTH_BUILD names a file list rtl/mth_<build>.f, MTH_UNIT the module that is
# taken as the top (mth_top for the whole block, one unit for a layout run).
MTH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MTH_BUILD ?= default
MTH_UNIT ?= mth_top

mth_flist := $(MTH_ROOT)/rtl/mth_$(MTH_BUILD).f
ifeq ($(wildcard $(mth_flist)),)
  $(error no file list $(mth_flist))
endif

mth_param = $(shell sed -n 's/^-G$(1)=\([0-9]*\).*/\1/p' $(mth_flist))
mth_m := $(call mth_param,M)
mth_in_w := $(call mth_param,IN_W)
mth_taps := $(call mth_param,TAPS)
mth_deriv2 := $(call mth_param,DERIV2)
mth_lanes := $(shell echo $$((2 * $(mth_m))))

# Parameters of each top. Both differentiators share mth_deriv, and a unit run
# takes the first one, which reads lvl (LVL_W = 18 bits, no input shift).
mth_params_full := M $(mth_m) IN_W $(mth_in_w) TAPS $(mth_taps) DERIV2 $(mth_deriv2)
mth_params_mth_top := $(mth_params_full)
mth_params_mth_regs := $(mth_params_full)
mth_params_mth_correct := $(mth_params_full)
mth_params_mth_ingress := M $(mth_m) IN_W $(mth_in_w)
mth_params_mth_deriv := LANES $(mth_lanes) IN_W 18 IN_SHIFT 0 TAPS $(mth_taps)
mth_params_mth_xcorr := M $(mth_m)
mth_params_mth_solve := M $(mth_m)
mth_params_mth_guard_bank := M $(mth_m)
mth_params_mth_guard := M $(mth_m)
mth_params_mth_trim := M $(mth_m)
mth_params_mth_gainoff := M $(mth_m)
mth_params_mth_guard_det := M $(mth_m)
mth_params_mth_pwrseq := M $(mth_m)

# Parts of the two units that are past the cell count of a unit layout at
# M = 4 (mth_correct about 79,000 cells, mth_deriv about 56,000). The skew
# stage is itself past it, so it is laid out one lane at a time.
mth_params_mth_correct_coef := M $(mth_m) DERIV2 $(mth_deriv2)
mth_params_mth_correct_level := M $(mth_m) IN_W $(mth_in_w)
mth_params_mth_correct_skew_lane := DERIV2 $(mth_deriv2)
mth_params_mth_deriv_lane := XW 18 TAPS $(mth_taps)
# The x'' lanes take x' rounded by 8, whose pair differences span 178,744
# for the 31-tap table of the target build (mth_deriv sizes them the same way).
mth_params_mth_deriv_lane_x2 := XW 18 DIFF_MAX 178744 TAPS $(mth_taps)
ifeq ($(origin mth_params_$(MTH_UNIT)),undefined)
  $(error unknown unit $(MTH_UNIT))
endif

# DESIGN
export PLATFORM = asap7
mth_module_mth_deriv_lane_x2 := mth_deriv_lane
export DESIGN_NAME = $(or $(mth_module_$(MTH_UNIT)),$(MTH_UNIT))
export DESIGN_NICKNAME = $(MTH_UNIT)
export VERILOG_FILES = $(addprefix $(MTH_ROOT)/rtl/,$(shell sed -e 's|//.*||' $(MTH_ROOT)/rtl/mth.f))
export VERILOG_TOP_PARAMS = $(mth_params_$(MTH_UNIT))
export VERILOG_DEFINES = -D MTH_ASAP7_CELLS
export SDC_FILE = $(MTH_ROOT)/syn/constraints.sdc

# SYNTHESIS
# The adder map is left empty, so the carry logic from synthesis is not
# rebuilt as chains of full-adder cells.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The sequencer has few cells behind many ports, so its die is sized for the
# pin perimeter rather than for the cells. The hold buffers at the ports of
# mth_regs and the three largest units arrive after placement (6,800 in
# mth_regs, 10,300 in mth_guard_det), and at 45 % global routing overflows.
mth_utilization_mth_pwrseq := 15
mth_utilization_mth_regs := 30
mth_utilization_mth_guard_det := 35
mth_utilization_mth_xcorr := 35
mth_utilization_mth_correct_level := 35
export CORE_UTILIZATION = $(or $(mth_utilization_$(MTH_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 10

# CLOCK TREE
# Units behind a clock gate of mth_top (x2_clk, est_clk, ctl_clk) take a lower
# minimum input delay in syn/constraints.sdc.
mth_gated_units := mth_deriv_lane_x2 mth_xcorr mth_solve mth_gainoff mth_guard_det \
  mth_guard mth_guard_bank mth_trim mth_pwrseq
export MTH_GATED_CLOCK = $(if $(filter $(MTH_UNIT),$(mth_gated_units)),1,0)

# The flow's timing repair after the clock tree is replaced by
# syn/cts_hold.tcl, which allows the hold buffers that the ports need.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(MTH_ROOT)/syn/cts_hold.tcl
