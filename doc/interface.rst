Matterhorn-TIADC interface specification
========================================

The block has one clock, one synchronous active-low reset, the sample stream,
the trim DAC codes, an APB4 slave and one interrupt. The arithmetic behind the
ports is defined in the Matterhorn-TIADC specification.

Ports
-----

LANES = 2M. Vectors of samples are packed with lane 0 in the least
significant bits.

=================  ===  ===========  =====================================================
Port               Dir  Width        Meaning
=================  ===  ===========  =====================================================
i_clk              in   1            320 MHz clock, also PCLK
i_rst_n            in   1            synchronous active-low reset, also PRESETn
i_test_mode        in   1            opens every clock gate for scan
i_valid            in   1            input cycle valid
i_data             in   LANES×IN_W   samples, two's complement
i_ovr              in   LANES        overrange per sample
o_valid            out  1            every sample of the output cycle came from a valid
                                     input cycle
o_data             out  LANES×16     corrected samples, zero when ``o_valid`` is low
o_ovr              out  LANES        overrange or saturation, zero when ``o_valid`` is low
o_trim_code        out  M×7          trim DAC code per channel, two's complement
i_psel             in   1            APB4
i_penable          in   1            APB4
i_pwrite           in   1            APB4
i_paddr            in   12           APB4 byte address, bits 1:0 ignored
i_pwdata           in   32           APB4 write data
i_pstrb            in   4            APB4 write strobes
i_pprot            in   3            APB4, ignored
o_prdata           out  32           APB4 read data, zero outside a read access phase
                                     and not defined in reset
o_pready           out  1            equals ``i_rst_n``, so no access completes in reset
o_pslverr          out  1            unmapped address or a reserved mode
o_irq              out  1            level interrupt
=================  ===  ===========  =====================================================

The stream has no backpressure. A sample is accepted in every cycle after
reset, whatever ``i_valid`` is. Input cycles with ``i_valid`` low are gaps and
are handled as described under Ingress in the specification.

Reset
-----

Reset is synchronous. From the first rising edge with ``i_rst_n`` low until
reset ends, ``o_valid`` is low, ``o_data``, ``o_ovr`` and ``o_trim_code`` are
zero and ``o_irq`` is low. ``o_pready`` follows ``i_rst_n`` directly, so it is
low in every reset cycle. Every
register takes its reset value. The first cycle with ``i_rst_n`` high accepts
a stream cycle and the setup phase of an APB access. The aligned stream holds
invalid cycles until the pipeline has filled with input cycles taken after
reset, so ``o_valid`` first rises LAT + max(DLY) cycles after reset at the
earliest.

APB4
----

Every access completes in its first access phase (``o_pready`` high) with no
wait state. ``o_pslverr`` is raised in the access phase for an unmapped
address, for a channel register of a channel that the build does not have,
and for a write to CTRL with a reserved mode in an enabled byte 0. An access with ``o_pslverr``
changes nothing. ``i_pstrb`` masks writes to read-write registers by byte and
applies to the command and write-one-to-clear registers in the same way.
Writes to read-only registers are ignored without an error. Reads of CMD
return zero, and so does the read data of an access with ``o_pslverr``.

Register map
------------

Fields not listed read as zero and ignore writes. Signed fields read back
sign-extended to 32 bits and take their low bits on a write.

=======================  ===========  ======  ========================================
Address                  Name         Access  Contents
=======================  ===========  ======  ========================================
0x000                    ID           RO      block name and release, 0x4D54_4810
0x004                    BUILD        RO      M, IN_W, TAPS, DERIV2
0x008                    CTRL         RW      requested mode
0x00C                    CMD          WO      commit, load and capture requests
0x010                    STATUS       RO      pending requests, block mode
0x014                    BLOCK_COUNT  RO      boundaries since reset that started a block outside off
0x018                    CONFIG       shadow  L, μ, x'' enable, trim latency
0x01C                    ALIGN        shadow  lane rotation
0x020                    LANE_DLY0    shadow  delays of lanes 0 to 15
0x024                    LANE_DLY1    shadow  delays of lanes 16 to 31
0x028                    IRQ_RAW      RW1C    raw interrupt causes
0x02C                    IRQ_EN       RW      interrupt enables
0x030                    LOOP_CFG     shadow  loop shifts, duty, auto track, trim enable
0x034                    SETTLE_CFG   shadow  settle count and phase timeout
0x038                    SETTLE_THR   shadow  offset and gain settle thresholds
0x03C                    SETTLE_SKEW  shadow  skew settle threshold
0x040                    QUIET_THR    shadow  quiet-input threshold
0x044                    DET_CFG      shadow  detector and R'ss thresholds
0x048                    OFS_PLAUS    shadow  largest plausible offset error
0x04C                    STEP_LIM     shadow  skew step limit
0x050                    DRIFT_LIM    shadow  drift limit
0x054                    WINDOW_CFG   shadow  drift window, hold, acquire wait
0x058                    TRIM_CFG     shadow  trim threshold, count and hold-off
0x05C                    SEQ_STATUS   RO      phase, settled and timeout flags
0x060                    FREEZE_STAT  RO      freeze reasons and detector hits
0x064                    CLAMP_STAT   RO      clamp and saturation per channel
0x068                    TRIM_STAT    RO      end stop and reverse block per channel
0x06C                    COUNT0       RO      freeze and clamp counters
0x070                    COUNT1       RO      rollback and move counters
0x074                    RUN_CFG      shadow  runaway limit, back-off and release
0x078                    STOP_STAT    RO      stop counter, wait flag, exponent, runs
0x07C                    QUAL_CFG     shadow  quality limit of the runaway stop
0x080 + 8·i              RESULT_LO    RO      bits 31:0 of block result i
0x084 + 8·i              RESULT_HI    RO      bits 47:32 of block result i, sign-extended
0x100 + 4·i              RESULT_CNT   RO      included frames of block result i
0x200 + 16·c             FACT_OFFSET  RW      factory offset of channel c+1
0x204 + 16·c             FACT_GAIN    RW      factory gain of channel c+1
0x208 + 16·c             FACT_DT      RW      factory Δt of channel c+1
0x20C + 16·c             FACT_CODE    RW      factory trim code of channel c+1
0x300 + 16·c             RB_OFFSET    RO      captured offset of channel c+1
0x304 + 16·c             RB_GAIN      RO      captured gain of channel c+1
0x308 + 16·c             RB_DT_STATE  RO      captured skew loop state of channel c+1
0x30C + 16·c             RB_CODE      RO      captured trim code of channel c+1
=======================  ===========  ======  ========================================

Bit c of a per-channel field is channel c+1, and bits of channels the build
does not have read zero. The counters saturate at 0xFFFF. FREEZE_STAT,
CLAMP_STAT.CLAMP and TRIM_STAT describe the last commit after an estimation
block and hold at other commits, except that TRIM_STAT clears at every
commit that a factory load or a rollback replaces. CLAMP_STAT.SAT follows the loop state at
every commit: a channel's bit is set while its loop state is −2^23 or
2^23 − 1. The DTSAT cause is set by a commit at which a channel's nonzero
applied step or trim move leaves its loop state at −2^23 or 2^23 − 1, so a
factory load onto a limit, a state that stays at one without such a step,
or a move that an end stop cuts to zero with no step, does not set it. These fields, the counters, STOP_STAT and the causes ROLL, DET, END, TOUT,
CLAMP, DTSAT and STOP change only at the end of block cycle 318, when the
commit is written, except that CMD.CLR clears the counters and
STOP_STAT.RUNS in the cycle of its write. TRACK is set at the boundary that enters track.
SEQ_STATUS.PHASE and EST change at a boundary, the settled and timeout flags
at a commit or an acquire entry, HOLD with the hold counter, and STOP at a
commit.

Block result i is R'ss for i = 0 and d_i for i = 1 to M−1. Result addresses
with i ≥ M, and channel addresses with c ≥ M, are unmapped. Every address
not in the table is unmapped.

Fields
~~~~~~

===========  =======  ======  ============================================  ================
Register     Bits     Name    Meaning                                       Reset
===========  =======  ======  ============================================  ================
ID           31:8     NAME    block name, ASCII "MTH"                       0x4D5448
ID           7:4      MAJOR   major release                                 1
ID           3:0      MINOR   minor release                                 0
BUILD        4:0      M       channels                                      build
BUILD        12:8     IN_W    input width                                   build
BUILD        20:16    TAPS    differentiator taps                           build
BUILD        24       D2      x'' stage built                               build
BUILD        27:26    DMAX    largest lane delay, DLY_MAX                   build
BLOCK_COUNT  31:0             count, wraps                                  0
CTRL         2:0      MODE    0 off, 1 bypass, 2 acquire, 3 track,          1
                              4 hold; 5 to 7 reserved
CMD          0        COMMIT  apply the shadow configuration                0
CMD          1        LOAD    load the factory coefficients                 0
CMD          2        CAPT    capture the live coefficients                 0
CMD          3        CLR     clear COUNT0, COUNT1 and STOP_STAT.RUNS       0
STATUS       0        CFGP    commit pending                                0
STATUS       1        LOADP   load pending                                  0
STATUS       2        CAPTP   capture pending                               0
STATUS       3        MODEP   mode request pending                          0
STATUS       6:4      BMODE   mode of the current block                     1
CONFIG       4:0      LLOG    log2 L, 10 to 16                              13
CONFIG       11:8     MUK     k of μ = 2^−k                                 6
CONFIG       16       X2EN    x'' stage enabled (zero when not built)       DERIV2
CONFIG       30:24    TLAT    trim latency in frames; the block uses at     0
                              least 2·(2 + largest DLY)
ALIGN        4:0      ROT     lane rotation, stored modulo LANES            0
LANE_DLY0    2l+1:2l  DLY     delay of lane l, cycles                       0
LANE_DLY1    2l+1:2l  DLY     delay of lane 16+l, cycles                    0
IRQ_RAW      0        BLK     new block results                             0
IRQ_RAW      1        CAPT    capture served                                0
IRQ_RAW      2        ROLL    drift event, bank rolled back                 0
IRQ_RAW      3        DET     critical-frequency detection                  0
IRQ_RAW      4        END     a trim move was limited at an end stop        0
IRQ_RAW      5        TOUT    an acquire phase timed out                    0
IRQ_RAW      6        CLAMP   a skew step was clamped                       0
IRQ_RAW      7        TRACK   acquire entered track by itself               0
IRQ_RAW      8        DTSAT   a nonzero step or trim move left a loop       0
                              state at its saturation
IRQ_RAW      9        STOP    runaway event, skew loop stopped              0
IRQ_EN       9:0      EN      enables of the causes above                   0
LOOP_CFG     3:0      KOFF    k_off, 0 to 6, offset step 2^−k_off           2
LOOP_CFG     7:4      KGAIN   k_gain, 2 to 15, gain step 2^−k_gain          3
LOOP_CFG     10:8     DUTY    n, one track block in 2^n estimates           4
LOOP_CFG     12       AUTO    enter track by itself from the skew phase     0
LOOP_CFG     13       TRIM    trim moves enabled                            0
SETTLE_CFG   7:0      K       settle window SETTLE_K, adapting commits      4
SETTLE_CFG   31:16    TOUT    phase timeout in blocks, TIMEOUT              64
SETTLE_THR   15:0     OFS     offset settle threshold, offset state LSBs    1024
SETTLE_THR   31:16    GAIN    gain settle threshold, gain LSBs              256
SETTLE_SKEW  23:0     SKEW    skew settle threshold, loop-state LSBs        65536
QUIET_THR    31:0     THR     AC power threshold, output LSB², 0 off        256
DET_CFG      15:0     DET     detector threshold DET_THR, LSB 2^−16, 0 off  1024
DET_CFG      25:16    RSS     R'ss threshold RSS_THR, 0 off                 0
OFS_PLAUS    15:0     OFS     largest plausible offset, output LSBs         128
STEP_LIM     23:0     LIM     skew step limit, loop-state LSBs, 0 none      0x2_0000
DRIFT_LIM    23:0     LIM     drift limit, loop-state LSBs, 0 off           0
WINDOW_CFG   7:0      WIN     drift window WINDOW, blocks (0 acts as 1)     16
WINDOW_CFG   15:8     HOLD    hold after a drift event, blocks              8
WINDOW_CFG   23:16    WAIT    acquire jump wait ACQ_WAIT: adapting blocks   8
                              since any channel's last jump
TRIM_CFG     15:0     THR     track threshold TRIM_THR, Δt LSBs             512
TRIM_CFG     23:16    COUNT   track count TRIM_COUNT, blocks                4
TRIM_CFG     31:24    HOFF    reverse hold-off TRIM_HOLDOFF, blocks         16
SEQ_STATUS   1:0      PHASE   acquire phase of the current block:           3
                              0 offset, 1 gain, 2 skew, 3 none
SEQ_STATUS   4        SOFS    offset loop settled                           0
SEQ_STATUS   5        SGAIN   gain loop settled                             0
SEQ_STATUS   6        SSKEW   skew loop settled                             0
SEQ_STATUS   8        TOFS    offset phase timed out                        0
SEQ_STATUS   9        TGAIN   gain phase timed out                          0
SEQ_STATUS   10       TSKEW   skew phase timed out                          0
SEQ_STATUS   12       HOLD    hold counter not zero                         0
SEQ_STATUS   13       EST     the current block estimates                   0
SEQ_STATUS   14       STOP    skew loop stopped: stop counter not zero or   0
                              STOP_STAT.WAIT set
FREEZE_STAT  7:0      WHY     reasons of the last estimation commit:        0
                              quiet, det_odd, det_even,
                              ofs_implausible, rss_low, frames, hold,
                              clipped (bit 0 to 7)
FREEZE_STAT  10:8     ADAPT   loops that adapted at the last estimation     0
                              commit, zero steps included: offset, gain,
                              skew (bit 8 to 10)
FREEZE_STAT  31:16    HITS    detector hits, bit 16 + k − 1 for k           0
CLAMP_STAT   15:0     CLAMP   channel's step clamped at the last            0
                              estimation commit
CLAMP_STAT   31:16    SAT     channel's loop state at its saturation        0
TRIM_STAT    15:0     END     channel's last move shortened by an end       0
                              stop
TRIM_STAT    31:16    REV     channel's last move blocked as a reverse      0
COUNT0       15:0     FRZ     estimation commits with any allowed loop      0
                              frozen
COUNT0       31:16    CLMP    commits with a clamp                          0
COUNT1       15:0     ROLL    rollbacks                                     0
COUNT1       31:16    MOVE    channel moves of the trim codes               0
RUN_CFG      7:0      LIM     runaway limit RUN_LIM, trim LSBs, 0 off       by taps: 120 for
                                                                            15 to 19, 112 for
                                                                            21, 104 for 23
                                                                            and 25, 96 for 27
                                                                            and 29, 88 for 31
RUN_CFG      15:8     HOLD    back-off STOP_HOLD, estimation commits        64
RUN_CFG      18:16    CAP     largest stop exponent STOP_CAP                4
RUN_CFG      23:19    SIG     input change that ends a stop, STOP_SIG,      16
                              in 1/64 octave of \|R'ss\|/Q_1, 0 off
                              (a stop then ends at its counter)
RUN_CFG      31:24    CLEAN   adapting commits that clear the exponent,     255
                              STOP_CLEAN
STOP_STAT    14:0     COUNT   stop counter, estimation commits left         0
STOP_STAT    15       WAIT    the stop waits for a change of the input      0
STOP_STAT    18:16    EXP     exponent of the next stop                     0
STOP_STAT    19       QUAL    the last runaway event came from the          0
                              quality check alone
QUAL_CFG     7:0      LIM     quality limit QUAL_LIM, 1/64 octave of        8
                              U/Q_1, 0 off
STOP_STAT    31:24    RUNS    runaway events, saturating at 255             0
FACT_OFFSET  19:0             signed offset, LSB 2^−4 output LSB            0
FACT_GAIN    23:0             unsigned gain, 1.0 = 0x40_0000                0x40_0000
FACT_DT      17:0             signed Δt, LSB 2^−19 T                        0
FACT_CODE    6:0              signed trim code                              0
RB_*         as FACT          captured value; RB_DT_STATE is 23:0,          0, gain 0x40_0000
                              signed, LSB 2^−25 T
RESULT_*     31:0             block result and its count                    0
===========  =======  ======  ============================================  ================

A write of LLOG outside 10 to 16 stores the nearest value in range, a
write of KOFF above 6 stores 6, and a
write of KGAIN below 2 stores 2, because the gain loop gain per block is up
to 2^(2 − k_gain) and is unstable from 2 on. A DLY field written above DMAX
stores DMAX. LANE_DLY fields of lanes the build does
not have read zero and ignore writes.

Modes
-----

CTRL.MODE is a request. The block timer applies it at the next block boundary,
where it becomes STATUS.BMODE. From off it applies two cycles after the write
(see Blocks in the specification).

=======  =====================================================================
Mode     Behaviour
=======  =====================================================================
off      ``o_valid`` low, ``o_data`` zero, block timer stopped at a boundary,
         ``o_trim_code`` held
bypass   ``o_data`` is the scaled input, xs, at the same latency; no
         estimation; a factory load is still served
acquire  correction applied; every block estimates; the offset, gain and skew
         phases follow each other as their loops settle
track    correction applied; one block in 2^DUTY estimates, with the track
         window (L cycles, group 0 then group 1); every loop adapts and the
         trim codes move one LSB at a time
hold     correction applied with the current coefficients; no estimation
=======  =====================================================================

STATUS.BMODE is the sequencer's mode. After acquire has entered track by
itself, CTRL.MODE still reads acquire and BMODE reads track, and a new mode
request is needed to leave track. The sequencing rules are in the
specification under Power sequencing.

Shadow configuration and requests
---------------------------------

CONFIG, ALIGN, LANE_DLY, the registers from LOOP_CFG to TRIM_CFG, RUN_CFG
and QUAL_CFG are shadow registers. Writing them changes nothing
in the datapath. CMD.COMMIT sets STATUS.CFGP, and at the next block boundary
the shadow becomes active and CFGP clears.

CMD.CLR clears every field of COUNT0 and COUNT1, and STOP_STAT.RUNS, in
the cycle of the write.
If a commit increments a field in the same cycle, that field takes the
commit's increment (for MOVE, the number of channels moved), and the other
fields read zero.

CMD.LOAD sets STATUS.LOADP. The next block boundary clears LOADP and marks the
new block, whose commit writes every channel's offset, gain, Δt and code from
the FACT registers as they stand in block cycle 318. A FACT write whose access
phase is in block cycle 317 or earlier is taken.

CMD.CAPT sets STATUS.CAPTP. The next block boundary clears CAPTP and marks the
new block. At the end of that block's cycle 319 the RB registers take the set
that the commit produced and IRQ_RAW.CAPT is set, so both read back from block
cycle 320.

While the mode is off no block reaches its commit, so LOAD and CAPT stay
pending until the first block that is not off. COMMIT is served in off as
well.

When a block's result registers are updated, IRQ_RAW.BLK is set.
``o_irq`` is high while any bit of IRQ_RAW & IRQ_EN is set.

Runaway commit
~~~~~~~~~~~~~~

A commit with a runaway event (see Runaway stop in the specification) sets
the registers as follows.

=========================  ====================================================
Register                   Outcome
=========================  ====================================================
FREEZE_STAT.WHY, HITS      the block's reasons and hits, as at any estimation
                           commit
FREEZE_STAT.ADAPT          zero
CLAMP_STAT.CLAMP           the channels whose proposed step was clamped
COUNT0.CLMP, CLAMP cause   counted and set when any step was clamped
COUNT0.FRZ                 counted when an allowed offset or gain loop was
                           frozen
COUNT1.MOVE                unchanged, the codes that the event writes are not
                           moves
COUNT1.ROLL, STOP_STAT     ROLL and RUNS count the event, COUNT and EXP take
                           the new stop, QUAL tells which test raised it
IRQ_RAW                    STOP set, ROLL and DTSAT not set by the event
TRIM_STAT                  cleared
CLAMP_STAT.SAT             follows the new loop states
SEQ_STATUS.STOP            set when the back-off length STOP_HOLD·2^min(exp,
                           STOP_CAP) is not zero, clear at an acquire-entry
                           commit
STOP_STAT.WAIT             set when STOP_SIG and the back-off length are not
                           zero, clear at an acquire-entry commit
=========================  ====================================================

Collisions
~~~~~~~~~~

=======================================================  ============================================
Case                                                     Outcome
=======================================================  ============================================
shadow write in the boundary cycle                       the boundary applies the value from before
                                                         the write; the write stays in the shadow
CMD request in the boundary cycle                        served at the following boundary
CMD request while the same request is pending            one service, unless written in the
                                                         boundary cycle (row above)
LOAD and CAPT served by one block                        RB takes the loaded set
FACT write up to block cycle 317 of the loading block    the load takes the written value
FACT write from block cycle 318 on                       the next load takes it
hardware set and a write-one-to-clear in one cycle       the bit is set
CTRL write while a change is pending                     the last value written applies, unless
                                                         written in the boundary cycle (row below)
CTRL write in the boundary cycle                         served at the following boundary, while the
                                                         present boundary applies any request pending
                                                         from before the write
CTRL write with byte 0 disabled                          no mode request
factory load and a drift or runaway event at one commit  the load wins; no ROLL or STOP cause, no
                                                         rollback or runaway count, the hold clears, and ADAPT reads
                                                         zero
factory load at the commit after an estimation block     FREEZE_STAT.WHY and HITS, COUNT0.FRZ and the
                                                         DET cause report the block's reasons and hits,
                                                         and no clamp is flagged or counted
                                                         (CLAMP_STAT.CLAMP reads zero, and COUNT0.CLMP
                                                         and the CLAMP cause are not set)
mode request and automatic track entry at one boundary   the request wins
runaway event at the commit of an acquire entry          the event writes its set, sets STOP and
                                                         counts; the stop counter, exponent,
                                                         clean count, wait flag and reference
                                                         clear, so SEQ_STATUS.STOP reads zero
factory load and a running stop at one commit            the load clears the stop counter, exponent,
                                                         clean count, wait flag and reference
hardware increment and CMD.CLR in one cycle              the counter takes the increment (RUNS reads
                                                         1 after a runaway event), the other
                                                         counters read zero, and STOP_STAT.COUNT,
                                                         WAIT and EXP take the commit's values
shadow write of a loop register during a block           the block-end work uses the value
                                                         latched with the block
reset in mid-block                                       every request and the block timer are
                                                         cleared
=======================================================  ============================================

The boundary cycle is the last cycle of a block at the aligned stream, which is
also every cycle while the mode is off.
