Matterhorn-TIADC verification
=============================

We verify mth_top as a whole with a C++ Verilator harness. A plant model
produces the sub-ADC lanes, the RTL and a bit-accurate C++ model of the block
run in lockstep, and every cycle the harness compares ``o_valid``,
``o_data``, ``o_ovr``, ``o_trim_code``, ``o_irq`` and every APB read and
``o_pslverr`` with the model. The first mismatch ends the test with the cycle,
the port, the lane, the expected and the seen value.

Several units also have their own testbenches under dv/unit (see Running).
This note covers the top-level environment and the datapath tests.

Environment
-----------

=======================  ===========================================================
Part                     Contents
=======================  ===========================================================
dv/tb                    harness: APB4 driver, stream driver, cycle watchdog,
                         case interpreter, lockstep comparison, latency and bypass
                         checks, record writer
dv/plant                 tones at skewed instants, channel gain and offset,
                         quantization with overrange, noise, gaps, overrange
                         bursts, lane misalignment, trim DAC with INL,
                         downstream DDC (NCO, CIC and FIR decimation, in
                         double precision)
dv/model/mth_model.*     bit-accurate model of the block (ingress, block timer,
                         register file, level stage, differentiators, skew stage,
                         coefficient bank, trim codes)
dv/model/mth_est_*       correlator and solver model, used by mth_model
dv/scripts/spectrum.py   SFDR and SNDR of a coherent record
dv/run_tests.py          builds the variants and runs a suite
=======================  ===========================================================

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

``o_pready``, ``o_pslverr`` and ``o_prdata`` are compared in every cycle.
In the first cycle of a reset pulse the harness does not compare
``o_valid``, ``o_data``, ``o_ovr``, ``o_trim_code`` and ``o_irq``, because
the synchronous reset clears them at the end of that cycle and the
interface specification allows ``o_irq`` to drop at once or one cycle later.
From the second reset cycle on they are compared with the model's zeros.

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
m4_t23     4    12    23    1       22   explicit, full suite only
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

===============================  ==============================================
Command                          Meaning
===============================  ==============================================
reset N                          ``i_rst_n`` low for N cycles
test_mode V                      drives ``i_test_mode`` with V from the next
                                 cycle on (0 until then), which the model does
                                 not see
run N                            N cycles without an APB access
wait_block B                     run until the model's block cycle is B
wait_boundary N                  run until N block boundaries have passed
write REG DATA [STRB] [err]      APB write, PSTRB 0xF when not given; ``err``
                                 expects PSLVERR, otherwise none is expected
read REG [= V | ~ V TOL | err]   APB read with an optional expected value, a
                                 signed tolerance, or an expected PSLVERR
read REG & MASK = V              APB read that compares only the masked bits
wait_phase P N                   read SEQ_STATUS once a block until its PHASE
                                 is P, failing after N blocks
wait_reg REG & MASK = V N        read REG at once and then after every
                                 boundary until its masked value is V, failing
                                 after N blocks
apb_random N                     N random accesses over the whole map and the
                                 reserved range, with random strobes, idle
                                 cycles and every mode value, bypass and the
                                 reserved ones included
===============================  ==============================================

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
                             output LSBs of the ideal sample of the tones,
                             except near a trim change (see below)
sfdr N LOW HIGH              record N aggregate output samples, run
                             spectrum.py, require LOW <= SFDR <= HIGH
sndr N LOW HIGH              the same for the SNDR
sndr ... above_bypass [M]    also require that the SNDR is at most M dB
                             (0 when not given) below the bypass SNDR
                             measured earlier in the run
bypass_sndr N LOW HIGH       in bypass, record N aggregate output samples once
                             the trim codes seen during reset have left the
                             DAC model, with every sample checked as under
                             ``check_bypass``, and require LOW <= SNDR <= HIGH
expect_trim C V              ``o_trim_code`` of channel C must be V
expect_irq V                 ``o_irq`` must be V in the present cycle
check_reverse on|off         no track move may reverse the channel's previous
                             move while on
check_gates DUTY on|off      while on, the latched enables of the two clock
                             gates of mth_top (estimator, and guard and trim)
                             must follow the clock rules of Power sequencing
                             in every cycle, with the estimation blocks taken
                             from the block modes and DUTY. They are the only
                             internal signals that the harness reads. Off
                             prints the share of cycles with each clock open
                             and the count of idle blocks, and fails when
                             there was none. A block in off fails the check
ddc FC N CL CH SL SH         take the output through the DDC centred on FC
                             (in fs), record N baseband samples and require
                             CL <= carrier-to-image ratio <= CH and
                             SL <= in-band SNDR <= SH
ddc ... image_fall D         also require that the ratio is at least D dB
                             above that of a DDC record taken in bypass
                             earlier in the run at the same centre
===========================  =================================================

The harness prints ``METRIC name value`` lines for measured figures and ends
with ``PASS`` or ``FAIL: reason``. A test passes only when the harness prints
``PASS`` and exits with status 0. A figure outside its limits (``sfdr``,
``sndr`` or a read with a tolerance) also prints a ``MISS check figure`` line
before the failure, which the runner uses for the known-failure list. An
``sndr ... above_bypass`` line that misses both limits prints two lines, one
for ``sndr`` and one for ``bypass``, whose figure is the calibrated SNDR less
the bypass SNDR in dB. A ``bypass_sndr`` figure outside its limits is a plain
failure, because its limits come from the plant formula and a miss means the
plant, the record or the bypass path is wrong. At the
end, and at any failure, the harness writes the model's per-commit records
(mode, phase, d, R'ss, loop states, codes, offsets, gains, rollback and
freeze flags, the quality figure V and its reference, and the checked and
quality event flags) to build/dv/out/NAME.blocks.

Trim handoff check
~~~~~~~~~~~~~~~~~~

Every code move that is not a factory load or a rollback is checked once the
frame on which it lands has passed the skew stage. The total applied skew of
the channel is the plant's skew, plus the plant's delay for the code in
force (code/512 T plus the DAC model's INL for that code), less the digital
Δt in effect on the frame, which the model gives per frame. Across the move
this total may change by no more than ``|INL(new) − INL(old)|`` plus one Δt
LSB.
The same commit also applies the loop's own step, so the check compares the
committed state less 65536·s' with the state before the commit. A case whose
codes move must give the plant a DAC model (``trim TLAT SEED``), otherwise
the test fails, because its handoffs cannot be checked. The counts are
reported as ``METRIC handoffs`` and the worst margin as
``METRIC handoff_worst_excess_T``.

Samples near a trim change
~~~~~~~~~~~~~~~~~~~~~~~~~~

x' and x'' of aggregate sample n use the level-stage samples n − R to n + R,
with R = HALF·(1 + DERIV2). When the trim DAC model moves the sampling
instants on frame F, every sample n with M·F − R <= n < M·F + R has
neighbours from both codes in its window, and its corrected value is not
close to any ideal sample, even when the digital set changes on exactly
that frame. ``check_ideal`` therefore skips these samples and reports how
many it skipped as ``METRIC ideal_skipped``. The lockstep comparison with the
model still covers every sample.

Spectrum rule
~~~~~~~~~~~~~

spectrum.py needs a coherent record, so every tone must fall exactly on a bin
of the record length. The signal bins are exactly the tone bins. Bin 0 is
excluded. Every other bin up to N/2 is noise and distortion. SFDR is the
strongest signal bin over the strongest other bin, and SNDR is the sum of the
signal bins over the sum of the other bins.

Downstream DDC
~~~~~~~~~~~~~~

We model the DDC that follows the block as its user would build it. An NCO
mixes the real output stream down by the centre frequency, a CIC of order 6
decimates by 4, and a 31-tap half-band FIR with a Blackman window decimates
by 2 more, all in double precision. The CIC is applied as its impulse
response, because its integrators would drift in floating point. The output
is complex at fs/8, and the band is a quarter of that rate either side of
zero (±fs/32). The droop is 0.40 dB at 9/512 fs from the centre and 1.26 dB
at the band edge, and it is the same on both sides of zero.

The carrier is the one plant tone in the band. Its image is the one line of
the mismatch spurs, at k·fs/M ± f, that falls in the band, which makes a
centre on a mirror axis j·fs/(2M) the usual choice. The carrier-to-image
ratio is the carrier bin over the image bin of a coherent record, and the
in-band SNDR is the carrier bin over every other bin in the band.

In bypass the expected ratio comes from the plant formula
20·log10(\|H_0\|/\|H_j\|), with
H_k = (1/M)·Σ_c g_c·exp(j2π·f·τ_c)·exp(−j2π·k(c−1)/M), and we allow 0.1 dB
for the quantization line in the image bin. After calibration the case's
SNDR limit bounds every spur, so the ratio must reach it, and the image must
fall from bypass by the same margin as the error power. A ``ddc`` figure
outside its limits fails the case, and no known-failure line can excuse it.

=====================  ===================================================
Case                   Check
=====================  ===================================================
ddc_bypass_m4          set s01 skews and gain errors, tones at 73, 137 and
                       201/512 with the DDC on fs/8, fs/4 and 3fs/8: 45.08,
                       34.32 and 37.59 dB against the formula's 45.13,
                       34.33 and 37.58 dB
ddc_acquire_k201_s01   sweep_ci_k201_s01 from reset at 3fs/8: 37.54 dB in
                       bypass (formula 37.54 dB), 115.99 dB after acquire,
                       a fall of 78.45 dB against 41.30 dB, in-band SNDR
                       82.64 dB against 70.41 dB
=====================  ===================================================

Running
-------

``make test`` runs ``python3 dv/run_tests.py --suite ci --coverage
build/coverage --wall-limit 1800``, which builds what the suite needs and
runs it on every core. ``--suite full`` adds the long cases, and test names
given on the command line run only those. ``--cases DIR`` takes the case
files from DIR instead of dv/tests/cases, with the same suite selection, and
``--build DIR`` puts builds and logs in DIR instead of build/dv. A variant
folder is locked while it is built, so two runners can share build/dv.

The checks that need no model (model_check, regs_header_check and the unit
testbenches) start at once at a lower priority (``nice -n 10``) and run
while the variants build. The variants are built one at a time, each with
one compile job per core, starting with the variant whose cases are
expected to take longest in total. A variant's cases are queued as soon as
it is built, and a free worker always takes the queued test that is
expected to run longest. The expected time of a test is its CPU time in
dv/tests/durations.txt. A case missing from the table counts its watchdog
limit at 20,000 cycles per second, and a check that needs no model and is
missing from it starts first.

dv/tests/durations.txt is a generated table with one line per test and its
CPU seconds, and it is committed. We regenerate it with ``python3
dv/run_tests.py --suite ci --coverage build/coverage --durations
dv/tests/durations.txt``, which merges the CPU seconds of the tests that
ran into the table.

In ``bash .ci/run`` the proofs (``make formal``) start first and run beside
the other stages, which run at the lower priority so that they cannot
starve a proof.

With ``--coverage DIR`` the models are built with coverage in DIR/VARIANT,
and each case writes its coverage data to DIR/data/NAME.dat. DIR/record.txt
keeps the verdict of every case run from dv/tests/cases together with the
digests of its case file and model, so ``make coverage`` can take the data
of ``make test`` instead of running the suite again (see Coverage). The
instrumented models run slower than plain ones, which is why ``make test``
allows 1800 s of wall-clock time per test instead of the default 900 s.
The generated code that runs only once (construction, initial values and
the coverage tables) is half of a coverage build and is compiled at ``-O0``
through Verilator's OPT_SLOW. Everything else is compiled at ``-O1``.
``--fast-build``, which the mutant runner uses, puts the rest of the
generated code at ``-O0`` as well, which builds faster and runs slower, while
the harness, the model and the plant keep ``-O1``.

The runner also builds and runs the unit testbenches through
dv/unit/run_unit.py, one configuration per test named
``unit_CONFIGURATION``. The ci suite runs the xcorr_solve, guard, guard_det,
skew, regs_status, pwrseq and clk_gate configurations and one deriv
configuration per LANES, each matching a differentiator of a ci build:

=========================  =====  =====================
Configuration              LANES  Matches
=========================  =====  =====================
deriv_l8_w18_s0_t31        8      x' stage of m4
deriv_l16_w21_s3_t23       16     x'' stage of default
deriv_l32_w18_s0_t31       32     x' stage of m16
=========================  =====  =====================

The full suite runs every configuration of the unit runner. Unit tests run
only with the default case folder, and a configuration that the unit runner
no longer has is a failure.

The model self-check (model_check) and the register header check
(regs_header_check) run with every suite. The runner prints
one line per test, then ``K known failures ran`` when there were any, and
ends with exactly ``N passed, M failed``. Known failures are counted in
neither number, and the exit status is non-zero when M is not zero. A crash,
an RTL assertion, a watchdog or wall-clock timeout, a missing file and an
output it cannot parse are failures. Harness logs, unit logs and records are
kept in build/dv/out.

dv/tests/known_failures.txt lists tests that miss a stated figure, one line
per test and check as ``NAME CHECK FIGURE REASON``, where CHECK is ``sfdr``,
``sndr``, ``bypass`` or a read with a tolerance. Such a test still runs and is
reported as ``KNOWN`` only when the harness ended on a figure directive whose
every missed check is listed for the test, with no RTL assertion in its log
and each figure no more than 1 dB worse than the one listed. Every other failure of a listed test (a mismatch with the model, an
RTL assertion, the watchdog, a crash, a build error) fails the suite. A
listed test that passes is reported as ``FIXED`` so that the line can be
removed, and a line with no case file or a check that cannot be listed
fails the suite.

Full sweep
----------

``make sweep`` runs ``python3 dv/scripts/sweep.py --full``, the single-tone
grid of the estimator verification note (Sweep) on the M = 4 build, 252
frequencies with 20 skew sets. A set took 21 to 25 minutes with
``make sweep MTH_JOBS=2 MTH_SETS=NAME`` on a machine that was also running a
layout, so the results are kept in the repository. As soon as every point of
a set has finished, the set is written to its own table
dv/sweep/set_NAME.txt, which is committed with the RTL it ran on.

Every table records the tree hash of rtl/ at HEAD (``git rev-parse
HEAD:rtl``). When rtl/ has uncommitted changes, the hash is followed by
``modified`` and a digest of those changes, so such a table matches only the
same changes. ``make sweep`` skips a set whose table holds every frequency
asked for on the current revision. It runs a set whose table is missing,
cannot be read or was made on another revision, and every set when
``MTH_RERUN=1`` is given, and it prints the reason for each set.
``MTH_SETS="s00 s01"`` limits a run to some sets, and the tables of other
sets are left as they are. When rtl/ changes while m4 is built, the build
is repeated, and after three such builds the run stops without writing a
table.

``make sweep`` fails when a judged point of the sets asked for missed or a
set has no current table. At the end of a run it prints the summary below
and writes it to build/sweep/results.txt. ``--tables DIR`` reads and writes the tables in DIR
instead of dv/sweep. ``--k`` writes a partial table, which a later ``make
sweep`` runs again.

The first line of a table reads ``# Generated by COMMAND with
dv/scripts/sweep.py on rtl/ tree REVISION``. Two more comment lines give the
set's seed and skews and the column names, and then there is one row per
frequency:

================  ===========================================================
Column            Content
================  ===========================================================
k                 tone at k/512 fs
sndr              SNDR over 4096 samples after convergence, ``-`` when the
                  run ended before it was measured
zero_skew         SNDR of the bit-accurate chain at zero skew, the same
                  figure as the case's ``sndr`` limit plus 3 dB
bypass            bypass SNDR measured at the start of the run
point             ``judged``, or ``excluded`` within two bins of j·fs/8
                  (no run, every other field ``-``)
result            ``within`` when the harness measured an SNDR no lower than
                  zero_skew less 3 dB and nothing else failed, ``missed``
                  otherwise
below_bypass      ``yes`` when sndr is more than 0.5 dB below bypass
================  ===========================================================

A point within 3 dB that ends below its bypass SNDR fails its case through
``above_bypass`` but is still ``within`` in the table, because below_bypass
reports it on its own. The reason for a miss or a bypass shortfall follows
the row after ``#``.

``make sweep-summary`` runs ``python3 dv/scripts/sweep.py --summary``, which
reads every table in dv/sweep. It prints the counts of each set with its
revision, the judged points within 3 dB out of all judged points over the
sets present, and the sets that have no table, a table on an older rtl/ or a
partial table. It then lists every miss by frequency and set in three groups:

* k of 246 and above, the estimator's capture range near fs/2
* other judged points within four bins of a critical frequency
* the rest

Every point more than 0.5 dB below its bypass SNDR follows on a line of its
own. The summary fails when dv/sweep holds no table, or when a table has no
valid first line, no rows, a row whose field count or values do not fit the
columns, a k twice, or a k whose judged or excluded mark does not match its
distance from a critical frequency.

Below the band a miss in the third group is usually a late acquire jump.
The handoff moves Δt by exactly one trim LSB, so the INL step between the
old and the new code stays in the output until the skew loop has taken it
up, which at μ = 1/16 takes several blocks (specification, Loop gain above
the differentiator band). On tree 3d7b1a0, 56/512 on set s02 is such a
point. Channel 2's loop settled just short of one trim LSB and jumped from
code 9 to 10 at the 98th of the 100 skew blocks, and the plant's INL of
those codes differs by 0.47 trim LSB, so the record reads 68.40 dB against
a limit of 70.40 dB. The point was run again alone with ``python3
dv/run_tests.py --suite full --cases build/sweep/cases sweep_full_k056_s02``
after ``make sweep MTH_SETS="s02"``, and its block record
(build/dv/out/sweep_full_k056_s02.blocks) gives the codes and loop states.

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
directly. The points below are where a reading was needed or where the
model is easy to get wrong.

* An aligned cycle takes the ROT and DLY of the block whose block cycle it
  carries, so block cycle 0 is the first aligned cycle with a new ALIGN or
  LANE_DLY.
* A bypass cycle uses offset 0, gain 1.0, dt 0 and c2 0, so its lvl is xs.
  The x' and x'' of samples next to a boundary between bypass and another
  mode take these lvl values.
* The skew stage subtracts ceil(c2·x2/4), which the model forms as
  floor(−c2·x2/4).
* A LANE_DLY field stores min(written value, DMAX), with
  DMAX = min(3, 24 − LAT), and ALIGN stores the written ROT modulo LANES.
* The reserved range 0x074 to 0x07C is mapped, reads zero and ignores
  writes. Read data of an access with PSLVERR is zero and is compared.
* A CMD request written in the boundary cycle is served at the following
  boundary, even when the same request was pending and is served at this
  one.
* Trim codes change at a factory load, a rollback and a trim move, each
  through the same commit, and the model keeps the Δt of every frame for the
  handoff check.
* The dither LFSR is 1 in the aligned cycle formed in the first cycle with
  ``i_rst_n`` high and steps once in every later cycle. An aligned cycle takes
  the state of the cycle in which it leaves ingress, which is the input cycle
  of its lane plus 2 + DLY. Invalid and off cycles are dithered as well,
  because their zeros pass through the level stage and reach the x' and x''
  of valid neighbours.
* The bank keeps the 26-bit offset loop state, and the applied offset, the
  readback and the records hold round(state/64). A factory load writes
  offset·64.
* A settle window adds each channel's proposed step (the skew step after its
  clamp) times 2^k, the same step that the commit adds to the state, not the
  change left after the state's saturation. Each counted commit adds the THR
  of its block to the window budget.
* A commit with a load or a rollback clears the windows and the settled
  flags after the commit's own loops have been skipped, and a boundary whose
  block mode differs from the last clears the windows only.
* A commit counts towards a settle window and the phase counter only when
  the block it reports on has the mode and phase of the current block and the
  current block is not the first after an acquire entry. A phase change
  therefore drops the last commit of the old phase from the old phase's
  loop, and a track entry drops the last acquire block.
* The quiet check counts the whole frames of each half (N_h) and compares
  Σ(N_h·Q_c,h − S_c,h²) with M·QUIET_THR·N_h² in 128 bits.

Test plan
---------

Every test also runs the lockstep comparison with the model, so the list
names only what the case adds. Cases on the four explicit variants run in
the full suite only, and every other case of this list is in the ci suite.

===============================  =========================  =================================================
Test                             Builds                     Checks
===============================  =========================  =================================================
model_check                      M = 4, 8, 16, 15 to 31     level, c2 and skew rounding against doubles,
                                 taps                       plant samples against direct evaluation, hold
                                                            mode on a uniform plant skew against the
                                                            analytic value of the skew stage
regs_header_check                every variant, model only  sw/mth_regs.h and the model's reset reads against the register map
bypass_VARIANT                   every variant              latency from reset, bypass data and tags at
                                                            LAT, ``o_valid`` every cycle
bypass_align_m4, _m16            m4, m16                    ROT and DLY undo the plant's misalignment,
                                                            latency LAT + DLY per lane
bypass_dly2_m4, bypass_dly3_m4,  m4, default                every lane delayed by 2 or 3 cycles, and on
bypass_dly3_default                                         m4 a written 3 stored and applied as 2
align_change_m4, _m16            m4, m16                    new ROT and DLY taking over at a boundary in
                                                            valid traffic
hold_factory_VARIANT             every variant              factory offset, gain and dt with x'' on
hold_factory_nox2_default        default                    the same with x'' off
saturation_default, _m4          default, m4                level and skew saturation, overrange bursts
                                                            and random tags
gaps_default                     default                    one- and two-cycle gaps, random gaps, with ROT
                                                            and DLY, in hold with dt loaded
commit_even_m4, _default         m4, default                commit frame in group 0 (TLAT 6, 20) with the
                                                            trim model and INL, output within 150 LSB of
                                                            the ideal samples outside the trim change
commit_odd_m4, _default, _m16    m4, default, m16           the same in group 1 (TLAT 7, 33, 5)
reset_traffic_default            default                    reset in mid-traffic, an access and a stream
                                                            cycle in the first cycle after reset, reset
                                                            alone in mid-block, register values after it
reset_short_default              default                    reset pulses of one and two cycles
reset_two_cycles_m4              m4                         two reset cycles from random initial state
reset_strict_default             default                    ``o_pready`` and ``o_prdata`` from the first
                                                            reset cycle, cleared outputs from the second
reset_x2_gated_m4                m4                         reset with x'' disabled, then x'' in use
reset_m16                        m16                        reset in mid-traffic with gaps
regs_reset_default               default                    every reset value, read-only and write-only
                                                            registers, the reserved word, ROT modulo
                                                            LANES, PSLVERR on unmapped, out-of-build and
                                                            reserved-mode accesses
regs_pstrb_default               default                    PSTRB on every register kind, sign extension,
                                                            LLOG clamping, LANE_DLY of absent lanes
regs_collisions_default          default                    the collision table, off and leaving off
regs_dly_m4                      m4                         BUILD with DMAX 2, LANE_DLY fields of present
                                                            and absent lanes clamped to DMAX
bypass_hold_boundary_default     default                    bypass and hold blocks next to each other
random_default, _m4_N, _m16,     default, m4, m16, m8_t15   random register traffic with tones and gaps
_m8_t15
sfdr_fivetone_m4                 m4                         five-tone SFDR in bypass, 26.4 dB within 1 dB
unit_CONFIGURATION               unit configurations        the unit testbenches, see Running
===============================  =========================  =================================================

Estimation tests are listed in the estimator verification note.

Loop, guard and sequencing tests
--------------------------------

These cases cover the gain and offset loops, the guard, the trim handoff
rules and power sequencing at the top level. Most of them run on the m4
build with L = 1024, so an acquire block is 1024 cycles and a track block
1536. The block-end work of block j commits in block cycle 318 of block
j+1, and the cases read status and readback registers from block cycle 330
on. A capture requested in block j shows the set of block j+1's commit.

Where a case needs exact values, it builds them from the specification.
DC input on one channel, with gain 1.0, zero Δt and zero R'ss, makes every
offset step round(1024·d·L/2^(l + k_off)) offset state LSBs, with d the
mean of the channel's level-stage output over the block (exact while the
applied offset is a multiple of 16 offset LSBs, otherwise the dither
averages the fraction to within a small fraction of an output LSB), and
silent input gives zero steps, so
the phase sequence follows from SETTLE_K and TIMEOUT alone. A factory load just before a frozen stretch
makes the last-good set equal to the FACT registers, so the RB registers
and ``o_trim_code`` are compared with them bit for bit. A load in track
also sets z_ref, so while no drift window closes every committed loop
state lies within DRIFT_LIM of the loaded one. Bounds on converged values
are set from the plant and from ``dv/scripts/double_model.py`` runs of the
same stimulus. Every case of this list runs in the ci suite except
plan_offset_gain_one_m4, guard_fs8_acquire_reset_m4, guard_fs16_reset_default,
guard_stop_release_s07, guard_stop_wait_stationary_s07,
guard_quality_retry_s07, trim_track_clamp_k252_s00,
trim_track_drift_k252_s00, guard_quality_drift_lim_s07,
guard_quality_noise_l1024_m4, est_five_tone_mu15_m4, regs_dtsat_load_default,
seq_off_commit_default, seq_off_commit_m8_t15 and the three
seq_off_commit_acquire cases, which run in the full suite.
guard_quiet_dc_m4, guard_quiet_gap_m4 and guard_config_mid_block, like
seq_timeout_m4 and seq_settle_restart_m4, write DET_CFG 0, because their
channel means differ on a DC input and read as an even-k tone at the reset
DET_THR.

=================================  ==================================================
Test                               Checks
=================================  ==================================================
plan_quiet_start                   silent input with QUIET_THR: twelve frozen commits
                                   (FREEZE_STAT quiet, COUNT0) leave the offset phase
                                   unsettled, and the tenth times it out (TOFS,
                                   TOUT); after a 0.055 T skew
                                   arrives the skew phase times out (TSKEW, TOUT) and
                                   stays, track starts only after every loop settled,
                                   and a 0.004 T drift limit rolls nothing back
plan_offset_plausible              M = 8, ±40 LSB alternating offsets appearing in a
                                   long hold under a −40 dBFS tone: det_even at k =
                                   M, the offset loop runs in track, in the offset
                                   phase and in the gain phase while the differences
                                   are below OFS_PLAUS, and every loop freezes above
                                   it in the gain phase, track and the offset phase
                                   (which then never settles)
plan_snapshot_after_hold           WINDOW 16, HOLD 8, drift limit 0.004 T and channel
                                   2 walking 0.0004 T per block from a factory load:
                                   repeated rollbacks, and every captured loop state
                                   within the limit of the loaded one, so no window
                                   that spans a hold reaches the snapshot
plan_drift_static_skew             two track moves of channel 2 (code 0 to −2) inside
                                   a window with the drift limit at one trim LSB: no
                                   rollback, MOVE 2, readback code and loop state
plan_factory_load_track            factory loads with codes into track, before and
                                   during track, with a 0.002 T drift limit: no
                                   rollback, codes and readback as loaded
plan_reverse_move*                 sweep points 249/512 and 252/512 on the seeded
                                   skew sets, with no reverse move (written apart)
plan_gain_track_fs16               M = 4, track at fs/16 with plant gains 1.01, 0.985
                                   and 1.02: RB_GAIN within 1500 LSBs of 2^22/gain
plan_gain_coupling                 17/512 and 33/512 with 3 % gain mismatch, acquire
                                   through the gain phase: gains within 2000 LSBs and
                                   loop states within 0.002 T of the plant
plan_offset_convergence            offsets on every channel (±48 offset LSBs of the
                                   exact 256·(o_c − o_1)), then [0, +6, 0, −6] LSB under a
                                   −40 dBFS tone: first commit frozen for gain and
                                   skew by det_even at k = 2 with the first step
                                   within 4 offset LSBs of 16·96/4, and the offsets
                                   reached through all three phases
guard_tone_fs8                     fs/8 (k = 1 of M = 4) after a load: det_odd
                                   freezes every loop, FREEZE_STAT and HITS, DET
                                   cause and ``o_irq``, codes and RB equal to the
                                   factory set over six blocks, adaptation again
                                   after the tone
guard_tone_fs8_default             the same on M = 8, where fs/8 is even k = 2 and
                                   the default OFS_PLAUS freezes the offset loop too
guard_image_drift                  five-tone set, then 373/2048 moved to 312/2048, in
                                   track after a factory load: every captured loop
                                   state within DRIFT_LIM of the load over 60 blocks
guard_zero_mid_block               input falling to zero in the first window half:
                                   quiet freeze of that block only, RB equal to the
                                   loaded set, COUNT0
guard_dc_mid_block                 the same with input falling to a DC level
guard_quiet_fs16_m4                track at 32/512 fs with channel 1 on the zero
                                   crossings of group 0: not quiet at the reset
                                   QUIET_THR, quiet above the mean AC power per
                                   channel of the first half and not quiet below it
                                   (FREEZE_STAT, COUNT0)
guard_quiet_dc_m4                  acquire at the reset QUIET_THR, every channel
                                   falling to its own constant in the first window
                                   half: quiet freeze of that block only, with the
                                   spread of the channel means not counted as AC
                                   power
guard_overrange_burst              bursts of 10 to 200 cycles on channel 3 in either
                                   window half: RESULT_CNT of every correlator, the
                                   clipped freeze (offset, gain and skew) and the
                                   frames freeze (skew), COUNT0
guard_config_mid_block             k_off, L and QUIET_THR written mid-block on DC
                                   input: exact offset readback (in offset LSBs)
                                   after each commit shows the latched values
guard_quiet_dc_noise_m4            a DC level of ±8192.8 output LSBs with noise,
                                   codes alternating, in the second window half:
                                   quiet freeze of that block only (COUNT0)
guard_quiet_gap_m4                 exact DC with a one-cycle input gap in the
                                   second window half (N_h below L/2): quiet
                                   freeze, not clipped
guard_rss_low_m4                   RSS_THR 2 with the detectors off: a tone at
                                   0.1 fs adapts the skew loop, and one at 2/512
                                   fs, where \|R'ss\| is about 1.2·10⁻³ of channel
                                   1's power, freezes it as rss_low
plan_offset_gain_one_m4            five tones, every plant gain 1.0 and plant
                                   offsets half an output LSB from whole output
                                   LSBs (−25.5, +23.5, −17.5), offset phase only:
                                   every gain exactly 1.0, RB_OFFSET exactly −408,
                                   376 and −280, so the fs/4 spur is within the
                                   specification's bound for q = 1/16 LSB (full
                                   suite)
plan_offset_koff6_m4               the same, stepping k_off up to 6, and a KOFF
                                   write of 9 reading 6, which keeps the checks
                                   of plan_offset_gain_one_m4 in the ci suite
plan_settle_k_change_m4            DC offset loop at k_off 6 with SETTLE_K 8 cut
                                   to 4 while the window holds four commits: the
                                   window ends at its sixth commit and settles on
                                   its budget of six THR, above four THR
plan_settle_load_m4                silent input with AUTO: a factory load after
                                   the first commit of the skew window clears the
                                   flags and windows, and track starts four
                                   commits after the load on the loaded set
seq_timeout_m4                     exact offset step sequence with TIMEOUT 8: TOFS
                                   and TOUT at the eighth commit, the second settle
                                   window above K·THR, the phase continuing,
                                   settling at the end of the fourth window,
                                   automatic track entry (TRACK, ``o_irq``); then
                                   TIMEOUT 2 times out every phase in turn
seq_settle_restart_m4              DC input with channel 2 10 LSB high and every
                                   SEQ_STATUS read against the model: the offset
                                   phase until its loop settles, a factory load
                                   that clears every settled flag and restarts
                                   the windows in the same phase, SETTLE_K cut to
                                   1 in mid-window, and the flags kept through
                                   hold and cleared by an acquire request
plan_gain_settle_k096,             the sweep's single tone at 96, 112 and 224/512 fs
_k112, _k224                       with skew set s04 and every threshold, bound and
                                   count at reset: the gain loop dithers with single
                                   scaled steps above 256 and settles on its window
                                   mean, acquire reaches its skew phase, and the SNDR
                                   ends within 3 dB of the zero-skew reference of the
                                   bit-accurate chain
plan_settle_peak_m4                the stimulus of plan_gain_settle_k096 with the
                                   gain threshold at 1: every window has steps past
                                   the peak bound of 16 and must not settle, so the
                                   gain phase holds for 30 blocks; SEQ_STATUS is read
                                   at every boundary against the model
plan_settle_moving_m4              gain errors of ±2·10⁻⁴ on channels 2 and 3 at
                                   k_gain 8: the loop keeps moving with scaled steps
                                   below the peak bound and with opposite signs on
                                   the two channels, and no window settles it over
                                   24 blocks; at k_gain 3 it reaches its optimum and
                                   settles
seq_request_collision_m4           a hold request at the boundary of an automatic
                                   track entry wins, the same run without it enters
                                   track, and an acquire request restarts the phases
seq_off_acquire_m4                 acquire to off and back: flags and code held in
                                   off, BLOCK_COUNT, a capture pending through off,
                                   acquire entry clearing the flags
seq_duty_track_m4                  DUTY 2 and then 3: SEQ_STATUS.EST and the BLK
                                   cause in every block, the index counted from the
                                   track entry, a repeated track request not an entry
regs_reset_default                 reset values of the loop and status registers,
                                   RUN_CFG with RUN_LIM 104 on 23 taps and STOP_SIG
                                   16, every RUN_CFG bit writable, STOP_STAT
                                   read-only, read-only writes ignored, QUAL_CFG
                                   at QUAL_LIM 8 with bits 31:8 reading zero
regs_loop_pstrb_default            PSTRB on every loop register, field widths, the
                                   KGAIN floor of 2, ten IRQ_EN bits
regs_count_clear_m4                CMD.CLR away from a commit, in the commit cycle
                                   (the field keeps only the increment) and after it
regs_irq_guard_m4                  DET, CLAMP and ROLL causes with IRQ_EN and
                                   ``o_irq``, CLAMP_STAT, COUNT0 and COUNT1, the hold
                                   and its end, a second rollback
regs_irq_trim_m4                   DTSAT at the loop-state end (RB −2^23,
                                   CLAMP_STAT.SAT) with RUN_LIM 0 and no STOP
                                   cause, and END at code 63 (TRIM_STAT)
regs_dtsat_load_m4, _default       channel 1 loaded at −2^23 in track with RUN_LIM
                                   0 while channels 2 to M adapt by about 10^4
                                   loop-state LSBs a commit: CLAMP_STAT.SAT bit 0
                                   and no DTSAT at the load or at any adapting
                                   commit (default in the full suite)
regs_dtsat_exact_m4                channel 3 loaded 1024 above −2^23 with STEP_LIM
                                   1024 and its skew beyond the limit: the clamped
                                   step lands exactly on −2^23 and sets DTSAT with
                                   CLAMP, and the next step clips there and sets it
                                   again
regs_dtsat_frozen_m4               channel 2 loaded at −2^23 with RSS_THR 1023:
                                   commits frozen as rss_low with the offset and
                                   gain loops adapting keep SAT and never set
                                   DTSAT, and with RSS_THR 0 the next step takes
                                   the state off the limit without DTSAT
regs_reset_loops_m4                reset alone in the window and in the settle
                                   interval of running acquire blocks, with an access
                                   in the first cycle after each
seq_settle_k_zero_m4               silent input with SETTLE_K 0: each phase settles
                                   on its first counted commit, then automatic track
                                   entry
seq_settle_clear_m4                every threshold at its largest: an acquire offset
                                   window of two commits cleared by the change to
                                   track (the flags set at the fourth track commit),
                                   a drift event at the third commit of a window
                                   (flags cleared, set again at the fourth adapting
                                   commit after the hold), flags kept through hold
                                   with the window restarted, and a runaway event
                                   in the acquire skew phase with AUTO (track at
                                   the boundary after the fourth commit that
                                   follows the event)
seq_settle_clamp_m4                STEP_LIM 1 in the acquire skew phase with AUTO:
                                   every step clamped (CLAMP_STAT, CLAMP cause),
                                   no window settles, TSKEW and TOUT at the eighth
                                   commit, and after STEP_LIM 0 the marked window
                                   ends unsettled and the next one settles, with
                                   track at the boundary after it
trim_count_zero_m4                 the stimulus of plan_drift_static_skew with
                                   TRIM_COUNT 0: one move at each of the first two
                                   commits after trim is enabled, both handoffs
                                   checked
guard_window_zero_m4               WINDOW 0 with STEP_LIM off: a walk of 0.0004 T per
                                   block for 20 blocks never rolls back, and a jump
                                   of 0.016 T rolls back to the set of the block
                                   before
guard_load_jump_m4                 a factory load requested in the block whose
                                   commit would roll back after a jump: no ROLL cause
                                   or count, no hold, FREEZE_STAT zero, RB equal to
                                   FACT; the commit after it rolls back
guard_load_drift_m4                a factory load that lands on the commit at which
                                   a drift walk would roll back: no rollback, no
                                   hold, ADAPT zero; a rollback follows
trim_load_hold_reverse_m4          a track move of −1, then a factory load in hold:
                                   back in track, three +1 moves come every four
                                   blocks, not after the 16-block reverse hold-off
regs_fact_edge_default             a FACT write in block cycle 317 is taken by the
                                   load and one in cycle 318 waits for the next
                                   load, with the RB readback checked
guard_runaway_load_m4              channel 3 loaded at the negative end of its loop
                                   state with trim moves on: the first adapting
                                   track commit is a runaway event with channel 1's
                                   zero code and state on channels 2 to 4, STOP but
                                   not ROLL or DTSAT, STOP_STAT with COUNT 64 and
                                   WAIT (reset STOP_SIG), and the counter stepping
                                   down over frozen commits with WAIT held
guard_stop_relative_m4             every code loaded at −30 and channel 1 off zero:
                                   the event gives channels 2 to 4 channel 1's code
                                   and state, the codes stay at −30, and the stop
                                   starts with COUNT 64 and WAIT
guard_stop_code_walk_m4            a code walking one LSB per commit with the loop
                                   state near zero and RUN_LIM 40, the rest of
                                   RUN_CFG at reset: an event before the end stop,
                                   every code back at channel 1's
guard_stop_trim_off_k252_s01,      252/512 with TRIM_EN clear and no step limit, a
_s03                               loop that would saturate: STOP before any DTSAT,
                                   no code moved
guard_stop_right_sign_m8_t15       RUN_LIM 120 and STOP_SIG 16 at reset on 15
                                   taps, a right-signed loop at τ/g (about 104 trim
                                   LSBs) with TRIM_EN clear runs in track without
                                   an event, and RUN_LIM 96 stops it
guard_stop_release_s07             the stimulus of trim_track_noise_k252_s07 with
                                   the stop waiting at COUNT 0 after 121 track
                                   blocks, then the tone moves to 97/512 with no
                                   register write: the stop waits through the
                                   commits on the first three blocks of the new
                                   tone, the fourth ends it with a frozen commit,
                                   the loop adapts again and the SNDR ends within
                                   3 dB of zero skew (full suite)
guard_stop_wait_stationary_s07     the same stimulus with the tone and noise kept
                                   and QUAL_LIM 0: a limit event in track with
                                   COUNT 64 and WAIT, the
                                   stop still waiting at COUNT 0 260 blocks later
                                   with one event and no ROLL or DTSAT, SNDR not
                                   more than 0.5 dB below bypass (full suite)
guard_stop_wait_back_off_m4        the reference from the first stopped commit
                                   only: with DUTY 0 and with DUTY 1 it comes from
                                   the tone, quiet commits through the back-off
                                   take none, and the stop keeps waiting when the
                                   tone returns. A quiet first stopped commit
                                   leaves it clear and the counter ends the stop
guard_stop_wait_gap_m4             a quiet gap past the back-off, then 97/512: the
                                   fourth block of the new tone ends the stop and
                                   channel 2's loop state reaches 0.003 T within
                                   0.0005 T over 24 blocks. With STOP_HOLD 8 the
                                   new tone during the back-off ends the stop at
                                   the commit that takes the counter to zero
guard_stop_wait_glide_m4           the tone gliding from 301/4096 to 471/4096 fs,
                                   σ by 6 to 11 units a block and 72 in all: the
                                   reference follows and the stop waits, and a
                                   step to 97/512 ends it at the fourth block
guard_stop_wait_level_m4           the tone at 301/4096 fs rising by 1 dB a block
                                   from −20 to −1 dBFS: σ within STOP_SIG, the stop
                                   waiting at COUNT 0 after its only event
guard_stop_wait_quiet_m4           quiet blocks in the back-off and in the wait
                                   neither take nor compare σ, a clipped block of a
                                   new tone counts no change, and blocks frozen as
                                   ofs_implausible only still count, the fourth
                                   ending the stop
guard_stop_wait_run_m4             four signature commits in a row: a quiet block
                                   between the changes keeps the count, one block
                                   of the old tone after three changes clears it,
                                   and four more end the stop
guard_stop_clip_m4                 a tone 1.3 times full scale from reset in track,
                                   every commit clipped: with RUN_LIM 4 and a plant
                                   skew of 10 trim LSBs the skew loop stays frozen
                                   and at zero with no event for 40 blocks, and at
                                   half scale it adapts into a limit event with
                                   COUNT 4 and WAIT
guard_stop_glide_band_s07          the stop of guard_stop_wait_stationary_s07
                                   waiting at COUNT 0, then the tone gliding from
                                   252/512 to 224/512 fs, inside the band, in 32
                                   steps of one block: σ climbs from −352 to −93
                                   by 2 to 10 units a commit, the reference
                                   follows and the stop waits with no new event,
                                   SNDR from 0.5 dB below to 1 dB above bypass,
                                   and a step to 97/512 ends it at the fourth
                                   block
guard_stop_mirror_s09              set s09 (r₃ − r₁ of −1.21 trim LSB) stopped in
                                   track by RUN_LIM 8 with STOP_HOLD 4 and waiting
                                   at 252/512 (σ = −478): a jump to the mirror
                                   4/512 (σ = −492) keeps it waiting with no new
                                   event, SNDR from 0.5 dB below to 1 dB above
                                   bypass. With r₃ − r₁ of −3 trim LSB (σ = −461
                                   at 252/512) the same jump ends it at the
                                   fourth block
guard_stop_mirror_quarter_bin_s09  the same stop, then a tone at 30/4096 fs, a
                                   quarter of a bin below the mirror (σ = −505,
                                   27 from the reference): the fourth block ends
                                   the stop
guard_stop_drift_lim_s07           the stop of guard_stop_wait_stationary_s07
                                   waiting at COUNT 0, DRIFT_LIM set to 4 trim
                                   LSBs, then 97/512: the fourth block ends the
                                   stop, the sixth adapting commit is a drift
                                   event (ROLL, not STOP) back to the event's set
                                   with zero relative correction, the hold of 8
                                   blocks follows, the same every 14 blocks, and
                                   the SNDR is not more than 0.5 dB below bypass
regs_stop_commit_m4                the register table of a runaway commit with a
                                   clamped step and WAIT set, a factory load that
                                   meets an event and one that meets a running stop
                                   (counter, WAIT and exponent cleared, RUNS kept)
regs_stop_irq_m4                   STOP cause and enable on ``o_irq``, ROLL clear at
                                   a runaway event, and a drift event setting ROLL
                                   but not STOP
regs_stop_length_m4                RUN_LIM 88 and STOP_SIG 16 at reset on 31 taps,
                                   then STOP_SIG 0 with WAIT clear: stops of 2, 4,
                                   8 and 8 with STOP_CAP 2, each ending at its
                                   counter, the exponent cleared by STOP_CLEAN
                                   clean commits, no stop with STOP_HOLD 0, and
                                   CMD.CLR clearing RUNS
regs_stop_wait_m4                  RUN_LIM 4, STOP_HOLD 4 and STOP_SIG 16: COUNT 4
                                   and WAIT at the event, the reference from the
                                   first stopped commit (σ = −86), WAIT held at
                                   COUNT 0 on the unchanged tone, three changes on
                                   97/512 (σ = 50) and the fourth ending the stop
                                   with a frozen commit, the next one adapting.
                                   With STOP_SIG 0 the stop ends at its counter
regs_stop_wait_clear_m4            a stop waiting at COUNT 0: a factory load clears
                                   WAIT, the counter and the exponent but not RUNS,
                                   the next commit adapts, and after a second event
                                   an acquire request clears them at the commit in
                                   the first acquire block
regs_stop_wait_zero_m4             a stop waiting at COUNT 0: STOP_SIG 0 committed
                                   ends it at the commit on the first block with
                                   the new value, and RUN_LIM 0 ends a second stop
                                   the same way. With STOP_HOLD 8, STOP_SIG 0
                                   written while the counter runs keeps WAIT until
                                   the counter reaches zero
seq_stop_acquire_entry_m4          an event at the commit of an acquire entry: its
                                   set, STOP and RUNS, the counter and WAIT clear
                                   and the skew phase adapting at once
seq_stop_auto_track_m4             AUTO with the skew loop stopped: track entry with
                                   the TRACK cause once offset and gain settle
                                   again, the stop and its WAIT held through it
seq_stop_timeout_m4                stopped skew-phase commits advancing the phase
                                   counter to TSKEW and TOUT with TIMEOUT 8
guard_stop_before_event_s07        the wrong-signed loop of set s07 at 252/512
                                   unchecked after its first acquire jump, the
                                   quality event at the commit that reports on the
                                   first track block, and every one of the first 15
                                   track windows within 0.5 dB of bypass (known
                                   failure for the first)
guard_quality_before_event_s07     the same stimulus read through the skew phase:
                                   codes −18, −18 and −4 after the first jump,
                                   −42, −54 and −1 at its end with no event, the
                                   quality event at the first track commit with
                                   QUAL set, no WAIT and the zero codes of the
                                   snapshot, and the 15 track windows (known
                                   failure for the first)
guard_quality_right_sign_k249_s01  a right-signed loop at 249/512 with 0.5 LSB of
                                   noise: its first jump overshoots 37 units past
                                   the reference in the unchecked skew phase, RUNS
                                   stays 0 and the SNDR ends within 3 dB of the
                                   zero-skew figure
guard_quality_input_change_s07     set s07 calibrated at 97/512, then 252/512 with
                                   no event and every window above bypass less
                                   0.5 dB, then 97/512 again: a quality event at
                                   the first commit on it that goes back to the
                                   calibrated set, every window after it within
                                   0.5 dB of the bypass at 97/512
guard_quality_retry_s07            STOP_HOLD 4 on the s07 stimulus: each stop ends
                                   at its counter without WAIT, each try ends in a
                                   quality event with the back-off doubled and EXP
                                   grown to a STOP_CAP of 2, every stop window
                                   within 0.5 dB of bypass and every try window
                                   within 1.6 dB (full suite)
guard_quality_level_m4             a 7 dB level drop with a skew step: three level
                                   moves skipped, the fourth taking the reference,
                                   no event, and the loop on to τ/g
guard_quality_off_s07              the s07 stimulus with QUAL_LIM 0: no event in
                                   acquire or in the first 14 track blocks, the
                                   limit test at the 14th with QUAL clear and WAIT
                                   set, and the window after it within 0.5 dB of
                                   bypass
regs_quality_m4                    QUAL_CFG reset, readback and byte strobes, a
                                   quality event from a skew step (COUNT 64, EXP 1,
                                   QUAL, no WAIT), QUAL kept through CMD.CLR and a
                                   load and cleared by a limit event with WAIT,
                                   and QUAL_LIM 0 in the shadow only, committed
                                   too late for a commit and committed in time
guard_fs8_acquire_m4               fs/8 on M = 4 from reset in acquire with DET_THR
                                   4096 and the skews of set s01: det_odd freezes
                                   every commit, the offset phase holds, RB stays at
                                   the reset set and the SNDR equals the bypass
                                   figure of the plant formula
guard_fs8_acquire_reset_m4         the same at the reset DET_THR for 140 blocks, SNDR
                                   not below bypass (full suite)
guard_fs16_reset_default           a clean tone at fs/16 on M = 8 with every register
                                   at reset and acquire requested, SNDR not below
                                   that of the plant's codes after 40 blocks (full
                                   suite)
seq_off_block_end_m4               off from the boundary after a track estimation
                                   block, then track again: no BLK cause in off,
                                   every count of the first block after off equal
                                   to L, the BLK cause in every block, loop state
                                   within 0.002 T of the plant skew
seq_off_acquire_end_m4             the same from acquire, with the counts of the
                                   first acquire block after off
seq_off_commit_m4, _default,       off from the boundary after the second acquire
_m8_t15                            block at L = 1024, with a tone at 0.1234 fs and
                                   noise, and QUAL_LIM 1 committed in off cycle 99:
                                   CFGP clear in off, no BLK cause in the first
                                   acquire block after off, no RTL assertion (m4 in
                                   the ci suite)
seq_off_commit_acquire_m4,         the same with the commit in off cycle 349 and
_default, _m8_t15                  acquire requested in cycle 399, then four
                                   acquire blocks with the committed limit (full
                                   suite)
seq_clip_acquire_m4                persistent clipping in acquire with TIMEOUT 4:
                                   every commit frozen as clipped, TOFS and TOUT at
                                   the fourth frozen commit and not the third, the
                                   phase held in offset with no second TOUT, no
                                   count for the entry commit of an acquire request
                                   from acquire or for a factory load commit, and a
                                   track request leaves the phase with the skew loop
                                   frozen as clipped
seq_tout_quiet_m4                  the input goes silent in the first gain block:
                                   with TIMEOUT 6, TGAIN and TOUT at the sixth quiet
                                   commit and not the fifth; AUTO enters track when
                                   the tone returns, TGAIN kept; a quiet offset
                                   phase with TIMEOUT 0 never times out
seq_tout_det_m4                    an fs/8 tone from the first skew block freezes
                                   every commit as det_odd: with TIMEOUT 5, TSKEW
                                   and TOUT at the fifth commit, the first skew
                                   commit (on the gain block) not counted, no track
                                   entry while frozen, track once the tone moves
trim_tlat_zero_m4                  CONFIG.TLAT 0 with every DLY 0 and a DAC latency
                                   of 4 frames: the block uses the floor of 4, the
                                   handoff check passes, the jump codes equal those
                                   of trim_acquire_wait_m4, and CONFIG reads back
                                   as written
trim_tlat_dly_default              CONFIG.TLAT 3 with lane 5 delayed by 3 and a DAC
                                   latency of 10 frames: the floor of 10, the
                                   handoff check, channel 2's code within 1 of its
                                   skew, CONFIG and LANE_DLY0 read back as written
regs_test_mode_m4                  ``i_test_mode`` high from before reset through
                                   bypass, acquire with jumps, track at DUTY 2,
                                   hold, off and track again: lockstep clean with
                                   every clock gate open (the gate wrapper's
                                   assertion), RB_CODE of channel 2 within 2 of 10
seq_duty_gates_m4                  check_gates in every cycle of track at DUTY 4 and
                                   2 and of hold and bypass after an estimation
                                   block: the estimator clock open only in estimation
                                   blocks and block cycles 0 to 320 after them, the
                                   guard and trim clock also in block cycles 300 to
                                   320, 7.56 % and 8.75 % of a DUTY 4 period at
                                   L = 1024
trim_track_clamp_k252_s00          set s00 at 252/512 with μ = 1/16 into track: the
                                   step after the track moves of the fourth track
                                   commit clamped on channels 2 and 3 (CLAMP_STAT,
                                   CLAMP cause, COUNT0.CLMP) and the skew settle
                                   window ending unsettled (full suite)
trim_track_drift_k252_s00          the same with DRIFT_LIM of one trim LSB: the moves
                                   rolled back at the next commit to the track-entry
                                   set, the hold, and ROLL every 13 blocks (full
                                   suite)
guard_stop_range_repeat_m4         codes −64 and 63 and channel 1 at 100 trim LSBs
                                   with TRIM_EN clear, past the range that the
                                   specification gives: channel 2's zero relative
                                   write saturated at 2^23 − 1, no code moved, and
                                   with STOP_SIG 0 the events at the commits on track
                                   blocks 0, 3, 8, 17 and 34 with stops of 2 to 32
guard_stop_range_wait_m4           the same loads with RUN_CFG at reset: the stop
                                   waiting at COUNT 0 with one event on the unchanged
                                   tone, and after the tone moves to 37/512 the
                                   fourth block ending it and the next adapting
                                   commit raising a second event with COUNT 128 and
                                   WAIT
guard_quality_drift_lim_s07        the stop of guard_stop_drift_lim_s07 ended by a
                                   tone at 240/512 with DRIFT_LIM 14 trim LSBs and
                                   QUAL_LIM 8: a drift event after the loop lowered
                                   the quality reference, no quality event after the
                                   hold, RUNS 1, and the rollback every 17 blocks
                                   (full suite)
guard_quality_noise_l1024_m4       Gaussian noise at L = 1024 with zero skew and
                                   STOP_HOLD 0 for 5200 track blocks: COUNT1.ROLL
                                   within 12 of the 20 quality events that a rate of
                                   one in 260 checked commits gives, QUAL set, no
                                   wait (full suite)
guard_quality_k1_drift_default     M = 8 at 252/512 from a bypass set, the plant's
                                   skews drifting along the k = 1 pattern with
                                   STEP_LIM 1: no event before the ninth block of the
                                   drift, the event at its commit, and that block
                                   from 0.5 to 3.4 dB below bypass
guard_quality_phase_fs16_m4        a tone at fs/16 + fs/(32L) with zero skew in track
                                   at L = 1024: the quality event at the second track
                                   commit back to the zero set, and the output not
                                   more than 0.5 dB below bypass (known failure)
guard_quality_dc_move_m4           252/512 at −12 dBFS with a common DC moving from 2
                                   to 6 LSBs: no event before, a quality event at the
                                   first block with the new DC back to the set of the
                                   first track block, offsets at zero, and the output
                                   not more than 0.5 dB below bypass
guard_quality_pattern_m4           with STEP_LIM 1, a k = 2 residual at 252/512
                                   taking the reference, then one at k = 1 and 3 with
                                   1.9 times its energy: no event at an SNDR 2.37 to
                                   3.17 dB lower, and a k = 2 residual of the same
                                   SNDR raising an event at its first commit
est_five_tone_mu15_m4              the plant of est_five_tone_m4 loaded with its
                                   final set and 120 Δt LSBs more on channel 3, at
                                   μ = 2^−15: channels 2 and 4 held bit for bit,
                                   channel 3 within 16 loop-state LSBs over 30
                                   blocks, SFDR from 73 to 77 dB, and at 512 Δt LSBs
                                   two loop-state LSBs a block (full suite)
=================================  ==================================================

The changes of the specification to the offset format, the level-stage
dither, the quiet check and the settle rule are covered as follows.

==========================  ===============================================
Rule                        Cases
==========================  ===============================================
Offset with four            model_check (level stage, offset step),
fractional bits             est_five_tone_ofs_m4, guard_config_mid_block,
                            seq_timeout_m4, plan_offset_convergence,
                            regs_pstrb_default (FACT_OFFSET width and sign),
                            hold_factory_*, saturation_*
Quiet check on the mean     model_check, guard_quiet_fs16_m4,
AC power of every channel   guard_quiet_dc_m4, est_track_fs16_m4 (at the
                            reset QUIET_THR), guard_config_mid_block
Settle windows              plan_gain_settle_k096, _k112, _k224 (window
                            mean), plan_settle_moving_m4 (mean per channel
                            below the peak bound), plan_settle_peak_m4 (peak
                            bound), seq_timeout_m4 (window
                            ends and timeout), plan_offset_plausible (a
                            flag held until its window ends)
Level-stage dither          model_check (dither rounding, its mean over the
                            16 values, bypass exact), plan_offset_koff6_m4,
                            plan_offset_gain_one_m4 (full suite),
                            est_five_tone_ofs_m4, and every case with a
                            gain other than 1.0
Offset loop state           model_check (offset step and applied offset),
                            plan_offset_koff6_m4 (KOFF clamp),
                            plan_offset_gain_one_m4 (full suite),
                            regs_loop_pstrb_default (KOFF above 6),
                            regs_reset_default (SETTLE_THR.OFS of 1024),
                            seq_timeout_m4, guard_config_mid_block
Exact quiet check           model_check (alternating codes, a half with
                            fewer frames or none), guard_quiet_dc_noise_m4,
                            guard_quiet_gap_m4, guard_quiet_dc_m4
Settle budget, loads and    plan_settle_k_change_m4 (window end at count
rollbacks                   ≥ K, budget), plan_settle_load_m4 (a load
                            clears the flags and windows), seq_timeout_m4
==========================  ===============================================

The trim handoff rules of the specification (the acquire wait after any
jump, jumps bounded by the bracket after a reversal, the track reverse
latch, the end-stop flag and the STEP_LIM reset) are covered by these cases,
described in the estimator verification note.

==========================  ===============================================
Rule                        Cases
==========================  ===============================================
WAIT after any jump         trim_acquire_wait_m4, trim_acquire_halve_k249_m4
WAIT after a jump cut to    trim_acquire_endstop_wait_m4, trim_end_stop_m4
zero at an end stop
Jumps bounded by the        trim_acquire_halve_k249_m4
bracket (LASTJ, WIDTH)
Track reverse latch (REVL)  trim_track_latch_k249_m4
TRIM_STAT.END on a move     trim_acquire_endstop_wait_m4, trim_end_stop_m4,
shortened to zero, cleared  regs_irq_trim_m4
by a load
STEP_LIM reset 0x2_0000     regs_reset_default, regs_reset_loops_m4,
                            trim_runaway_k252_s00 to _s03
No runaway above the band   trim_runaway_k252_s00 to _s03
==========================  ===============================================

plan_quiet_start writes STEP_LIM 0, because its counts were derived without
a step clamp.

The cases below check the runaway stop. guard_stop_release_s07,
guard_stop_wait_stationary_s07, trim_track_noise_k252_s07 and
trim_track_noise_k251_s11 run in the full suite, which last ran them on
tree 3d7b1a0, and the others in the ci suite. The two trim_track_noise
cases are described in the estimator verification note. A stop after a
quality event alone never waits, so the s07 cases that test the wait after
30 skew-phase blocks
(guard_stop_wait_stationary_s07, guard_stop_glide_band_s07 and
guard_stop_drift_lim_s07) write QUAL_LIM 0 to keep the limit test's stop.

==========================  ===============================================
Rule                        Cases
==========================  ===============================================
Check with trim moves on    guard_runaway_load_m4, guard_stop_relative_m4,
                            trim_track_noise_k252_s07
Check with trim moves off   guard_stop_trim_off_k252_s01, _s03,
                            guard_stop_right_sign_m8_t15
Code walk in track          guard_stop_code_walk_m4, trim_track_noise_k251_s11
Zero relative write         guard_stop_relative_m4 (channel 1 off zero),
                            guard_runaway_load_m4,
                            guard_stop_trim_off_k252_s01, _s03 (codes kept)
Codes past the stated       guard_stop_range_repeat_m4 (the write saturates
range with TRIM_EN clear    and the stops repeat with STOP_SIG 0),
                            guard_stop_range_wait_m4 (the stop waits until
                            the input changes)
Stop length and back-off    regs_stop_length_m4, guard_runaway_load_m4,
                            regs_stop_wait_m4, guard_quality_retry_s07
                            (stops of 4, 8, 16 and 16 at STOP_CAP 2)
Clean count                 regs_stop_length_m4
Wait flag at the event      regs_stop_wait_m4, guard_runaway_load_m4,
                            regs_stop_length_m4 (clear with STOP_SIG 0),
                            regs_quality_m4, guard_quality_retry_s07 (clear
                            after a quality event alone)
Reference at the first      guard_stop_wait_back_off_m4 (DUTY 0 and 1, a
stopped commit only         quiet first commit), regs_stop_wait_m4,
                            guard_stop_wait_gap_m4
Signature commits only      guard_stop_wait_quiet_m4 (quiet, clipped and
                            ofs_implausible blocks), guard_stop_wait_run_m4
LOG table and σ             model_check (LOG, λ and σ against doubles),
                            guard_stop_wait_level_m4 (σ over 19 dB of level)
σ follows the frequency     guard_stop_wait_level_m4,
and not the level           guard_stop_wait_glide_m4, guard_stop_release_s07
Reference follows steps     guard_stop_wait_glide_m4,
up to STOP_SIG              guard_stop_wait_stationary_s07,
                            guard_stop_glide_band_s07
Four changes in a row       guard_stop_wait_run_m4, regs_stop_wait_m4,
                            guard_stop_wait_gap_m4, guard_stop_release_s07,
                            guard_stop_glide_band_s07,
                            guard_stop_mirror_s09,
                            guard_stop_mirror_quarter_bin_s09,
                            guard_stop_drift_lim_s07
Changes in the back-off     guard_stop_wait_gap_m4 (STOP_HOLD 8)
STOP_SIG or RUN_LIM zero    regs_stop_wait_zero_m4, regs_stop_wait_m4
                            (STOP_SIG 0 at the event)
No release on a stationary  guard_stop_wait_stationary_s07,
input                       trim_track_noise_k252_s07, regs_stop_wait_m4
Glide into the band         guard_stop_glide_band_s07 (σ from −352 to −93
                            over 32 blocks, SNDR at bypass)
Mirror about fs/4           guard_stop_mirror_s09 (a wait at 4/512 with
                            r₃ − r₁ of −1.21 trim LSB, a release with −3),
                            guard_stop_mirror_quarter_bin_s09 (a release a
                            quarter of a bin off the mirror)
Stop end with DRIFT_LIM     guard_stop_drift_lim_s07 (a rollback to the
                            event's set every 14 blocks)
Persistent clipping         guard_stop_clip_m4 (no event under a tone at
freezes the skew loop       1.3 times full scale), guard_overrange_burst,
                            seq_clip_acquire_m4
Acquire-entry order         seq_stop_acquire_entry_m4
Load and acquire entry      regs_stop_wait_clear_m4, regs_stop_commit_m4
clear a waiting stop
AUTO and timeout            seq_stop_auto_track_m4, seq_stop_timeout_m4
Register outcomes           regs_stop_commit_m4, regs_stop_length_m4 (RUNS
                            and CMD.CLR), regs_reset_default (RUN_CFG.SIG
                            at 16, QUAL_CFG at 8, STOP_STAT read-only)
STOP cause                  regs_stop_irq_m4, regs_irq_trim_m4 (none with
                            RUN_LIM 0)
RUN_LIM reset per taps      regs_reset_default (23 taps),
                            regs_stop_length_m4 (31 taps),
                            guard_stop_right_sign_m8_t15 (15 taps)
==========================  ===============================================

The cases below test the quality check of the runaway stop. All run in
the ci suite except guard_quality_retry_s07, guard_quality_drift_lim_s07
and guard_quality_noise_l1024_m4, which run in the full suite and last ran
on tree 3d7b1a0. model_check also replays the rule in its closed loops on
every commit record of a run. The specification lets the wrong steps of a
run stay in place for at least one estimation interval (2^DUTY blocks in
track) before the event replaces them, and longer when the first wrong
steps are small, and puts the loss of a run at up to about 0.8 dB before
it is over and 1.6 dB at one commit. guard_quality_retry_s07 therefore
holds the windows of each try to 1.6 dB below bypass and every other window
after the first event to 0.5 dB.

==========================  ===============================================
Rule                        Cases
==========================  ===============================================
U and V                     model_check (U against a sum over the samples in
                            time order with random bad samples and groups,
                            the 56-bit width, V against doubles and at its
                            13-bit ends)
Reference and snapshot      guard_quality_before_event_s07 (the event writes
from the first quality      the set of the first skew-phase block),
block                       regs_quality_m4, model_check
Over, two in a row, or      regs_quality_m4 (past twice QUAL_LIM at once),
past twice QUAL_LIM         guard_quality_retry_s07,
                            plan_reverse_move_k252_s03, guard_image_drift
                            (two in a row), model_check
No check after the first    guard_quality_right_sign_k249_s01 (37 units past
jump of a skew phase        the reference), guard_quality_before_event_s07,
                            model_check
Level moves                 guard_quality_level_m4 (three skipped, the fourth
                            taking the reference), model_check
Reference follows a stop    guard_quality_retry_s07, model_check
Lowered reference and       guard_quality_input_change_s07,
its snapshot                plan_reverse_move_k252_s03 (events that go back
                            to the best set), model_check
Event set at a quality      guard_quality_input_change_s07 and
event alone                 guard_quality_before_event_s07 (TRIM_EN set),
                            regs_quality_m4 (TRIM_EN clear), model_check
No wait after a quality     regs_quality_m4, guard_quality_retry_s07,
event alone                 model_check
Clean count at a checked    model_check (a right-signed loop settled past
commit that is not over     half of RUN_LIM clears the exponent with the
                            check on and keeps it with the check off)
Clears at a load, any       regs_quality_m4 (load and events), model_check
event, a drift event and    (load, events, acquire entry, and a track entry
an acquire entry            that keeps it), guard_quality_drift_lim_s07 (no
                            event after a rollback from a lowered reference)
False events on noise at    guard_quality_noise_l1024_m4 (events within a
L = 1024                    bound of the rate of one in 260)
Needless events on an       guard_quality_dc_move_m4 (common DC),
input change                guard_quality_phase_fs16_m4 (a tone near fs/16
                            in track, known failure)
Slow patterns seen weakly   guard_quality_pattern_m4 (up to 3 dB worse than
                            the reference on M = 4 with no event),
                            guard_quality_k1_drift_default (a k = 1 drift on
                            M = 8)
QUAL_LIM 0 off              guard_quality_off_s07, regs_quality_m4, the s07
                            cases of the wait, model_check
STOP_STAT.QUAL              regs_quality_m4 (set by the check, kept through
                            CMD.CLR and a load, cleared by the limit test),
                            guard_quality_off_s07 (clear)
QUAL_CFG reset, readback    regs_quality_m4 (a commit in the measured block
and shadow commit           is too late for its commit), regs_reset_default
Tries on the same input     guard_quality_retry_s07
Input change in track       guard_quality_input_change_s07, guard_image_drift
Quality and limit event     guard_quality_cover_limit_m4 (STOP_STAT.QUAL
at one commit               clear, WAIT set, ROLL counted)
Over flag cleared, kept     guard_quality_cover_over_m4 (a checked commit
across an unchecked         under the limit clears it, QUAL_LIM 0 for one
commit and across level     block and two level moves keep it, and a block
moves, level count          back at the old level clears the level count)
cleared
==========================  ===============================================

A quality event with TRIM_EN clear whose codes differ from the snapshot's
is exercised by model_check and by no directed top-level case, and the
56-bit saturation of U cannot be reached by any input.

guard_quality_phase_fs16_m4 stays in as a known failure. Its quality event
goes back to the zero set as the specification states, but the gain loop,
which the stop does not pause, reads the same phase-dependent statistics in
track and takes the output to 15.89 dB against a bypass of 73.13 dB.

guard_quality_before_event_s07 and guard_stop_before_event_s07 stay in as
known failures. No commit of the acquire skew phase is checked after its
first jump, so the first track block of set s07 at 252/512 is measured with
the set that acquire left and reads 12.91 dB against a bypass of 23.12 dB
before the event at the commit that reports on it. The specification keeps
the acquire skew phase out of the check, and the windows after the event
are at bypass.

unit_guard_m4, _m8 and _m16 check the same rules at the unit against the
testbench's reference, with directed blocks for the limit in both signs,
the saturation test, both event sets, a code walk, the stop length, the
clean count, an event at an acquire entry and a load during a stop. They
also check the LOG table and σ against their definitions, and the release
with a clipped or quiet first stopped commit, steps of exactly STOP_SIG,
four changes in a row, changes in the back-off, STOP_SIG or RUN_LIM zero,
track with DUTY above zero, and the clears by a load and an acquire entry.

Requirements map
----------------

Every target and corner case of the requirements, and the special values
and limits of the specification, are mapped below to the cases, unit
configurations and proofs that check them. Every case named here contains
the check given beside it. Lockstep means the comparison of every port in
every cycle and of every APB read with the model, which every case has, so
a row names it only when nothing else checks the item. A row that says
"not tested" gives the reason.

A row for a target also gives the measured figure and the command that
measured it. The release RTL is rtl/ tree bf0295e, and ``bash .ci/run``
passed on it at commit c25e2fa (see Status). A figure of a single
case marked ``make test`` was measured in the ``bash .ci/run`` of commit
5f8f8f7 on tree 3d7b1a0 (see Status), and the run on bf0295e passed the same
checks. Full-suite cases were run one at a time with ``python3
dv/run_tests.py --suite full NAME``, and a figure from one of them names its
tree. Tree ddb5746 is from before the quality check of the runaway stop.

Tree bf0295e differs from 3d7b1a0 in the DTSAT cause, which it raises only
for a channel whose own nonzero step or trim move leaves its loop state at
a limit, and in the guard's DTSAT status field, with their assertions and
two cover points. It also limits two quality-limit assertions of
mth_guard_stop to estimation blocks.

Estimator and builds
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Requirement
     - Tests
     - Check
   * - Differenced adjacent-channel products, M correlators and R'ss
     - unit_xcorr_solve_m4, _m8, _m16, est_config_boundary,
       est_overrange_gaps
     - sums against mth_est_model in every block of the unit testbench, and
       RESULT_LO, RESULT_HI and RESULT_CNT reads at the top level
   * - Γ by the cyclic-shift rule with channel 1 as the reference
     - unit_xcorr_solve_m4, _m8, _m16
     - Γ·N = M·I
   * - Γ⁻¹ of the reference paper for M = 4 (required test value)
     - unit_xcorr_solve_m4
     - N equals four times the paper's Γ⁻¹
   * - Γ⁻¹ and μ by shifts and adds, R'ss by leading-one detect and a 64-entry
       reciprocal table
     - unit_xcorr_solve_m4, _m8, _m16
     - steps over μ, R'ss classes and rounding ties against the model.
       That no divider is used is a property of the RTL source, not a test
   * - Block update Δt[j+1] = Δt[j] − μΓ⁻¹d/R'ss
     - est_single_tone_default, est_single_tone_m16
     - RB_DT_STATE within 3000 and 4000 loop LSBs of the double model
   * - One time-shared solver datapath that steps through the channels in
       each block
     - unit_xcorr_solve_m4, _m8, _m16, mth_formal_order
     - the step of every channel against the model, and every block-end
       result in place by DECIDE_CYCLE for every L (proved at M = 4)
   * - Δt signed 18 bits in units of T (LSB 2^−19 T)
     - regs_pstrb_default, hold_factory_VARIANT, commit_even_*,
       commit_odd_*
     - FACT_DT sign extension, lockstep with the factory Δt applied, and
       ``check_ideal`` within 150 LSBs with Δt 40·1024 against code 40
   * - μ = 2^−k with k from 0 to 15
     - est_llog16_m4 (k = 15 and 0), sweep_ci_* (4),
       est_five_tone_m4 (6), est_five_tone_mu15_m4 (15, full suite)
     - RB_DT_STATE within 12 LSBs of two steps of 2^−15 of the plant skew,
       and within 0.002 T of the plant skew after one block at k = 0. On the
       five tones at k = 15 a residual of 120 Δt LSBs held within 16
       loop-state LSBs over 30 blocks, with an SFDR of 74.94 dB on rtl/ tree
       3d7b1a0 (``python3 dv/run_tests.py --suite full
       est_five_tone_mu15_m4``)
   * - L from 2^10 to 2^16
     - est_config_boundary (2^10 to 2^12), est_llog16_m4 (2^16 in acquire
       and track), regs_pstrb_default (LLOG clamp)
     - RESULT_CNT equal to the block's own L
   * - Default build of M = 8, IN_W 12 and 23 taps
     - bypass_default, regs_reset_default
     - ``check_latency`` at LAT 20, BUILD read as 0x0D17_0C08
   * - M = 4, 8 and 16 at two lanes per channel, IN_W 12 to 14, 15 to 31 taps
     - bypass_VARIANT and hold_factory_VARIANT on every variant of the Builds
       table but m4_t23, which runs est_five_tone_m4_t23 (IN_W 14 on m8_t15
       and m16_t19, 13 on m4_w13 and m8_t27)
     - check_bypass, check_latency, lockstep with factory coefficients
   * - Differentiator with CSD coefficients and no general multiplier,
       usable to 0.45 fs
     - unit deriv configurations
     - bit-exact against the formula, and tones from 0.01 to 0.46 fs within
       the largest relative error of the Differentiator coefficients
       document. That no general multiplier is used is a property of the
       RTL source, not a test
   * - Optional x'' stage
     - hold_factory_VARIANT, hold_factory_nox2_default, reset_x2_gated_m4,
       unit skew and skew_nox2 configurations
     - lockstep with x'' on, off and gated
   * - 48-bit saturating correlator sums
     - unit_xcorr_solve_m4, _m8, _m16
     - saturation and recovery. No top-level case reaches it (see Coverage)

Interfaces and datapath
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Requirement
     - Tests
     - Check
   * - 16 lanes of 12 bits with overrange in, 16 lanes of 16 bits out
     - bypass_default and every bypass_VARIANT
     - check_bypass (code times 2^(16 − IN_W) and its tag, LAT cycles later)
   * - No backpressure, 16 samples accepted and delivered every cycle
     - every bypass_VARIANT, and every case for APB
     - check_full, check_latency, and ``o_pready`` high in the first access
       phase of every access outside reset (lockstep)
   * - Valid gaps
     - gaps_default, est_overrange_gaps, reset_m16, random_*
     - lockstep under ``gap`` and ``gaps``
   * - Overrange tags and saturation
     - saturation_default, saturation_m4, guard_overrange_burst
     - check_bypass tags, lockstep of ``o_ovr``
   * - Lane alignment and rotation map
     - bypass_align_m4, _m16, bypass_dly2_m4, bypass_dly3_m4,
       bypass_dly3_default, align_change_m4, _m16, regs_dly_m4
     - check_bypass under ``misalign``, latency LAT + DLY per lane, DLY clamp
   * - Channel M of cycle k − 1 paired with channel 1 of cycle k
     - unit_xcorr_solve_m4, _m8, _m16
     - y(0) pairing across cycles
   * - Offset, gain, x − Δt·x' − ½Δt²·x'', rounding, saturation, one latency
     - hold_factory_*, saturation_*, commit_even_*, commit_odd_*, model_check,
       unit skew configurations
     - lockstep, check_ideal within 150 LSBs, model_check against doubles
   * - A pair with an overrange sample is excluded
     - guard_overrange_burst, est_overrange_gaps
     - RESULT_CNT of every correlator
   * - One channel group per cycle in track
     - est_track_fs16_m4, guard_overrange_burst
     - loop state within 0.002 T of the plant skew, counts per burst

Loops, guard, trim and sequencing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Requirement
     - Tests
     - Check
   * - Gain and offset against channel 1, sign-data LMS with shift steps
     - plan_offset_convergence, plan_offset_koff6_m4, plan_gain_coupling,
       plan_gain_track_fs16, plan_offset_gain_one_m4 (full suite)
     - RB_OFFSET and RB_GAIN exact or within stated bounds of the plant
   * - Start-up order offset, gain, skew, with each loop settled first
     - seq_timeout_m4, seq_settle_k_zero_m4, plan_settle_load_m4,
       est_five_tone_m4
     - SEQ_STATUS reads, ``wait_phase``
   * - Freeze on quiet input
     - guard_zero_mid_block, guard_dc_mid_block, guard_quiet_*
     - FREEZE_STAT quiet, COUNT0, RB equal to the loaded set
   * - Freeze on low \|R'ss\|
     - guard_rss_low_m4
     - FREEZE_STAT rss_low
   * - Detectors at the M critical frequencies
     - guard_tone_fs8, guard_tone_fs8_default, guard_fs8_acquire_m4,
       unit guard_det configurations
     - FREEZE_STAT det_odd, det_even and HITS, DET cause, ``o_irq``
   * - Per-block step limit
     - regs_irq_guard_m4, trim_runaway_k252_*, trim_track_clamp_k252_s00
       (full suite)
     - CLAMP_STAT, CLAMP cause, COUNT0, and the skew settle window marked by
       the clamp after a track move near fs/2
   * - Windowed drift limit
     - plan_snapshot_after_hold, plan_drift_static_skew, guard_image_drift,
       guard_window_zero_m4, guard_stop_drift_lim_s07,
       trim_track_drift_k252_s00 and guard_quality_drift_lim_s07 (full
       suite)
     - COUNT1 rollbacks, RB within DRIFT_LIM of the loaded set, and after a
       stop that ends in track RB equal to the event's set. Above the band
       a DRIFT_LIM of one trim LSB rolls back every track move, ROLL every
       13 blocks
   * - Last-good snapshot, exact rollback and its interrupt
     - regs_irq_guard_m4, plan_snapshot_after_hold, guard_window_zero_m4,
       mth_formal_guard, mth_formal_bank
     - ROLL cause, ``o_irq`` and HOLD, and the exact rollback proved
   * - 7-bit signed trim code per channel with a nominal LSB of T/512
     - trim_end_stop_m4, regs_irq_trim_m4, commit_even_*, commit_odd_*
     - code held at −64 and at 63, and ``check_ideal`` within 150 LSBs with
       code 40 and Δt 40·1024 against the plant's code/512 T
   * - Acquire jump by the whole integer part of Δt
     - trim_acquire_wait_m4, trim_acquire_halve_k249_m4
     - expect_trim after every jump
   * - Track move of one LSB after a programmed count
     - plan_drift_static_skew (count 4), trim_count_zero_m4 (count 0),
       trim_track_latch_k249_m4
     - expect_trim, COUNT1 moves, ``check_reverse``
   * - Δt drops by the nominal step on the frame where the analog change lands
     - commit_even_*, commit_odd_* (TLAT 5 to 33), trim_tlat_zero_m4,
       trim_tlat_dly_default (the latency floor), every case whose codes
       move, mth_formal_handoff, mth_formal_commit
     - handoff check and both proofs
   * - End stop holds and flags
     - trim_end_stop_m4, trim_acquire_endstop_wait_m4, regs_irq_trim_m4
     - TRIM_STAT.END, END cause, ``o_irq``, code held at −64 or 63
   * - Runaway stop above the differentiator band
     - the cases of the runaway stop table in Test plan, unit_guard_m4,
       _m8, _m16, mth_formal_guard
     - STOP cause, STOP_STAT, SEQ_STATUS.STOP, RB and ``o_trim_code`` after
       an event, the zero relative write and the stop counter proved
   * - Quality check of the runaway stop
     - the cases of the quality check table in Test plan, model_check
     - STOP_STAT with QUAL, QUAL_CFG, ``o_trim_code`` after an event, windows
       against bypass, and every commit against the model
   * - Modes off, bypass, acquire, track and hold
     - seq_off_acquire_m4, bypass_hold_boundary_default,
       regs_collisions_default, seq_request_collision_m4
     - STATUS.BMODE, BLOCK_COUNT, ``o_valid`` in off
   * - One estimation block in 2^n in track
     - seq_duty_track_m4, mth_formal_duty
     - SEQ_STATUS.EST and the BLK cause in every block, and progress proved
   * - Idle estimator, solver and guard logic kept from toggling
     - seq_duty_gates_m4, unit_clk_gate
     - ``check_gates``: in every cycle of track at DUTY 4 and 2, and of
       hold and bypass, the estimator clock is open exactly in estimation
       blocks and the 321 cycles after them, and the guard and trim clock
       also in block cycles 300 to 320, so no register of these units is
       clocked in the other blocks. At DUTY 4 and L = 1024 that is 7.56 %
       and 8.75 % of the cycles, as the rule gives, on rtl/ tree 3d7b1a0.
       Operand isolation at the inputs of the gated units is not checked,
       and the clock gates are not proved
   * - APB4, shadow sets committed only at block boundaries
     - regs_*, regs_collisions_default, mth_formal_commit
     - read values and the collision table, and the commit frame proved
   * - Factory load and readback
     - hold_factory_*, plan_factory_load_track, guard_tone_fs8
     - RB and ``o_trim_code`` equal to the FACT registers
   * - Status and interrupts
     - regs_irq_guard_m4, regs_irq_trim_m4, regs_count_clear_m4,
       seq_timeout_m4, regs_stop_irq_m4, regs_stop_commit_m4
     - IRQ_RAW, IRQ_EN, expect_irq

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 22 27 27

   * - Target
     - Tests
     - Check
     - Measured
   * - Bypass five-tone SFDR of 26.4 dB within 1 dB, M = 4
     - sfdr_fivetone_m4
     - ``sfdr 8192 25.4 27.4``
     - 26.43 dB (``make test``)
   * - Five-tone SFDR of 85 dB within 512 blocks of reset, M = 4
     - est_five_tone_m4, est_five_tone_ofs_m4
     - ``sfdr 65536 85 200`` after 510 boundaries
     - 89.03 and 89.97 dB at block 510, through the offset, gain and skew
       phases into track, with 12 trim handoffs in each (``make test``)
   * - Five-tone SFDR on the 23-tap M = 4 build (reported)
     - est_five_tone_m4_t23 (full suite)
     - the same line, a known failure
     - 81.84 dB at block 510 on tree ddb5746 (``python3
       dv/run_tests.py --suite full est_five_tone_m4_t23``)
   * - Single-tone sweep, every eighth k on four sets, within 3 dB of zero
       skew, never below bypass
     - sweep_ci_* (112 cases)
     - ``bypass_sndr`` against the plant formula, ``sndr`` from the
       zero-skew reference less 3 dB with ``above_bypass``
     - 112 of 112 within, 71.50 to 73.98 dB, 249/512 included, every point
       at least 11.44 dB above its bypass SNDR (``make test``)
   * - The same at coherent tones with every register at reset
     - plan_gain_settle_k096, _k112, _k224
     - skew phase reached, ``sndr`` from the zero-skew reference less 3 dB
     - 94.34, 77.65 and 93.44 dB (``make test``)
   * - The same above the differentiator band, 249 and 252/512
     - trim_runaway_k252_*, plan_reverse_move_k249_*, _k252_*
     - the same lines, with a bypass margin of 0.5 dB at 252/512, no end
       stop and no saturation in trim_runaway_k252_*, ``check_reverse`` in
       plan_reverse_move_*
     - no end stop and no saturation in trim_runaway_k252_*, with s00 and
       s02 within (73.17 and 73.40 dB), s01 at 62.07 dB and s03 at 24.91 dB
       (0.04 dB below bypass). 7 of 8 plan_reverse_move cases within (72.60
       to 74.88 dB) and k252_s03 at 26.48 dB. Three known failures (``make
       test``)
   * - The same with 0.5 LSB of noise, not more than 0.5 dB below bypass
     - trim_track_noise_k252_s07, trim_track_noise_k251_s11 (full suite),
       guard_stop_before_event_s07, guard_quality_before_event_s07
     - ``sndr ... above_bypass 0.5``, and for k252_s07 also the zero-skew
       limit, a known failure
     - 23.11 dB against a bypass of 23.12 dB, and 24.21 dB against a
       bypass of 23.80 dB, on tree 3d7b1a0 (``python3 dv/run_tests.py
       --suite full trim_track_noise_k252_s07``, then the same with
       trim_track_noise_k251_s11). Set s07 misses the target in the first
       track window after acquire, 12.91 dB against a bypass of 23.12 dB,
       a known failure, and the 14 windows after the quality event read
       23.11 to 23.12 dB (``make test``, guard_stop_before_event_s07 and
       guard_quality_before_event_s07)
   * - The same on 20 sets at 249 to 252/512 in the double model
     - ``dv/scripts/double_model.py --grid`` (outside CI)
     - none more than 0.5 dB below bypass, no end stop and no saturation
     - with the release rule and 400 track blocks, the six points with an
       event end at their bypass figure or 0.01 dB below it, and every
       other point as under the counter stop. With 120 track blocks the
       counter stop left none more than 0.5 dB below bypass, the worst s12
       at 252/512 with 0.5 LSB of noise, 0.30 dB below (``python3
       dv/scripts/double_model.py --grid --k 249 250 251 252 --sets s00 …
       s19 --preset reverse --track-blocks 400``, and ``--track-blocks
       120 --stop-sig 0``, each with ``--noise 0`` and ``--noise 0.5``).
       The model is not the RTL, and its figures are those of the
       specification (Loop gain above the differentiator band)
   * - Full grid, 252 frequencies with 20 sets, misses listed
     - ``make sweep``, ``make sweep-summary``
     - the set tables in dv/sweep (see Full sweep)
     - sets s00 to s07 on tree 3d7b1a0, 1,875 of 1,880 judged points
       within and none below bypass (see Sign-off runs). s07 misses at
       251/512 (23.15 dB) and 252/512 (23.12 dB), each equal to its bypass
       figure, because its loop reads the wrong sign there and the stop
       holds the output. Past the capture range near fs/2 they
       miss at 252/512 on s01 (59.70 dB) and s03 (24.98 dB, bypass
       24.95 dB), both against 70.33 dB, and after a late acquire jump at
       56/512 on s02 (68.40 dB against 70.40 dB, see Full sweep). ``make
       sweep MTH_SETS=NAME`` for each set, then ``make sweep-summary``.
   * - Fixed latency of at most 24 cycles
     - every bypass_VARIANT, regs_dly_m4
     - check_latency (LAT 15 to 22), DLY_MAX of 2 on the M = 4 builds
     - 20 cycles on the default build and 22 on M = 4 with 31 taps, lane
       delays limited to 2 (``make test``, bypass_default, bypass_m4 and
       regs_dly_m4)
   * - Power of estimator, solver, guard and trim at most 10 % in track at
       duty 1/16, from OpenSTA ``report_power`` on the routed netlist with
       the five-tone VCD
     - ``make power``
     - the estimator, solver, guard and trim rows of the Units table under
       Power over the sum of every instance
     - not measured. mth_guard_det has no layout, and the other 13 units
       give 1.213 of 27.223 mW, 4.45 % without it (see Power, Result)

Correctness and proofs
~~~~~~~~~~~~~~~~~~~~~~

The proofs and the random simulation of ``make formal`` passed on the
release RTL in the ``bash .ci/run`` of commit c25e2fa in 273 s. The times
of single proofs under Formal proofs, Results are of tree 3d7b1a0.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Requirement
     - Tests
     - Check
   * - C++ plant that evaluates each tone at the skewed instant, applies
       gain, offset and the trim delay with its latency and ±0.5 LSB
       nonlinearity, then quantizes
     - model_check, commit_even_*, commit_odd_*
     - plant samples within 0.5 LSB of a direct evaluation, and the trim
       DAC model with an INL of up to half a trim LSB at TLAT 5 to 33
   * - Sub-ADCs, trim DACs and the downstream DDC as testbench models
     - dv/plant, every case; ddc_bypass_m4, ddc_acquire_k201_s01
     - the plant models the sub-ADCs and the trim DACs, and the DDC model
       takes the output stream in the ddc cases (see Downstream DDC). The
       harness takes every output sample into the lockstep comparison and
       the records, and it never holds the stream, which has no
       backpressure
   * - SFDR and SNDR computed with NumPy from coherent records
     - every case with an ``sfdr`` or ``sndr`` line, sfdr_fivetone_m4
     - spectrum.py on the recorded samples (see Spectrum rule), and the
       reference paper's bypass figure reproduced, 26.43 dB against 26.4 dB
       (``make test``)
   * - Per-block d, R'ss and Δt equal the bit-accurate model
     - every case that reads RESULT or RB registers
     - lockstep of those reads. The model's Δt also enters every output
       sample, but d and R'ss are compared only when a case reads them, not
       in every block
   * - The same within a stated quantization bound of the double model
     - ``dv/scripts/double_model.py`` (outside CI), est_single_tone_default,
       est_single_tone_m16
     - d, R'ss and step bounds in every block of the script's own
       bit-accurate chain, not of the RTL, and loop state bounds in the two
       cases
   * - Corrected output matches the model sample for sample
     - every case
     - lockstep of ``o_data``, ``o_ovr`` and ``o_valid``
   * - Total applied skew across a handoff within the trim nonlinearity
     - every case whose codes move
     - handoff check. A move within three boundaries of a LOAD write is
       counted as ``handoffs_skipped`` and not checked. Within the bound at
       all 651 checked handoffs of the ci cases, with 45 skipped (``make
       test``)
   * - Handoff alignment
     - mth_formal_handoff, mth_formal_commit
     - unbounded proofs at M = 4 (``make formal``)
   * - Commit only at block boundaries
     - mth_formal_commit
     - unbounded proof at M = 4 (``make formal``)
   * - Exact rollback
     - mth_formal_guard, mth_formal_bank
     - unbounded proofs at M = 4 (``make formal``)
   * - No adaptation while frozen
     - mth_formal_guard
     - unbounded proof at M = 4 (``make formal``)
   * - Runaway event writes zero relative correction, stop counter steps
       and clears
     - mth_formal_guard
     - unbounded proof at M = 4 (``make formal``)
   * - Duty-cycle progress within its bound
     - mth_formal_duty
     - unbounded proof at M = 4 (``make formal``)
   * - State bank rules for commits, loads, rollbacks, updates and the Δt
       rounding
     - mth_formal_bank
     - unbounded proof at M = 4 (``make formal``)
   * - Block timer progress, a boundary within G + 2^16 cycles
     - mth_formal_timer
     - unbounded proof at M = 4 (``make formal``)
   * - Block-end results before the decision, for every L and with off
       blocks
     - mth_formal_order
     - unbounded proof by pdr at M = 4 (``make formal``)
   * - Track order, no block ends in track before the first commit of a
       track entry or a factory load
     - mth_formal_entry
     - unbounded proof at M = 4 (``make formal``)
   * - Each proven property also run as concurrent SVA in Verilator
     - mth_formal_tb
     - 2,000,000 random cycles over seven wrappers with no assertion
       failure (``make formal``). The track order of mth_formal_entry has
       no concurrent form (see Formal proofs, Random simulation)

Corner cases and reset
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Corner case
     - Tests
     - Check
   * - Tone at 0.125 fs, the guard holds the last-good values
     - guard_tone_fs8 (track), guard_fs8_acquire_m4 (acquire from reset),
       guard_tone_fs8_default (M = 8, even k)
     - FREEZE_STAT, RB and ``o_trim_code`` equal to the last-good set, SNDR
       equal to bypass
   * - The same at the reset DET_THR, in acquire
     - guard_fs8_acquire_reset_m4, guard_fs16_reset_default (both
       full suite)
     - ``sndr`` not below the bypass figure of the plant. Held at 46.09 and
       72.23 dB on tree ddb5746, each equal to its bypass figure
       (``python3 dv/run_tests.py --suite full guard_fs8_acquire_reset_m4``,
       then the same with guard_fs16_reset_default)
   * - Image-coincident set, 373/2048 moved to 312/2048, drift limits hold
     - guard_image_drift
     - RB within DRIFT_LIM of the loaded set over 60 blocks. Not tested
       after convergence: the case starts from a factory load close to the
       converged set, not from a converged run
   * - Input falling to zero or to DC in mid-block
     - guard_zero_mid_block, guard_dc_mid_block, guard_quiet_dc_m4,
       guard_quiet_gap_m4
     - quiet freeze of that block only, RB equal to the loaded set, COUNT0
   * - Trim at an end stop
     - trim_end_stop_m4, trim_acquire_endstop_wait_m4, regs_irq_trim_m4
     - as in the end-stop row above
   * - μ or L written in mid-block
     - est_config_boundary, guard_config_mid_block
     - RESULT_CNT of each block equal to its own L, offset readback
   * - Overrange bursts on one channel
     - guard_overrange_burst, est_overrange_gaps, saturation_*
     - counts, clipped and frames freezes, COUNT0
   * - Persistent clipping in acquire
     - seq_clip_acquire_m4
     - offset phase held, TOFS and TOUT at the TIMEOUT-th frozen commit, left
       by a track request
   * - Phase timeout under persistent freeze
     - seq_clip_acquire_m4, seq_tout_quiet_m4, seq_tout_det_m4,
       seq_stop_timeout_m4
     - the timeout flag and TOUT at exactly the TIMEOUT-th counted commit in
       the offset, gain and skew phases, no count for an entry or load commit,
       TIMEOUT 0 never
   * - Off entered at the boundary after an estimation block
     - seq_off_block_end_m4 (track), seq_off_acquire_end_m4 (acquire)
     - RESULT_CNT equal to L in the first estimation block after off, and
       the loop state within 0.002 T of the plant skew. Both passed in
       ``make test``
   * - Reset alone, in mid-traffic, and an access in the first cycle after it
     - reset_traffic_default, regs_reset_loops_m4, est_reset_mid_block,
       reset_m16
     - register values and lockstep after each reset
   * - No transfer accepted in reset
     - reset_strict_default, reset_short_default, reset_two_cycles_m4
     - ``o_pready`` low from the first reset cycle, outputs cleared from
       the second
   * - Random initial state
     - every case
     - Verilator random initial values seeded from the case

Rules of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Rule
     - Tests
     - Check
   * - SETTLE_K of 0 acts as 1
     - seq_settle_k_zero_m4
     - each phase settles on its first counted commit
   * - TRIM_COUNT of 0 acts as 1
     - trim_count_zero_m4
     - a move at each of the first two commits with trim enabled
   * - WINDOW of 0 acts as 1
     - guard_window_zero_m4
     - a walk past DRIFT_LIM over 20 blocks does not roll back, a jump rolls
       back to the set of the block before
   * - Factory load and drift event at one commit
     - guard_load_jump_m4, guard_load_drift_m4
     - no ROLL cause or count, no hold, ADAPT zero, RB equal to FACT
   * - Factory load and runaway event, or a running stop, at one commit
     - regs_stop_commit_m4, regs_stop_wait_clear_m4
     - no STOP cause or RUNS count, STOP_STAT COUNT, WAIT and EXP cleared
   * - Runaway event at the commit of an acquire entry
     - seq_stop_acquire_entry_m4
     - STOP and RUNS set, SEQ_STATUS.STOP and STOP_STAT.WAIT clear, the skew
       loop adapting
   * - RUN_LIM of 0 turns the check off, STOP_HOLD of 0 gives no stop
     - regs_irq_trim_m4, regs_stop_length_m4
     - DTSAT with no STOP cause, events with STOP_STAT.COUNT at zero
   * - STOP_SIG or RUN_LIM of 0 ends a waiting stop at a zero counter
     - regs_stop_wait_zero_m4, regs_stop_wait_m4
     - STOP_STAT.WAIT and SEQ_STATUS.STOP clear at the commit on the first
       block with the new value, the next commit adapting, and no WAIT at an
       event with STOP_SIG 0
   * - DTSAT only from a commit whose nonzero step or trim move leaves a
       loop state at −2^23 or 2^23 − 1
     - regs_dtsat_load_m4, regs_dtsat_load_default (full suite),
       regs_dtsat_exact_m4, regs_dtsat_frozen_m4, regs_irq_trim_m4,
       guard_stop_range_repeat_m4, model_check
     - DTSAT from a step that lands on the limit and from one that clips
       there, none from a load onto the limit, from channel 1 held there
       or from a frozen or stopped loop at the limit, and CLAMP_STAT.SAT
       following the state
   * - COMMIT served in off
     - seq_off_commit_m4, seq_off_commit_default and _m8_t15 (full suite),
       seq_off_commit_acquire_m4, _default, _m8_t15 (full suite)
     - CFGP clear in off, the committed QUAL_CFG taken by the first block
       after off, no RTL assertion, and the sums of the block before off
       never stored
   * - Hardware increment and CMD.CLR in one cycle
     - regs_count_clear_m4, unit_regs_status_m4, _m8
     - COUNT0 keeps only the increment at the top level. RUNS reading 1
       after a runaway commit, with STOP_STAT.COUNT, WAIT and EXP taking the
       commit's values, is checked at the unit only
   * - Other collisions of the interface specification
     - regs_collisions_default, regs_fact_edge_default, regs_pstrb_default
       (CTRL with byte 0 disabled), seq_request_collision_m4,
       guard_config_mid_block, est_config_boundary, reset_traffic_default
     - the outcome of each row
   * - LLOG, KOFF, KGAIN and DLY clamps, ROT modulo LANES
     - regs_pstrb_default, plan_offset_koff6_m4, regs_loop_pstrb_default,
       regs_dly_m4, regs_reset_default
     - read values
   * - Offset spur at least 6 dB under −85 dBc
     - plan_offset_koff6_m4, plan_offset_gain_one_m4 (full suite)
     - RB_OFFSET exact (``make test``), and the spur itself by calculation,
       −98.5 dBc at fs/4 with k_off up to 6 against −80.5 dBc for a
       whole-LSB offset (specification, Level stage)
   * - Reset RUN_LIM above every right-signed loop on the shipped builds
     - guard_stop_right_sign_m8_t15, regs_reset_default,
       regs_stop_length_m4, ``dv/scripts/double_model.py --grid --preset
       reset --run-rule off`` (outside CI)
     - no event at τ/g on 15 taps, the reset reads per taps. In the double
       model on 20 sets at 249 to 252/512, no event with trim moves on
       (largest \|w\| 68.0, 76.0 and 105.0 trim LSBs against 88, 104 and
       120 for 31, 23 and 15 taps). With trim moves off none on 31 and 23
       taps (81.4 and 93.5), and one set on 15 taps (126.2 against 120),
       listed in the README's Known issues
   * - A stop ends when the input changes, and the loop adapts again with
       no register write
     - guard_stop_release_s07 (full suite), regs_stop_wait_m4,
       guard_stop_wait_gap_m4, guard_stop_wait_run_m4
     - the stop ends at the fourth signature commit of the new tone, and
       ``sndr`` within 3 dB of zero skew after the tone moves to 97/512:
       67.14 dB on tree 3d7b1a0 against a limit of 64.10 dB (``python3
       dv/run_tests.py --suite full guard_stop_release_s07``)
   * - A stop on a stationary input keeps waiting
     - guard_stop_wait_stationary_s07 (full suite), guard_stop_wait_level_m4,
       guard_stop_wait_glide_m4
     - STOP_STAT at COUNT 0 with WAIT and one event, SEQ_STATUS.STOP set, and
       in the full-suite case ``sndr`` not more than 0.5 dB below bypass:
       23.11 dB on tree 3d7b1a0 against a bypass of 23.12 dB (``python3
       dv/run_tests.py --suite full guard_stop_wait_stationary_s07``)
   * - A tone that glides from above the band into it by less than
       STOP_SIG per commit keeps the stop waiting
     - guard_stop_glide_band_s07
     - STOP_STAT at COUNT 0 with WAIT and no new event while σ climbs from
       −352 to −93 in 32 steps, and ``sndr`` from 0.5 dB below to 1 dB
       above bypass at 224/512: 24.14 dB against a bypass of 24.14 dB
       (``make test``). A step to 97/512 then ends the stop at the fourth
       block
   * - A jump from 252/512 to the mirror 4/512 keeps the stop waiting while
       \|r₃ − r₁\| is below about 1.4 trim LSB, and a tone off the mirror
       moves σ by about 46 units a bin
     - guard_stop_mirror_s09, guard_stop_mirror_quarter_bin_s09
     - with r₃ − r₁ of −1.21 trim LSB σ reads −478 and then −492, the stop
       waits with no new event, and ``sndr`` lies from 0.5 dB below to 1 dB
       above bypass: 57.80 dB against a bypass of 57.80 dB (``make
       test``). With −3 trim LSB the same jump ends the stop at the fourth
       block, and so does a tone a quarter of a bin below the mirror
       (σ = −505)
   * - With DRIFT_LIM set, a stop that ends in track restarts from zero
       relative correction, and a DRIFT_LIM below the relative skew rolls
       the loop back to the event's set at every window
     - guard_stop_drift_lim_s07
     - DRIFT_LIM of 4 trim LSBs against relative skews of −18.4 and +14.2
       trim LSBs: a drift event (ROLL, not STOP) at the sixth adapting
       commit after the stop ends, RB equal to the event's set during the
       hold, the same every 14 blocks, and ``sndr`` not more than 0.5 dB
       below bypass: 31.07 dB against a bypass of 31.42 dB (``make
       test``)
   * - Codes that software keeps past the stated range with TRIM_EN clear
     - guard_stop_range_repeat_m4, guard_stop_range_wait_m4
     - the zero relative write saturated at 2^23 − 1 with the codes kept,
       the stops repeating with their back-off at STOP_SIG 0, and at the
       reset STOP_SIG the stop waiting until the input changes
   * - Counters and the phase counter stop at 0xFFFF
     - unit_regs_status_m4, _m8, unit_pwrseq_m4, _m8
     - FRZ, CLMP, ROLL and MOVE hold at 0xFFFF and RUNS at 255 over further
       counted commits, and MOVE both lands on 0xFFFF and would pass it. The
       phase counter holds at 0xFFFF in every phase, TOUT is set once at the
       commit that takes it to TIMEOUT 0xFFFF and never again after it is
       cleared, a TIMEOUT lowered below the counter is not reached, and
       TIMEOUT 0 never times out. The unit benches run short blocks; at the
       top level the saturation needs about 67 million cycles and is not run
   * - BLOCK_COUNT wraps after 2^32 boundaries
     - not tested
     - out of reach in simulation
   * - TRIM_LAT below 2·(2 + max DLY)
     - trim_tlat_zero_m4, trim_tlat_dly_default
     - the handoff check with the DAC model at the floor (4 and 10 frames),
       CONFIG.TLAT read back as written
   * - Every clock gate open while ``i_test_mode`` is high
     - regs_test_mode_m4, unit_clk_gate
     - lockstep through every mode with ``i_test_mode`` high, and the clock
       gate wrapper's assertion that the gate is open in test mode. The unit
       bench checks the wrapper's gated clock against the enable, reset and
       test mode latched in the low phase

Sign-off checks
~~~~~~~~~~~~~~~

The CI figures below come from the ``bash .ci/run`` of commit c25e2fa on
the release RTL, in a fresh clone on 8 cores (see Status). The syntheses,
the gate-level run, the format check and the layouts are of the release RTL
as well, and a figure from another tree names it.

.. list-table::
   :header-rows: 1
   :widths: 24 22 27 27

   * - Check
     - Command
     - Criterion
     - Measured
   * - Verilator -Wall and slang on each shipped build, every waiver with
       a reason
     - ``make lint``
     - the five builds with a source list, waivers next to the code they
       cover and package-wide ones in scripts/lint_waivers.vlt
     - clean on the five builds (51 s together with ``make elab``)
   * - No unintended latch, combinational loop, undriven or multiply
       driven net
     - ``make elab``
     - Yosys on the five builds, and slang on the synthesis view
     - clean on the five builds
   * - Self-checking unit and top-level tests, directed and random on fixed
       seeds, with gaps, overrange and reset under traffic, from random
       initial state, with assertions on
     - ``make test``
     - every ci case and the ci unit configurations, models built with
       ``--assert``, so an RTL assertion fails its case
     - 314 passed, 0 failed, 7 known failures, 603 s
   * - CI in about half an hour
     - ``bash .ci/run``
     - wall time of every stage
     - 17 min 4 s beside one power replay. Lint and elaboration took
       51 s, ``make test`` 603 s, ``make coverage`` 7 s and the mutants
       358 s, one after the other, and the proofs ran beside them in 273 s
   * - 90 % of the lines and branches of the RTL, every exclusion with a
       reason, and the cover points
     - ``make coverage``
     - see Coverage
     - 97.4 % of lines, 98.4 % of branches, 48 of 48 cover points
   * - Proofs at M = 4, each property also run as concurrent SVA
     - ``make formal``
     - status PASS for every proof, and the random simulation clean
     - 8 proofs unbounded and 2,000,000 simulated cycles clean, 273 s
   * - One-line RTL faults, every one killed or proved equivalent, at most
       two waived
     - ``make mutants MUTANT_UNITS=ci``
     - see Mutation testing
     - 71 rows, 66 killed, 5 proved equivalent (m37, m39 and m63 with eqy,
       m44 and m78 with mcy), none waived, 358 s
   * - Full-size design synthesized and timed at 320 MHz, APB4 on the same
       clock
     - ``make synth``, ``make synth MTH_BUILD=m4``
     - setup slack before placement at WC
     - M = 4 has 375,815 cells and +419.0 ps with no failing endpoint
       (syn/results/synth_m4.txt), and the default build 610,797 cells and
       +422.1 ps with no failing endpoint (syn/results/synth_default.txt),
       both on the release RTL
   * - Every net routed, no router DRC violation, no negative setup or hold
       slack at WC and BC, with minimum and maximum delays on every port
     - ``make pnr MTH_UNIT=<unit>``
     - one unit at a time at M = 4 (see the README), syn/constraints.sdc
       with ``-min`` and ``-max`` input and output delays
     - 13 of the 14 layout units pass on the release RTL, each with 0
       unrouted and 0 DRC (see Layout). The worst setup slack is +22.1 ps
       at WC in mth_regs and the worst hold slack +5.6 ps at BC in
       mth_correct_level. mth_guard_det does not route, a miss after two
       attempts
   * - Every timing exception with a reason
     - syn/constraints.sdc
     - section RESET AND TEST MODE of the file
     - one false path, from i_rst_n and i_test_mode, in reports before
       placement only, with its reason in the file
   * - Synthesized netlist from X in Icarus leaves reset with every
       control output known, and passes one top-level test
     - ``make gls``
     - see Gate-level simulation
     - pass on the M = 4 netlist of the release RTL, with reset from X,
       47 valid bypass output cycles at LAT 22 and the ID, BUILD and CTRL
       reads
   * - RTL formatted with Verible
     - ``make format-check``
     - ``verible-verilog-format --verify`` on every file of rtl/
     - clean on the release RTL
   * - Every design review finding covered by a test or a run
     - the design review's Findings table
     - a covering test named in every row
     - every row names tests that exist: cases, unit configurations,
       proofs or RTL assertions. The ci cases among them ran on the release
       RTL.
       The full-suite cases ran last on tree 3d7b1a0, except
       est_five_tone_m4_t23 (A7), guard_fs8_acquire_reset_m4 and
       guard_fs16_reset_default (H2) on tree ddb5746. D12 is covered by
       model_check alone, because no port shows it. Every case of M1 to M5
       except guard_track_band_hold_m4 and seq_offset_noncoherent_m4 is a
       known failure for its bypass margin
   * - A check that cannot run fails
     - dv/run_tests.py, dv/formal/run_formal.sh, dv/coverage.py,
       ``make gls``, ``make power``
     - a missing tool or file, a crash and a timeout each fail the target
     - as described in Running, Coverage, Power and Gate-level simulation
       and in Formal proofs
   * - A new failing test stays in the suite with a line and a reason
     - dv/tests/known_failures.txt
     - ``KNOWN`` only for a listed check no more than 1 dB worse than its
       figure, ``FIXED`` when a listed test passes
     - 24 lines. Nine are for the capture range and the wrong sign near
       fs/2, the weak fs/8 tone, the 23-tap build and L4
       (est_five_tone_m4_t23, guard_det_weak_fs8_m4,
       guard_stop_before_event_s07, guard_quality_before_event_s07,
       guard_quality_phase_fs16_m4, plan_reverse_move_k252_s03,
       trim_runaway_k252_s01 and _s03, trim_track_noise_k252_s07). The
       other 15 are for design review M1 to M5 (guard_track_band_fs16_m4,
       _sweep_m4, _fs32_default, _kgain15_m4 and _clip_m4,
       seq_offset_noncoherent_clean_m4, guard_near_fs4_acquire_m4,
       _acquire_l8192_m4 and _track_m4, guard_near_fs8_track_m4, and
       est_track_plain_m4, _default, _duty0_default, _m16 and
       _l8192_default)

Gate-level simulation
---------------------

We simulate the synthesized netlist of the target build (M = 4, 31 taps,
DERIV2 = 1) in Icarus Verilog with the ASAP7 RVT cell models of the OpenROAD
flow. Icarus skips the specify blocks of the models, so the run is zero delay.
Every register starts at X, and reset is held for six cycles with the stream
and APB idle.

The testbench checks that:

* ``o_pready`` is low in reset, and ``o_valid``, ``o_data``, ``o_ovr``,
  ``o_trim_code`` and ``o_irq`` are zero from the second reset cycle on
* ``o_valid``, ``o_pready``, ``o_pslverr``, ``o_irq`` and ``o_trim_code`` are
  known from the first cycle after reset, and ``o_prdata`` is known in every
  read access phase and zero outside one
* in bypass, 48 input cycles of known codes (the extreme codes, then a ramp)
  with one gap leave on the same lanes multiplied by 16, with ``o_ovr`` equal
  to ``i_ovr`` and ``o_valid`` high exactly LAT = 22 cycles after each valid
  input cycle
* ID reads 0x4D54_4810, BUILD reads 0x091F_0C04 and CTRL reads 1.

Expected values are computed in the testbench from the specification. A
missing tool, cell model or netlist, a compile error and a run past 20 minutes
fail the check.

The netlist comes from ``make synth MTH_BUILD=m4``, and ``make gls`` runs the
check. ``GLS_NETLIST`` selects another netlist.

=========  ===========  ======  =======  ==========  ======
Build      Cells        Cycles  Compile  Simulation  Result
=========  ===========  ======  =======  ==========  ======
M = 4      375,815      80      30 s     91 s        pass
=========  ===========  ======  =======  ==========  ======

The row is the netlist of the release RTL (tree bf0295e) from ``make synth
MTH_BUILD=m4``, run with ``make gls`` on a machine shared with layout jobs.
Reset took 6 cycles and the run 74, with 47 valid output cycles
(376 samples) and the three reads. The x'' stage runs on a gated clock, so
a zero-delay run of a correcting mode could race it. We have not run the
netlist with timing, in a mode other than bypass or with APB writes.

Open points
-----------

* A trim DAC that applies a code TRIM_LAT frames after the frame leaving
  ingress in the cycle the code appears is causal only when the affected
  sample has not been taken yet, that is for TRIM_LAT of 2·(2 + max DLY) or
  more. The block floors TRIM_LAT there whatever CONFIG.TLAT holds, and the
  plant's DAC model needs a latency of 4 or more.
* The subtracted x'' term is right for derivatives at the nominal instant,
  which holds when the neighbours of a sample are close to their nominal
  instants. When every channel has the same skew, as after the uniform
  factory load of the commit cases, the differentiator sees a uniformly
  sampled stream, its outputs are the derivatives at the skewed instant,
  and the residual is Δt²·x'' instead of zero. This is why those cases
  keep a 150 LSB bound, and why model_check compares against
  s(t) − Δt·s'(t) − ½Δt²·s''(t) at the skewed instant t.
* BLOCK_COUNT wraps after 2^32 boundaries, which no test reaches.

Status
------

``bash .ci/run`` of commit c25e2fa passed on the release RTL (rtl/ tree
bf0295e) in a fresh clone with an empty HOME on 8 cores in 17 min 4 s,
beside one power replay. The stages printed these wall times, and the
package installation took the rest:

==============================  =======
Stage                           Wall
==============================  =======
``make lint elab`` (-j 8)       51 s
``make test``                   603 s
``make coverage``               7 s
``make mutants``                358 s
``make formal``, beside them    273 s
==============================  =======

``make test`` ended with 314 passed, 0 failed and 7 known failures. The
314 are 291 of the 298 ci cases, model_check, regs_header_check and the 21
unit configurations of the ci suite. Coverage was 97.4 % of lines, 98.4 %
of branches and 48 of 48 cover points. The mutant stage ran the 71 rows,
66 killed and 5 proved equivalent, none waived, and the eight proofs
passed. A run of commit 351e44d, with the same RTL and tests, passed with
the same counts in 67 min beside two layouts.

Each known failure missed only the figure line that it is listed for. The
figures below were measured on tree 3d7b1a0, most of them in the ``bash
.ci/run`` of commit 5f8f8f7, which also gives the figures of single ci
cases in these notes:

================================  ================================================
Case                              Figure
================================  ================================================
guard_det_weak_fs8_m4             SNDR 51.49 dB, limit 70.13 dB
guard_quality_before_event_s07    SNDR 12.91 dB in the first track window,
                                  bypass 23.12 dB
guard_quality_phase_fs16_m4       SNDR 15.89 dB, bypass 73.13 dB
guard_stop_before_event_s07       SNDR 12.91 dB in the first track window,
                                  bypass 23.12 dB
plan_reverse_move_k252_s03        SNDR 26.48 dB, limit 70.33 dB
trim_runaway_k252_s01             SNDR 62.07 dB, limit 70.33 dB
trim_runaway_k252_s03             SNDR 24.91 dB, limit 70.33 dB
================================  ================================================

The full-suite cases below were run with ``python3 dv/run_tests.py --build
DIR --suite full NAME``, the first five on tree 3d7b1a0 and the last three
on tree ddb5746, which is from before the quality check:

=================================  =============  ==============================
Case                               Result         Figure
=================================  =============  ==============================
guard_stop_release_s07             pass           SNDR 67.14 dB, limit 64.10 dB
guard_stop_wait_stationary_s07     pass           SNDR 23.11 dB, bypass 23.12 dB
trim_track_noise_k252_s07          known failure  SNDR 23.11 dB, bypass 23.12 dB
trim_track_noise_k251_s11          pass           SNDR 24.21 dB, bypass 23.80 dB
guard_quality_retry_s07            pass           try windows down to 21.63 dB,
                                                  bypass 23.12 dB
guard_fs8_acquire_reset_m4         pass           SNDR 46.09 dB, bypass 46.09 dB
guard_fs16_reset_default           pass           SNDR 72.23 dB, bypass 72.23 dB
est_five_tone_m4_t23               known failure  SFDR 81.84 dB, limit 85 dB
=================================  =============  ==============================

Each known failure there also missed only its listed figure line. The
full-suite cases of the design review's findings ran on tree 3d7b1a0, with
their figures in its Findings table. The bypass and hold_factory cases of
m4_t15, m8_t27 and m16_t19 and the unit configurations of the full suite
have no run on the release RTL. Lint of the harness sources and
BLOCK_COUNT past its wrap have not been run on any revision.

Release figures
---------------

These are the figures of release 1.0 beyond the requirement targets of the
Requirements map, and the detail behind its known issues. The release RTL is
rtl/ tree bf0295e, and a figure measured on an earlier tree names it.

Loops, guard and stop
~~~~~~~~~~~~~~~~~~~~~

Rows with ``make test`` come from the ``bash .ci/run`` of commit 5f8f8f7 on
tree 3d7b1a0 (see Status). The double-model rows run the algorithm's model,
not the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 20 36 22

   * - Quantity
     - Target
     - Measured
     - Command
   * - Five-tone SFDR from reset, M = 4, 31 taps
     - 85 dB within 512 blocks
     - 89.03 dB at block 510, through the offset, gain and skew phases into
       track, 12 trim handoffs
     - ``make test`` (est_five_tone_m4)
   * - Five-tone SFDR from reset, plant offsets at the worst rounding point
       of a whole-LSB offset
     - 85 dB within 512 blocks
     - 89.97 dB at block 510
     - ``make test`` (est_five_tone_ofs_m4)
   * - Worst offset spur against one five-tone carrier, M = 4
     - at least 6 dB under −85 dBc
     - −98.5 dBc at fs/4 by calculation (k_off up to 6), against −80.5 dBc
       for a whole-LSB offset
     - specification, Level stage
   * - Five-tone SFDR from reset, M = 4, 23 taps
     - reported
     - 81.84 dB at block 510 on tree ddb5746
     - ``python3 dv/run_tests.py --suite full est_five_tone_m4_t23``
   * - Single tones above the differentiator band from reset, 252/512
     - no runaway, within 3 dB, not more than 0.5 dB below bypass
     - no end stop and no saturation on any set. 2 of 4 sets within 3 dB
       (73.17 and 73.40 dB), s01 62.07 dB, s03 24.91 dB (0.04 dB below
       bypass)
     - ``make test`` (trim_runaway_k252_*)
   * - The same with 0.5 LSB of noise, set s07
     - not more than 0.5 dB below bypass
     - the loop reads the wrong sign and the runaway stop holds the output
       at 23.11 dB, 0.01 dB below bypass, on tree 3d7b1a0
     - ``python3 dv/run_tests.py --suite full trim_track_noise_k252_s07``
   * - The same set from acquire into track, the first 15 track windows
     - not more than 0.5 dB below bypass
     - missed for the first window only, 12.91 dB against a bypass of
       23.12 dB, measured with the set that acquire left before the quality
       event at that commit. The 14 windows after it read 23.11 to 23.12 dB
     - ``make test`` (guard_quality_before_event_s07,
       guard_stop_before_event_s07)
   * - Tries on the same wrong-signed input, set s07, STOP_HOLD 4
     - stop windows within 0.5 dB of bypass, try windows within the about
       1.6 dB that the specification admits
     - stop windows 23.11 to 23.12 dB, try windows down to 21.63 dB
       (1.49 dB below bypass), each try ended by a quality event with the
       back-off doubled, on tree 3d7b1a0
     - ``python3 dv/run_tests.py --suite full guard_quality_retry_s07``
   * - A loop that reads the right sign above the band, with acquire jumps,
       249/512, set s01, 0.5 LSB of noise
     - no quality event, within 3 dB of zero skew
     - no event, 67.00 dB
     - ``make test`` (guard_quality_right_sign_k249_s01)
   * - Input changes in track: s07 calibrated at 97/512, then 252/512, then
       97/512 again
     - every window at least bypass less 0.5 dB, calibration kept
     - at least 22.08 dB above bypass in every window. The move back raises
       a quality event that writes the best set, 53.46 dB against a bypass
       of 31.4 dB until the loop adapts again
     - ``make test`` (guard_quality_input_change_s07)
   * - A level drop of 7 dB with a skew step at 251/512
     - no quality event, the loop goes on
     - no event, the loop state within 10 % of τ/g 24 commits later
     - ``make test`` (guard_quality_level_m4)
   * - Code walk in track, 251/512, 0.5 LSB of noise, set s11, 120 track
       blocks
     - not more than 0.5 dB below bypass
     - 24.21 dB against a bypass of 23.80 dB on tree 3d7b1a0. A stop on
       the loop state alone lets the codes walk to 38 and 54 and end
       11.4 dB below bypass in the double model
     - ``python3 dv/run_tests.py --suite full trim_track_noise_k251_s11``
   * - Recovery without software: s07 at 252/512 stops in track, then the
       tone moves to 97/512
     - within 3 dB of zero skew, no register write
     - 67.14 dB against a limit of 64.10 dB on tree 3d7b1a0
     - ``python3 dv/run_tests.py --suite full guard_stop_release_s07``
   * - A waiting stop after a limit event on inputs that do not end it: a
       tone that glides into the band (QUAL_LIM 0), the mirror 4/512
     - the output at its bypass quality
     - 24.14 dB against a bypass of 24.14 dB after a glide from 252/512 to
       224/512, 57.80 dB against 57.80 dB at 4/512. A quarter of a bin off
       the mirror ends the stop
     - ``make test`` (guard_stop_glide_band_s07, guard_stop_mirror_s09,
       guard_stop_mirror_quarter_bin_s09)
   * - Double model with the limit test alone (QUAL_LIM 0), 20 sets at 249
       to 252/512, with and without 0.5 LSB of noise, acquire then 120
       track blocks
     - none more than 0.5 dB below bypass
     - none (worst s12 at 252/512, 0.30 dB below), no end stop and no
       saturation
     - ``python3 dv/scripts/double_model.py --grid --k 249 250 251 252
       --sets s00 … s19 --preset reverse --track-blocks 120 --qual-lim 0
       --noise 0`` (and ``--noise 0.5``)
   * - Right-signed loops against the reset RUN_LIM (double model, 20 sets,
       249 to 252/512, reset values)
     - no event on any shipped build
     - none with trim moves on (largest \|w\| 68.0, 76.0 and 105.0 trim
       LSBs against 88, 104 and 120 for 31, 23 and 15 taps). With trim
       moves off none on 31 and 23 taps (81.4 and 93.5), one set on 15 taps
       (126.2 against 120)
     - ``python3 dv/scripts/double_model.py --grid --preset reset
       --run-rule off --qual-lim 0 [--trim-off] --taps 31`` (23, 15)
   * - Acquire then track at 249 and 252/512
     - within 3 dB, no code moved back
     - 7 of 8 within (72.60 to 74.88 dB), 252/512 s03 26.48 dB
     - ``make test`` (plan_reverse_move_*)
   * - Tone at a critical frequency from reset (fs/8 on M = 4, fs/16 on
       M = 8)
     - guard holds the last-good set
     - held, 46.09 and 72.23 dB on tree ddb5746, equal to bypass
     - ``python3 dv/run_tests.py --suite full guard_fs8_acquire_reset_m4
       guard_fs16_reset_default``
   * - A weak tone at fs/8 (1/200 of the power) beside a tone at 97/512,
       from reset
     - within 3 dB of zero skew
     - missed, 51.49 dB against a limit of 70.13 dB (15.63 dB above
       bypass)
     - ``make test`` (guard_det_weak_fs8_m4)
   * - Gain settle at coherent tones 96, 112 and 224/512, reset thresholds
     - skew phase reached, within 3 dB
     - all three (94.34, 77.65 and 93.44 dB)
     - ``make test`` (plan_gain_settle_*)
   * - Trim handoff, total applied skew
     - change within the DAC nonlinearity
     - within the bound at every handoff of every test that moves a code
     - ``make test`` (handoff check)

Sign-off runs
~~~~~~~~~~~~~

The release RTL is rtl/ tree bf0295e, and every run below is of it.

.. list-table::
   :header-rows: 1
   :widths: 22 20 36 22

   * - Quantity
     - Target
     - Measured
     - Command
   * - Cells, M = 4 target build
     - none stated
     - 375,815 (u_correct 82,410, u_deriv2 62,496, u_deriv 60,702,
       u_xcorr 40,753, u_guard_det 39,323, u_gainoff 28,116, u_guard
       22,275, u_regs 14,285, u_pwrseq 8,702, u_solve 7,586, u_ingress
       5,827, u_trim 3,331)
     - ``make synth MTH_BUILD=m4`` (table syn/results/synth_m4.txt)
   * - Worst setup slack before placement, M = 4
     - ≥ 0
     - +419.0 ps at WC from i_paddr to o_prdata, no failing endpoint
     - ``make synth MTH_BUILD=m4``
   * - Cells and setup slack before placement, default build
     - ≥ 0
     - 610,797 cells (u_correct 163,526, u_deriv 91,142, u_xcorr 80,006,
       u_deriv2 76,625, u_gainoff 52,892, u_guard_det 44,793, u_guard
       41,746), +422.1 ps at WC, no failing endpoint, in 97 minutes beside
       layouts
     - ``make synth`` (table syn/results/synth_default.txt)
   * - Gate level, M = 4 netlist from X
     - control outputs known after reset, one test
     - pass with reset from X, 47 valid bypass output cycles (376 samples)
       at LAT 22, ID, BUILD and CTRL reads, 30 s compile and 91 s
       simulation
     - ``make gls``
   * - Layout at 320 MHz, M = 4
     - every net routed, no DRC, no negative slack at WC and BC
     - 13 of the 14 layout units pass (see Layout). mth_guard_det does not
       route after two attempts
     - ``make pnr MTH_UNIT=<unit>``
   * - Power in track at duty 1/16
     - estimator, solver, guard and trim at most 10 %
     - no share, because mth_guard_det has no layout. The 13 other units
       sum to 27.223 mW, of which the estimator (mth_xcorr 0.588,
       mth_gainoff 0.371), the solver (0.050), mth_guard (0.180) and trim
       (0.024) take 1.213 mW, 4.45 %. mth_pwrseq draws 0.123 mW with its
       settle windows clocked 6.69 % of the window (dv/power/summary.txt)
     - ``make power``, ``make power-summary``
   * - Formal, M = 4
     - proofs complete
     - 8 proofs unbounded (timer, handoff with trim moves, bank, commit,
       exact rollback, frozen blocks and the runaway stop's write and
       counter, duty cycle, block-end order for every L with off blocks,
       track order) and the 2,000,000-cycle twin simulation clean
     - ``make formal``
   * - Coverage of the RTL by the ci cases
     - 90 % of lines and branches
     - 97.4 % of lines, 98.4 % of branches, 48 of 48 cover points
     - ``make coverage``
   * - Mutants
     - every one killed, at most two waived
     - 71 rows, 66 killed, 5 proved equivalent (m37, m39 and m63 with eqy,
       m44 and m78 with mcy, each from any power-up state), none waived
     - ``make mutants MUTANT_UNITS=ci``
   * - CI
     - about 30 minutes
     - passed in one piece in 17 min 4 s on commit c25e2fa in a fresh
       clone with an empty HOME, on 8 cores beside one power replay (see
       Status)
     - ``bash .ci/run``
   * - RTL formatted with Verible
     - clean
     - clean on the release RTL
     - ``make format-check``

These runs have not been made on the release RTL: the layout and power
replay of mth_guard_det, so the power share, and sets s00 to s19 of
``make sweep``.

Layout
~~~~~~

The block is past 40,000 cells, so it is laid out one unit at a time at
M = 4, from syn/config.mk and syn/constraints.sdc. The skew stage and both
differentiators are laid out as one lane each, and the block holds eight
lanes of each.

Every data port of a unit is timed against core_clock, the clock on i_clk.
A unit with an i_ctl_clk port (mth_pwrseq, whose three settle windows run
on that gated control clock) also gets ctl_clock on it, with the period and
edges of core_clock. The control clock is a branch of i_clk, so paths
between the two clocks are timed as synchronous.

The minimum input delay is 45 ps for a unit on i_clk and 20 ps for a unit
behind one of the clock gates of mth_top (the x'' lanes, mth_xcorr,
mth_solve, mth_gainoff, mth_guard_det, mth_guard, mth_trim and mth_pwrseq,
listed in syn/config.mk). Some unit inputs come from registers of mth_top
that belong to no layout unit (the level, x' and sideband lines of
mth_correct, the active set of mth_correct_skew and the history registers
of mth_deriv), so a source is taken with no clock tree of its own. The
bound is then the fast-corner clock-to-Q of DFFHQx4 (46.2 ps), the only
register cell in every routed unit, which the layout report checks. This
holds only if the top-level clock tree balances the gated branches against
i_clk at the unit clock pins, with the rest of the skew inside the 50 ps
uncertainty. A gate driving its units without buffers would add 35 to 65 ps
at the fast corner, because the clock ports of mth_guard and mth_gainoff
alone load about 10 fF, and the 25 ps that the gated units keep does not
cover that. The same values apply at the slow corner, where they are
conservative (DFFHQx4 clock-to-Q is 92.6 ps there). Outputs have no minimum
delay. Every path into a unit starts at a register or a block port, the
paths from inputs to outputs of mth_pwrseq, mth_guard and mth_regs
included.

After the clock tree, syn/cts_hold.tcl replaces the timing repair of the
flow (SKIP_CTS_REPAIR_TIMING = 1 and POST_CTS_TCL in syn/config.mk). It
allows up to 100 % new buffers against the flow's 20 %, because mth_ingress,
whose 192 data inputs go straight into registers, needs 4,346 hold buffers.
The flow's stage-4 report (4_cts_final.rpt) is written before that repair,
so its hold figures are those of the unrepaired tree. Sign-off reads the
routed design alone.

The report script syn/pnr_report.tcl runs a constraint check on the routed
unit with the check_timing command of OpenSTA. An unclocked register pin,
an unconstrained endpoint, an input or output without a delay, a
combinational loop and a register cell other than DFFHQx4 each fail the
layout, because no slack covers them. A check_timing message that the
script does not know also fails it, and so does a missing SPEF or router
DRC report. The worst slack of each check is taken over every path group,
so the ctl_clock paths of mth_pwrseq count.

Every row comes from ``make pnr MTH_UNIT=<unit>`` and its table
syn/results/pnr_<unit>.txt. A table's key covers the unit as synthesis
elaborates it, every variable that syn/config.mk exports as make evaluates
it for that unit, and the text of syn/constraints.sdc and syn/cts_hold.tcl.
A setting of one unit (the utilization of mth_regs) therefore leaves the
other layouts current, and an edit of either file makes every layout stale.
The flow's own make tracks none of these, so every run starts from an
empty folder, and the key is written into the folder only when the run
passes.
Every table below carries the key of the release RTL with the present
files (``python3 syn/pnr_table.py --print-revision --unit <unit> --build
m4``). Slack is in ps, and the hold buffers are those that the repair
after the clock tree reports in the flow's 4_1_cts.log.

=====================  ======  ========  ===  ========  ========  =======  =======  =======
Unit                   Cells   Unrouted  DRC  Setup WC  Setup BC  Hold WC  Hold BC  Hold buf
=====================  ======  ========  ===  ========  ========  =======  =======  =======
mth_correct_level      35,164  0         0    +43.9     +986.2    +58.2    +5.6     4,759
mth_correct_coef       5,035   0         0    +1261.1   +1581.2   +50.3    +10.0    1,341
mth_correct_skew_lane  6,474   0         0    +957.2    +1433.3   +55.6    +10.0    1,035
mth_deriv_lane         8,300   0         0    +523.2    +1230.1   +78.7    +11.7    0
mth_deriv_lane_x2      7,936   0         0    +500.7    +1224.5   +83.2    +15.1    4
mth_solve              9,292   0         0    +352.1    +1180.3   +69.1    +7.6     1,710
mth_regs               21,052  0         0    +22.1     +424.0    +70.8    +8.7     6,847
mth_xcorr              42,286  0         0    +390.4    +1196.2   +62.2    +6.2     3,246
mth_gainoff            30,734  0         0    +1061.9   +1475.7   +69.9    +7.4     2,903
mth_trim               4,403   0         0    +1032.4   +1469.4   +61.9    +8.7     1,102
mth_ingress            11,496  0         0    +1060.1   +1471.6   +70.8    +6.8     4,346
mth_pwrseq             11,543  0         0    +172.1    +550.9    +47.8    +6.9     2,974
mth_guard              32,021  0         0    +68.8     +513.8    +68.6    +8.2     9,901
=====================  ======  ========  ===  ========  ========  =======  =======  =======

Every unit in the table has 0 register cells other than DFFHQx4 and 0 for
each count of the constraint check. The hold buffers of the ports cost setup
slack on the paths that pass from an input to an output (i_paddr to
o_prdata in mth_regs, i_blk_cfg to o_timeout_set in mth_pwrseq), and
mth_regs keeps +22.1 ps at WC. mth_regs is placed at 30 % utilization and
mth_xcorr and mth_correct_level at 35 %, set per unit in syn/config.mk,
because the buffers arrive after placement. mth_regs did not route at 45 %
(1,665 global-route overflows). On this machine the layouts took 10 to 52
minutes each.

mth_guard_det does not route, a miss after two attempts. With the present
constraints its repair after the clock tree adds 10,312 hold buffers at
45 % utilization and 11,279 at 35 %, and global routing then ends with 24
and 32 overflows. All 26 congested gcells of the second run lie within
11 µm of the left edge of the 122 µm die, on nets of its input ports
(congestion.rpt of the flow). The router proposes
a smaller layer adjustment, which was not tried. The unit has no table.

A syn/constraints.sdc that defines no ctl_clock leaves the settle window
registers of mth_pwrseq without a clock. On such an SDC the check fails the
layout with 926 unclocked register pins and 926 unconstrained endpoints
(``make pnr MTH_UNIT=mth_pwrseq`` on the constraints before the present
minimum delays).

Known issues in detail
~~~~~~~~~~~~~~~~~~~~~~

The specification gives the mechanisms under Runaway stop and Loop gain
above the differentiator band. These notes add the figures we measured.

* Power. ``make power`` replays a unit only from a layout whose recorded
  key equals the key of the unit as synthesis elaborates it now, and a
  table counts only for the rtl/ tree, the case and the layout key it
  names. build/ is not kept, so each unit is laid out again before its
  replay on another machine. A replay of a data path unit took 10 to 40
  minutes on a loaded machine, most of it in the Verilator build and in
  OpenSTA reading the VCD, and an x'' lane writes a VCD of about 6 GB. The
  Verilator build and OpenSTA each read the netlist, so a layout of the
  same key that finished between the two reads would go unseen. The spef
  column says only that the file was read, and the VCD is checked only for
  being written.
* Layout constraints. No layout or timing run of the assembled block
  exists. The minimum input delays hold only if the top-level tree
  balances the branches behind the clock gates against i_clk within the
  uncertainty (see Layout), and the gate delay is in no unit's setup
  timing. No script checks setup across paths that pass combinationally
  through several units (mth_ingress to mth_guard to mth_pwrseq and back
  to mth_ingress). check_timing runs without its multiple-clock and
  generated-clock checks, and the layout tables give no slew, capacitance
  or fanout counts. syn/cts_hold.tcl calls the same repair as the flow's
  own step, which also repairs setup.
* Harness reset. A reset while the handoff check of a trim move is still
  pending fails the run with "applied_dt: frame outside the model's
  history", because the reset clears the model's history. Cases that reset
  after a move wait for the check first (regs_dtsat_trim_m4,
  regs_dtsat_jump_m4).
* Full sweep. On tree 3d7b1a0, 1,875 of the 1,880 judged points of sets
  s00 to s07 are within 3 dB with none below bypass. The misses are
  252/512 on s01 and s03, past the capture range near fs/2, 251 and
  252/512 on s07, where the stop holds the bypass SNDR of a wrong-signed
  loop, and the late acquire jump at 56/512 on s02 (see Full sweep).
* Tones beside (2j+1)·fs/(4M) in track (design review M1 and M2). Each
  half of the track window holds one group, so within a half a channel sees
  such a tone with nearly the same size and alternating sign in every
  cycle. At the frequency itself the two halves are complements and every
  Q_c is equal (design review B1). A tone x·fs/L away turns by Φ = 4πMx
  between the halves, and Q_c then carries a pattern across the channels of
  relative size 2·sin²(Φ/2)/Φ. The pattern is 0.64 at x = 1/32, falls as
  1/(2πMx) and is zero where x is a multiple of 1/(2M). Summing the plant
  tone directly predicts the model's first gain steps to within 1.6 %. The
  offset sums stay small and no detector fires, but the gain loop takes the
  pattern for channel gains and the skew loop steps at STEP_LIM. The
  quality check pauses only the skew loop, and most commits near the band
  are level moves. After a normal acquire and track at DUTY 4
  (guard_track_band_fs16_m4) the output reads 11.42 dB against a bypass of
  37.75 dB. At DUTY 0 (guard_track_band_clip_m4) the raised gains saturate
  the output, and the clipped and quiet reasons freeze every loop, at
  21.11 dB. Hold keeps the calibration (guard_track_band_hold_m4,
  72.04 dB), and KGAIN 15 only delays the loss
  (guard_track_band_kgain15_m4). No DUTY, QUAL_LIM or LLOG setting avoids
  it. Every sweep tone (k/512 fs at L = 4096) falls on a zero of the
  pattern, so the sweep cannot see this. The figures are of tree 3d7b1a0,
  and the table comes from ``python3 dv/run_tests.py --suite full
  guard_track_band_sweep_m4 guard_track_band_fs32_default``, each point
  from reset in track at DUTY 0, 0.9 of full scale and zero mismatch, one
  record after 20 blocks:

  ==================  ============  ============  ===========
  Offset from fs/16   Tone (fs)     SNDR (dB)     Bypass (dB)
  ==================  ============  ============  ===========
  0                   2048/32768    80.76         75.21
  fs/(32L)            2049/32768    18.67         73.13
  fs/(16L)            2050/32768    21.11         73.13
  0.1·fs/L            641/10240     36.79         73.13
  0.2·fs/L            321/5120      29.59         73.11
  fs/(2L)             2064/32768    73.29         73.29
  9·fs/(16L)          2066/32768    49.15         73.13
  fs/L                2080/32768    73.43         73.44
  17·fs/(16L)         2082/32768    45.14         73.13
  2·fs/L              2112/32768    73.81         73.81
  33·fs/(16L)         2114/32768    53.88         73.13
  257·fs/(16L)        2562/32768    69.04         73.13
  fs/(16L), L 8192    8193/131072   20.22         73.13
  M = 8, fs/32        1024/32768    79.51         73.10
  M = 8, + fs/(32L)   1025/32768    22.07         73.13
  ==================  ============  ============  ===========

  In acquire, where the band does not arise, a calibrated loop also loses
  about 6 dB at 257·fs/(16L) and 5.7 dB at 33·fs/(16L) from fs/16 in a
  side run, so part of the loss of those two rows may have another cause.
* Trim INL of the double model. dv/scripts/double_model.py draws the trim
  DAC's INL from the case seed and the INL seed with a hash that differs
  from the harness plant's, which uses the INL seed alone (the plant's
  enable_trim). A double-model run with trim INL therefore does not
  reproduce the DAC of an RTL run, and ``sweep.py --chain`` inherits this.
  The sweep's own bypass figures use dac_inl, which follows the plant. The
  double-model figures in these notes were measured with the hash as it is.
* First track window. Acquire jumps overshoot at g < 1 whichever sign the
  loop reads, so the quality check makes no check after the first jump of
  a skew phase, and a wrong-signed loop is caught at the first track
  commit. The track window measured before that commit is below bypass.
* Retries. A retry on an unchanged input that the loop reads with the
  wrong sign walks the same path again, and the quality check ends it
  after about ten adapting commits, because V rises by about 2 units a
  commit against a limit of 8 that must be passed twice. In the double
  model a try leaves about six track windows more than 0.5 dB below bypass
  (s07 at 252/512, worst 1.34 dB below). The back-off doubles at every such
  event up to STOP_HOLD·2^STOP_CAP = 1024 estimation blocks between tries.
  In the double model a loop can also end acquire on a set whose figure is
  the best seen but whose SNDR is 0.44 dB below bypass (251/512, set s11,
  0.5 LSB of noise), and the quality snapshot then keeps it.
* Capture range near fs/2. In set s03 channels 2 and 3 differ by 21.3 trim
  LSBs against a capture range of about 16 trim LSBs. In
  plan_reverse_move_k252_s03 the quality check returns to the set of its
  best figure, 1.53 dB above bypass. No code reaches an end stop and no
  state saturates in these cases. Two acquire rules were tried. The halving
  rule passed s01 and left s03 0.76 dB above bypass, and the bracket rule
  that replaced it fixes a stall found by the design review but loses s01.
* Wrong sign with noise. trim_track_noise_k252_s07 is listed for its 3 dB
  limit. Its loop reads the wrong sign above the band, and the stop then
  holds the set it goes back to.
* Weak critical-frequency tone. From reset a tone at a critical frequency
  is frozen only when it holds more than 1/64 of the power, and a weaker
  one pulls the skew loop by about ρ·T. In guard_det_weak_fs8_m4 it leaves
  residual relative skews of up to 2.1 trim LSBs. Software must lower
  DET_THR to guard such tones. In track each window half holds one group,
  so a tone at any critical frequency reads as quiet there and freezes
  every loop.
* DRIFT_LIM after a stop. In guard_stop_drift_lim_s07 (DRIFT_LIM 4 trim
  LSBs, QUAL_LIM 0) the rollback repeats every 14 blocks, and the output in
  the hold stays below bypass because the rollback restores the event's
  gains. DRIFT_LIM is off at reset.
* 15 and 17 taps. The reset RUN_LIM assumes relative skews of at most
  0.04 T above the band, and software that owns the codes with trim moves
  off must keep them within the range the specification gives (design
  review I4).
* Drift above the band. After two reversals of a drift the digital Δt
  carries the rest, because a track code does not move back twice, and at
  μ = 1/16 the reset STEP_LIM clamps the step after a move.
* Clipping. Under persistent clipping (fewer than L − L/64 whole frames)
  the clipped reason freezes the offset, gain and skew loops in every
  block, so the acquire offset phase times out (TOFS and the TOUT
  interrupt) and continues. The skew loop keeps the set it had before the
  clipping.
* Cells. The width review of the correction path found that the formats
  need nearly every bit.
* Gate level. Correcting modes and timing-annotated runs of the netlist
  were not done (see Gate-level simulation).
* Repeated code. The ``duplicates`` tool shows the stage counter and ready
  flag of the quality and signature pipelines in mth_guard_stop, the
  block-timer invariants of the formal wrappers and the proof of m78, the
  commit-record fields of the model and of the guard's unit bench, and the
  table-reading loops of dv/power/unit_power.py and dv/scripts/sweep.py.

Coverage
--------

``make coverage`` runs ``dv/coverage.py``. The ci cases run on builds of the
five ci variants with ``--coverage-line`` and ``--coverage-user``, made by
the build function of ``dv/run_tests.py`` in build/coverage. ``make test``
already runs the suite on these builds, so the script first compares
build/coverage/record.txt with the current case files and models and runs
only the cases whose data is missing or stale, through ``run_tests.py
--coverage`` on every core. After ``make test`` in the same tree it runs
none, and alone it runs every ci case. ``--rerun`` runs every case again.
It then merges the data with verilator_coverage into build/coverage
(merged.dat and an annotated copy of each source). The unit testbenches and
model_check add no data, so the figures are those of the top-level cases
alone.

The target fails when line or branch coverage over rtl/ is below 90 %, when
a case leaves no data file, one that cannot be read or one that no longer
matches its case file and model, when a cover point is never hit, or when an
exclusion no longer matches the source. A case that fails its own checks
still adds its coverage, because ``make test`` is where it fails. The script
prints the verdicts that the record holds.

The harness does not write the coverage data, and its Verilator context
never sees the command line, so ``+verilator+coverage+file+`` has no effect.
The script therefore compiles a small hook into its own build of the harness.
It writes the data of a case to data/NAME.dat while the harness deletes the
model. A crash or a timeout leaves no file and fails the target.

We count coverage as follows:

* A line is a source line inside the range of a Verilator line point. It is
  hit when every point that covers it was hit in some instance of some build.
* A branch is one arm of an ``if``, a conditional operator or a ``case``
  item, merged over instances and builds.

Exclusions
~~~~~~~~~~

The script holds the list below, each entry with its reason. mth_pkg.sv is
not excluded and has no coverage point. The harness is C++ and is not
instrumented.

===========================  ==================================================
Excluded                     Reason
===========================  ==================================================
mth_deriv_coef_pkg.sv        generated constant table, read only at elaboration
mth_solve_tab_pkg.sv         generated constant table, read only at elaboration
assertion sections           the ``ifndef SYNTHESIS`` section of every module,
                             which synthesis never sees. The helper functions
                             of its assertions take their failing arm only
                             when an assertion fires.
constant functions           nine in mth_deriv_lane, ten in mth_solve and
                             built_lanes in mth_regs_config, which run only at
                             elaboration for localparams and generate
                             conditions
mth_guard else arms          the else arm of the conditional operator in
                             group_short and group_state, reached only when M
                             is not a multiple of 4 (every build has M = 4, 8
                             or 16)
===========================  ==================================================

Results
~~~~~~~

In the ``bash .ci/run`` of commit c25e2fa on the release RTL, ``make
coverage`` gave 97.4 % of lines, 98.4 % of branches and 48 of 48 cover
points in 7 s. The figures per file below are of the ``bash .ci/run`` of
commit 5f8f8f7 on tree 3d7b1a0, which took the data of ``make test`` for
its 278 ci cases and ran no case itself:

========================  ====================  ====================
File                      Lines                 Branches
========================  ====================  ====================
mth_clk_gate.sv           1 / 1                 2 / 2
mth_correct.sv            22 / 22               10 / 10
mth_correct_coef.sv       26 / 26               12 / 12
mth_correct_level.sv      39 / 43               4 / 6
mth_correct_skew.sv       10 / 10               4 / 4
mth_correct_skew_lane.sv  41 / 41               2 / 2
mth_deriv.sv              4 / 26                0 / 4
mth_deriv_lane.sv         6 / 19                0 / 0
mth_gainoff.sv            91 / 91               68 / 70
mth_guard.sv              218 / 218             106 / 106
mth_guard_bank.sv         54 / 54               23 / 24
mth_guard_det.sv          48 / 48               72 / 72
mth_guard_det_mac.sv      49 / 49               38 / 38
mth_guard_det_quiet.sv    23 / 23               34 / 34
mth_guard_det_scale.sv    15 / 15               16 / 16
mth_guard_stop.sv         97 / 97               101 / 102
mth_ingress.sv            36 / 36               16 / 16
mth_pwrseq.sv             59 / 59               43 / 43
mth_pwrseq_settle.sv      18 / 18               28 / 28
mth_regs.sv               52 / 52               31 / 31
mth_regs_config.sv        147 / 147             68 / 68
mth_regs_status.sv        78 / 78               27 / 28
mth_solve.sv              66 / 66               80 / 80
mth_trim.sv               180 / 180             50 / 50
mth_xcorr.sv              82 / 82               46 / 50
total                     1462 / 1501 (97.4 %)  881 / 896 (98.3 %)
========================  ====================  ====================

The script lists the misses of the four weakest files only. The lines it
shows for mth_deriv, mth_deriv_lane and mth_correct_level lie in constant
functions that are not in the exclusion list (coef_sum and
first_stage_bound, result_bound and result_width, lfsr_back). The four
branches of mth_xcorr are the saturation arms of the 48-bit accumulator
(line 227, three arms) and of the pair count (line 230). The other misses
(two branches of mth_gainoff, a line and a branch of mth_guard, and a
branch each of mth_guard_bank, mth_guard_stop and mth_regs_status) are not
named by the run.

The test plan's cover points are cover properties at the end of the units,
and the target fails when one is never hit. The release RTL has 48, and
the run of c25e2fa hit every one. The 16 of the test plan are these:

==================  ===================================================
Unit                Cover points
==================  ===================================================
mth_guard_det       quiet, det_odd, det_even, ofs_implausible, rss_low,
                    frames, clipped (each in a block's result)
mth_guard           rollback, clamp, end of a post-rollback hold
mth_trim            acquire jump, track move, end stop, blocked reverse
mth_pwrseq          automatic track entry, phase timeout
==================  ===================================================

Power
-----

The power target is a share: in track at DUTY = 4, the estimator, solver,
guard and trim logic may draw at most 10 % of the block's power. The block is
too large to lay out whole, so we measure it one layout unit at a time. Every
unit instance of mth_top gets the activity of its own ports in the five-tone
case, replayed into the routed netlist of its unit, and OpenSTA
``report_power`` then works from the activity of every net of that netlist
rather than from propagated estimates. ``make power`` runs the chain for
every unit whose result is not yet current, writes one table per layout unit
to dv/power/results/<unit>.txt and combines the tables in
dv/power/summary.txt. Both are generated files and are committed, so a run
on another machine replays only what is missing (see Tables).

=========================  ====================================================
Part                       Contents
=========================  ====================================================
dv/power/power_tb.cpp      driver of mth_top with the plant and APB, no model,
                           converging run and recorded run
dv/power/unit_power.py     unit instances, clock ports, trace configuration,
                           per-instance stimulus and replay bench, unit
                           tables and summary
dv/power/run_power.sh      choice of the units to replay, RTL run, replay
                           builds and runs, one OpenSTA run per instance
syn/power.tcl              design, clock periods, parasitics, VCD annotation
                           and report_power of one unit
=========================  ====================================================

Units
~~~~~

The sum runs over the instances below, at the parameters of the M = 4 build.
A unit instantiated N times counts N times, each with its own activity.
POWER_PNR_DIR names the folder with one ``make pnr MTH_UNIT=<unit>`` result
per unit (build/pnr by default), and the routed netlist is 6_final.v of that
result.

=================================  ==================  ========================
Instance under mth_top             Layout unit         Group
=================================  ==================  ========================
u_xcorr                            mth_xcorr           estimator
u_gainoff                          mth_gainoff         estimator
u_guard_det                        mth_guard_det       guard
u_solve                            mth_solve           solver
u_guard (with its state bank)      mth_guard           guard
u_trim                             mth_trim            trim
u_pwrseq                           mth_pwrseq          sequencer
u_regs                             mth_regs            rest of the block
u_ingress                          mth_ingress         rest of the block
u_correct.u_coef, u_level          mth_correct_coef,   rest of the block
                                   _level
u_correct.u_skew.g_lane[0..7]      mth_correct_skew    rest of the block
                                   _lane
u_deriv.g_lane[0..7].u_lane        mth_deriv_lane      rest of the block
g_deriv2.u_deriv2.g_lane[0..7]     mth_deriv_lane_x2   rest of the block
=================================  ==================  ========================

The share is the sum of the estimator, solver, guard and trim rows over the
sum of all instances. The sequencer, which gates their clocks, is listed
apart in the summary and is not in the share. The sum leaves out the wiring
between the units, the clock tree above them, the three clock gates of
mth_top, the level, x' and sideband delay lines and output register that
mth_correct keeps around its three parts, the active set, commit selection
and sideband pipe of u_correct.u_skew, and the input and history registers
of both mth_deriv.

Recorded run
~~~~~~~~~~~~

The driver takes the plant settings and register writes of
est_five_tone_m4.case (five tones, L = 8192, DUTY = 4, auto track, trim on).
A first run from reset lets acquire enter track by itself, waits four track
blocks, captures the live set with CMD.CAPT and reads it back from the RB
registers. A second run from reset, with the same plant and writes, puts that
set into the FACT registers (Δt is the loop state rounded to 18 bits), issues
CMD.LOAD with CMD.COMMIT and requests track. One track block after the entry
it records 2^DUTY track blocks (139,264 cycles). Any 16 consecutive track
blocks hold one estimation block and the work on its result, and the run
fails unless the duty period after the window again shows exactly one.

Verilator traces only the ports of the unit instances (a generated
``tracing_off``/``tracing_on -scope`` file), from reset to the end of the
window, because a netlist replay cannot start from the middle of a run. The
trace of the second run is about 1.6 GB.

Replay
~~~~~~

A clock port of a unit is an input that reaches a CLK pin of its routed
netlist, directly, through the buffers and inverters of the clock tree or
through the ports of a submodule. unit_power.py finds them in the netlist.
mth_pwrseq has two, i_clk and i_ctl_clk (its settle windows), and every
other unit has i_clk alone. The estimator units, the guard, the trim unit,
the x'' lanes and the settle windows sit behind clock gates.

For every instance with a routed netlist, unit_power.py takes from the trace
the inputs of each cycle at the low clock phase, whether each clock port
pulsed after the edge, and the RTL outputs. An instance whose ports differ
in width from its unit's netlist is not replayed and fails. The bench drives
the netlist with the ASAP7 cell models from reset, at zero delay, pulses
each clock port in the cycles where it pulsed in the RTL run, and in every
window cycle compares the netlist outputs with the RTL outputs. One
differing output fails the instance. The bench counts the pulses of each
clock port in the window and dumps every net and cell pin of the netlist
for the window only.

Verilator runs the bench by default. It needs ``--trace-underscore``, or the
cells and nets that synthesis named with a leading underscore get no
activity. Verilator turns the table of the stock ASAP7 flop models into
blocking updates on the clock edge, so a flop fed by another flop can load
the value its source takes on the same edge. The skew lane lost one cycle
of latency on 19 of its 230 flops that way. The Verilator bench therefore
takes the eight plain flops (DFFHQNx1 to x3, DFFHQx4 and their low-phase
twins) from a copy of the sequential models that unit_power.py writes with
nonblocking updates, and keeps every other cell model. Icarus (POWER_SIM=icarus) gives the same report_power figures to
the last digit on mth_trim and also fails an unknown output, but on the
synthesized mth_xcorr netlist (23,000 cells) it ran about 65 cycles per CPU
second, against about 590 for Verilator on the routed one. The Verilator
build of such a unit takes about six minutes.

OpenSTA then reads the WC libraries, the netlist, syn/constraints.sdc with
the clocks propagated, 6_final.spef of the layout if the flow wrote one, and
the VCD with ``read_vcd -scope replay_tb/dut``. Every cell pin must take its
activity from the VCD. OpenSTA takes the activity of clock network pins from
the clock definition and not from the VCD, so syn/power.tcl redefines every
SDC clock of the unit with the mean period of its own replayed pulses
(window length over pulses), high for half the SDC period. Without that the
clock tree and flop clock pins of a gated clock would count at 320 MHz. A
clock other than core_clock that never pulses in the window is removed, and
its pins then take their activity from the VCD, where they stay low.

A missing routed netlist, a unit without a clock port, a replay that fails
or writes no VCD, an SDC clock on a port that is not replayed as a clock, a
core_clock without a pulse, an OpenSTA run that fails or reports fewer
fields, an unannotated pin or an output mismatch each fail ``make power``.
The summary still lists the instances that ran.

Tables
~~~~~~

Unit layouts take hours in all, and build/ is not kept from one machine to
the next, so every result is kept as a generated table. The first line of
each names the command, the generator and the rtl/ tree in the form that
dv/scripts/sweep.py uses. ``make power`` proceeds as follows:

* A unit whose table was made on the current rtl/ tree and case, with every
  instance counted, is skipped. POWER_RERUN=1 replays it anyway.
* Every other unit with a routed netlist in POWER_PNR_DIR is replayed,
  unless the key that its layout recorded differs from the current key of
  the unit (see Layout), and its table is written with a row per instance
  (total, internal, switching and leakage power in mW, the window and the
  replay fields). The pulses field holds the pulse count of a unit with one
  clock port and port=count for each port of a unit with several. A row that
  did not count gives its reason, and a row with a removed clock names the
  port that never pulsed. Units without a usable netlist do not stop the
  others.
* The port trace is built and run again only when the rtl/ tree, the case
  file, the testbench or the traced ports changed, because it is
  deterministic in them.
* The summary step, also run alone as ``make power-summary``, reads every
  unit's table and fails, naming the unit, while a table is missing, was made
  on another rtl/ tree, lacks an instance or a header line, or has a row that
  did not count, and when the tables come from different windows. It still
  writes dv/power/summary.txt with the rows it has and a FAIL line for each
  failure, and the tables already written stay in place. Each row of the
  summary gives the share of window cycles in which its clock pulsed, per
  clock port for a unit with more than one.

``make pnr MTH_UNIT=<unit>`` in the same way writes syn/results/pnr_<unit>.txt
with the cells, unrouted nets, router DRC count, the five counts of the
constraint check (unclocked register pins, unconstrained endpoints, inputs
and outputs without delay, combinational loops), setup and hold slack at WC
and BC, and the wall time of the layout, tagged with the layout key taken at
the start of the run (see Layout). syn/pnr_table.py parses
build/pnr/<unit>/summary.txt for it and fails on a line it does not know.
The wall time is the sum of the Elapsed time lines of the flow's step logs.
The script can be run by hand on an existing layout folder, and it then
records the key of the checkout it runs in unless ``--record`` names the
sources.txt of the layout::

    python3 syn/pnr_table.py --summary build/pnr/<unit>/summary.txt \
      --unit <unit> --command "make pnr MTH_UNIT=<unit>" \
      --out syn/results/pnr_<unit>.txt

Result
~~~~~~

``make power-summary`` fails for mth_guard_det alone, which does not route
(see Layout), so dv/power/summary.txt gives no share. Every other instance
is replayed on the release RTL from its present layout with 0 mismatches
and every pin annotated:

==========================================  ========  ===================
Group                                       mW        Instances
==========================================  ========  ===================
Estimator (mth_xcorr, mth_gainoff)          0.959     2
Solver (mth_solve)                          0.050     1
Guard (mth_guard, mth_guard_det missing)    0.180     1
Trim (mth_trim)                             0.024     1
Sequencer (mth_pwrseq)                      0.123     1
Rest of the block                           25.888    28
Sum without mth_guard_det                   27.223    34
==========================================  ========  ===================

The estimator, solver, guard and trim rows come to 1.213 mW, 4.45 % of the
sum. The last replay of mth_guard_det, on tree 3d7b1a0 from the layout of
the earlier constraints, read 0.220 mW, which would make the share 5.2 %.
The estimator units and the solver count their clock open in 6.48 % of the
window cycles, the guard and trim in 6.69 %. The x' and x'' lanes (8.37
and 8.20 mW for eight each) and mth_correct_level (2.61 mW) draw most of
the rest.

Not measured: gate-level glitches (the replay is zero delay), the BC corner,
and any case other than the five-tone track window.
