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
0x000                    ID           RO      0x4D54_4801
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
0x030 to 0x07C           reserved     none    guard, trim and power sequencing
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

Block result i is R'ss for i = 0 and d_i for i = 1 to M−1. Result addresses
with i ≥ M, and channel addresses with c ≥ M, are unmapped. The reserved range
reads zero and ignores writes without an error, so software written for this
map keeps working when the range is filled. Every other address not in the
table is unmapped.

Fields
~~~~~~

===========  ======  =====  =========================================  ================
Register     Bits    Name   Meaning                                    Reset
===========  ======  =====  =========================================  ================
ID           31:0           0x4D54_4801                                constant
BUILD        4:0     M      channels                                   build
BUILD        12:8    IN_W   input width                                build
BUILD        20:16   TAPS   differentiator taps                        build
BUILD        24      D2     x'' stage built                            build
BUILD        27:26   DMAX   largest lane delay, DLY_MAX                build
BLOCK_COUNT  31:0           count, wraps                               0
CTRL         2:0     MODE   0 off, 1 bypass, 2 acquire, 3 track,       1
                            4 hold; 5 to 7 reserved
CMD          0       COMMIT apply the shadow configuration             0
CMD          1       LOAD   load the factory coefficients              0
CMD          2       CAPT   capture the live coefficients              0
STATUS       0       CFGP   commit pending                             0
STATUS       1       LOADP  load pending                               0
STATUS       2       CAPTP  capture pending                            0
STATUS       6:4     BMODE  mode of the current block                  1
CONFIG       4:0     LLOG   log2 L, 10 to 16                           13
CONFIG       11:8    MUK    k of μ = 2^−k                              6
CONFIG       16      X2EN   x'' stage enabled (zero when not built)    DERIV2
CONFIG       30:24   TLAT   trim latency in frames                     0
ALIGN        4:0     ROT    lane rotation, stored modulo LANES         0
LANE_DLY0    2l+1:2l DLY    delay of lane l, cycles                    0
LANE_DLY1    2l+1:2l DLY    delay of lane 16+l, cycles                 0
IRQ_RAW      0       BLK    new block results                          0
IRQ_RAW      1       CAPT   capture served                             0
IRQ_EN       1:0     EN     enables of the causes above                0
FACT_OFFSET  15:0           signed offset, output LSBs                 0
FACT_GAIN    23:0           unsigned gain, 1.0 = 0x40_0000             0x40_0000
FACT_DT      17:0           signed Δt, LSB 2^−19 T                     0
FACT_CODE    6:0            signed trim code                           0
RB_*         as FACT        captured value; RB_DT_STATE is 23:0,       0, gain 0x40_0000
                            signed, LSB 2^−25 T
RESULT_*     as above       block result and its count                 0
===========  ======  =====  =========================================  ================

A write of LLOG outside 10 to 16 stores the nearest value in range. A DLY
field written above DMAX stores DMAX. LANE_DLY fields of lanes the build does
not have read zero and ignore writes.

Modes
-----

CTRL.MODE is a request. The block timer applies it at the next block boundary,
where it becomes STATUS.BMODE. From off it applies two cycles after the write
(see Blocks in the specification).

=======  =====================================================================
Mode     Behaviour
=======  =====================================================================
off      ``o_valid`` low, ``o_data`` zero, block timer stopped at a boundary
bypass   ``o_data`` is the scaled input, xs, at the same latency; no estimation
acquire  correction applied, the estimator runs every block and the skew loop
         adapts
track    as acquire, with the track window (L cycles, group 0 then group 1)
hold     correction applied with the current coefficients; no estimation
=======  =====================================================================

Shadow configuration and requests
---------------------------------

CONFIG, ALIGN and LANE_DLY are shadow registers. Writing them changes nothing
in the datapath. CMD.COMMIT sets STATUS.CFGP, and at the next block boundary
the shadow becomes active and CFGP clears.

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
CTRL write while a change is pending                     the last value written applies
reset in mid-block                                       every request and the block timer are
                                                         cleared
=======================================================  ============================================

The boundary cycle is the last cycle of a block at the aligned stream, which is
also every cycle while the mode is off.
