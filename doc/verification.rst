Matterhorn-TIADC verification
=============================

We verify mth_top as a whole with a C++ Verilator harness. A plant model
produces the sub-ADC lanes, the RTL and a bit-accurate C++ model of the block
run in lockstep, and every cycle the harness compares ``o_valid``,
``o_data``, ``o_ovr``, ``o_trim_code``, ``o_irq`` and every APB read and
``o_pslverr`` with the model. The first mismatch ends the test with the cycle,
the port, the lane, the expected and the seen value.

Units are verified separately by their own testbenches under dv/unit. This
note covers the top-level environment and the datapath tests.

Environment
-----------

=====================  ===========================================================
Part                   Contents
=====================  ===========================================================
dv/tb                  harness: APB4 driver, stream driver, cycle watchdog,
                       case interpreter, lockstep comparison, latency and bypass
                       checks, record writer
dv/plant               tones at skewed instants, channel gain and offset,
                       quantization with overrange, noise, gaps, overrange
                       bursts, lane misalignment, trim DAC with INL
dv/model/mth_model.*   bit-accurate model of the block (ingress, block timer,
                       register file, level stage, differentiators, skew stage,
                       coefficient bank, trim codes)
dv/model/mth_est_*     correlator and solver model, used by mth_model
dv/scripts/spectrum.py SFDR and SNDR of a coherent record
dv/run_tests.py        builds the variants and runs a suite
=====================  ===========================================================

The model takes the differentiator coefficients from the generated table
dv/model/mth_deriv_coef.h and the estimator arithmetic from the estimator
model. Everything else in it is written from the specification. Expected
values of explicit checks in a case come from the plant or from the
specification's formulas, never from the RTL.

Every build is compiled with assertions on, ``--x-assign unique`` and
``--x-initial unique``. The harness seeds Verilator's random initial values
from the case seed, so every test starts from a random state and is then
reset.

Timing convention
~~~~~~~~~~~~~~~~~

Cycle t is the clock period in which the harness drives the inputs of cycle
t. Registered outputs seen in cycle t were loaded at the edge that ends cycle
t − 1. A sample driven in input cycle c therefore appears on ``o_data`` in
cycle c + LAT + DLY, as in the specification.

The harness compares outputs while ``i_rst_n`` is low from the second reset
cycle on. The first cycle of a reset pulse is compared only in cases with
``strict_reset``, because a synchronous reset clears the output registers at
the end of that cycle.

Builds
------

The variant name of a case selects a source list in rtl/ (mth_NAME.f) or one
of the explicit variants of dv/run_tests.py, which use rtl/mth.f with -G
options.

=========  ===  ====  ====  ======  ===  ===========================
Variant    M    IN_W  TAPS  DERIV2  LAT  Source
=========  ===  ====  ====  ======  ===  ===========================
default    8    12    23    1       20   rtl list
m4         4    12    31    1       22   rtl list (target build)
m16        16   12    31    1       20   rtl list
m4_w13     4    13    23    1       22   rtl list
m8_t15     8    14    15    0       15   rtl list
m4_t15     4    12    15    0       15   explicit, full suite only
m8_t27     8    13    27    1       20   explicit, full suite only
m16_t19    16   14    19    0       15   explicit, full suite only
=========  ===  ====  ====  ======  ===  ===========================

Objects go to build/dv/VARIANT, and a variant is rebuilt only when a source,
the harness or the build command changed. The ci suite uses only the five
variants that have a source list, to keep its build time down.

Test cases
----------

A test case is a text file dv/tests/cases/NAME.case, and NAME is the test
name. A line holds one command with words separated by blanks. A ``#`` starts
a comment. Numbers are decimal or hexadecimal with ``0x``. Commands run in
order, and the stream runs in every cycle, including during APB accesses and
reset. The header commands may appear only before the first other command.

Header
~~~~~~

=======================  =====================================================
Command                  Meaning
=======================  =====================================================
build VARIANT            build variant, required
suite ci|full            ci cases run in both suites, full cases only in full
seed N                   seed of the initial state, plant noise and random
                         traffic, required
timeout N                watchdog limit in cycles, 200000 when not given
needs estimator          the case uses acquire or track, and apb_random
                         then writes those modes too
strict_reset             compare outputs in the first cycle of a reset pulse
=======================  =====================================================

Plant
~~~~~

Channels C are numbered 1 to M. Settings take effect in the next cycle.

=======================  =====================================================
Command                  Meaning
=======================  =====================================================
tone F A [P]             add a tone, F in fs (``200/2048`` or decimal), A in
                         full scale, P in radians
clear_tones              remove every tone
random_data [P]          uniform random codes instead of tones, overrange tag
                         with probability P
skew C V                 sampling skew of channel C in T
gain C V                 gain of channel C
offset C V               offset of channel C in input LSBs
noise RMS                Gaussian noise in input LSBs
gaps P                   every input cycle is a gap with probability P
gap N                    the next N input cycles are gaps
overrange C N            channel C is driven past full scale for N cycles
misalign ROT D0 D1 ...   lane order and delays that ROT and DLY undo,
                         missing delays are zero
trim TLAT SEED           trim DAC model with latency TLAT frames, INL table
                         drawn from SEED (0 gives no INL)
=======================  =====================================================

Stimulus and APB
~~~~~~~~~~~~~~~~

REG is a register name from the interface specification, with the map's
index in brackets where it has one (``FACT_DT[2]`` is channel 3), or a byte
address.

=============================  ==============================================
Command                        Meaning
=============================  ==============================================
reset N                        ``i_rst_n`` low for N cycles
run N                          N cycles without an APB access
wait_block B                   run until the model's block cycle is B
wait_boundary N                run until N block boundaries have passed
write REG DATA [STRB] [err]    APB write, PSTRB 0xF when not given; ``err``
                               expects PSLVERR, otherwise none is expected
read REG [= V | ~ V TOL | err] APB read with an optional expected value, a
                               signed tolerance, or an expected PSLVERR
apb_random N                   N random accesses over the whole map, with
                               random strobes and idle cycles
=============================  ==============================================

Every access is also compared with the model, so an expected value in the
case is an additional, independent check.

Checks
~~~~~~

===========================  =================================================
Command                      Meaning
===========================  =================================================
check_bypass on|off          every valid output sample must equal the plant's
                             code times 2^(16 − IN_W), LAT cycles after it
                             was driven, with the overrange tag
check_full on|off            ``o_valid`` must be high in every cycle
check_latency                run until ``o_valid`` first rises after the last
                             reset, with every input cycle valid, and require
                             that it rises LAT cycles after the first cycle
                             with ``i_rst_n`` high
check_ideal TOL on|off       every valid output sample must be within TOL
                             output LSBs of the ideal sample of the tones
sfdr N LOW HIGH              record N aggregate output samples, run
                             spectrum.py, require LOW <= SFDR <= HIGH
expect_trim C V              ``o_trim_code`` of channel C must be V
===========================  =================================================

The harness prints ``METRIC name value`` lines for measured figures and ends
with ``PASS`` or ``FAIL: reason``. A test passes only when the harness prints
``PASS`` and exits with status 0.

Spectrum rule
~~~~~~~~~~~~~

spectrum.py needs a coherent record, so every tone must fall exactly on a bin
of the record length. The signal bins are exactly the tone bins. Bin 0 is
excluded. Every other bin up to N/2 is noise and distortion. SFDR is the
strongest signal bin over the strongest other bin, and SNDR is the sum of the
signal bins over the sum of the other bins.

Running
-------

``make test`` runs ``python3 dv/run_tests.py --suite ci``, which builds what
the suite needs and runs it on every core. ``--suite full`` adds the long
cases, and test names given on the command line run only those. The model
self-check (model_check) runs with every suite. The runner prints one line
per test, then ``K known failures ran`` when there were any, and ends with
``N passed, M failed``. Known failures are counted in neither number. A
crash, an RTL assertion, a watchdog or wall-clock timeout, a missing file and
an output it cannot parse are failures. Harness logs and records are kept in
build/dv/out.

dv/tests/known_failures.txt lists tests that fail for a reported RTL or
specification fault, one per line as ``NAME reason``. They still run and are
reported as ``known``, and they do not fail the suite. A known failure that
passes is reported as ``FIXED`` so that the line can be removed.

Plant
-----

The plant evaluates the tones analytically at the instant
(n + skew_c + (code + INL(code))/512)·T of each sample, applies the channel's
gain and offset, adds noise, and quantizes with round half up to IN_W bits.
A code past full scale saturates and sets the overrange tag. Noise and random
codes are drawn from a hash of the seed and the sample index, so every sample
is the same whichever lane and cycle carries it.

A new ``o_trim_code`` value seen in cycle t applies from aggregate frame
2t + TLAT on. The plant drives an aligned cycle two cycles or more before it
leaves ingress, so it needs TLAT of 4 or more. A code that would change a
sample already driven fails the test.

Model
-----

The model follows the specification and the interface specification
directly. Where they leave a choice open, it takes the reading below, and the
choice is listed under Open points.

* An aligned cycle takes the ROT and DLY of the block whose block cycle it
  carries, so block cycle 0 is the first aligned cycle with a new ALIGN or
  LANE_DLY.
* Aligned cycles of off blocks are invalid and zeroed.
* The level stage applies the set of the frame in every mode. Bypass only
  replaces y.
* BLOCK_COUNT counts the blocks that a boundary started outside off. The
  block that starts at reset is not counted.
* RB registers and IRQ_RAW.CAPT change at the end of block cycle
  COMMIT_CYCLE − 1 and are seen from COMMIT_CYCLE on.
* The trim code changes only with a factory load.

Test plan
---------

Every test also runs the lockstep comparison with the model, so the list
names only what the case adds. ``ci`` marks cases of the ci suite.

===============================  =========================  =================================================
Test                             Builds                     Checks
===============================  =========================  =================================================
model_check                      M = 4, 8, 16, 15 to 31     level, c2 and skew rounding against doubles,
                                 taps                       plant samples against direct evaluation, hold
                                                            mode correcting a uniform plant skew
bypass_VARIANT                   every variant              latency from reset, bypass data and tags at
                                                            LAT, ``o_valid`` every cycle
bypass_align_m4, _m16            m4, m16                    ROT and DLY undo the plant's misalignment,
                                                            latency LAT + DLY per lane
bypass_dly2_m4, bypass_dly3_m4,  m4, default                every lane delayed by 2 or 3 cycles
bypass_dly3_default
align_change_m4, _m16            m4, m16                    new ROT and DLY taking over at a boundary in
                                                            valid traffic
hold_factory_VARIANT             every variant              factory offset, gain and dt with x'' on
hold_factory_nox2_default        default                    the same with x'' off
saturation_default, _m4          default, m4                level and skew saturation, overrange bursts
                                                            and random tags
gaps_default                     default                    one- and two-cycle gaps, random gaps, with ROT
                                                            and DLY, in hold with dt loaded
commit_even_m4, _default         m4, default                commit frame in group 0 (TLAT 6, 20) with the
                                                            trim model and INL, output within 40 LSB of
                                                            the ideal samples on every frame
commit_odd_m4, _default, _m16    m4, default, m16           the same in group 1 (TLAT 7, 33, 5)
reset_traffic_default            default                    reset in mid-traffic, an access and a stream
                                                            cycle in the first cycle after reset, reset
                                                            alone in mid-block, register values after it
reset_short_default              default                    reset pulses of one and two cycles
reset_two_cycles_m4              m4                         two reset cycles from random initial state
reset_strict_default             default                    outputs in the first cycle of reset
reset_x2_gated_m4                m4                         reset with x'' disabled, then x'' in use
reset_m16                        m16                        reset in mid-traffic with gaps
regs_reset_default               default                    every reset value, read-only and write-only
                                                            registers, PSLVERR on unmapped, out-of-build
                                                            and reserved-mode accesses
regs_pstrb_default               default                    PSTRB on every register kind, sign extension,
                                                            LLOG clamping, LANE_DLY of absent lanes
regs_collisions_default          default                    the collision table, off and leaving off
regs_dly_m4                      m4                         LANE_DLY fields of present and absent lanes
bypass_hold_boundary_default     default                    bypass and hold blocks next to each other
random_default, _m4_N, _m16,     default, m4, m16, m8_t15   random register traffic with tones and gaps
_m8_t15
sfdr_fivetone_m4                 m4                         five-tone SFDR in bypass, 26.4 dB within 1 dB
===============================  =========================  =================================================

Estimation tests are listed in the estimator verification note.

Open points
-----------

The specification leaves the points below open or states them in a way that
the tests cannot follow. Each one names the reading that the model takes.

* STATUS.BMODE has reset value 0 in the field table, but the first block
  after reset is in bypass. The model reads BMODE 1 after reset.
* BLOCK_COUNT has no width and does not say whether the block that starts at
  reset counts. The model does not count it.
* The reserved range 0x030 to 0x07C has access "none". It is not said
  whether an access there raises PSLVERR. No test accesses it.
* ROT is "taken modulo LANES", and it is not said whether ALIGN reads back
  the written value or the reduced one. Tests write values below LANES.
* The level stage has no exception for bypass, so the model applies the set
  of the frame in bypass blocks too. This matters to x' and x'' of samples
  next to a boundary between bypass and another mode.
* Aligned cycles of off blocks are not said to be invalid. The model treats
  them as invalid and zeroed.
* A CMD request in the boundary cycle while the same request is pending is
  covered by two rows of the collision table with different outcomes. The
  model serves the pending request at this boundary and the new one at the
  next. Tests avoid the case.
* A CTRL write with a reserved mode and PSTRB[0] low is not covered. The
  model raises no PSLVERR, and random traffic avoids the case.
* Read data of an access with PSLVERR is not defined, so it is not checked.
* The interface requires zero outputs while ``i_rst_n`` is low, which a
  synchronous reset only gives from the second reset cycle on.
* A trim DAC that applies a code TRIM_LAT frames after the frame leaving
  ingress in the cycle the code appears is causal only when the affected
  sample has not been taken yet, that is for TRIM_LAT of 2·(2 + max DLY) or
  more. The plant needs TRIM_LAT of 4 or more with no delays.

Status
------

The full suite was run with ``python3 dv/run_tests.py --suite full`` on the
RTL as it stood when this note was written. Every case of this note ran on
its build, from a fresh build of every variant. The five-tone case measured
an SFDR of 26.43 dB. The failures seen then are listed in
dv/tests/known_failures.txt with their cause, except one that changes with the
seed: the top-level assertion a_reset_outputs can fire on the very first clock
edge, because ``$past(i_rst_n)`` holds a random initial value there, and six
cases stopped on it.

Not run: acquire and track through this note's cases (they are in the
estimator verification note), lint of the harness sources, and any
stimulus with TRIM_LAT below 4.
