#!/usr/bin/env python3
"""Double-precision skew estimator beside a bit-accurate reference, block by block.

Both chains see the same plant samples. The bit-accurate chain follows the
specification (level stage at unity gain and zero offset, differentiators,
skew stage, correlators, solver, loop state). The double chain uses the same
coefficients as real numbers and no rounding or saturation anywhere. With
--trim both chains carry trim codes under the handoff rules, and the double
closed loop samples the plant with its own codes.

The handoff follows the Trim handoff section of the specification: acquire
jumps after ACQ_WAIT adapting blocks since any channel's last jump, bounded by
the bracket that holds the skew once a channel reverses, the track reverse
latch, and the guard's step clamp at its reset value STEP_LIM = 131072.
--before selects the rules before the trim handoff change, and --acq-rule,
--track-rule and --step-lim pick them one by one.

The guard's runaway stop follows the Runaway stop section: the whole
correction of each channel relative to channel 1 against RUN_LIM, and its
proposed loop state against the saturation, with trim moves on or off, then
a stop of STOP_HOLD·2^exp estimation commits whose exponent grows on
repeated events up to STOP_CAP. The quality check raises the same event from
V = λ(U) − λ(Q_1), U being the power of the sums of adjacent samples, against
a reference V_ref that starts at the first block of a run and follows the
best V plus QUAL_LIM (--qual-lim, reset 8, 0 off): one checked commit past
V_ref + 2·QUAL_LIM, or two checked commits in a row past V_ref + QUAL_LIM.
Nothing is checked in an acquire skew phase once a channel has jumped, and a
level move of λ(Q_1) skips its block until the fourth in a row takes a new
reference. A limit event writes zero relative correction, and a quality event
alone writes the quality snapshot, the set of the figure that last lowered
V_ref. After a limit event with --stop-sig above zero (reset 16) the stop
waits until four signatures σ = λ(|R'ss|) − λ(Q_1) in a row differ by more
than STOP_SIG from a reference that follows the smaller steps. A stop after a
quality event alone, and every stop under --stop-sig 0, ends at its counter.
--qual-lim 0 gives the stop as it was before the quality check. --run-rule
latch selects the earlier rule (96 trim LSBs of loop state, trim moves on
only, zero skew until the next acquire entry), and --run-rule off or
--no-run-stop removes the stop. The model's blocks are all estimation blocks
in the skew phase or in track, and it has no clipping, drift limit, hold or
level loops, so the stop counts every block and only the frame balance keeps
a block from being a quality block.
--auto enters track once the skew loop is settled or stopped, --schedule
gives several acquire entries, and --move changes the tone from a given
block on.

Study modes:
  --detail      per-block code, Δt, analog skew and residual per channel, in
                trim LSBs (the residual is skew − g·Δt, g the differentiator's
                H(θ)/θ at the tone)
  --sndr-every  SFDR and SNDR of the output after every N-th commit, with the
                zero-skew and bypass figures of the same stimulus
  --gain-probe  measured loop gains K, K·g and g of one block per frequency,
                and with --skew the R'ss and first-step gains of a skew set
  --grid        single tones at --k /512 fs on the skew sets of sweep.py (or
                zero), with --preset sweep, reverse or reset case parameters
"""

import argparse
import json
import math
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
SETTLE = 512
ACC_W = 48
STATE_W = 24
DT_W = 18
CF = 14

TRIM_STATE_LSB = 65536  # loop-state LSBs per trim code
STEP_LIM_RESET = 131072  # reset value of STEP_LIM, two trim LSBs of loop state per block
RUN_LIM_LATCH = 0x600000  # limit of the earlier runaway rule, 96 trim LSBs of loop state
STATE_MIN = -(1 << (STATE_W - 1))
STATE_MAX = (1 << (STATE_W - 1)) - 1
STOP_HOLD_RESET = 64
STOP_CAP_RESET = 4
STOP_CLEAN_RESET = 255
STOP_SIG_RESET = 16  # 1/64 octave of |R'ss|/Q_1
QUAL_LIM_RESET = 8  # 1/64 octave of U/Q_1
QUAL_LEVEL = 64  # |λ(Q_1) − L_ref| past which a block is a level move, 3 dB
QUAL_LEVEL_MOVES = 4  # level moves in a row that take a new quality reference
U_W = 56  # width of the U sum, which never exceeds 2^52
STOP_CHANGES = 4  # signature commits in a row past STOP_SIG that end a waiting stop
TRIM_DT_LSB = 1024
CODE_MIN = -64
CODE_MAX = 63
MASK64 = (1 << 64) - 1

FIVE_TONES = [200 / 2048, 373 / 2048, 552 / 2048, 741 / 2048, 937 / 2048]
FIVE_TONE_SKEW = [0.0, 0.005, -0.055, -0.03]


def run_lim_reset(taps):
    """Reset value of RUN_LIM in trim LSBs for a build of TAPS taps."""
    if taps <= 19:
        return 120
    if taps <= 21:
        return 112
    if taps <= 25:
        return 104
    if taps <= 29:
        return 96
    return 88


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def sat_int(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


# COEFFICIENTS


def load_coefficients(taps, path=None):
    """C_1..C_HALF of the table for TAPS, from a file of integers or the coefficient document."""
    half = (taps - 1) // 2
    if path:
        values = [int(v) for v in Path(path).read_text().split()]
        if len(values) != half:
            raise SystemExit(f"{path}: {len(values)} coefficients, TAPS = {taps} needs {half}")
        return values
    doc = ROOT / "doc" / "deriv_coefficients.rst"
    if not doc.exists():
        raise SystemExit("doc/deriv_coefficients.rst not found, and no --coefficients file given")
    return parse_coefficient_doc(doc.read_text(), taps)


def parse_coefficient_doc(text, taps):
    """Finds the list of C_i for TAPS in the coefficient document."""
    half = (taps - 1) // 2
    pattern = re.compile(rf"^\s*{taps}\s+(.*)$")
    for line in text.splitlines():
        found = pattern.match(line)
        if not found:
            continue
        numbers = [int(v) for v in re.findall(r"-?\d+", found.group(1))]
        if len(numbers) >= half:
            return numbers[:half]
    raise SystemExit(f"no coefficient row for TAPS = {taps} in the coefficient document")


# PLANT


def plant(first, count, m, in_w, tones, skew, noise, seed):
    """Codes and overrange tags of aggregate samples first .. first+count-1."""
    n = np.arange(first, first + count, dtype=np.int64)
    t = n.astype(np.float64) + np.asarray(skew)[n % m]
    value = np.zeros(count)
    for freq, amp, phase in tones:
        value += amp * np.sin(2 * np.pi * freq * t + phase)
    scale = float(1 << (in_w - 1))
    if noise > 0:
        # Noise drawn per sample index so any segment is reproducible
        rng = np.random.default_rng([seed, first])
        value += rng.normal(0.0, noise / scale, count)
    code = np.floor(value * scale + 0.5)
    high = (1 << (in_w - 1)) - 1
    low = -(1 << (in_w - 1))
    ovr = (code > high) | (code < low)
    return np.clip(code, low, high).astype(np.int64), ovr


def mix64(x):
    x = (x + 0x9E3779B97F4A7C15) & MASK64
    x = ((x ^ (x >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    x = ((x ^ (x >> 27)) * 0x94D049BB133111EB) & MASK64
    return x ^ (x >> 31)


def trim_inl(case_seed, inl_seed):
    """INL of every code in trim LSBs, indexed by code & 127, drawn as the harness plant draws it."""
    if inl_seed == 0:
        return [0.0] * 128
    table = []
    for c in range(128):
        h = mix64(case_seed ^ mix64((0x1A1E ^ inl_seed) ^ mix64(c)))
        table.append(((h >> 11) + 0.5) / float(1 << 53) - 0.5)
    return table


def plant_delays(skew, codes, inl):
    """Sampling instant of every channel in T: its skew plus the DAC delay of its code."""
    return [s + (c + inl[c & 127]) / 512.0 for s, c in zip(skew, codes)]


# TRIM HANDOFF

ACQ_RULES = ("bracket", "bisect", "legacy", "wait", "cap1", "cap0", "off")
TRACK_RULES = ("latch", "margin", "legacy")
# Track, margin rule: a move opposite to a last move that was itself a reverse
# move needs |dt_p| above TRIM_THR plus this many Δt LSBs (two trim LSBs)
REVERSE_MARGIN = 2048


def sign_of(value):
    return (value > 0) - (value < 0)


class Trim:
    """Trim codes of one chain under the handoff rules of the specification.

    Every block of the model is an adapting block of the skew loop, in the
    acquire skew phase or in track. Loop states are in loop-state LSBs,
    integers for the bit-accurate chain and floats for the double chain.

    Acquire rules (--acq-rule):
      bracket the specified rule: every channel waits ACQ_WAIT adapting blocks
              after any channel's jump (a jump that an end stop cuts to zero
              restarts only its own channel's wait); a jump opposite to the
              channel's last one sets the bracket width to that jump, a
              further jump the same way takes the last jump off the width
              (not below zero), and every jump is then clamped to half the
              width, rounded down
      bisect  the rule of the first handoff change: each channel waits
              ACQ_WAIT adapting blocks on its own present code, and after its
              first reversal every jump is clamped to half of the channel's
              last applied jump, rounded down
      legacy  the rule before the trim handoff change: every channel jumps at
              every adapting block once the phase has adapted in ACQ_WAIT
              blocks
      wait    study: the per-channel wait of bisect without any cap
      cap1    study: the per-channel wait of bisect with a cap that starts at
              64 and is set to max(1, floor(|last jump|/2)) by a reversal
      cap0    study: cap1 with floor(|last jump|/2), so the cap may reach zero
      off     no acquire jumps (digital correction alone)
    Track rules (--track-rule):
      latch   the specified rule: when the channel's last move was itself a
              reverse move, a further reverse move is blocked until a move in
              the direction of the last one
      margin  the rule of the first handoff change: such a move is made when
              |dt_p| exceeds TRIM_THR + REVERSE_MARGIN
      legacy  the rule before the trim handoff change (TRIM_HOLDOFF alone)
    """

    def __init__(self, m, args, exact):
        self.m = m
        self.args = args
        self.exact = exact
        self.acq_rule = getattr(args, "acq_rule", "bracket")
        self.track_rule = getattr(args, "track_rule", "latch")
        self.code = [0] * m
        # Track state
        self.count = [0] * m
        self.sign = [0] * m
        self.last = [0] * m
        self.since = [0] * m
        self.rev = [0] * m
        # Acquire state
        self.adapted = 0
        self.wait = [0] * m
        self.jsign = [0] * m
        self.half = [0] * m
        self.bisect = [0] * m
        self.cap = [64] * m
        self.lastj = [0] * m
        self.width = [0] * m
        self.eligible = [False] * m
        # Events
        self.end_stops = 0
        self.reverse_blocks = 0
        self.moves = 0
        self.reverse_moves = 0
        self.jumps = 0
        self.reverse_jumps = 0
        self.mode = None
        self.events = []
        # Channels whose step the guard clamped in the block being committed
        self.clamped = [False] * m
        self.wait_clamp = getattr(args, "wait_clamp", 0)

    def dt(self, state):
        return dt_from_state(state) if self.exact else state / 64.0

    def clear(self):
        """A commit that a rollback replaces: every field of every channel clears."""
        self.start_skew_phase()
        for c in range(self.m):
            self.count[c] = self.sign[c] = self.last[c] = self.since[c] = self.rev[c] = 0

    def frozen(self, mode):
        """Clear events of an estimation commit in which the skew loop does not adapt."""
        if mode == "acquire":
            if self.mode != "acquire":
                self.start_skew_phase()
            for c in range(self.m):
                self.count[c] = self.last[c] = self.since[c] = self.rev[c] = 0
        else:
            self.start_skew_phase()
            self.count = [0] * self.m
        self.mode = mode

    def start_skew_phase(self):
        """Acquire skew phase start: every per-channel acquire state clears."""
        self.adapted = 0
        for c in range(self.m):
            self.wait[c] = self.jsign[c] = self.half[c] = self.bisect[c] = 0
            self.lastj[c] = self.width[c] = 0
            self.cap[c] = 64

    def acquire_jump(self, c, dt_p):
        """Proposed jump of channel c at an adapting acquire skew commit, before the end stop."""
        args = self.args
        whole = int(abs(dt_p) // TRIM_DT_LSB)
        j = -whole if dt_p > 0 else whole
        if self.acq_rule == "off":
            return 0
        if self.acq_rule == "legacy":
            return j if self.adapted >= args.acq_wait else 0
        self.eligible[c] = self.wait[c] >= args.acq_wait and j != 0
        if self.wait_clamp and self.clamped[c]:
            self.eligible[c] = False
        if self.acq_rule == "bracket":
            if not self.eligible[c]:
                return 0
            if self.jsign[c] != 0 and sign_of(j) == -self.jsign[c]:
                self.bisect[c] = 1
                self.width[c] = self.lastj[c]
            elif self.bisect[c] and sign_of(j) == self.jsign[c]:
                self.width[c] = max(self.width[c] - self.lastj[c], 0)
            if self.bisect[c]:
                bound = self.width[c] // 2
                j = max(-bound, min(bound, j))
            return j
        if self.wait[c] < args.acq_wait or j == 0 or (self.wait_clamp and self.clamped[c]):
            return 0
        reverse = self.jsign[c] != 0 and sign_of(j) != self.jsign[c]
        if self.acq_rule == "wait":
            return j
        if self.acq_rule in ("cap1", "cap0"):
            if reverse:
                low = 1 if self.acq_rule == "cap1" else 0
                self.cap[c] = max(low, self.half[c])
            return max(-self.cap[c], min(self.cap[c], j))
        # bisect
        if reverse:
            self.bisect[c] = 1
        if self.bisect[c]:
            j = max(-self.half[c], min(self.half[c], j))
        return j

    def acquire_applied(self, c, applied):
        """Per-channel acquire state after the commit, with the applied jump."""
        if self.acq_rule == "legacy":
            return
        if applied != 0:
            if self.jsign[c] == -sign_of(applied):
                self.reverse_jumps += 1
            self.jsign[c] = sign_of(applied)
            self.half[c] = abs(applied) // 2
            self.lastj[c] = abs(applied)
            self.wait[c] = 0
            self.jumps += 1
        elif self.acq_rule == "bracket":
            # Every wait of this rule is set once the jumps of all channels are known
            return
        elif self.wait_clamp and self.clamped[c]:
            # A clamped step means the loop is still slewing: the wait starts again
            self.wait[c] = 0
        else:
            self.wait[c] = min(self.wait[c] + 1, 255)

    def track_move(self, c, dt_p):
        """Track move of channel c at an adapting track commit, before the end stop."""
        args = self.args
        if self.last[c] != 0:
            self.since[c] = min(self.since[c] + 1, 255)
        sign = sign_of(dt_p)
        if abs(dt_p) > args.trim_thr:
            if self.count[c] > 0 and sign == self.sign[c]:
                self.count[c] = min(self.count[c] + 1, max(1, args.trim_count))
            else:
                self.count[c] = 1
                self.sign[c] = sign
        else:
            self.count[c] = 0
        if self.count[c] < max(1, args.trim_count):
            return 0
        move = -self.sign[c]
        reverse = self.last[c] == -move
        latched = self.rev[c] and (
            self.track_rule == "latch"
            or (self.track_rule == "margin" and abs(dt_p) <= args.trim_thr + REVERSE_MARGIN)
        )
        blocked = reverse and (
            args.trim_holdoff == 255
            or self.since[c] < args.trim_holdoff
            or latched
        )
        if blocked:
            self.reverse_blocks += 1
            return 0
        if reverse:
            self.reverse_moves += 1
        self.rev[c] = 1 if reverse else 0
        self.count[c] = 0
        self.last[c] = move
        self.since[c] = 0
        return move

    def update(self, state_p, mode):
        """Moves of one commit. Returns the new loop states."""
        if mode == "acquire" and self.mode != "acquire":
            self.start_skew_phase()
        if mode == "track" and self.mode != "track":
            # The commit after a block that was not track clears the count,
            # and an acquire commit forgets the last move
            for c in range(self.m):
                self.count[c] = self.last[c] = self.since[c] = self.rev[c] = 0
        self.mode = mode
        moves = [0] * self.m
        for c in range(1, self.m):
            dt_p = self.dt(state_p[c])
            if not math.isfinite(dt_p):
                # The double closed loop has diverged; only the bit-accurate chain is reported
                dt_p = 0.0
            if mode == "acquire":
                moves[c] = self.acquire_jump(c, dt_p)
            else:
                moves[c] = self.track_move(c, dt_p)
        self.adapted += 1
        states = list(state_p)
        jumped = False
        cut = [False] * self.m
        for c in range(1, self.m):
            applied = 0
            if moves[c] != 0:
                new = max(CODE_MIN, min(CODE_MAX, self.code[c] + moves[c]))
                applied = new - self.code[c]
                if applied != moves[c]:
                    self.end_stops += 1
                if applied:
                    self.moves += 1
                    self.events.append((self.adapted - 1, c, applied))
                self.code[c] = new
                shifted = states[c] + TRIM_STATE_LSB * applied
                states[c] = sat_int(shifted, STATE_W) if self.exact else shifted
            if mode == "acquire":
                self.acquire_applied(c, applied)
                jumped = jumped or applied != 0
                cut[c] = self.eligible[c] and moves[c] != 0 and applied == 0
        if mode == "acquire" and self.acq_rule == "bracket":
            for c in range(1, self.m):
                restart = jumped or cut[c] or (self.wait_clamp and self.clamped[c])
                self.wait[c] = 0 if restart else min(self.wait[c] + 1, 255)
        return states


class Runaway:
    """Runaway stop of the guard for one chain (--run-rule).

    stop   the specified rule: at every commit in which the skew loop adapts,
           with trim moves on or off, the whole correction of each channel
           relative to channel 1,
               w_c = (state_p,c - 65536*code_c) - (state_1 - 65536*code_1),
           with the codes before the commit, is checked against RUN_LIM trim
           LSBs, and the proposed state of channels 2 to M against its
           saturation (the double chain uses the same bound). A limit event
           writes zero correction relative to channel 1 (with trim moves off
           the codes stay and the states take the code difference), clears
           the trim state and starts a stop of STOP_HOLD*2^min(exp, STOP_CAP)
           commits, after which the loop adapts again. A nonzero STOP_HOLD
           advances the exponent to min(exp + 1, STOP_CAP). An adapting
           commit without an event counts as clean when no code moves and
           every |w_c| is within RUN_LIM/2, and clears the clean count
           otherwise. The exponent clears once the count reaches STOP_CLEAN.
           With STOP_SIG above zero a limit event also sets the wait flag,
           and every event clears the signature reference and the change
           count. At a stopped commit the counter decrements, and the first
           stopped commit after the event takes its block's signature as the
           reference (none when the block has no signature). A later
           signature within STOP_SIG of the reference becomes the reference
           and clears the change count, and one further away counts a change
           (up to 4). With the counter at zero the wait ends when there is no
           reference or the count is 4. An acquire entry clears the counter,
           the exponent, the clean count, the wait flag and the signature
           reference.
           The quality check keeps V_ref, the level L_ref = λ(Q_1) taken
           with it, a set flag, an over flag, a level count and a snapshot
           of the state and code of channels 2 to M. Taking the reference
           sets V_ref = V and L_ref, stores the bank the block was measured
           with (before the commit) as the snapshot, and clears the over
           flag and the level count. At a commit after a block with V:
           1. With the reference set, a level more than 64 away from L_ref
              is a level move. It counts, the fourth in a row takes the
              reference, and it is neither checked nor an update. Any other
              block clears the count.
           2. A commit that is no level move is checked when the loop adapts
              at it, the reference is set, QUAL_LIM is not zero, and the
              block is not in an acquire skew phase in which a channel has
              jumped. It is over when V > V_ref + QUAL_LIM, and a quality
              event when V > V_ref + 2·QUAL_LIM or when it is over with the
              over flag set.
           3. Without an event or a level move, a clear reference or a
              stopped commit takes the reference. A checked commit sets the
              over flag to its over and, when V + QUAL_LIM < V_ref, lowers
              V_ref to V + QUAL_LIM and takes the snapshot.
           The over flag is kept across commits that are not checked. A
           quality event alone writes the snapshot (with trim moves off the
           codes stay and the states take the code difference) and never
           waits. A checked commit that is not over also counts as clean.
           Every event and an acquire entry clear the quality reference, the
           over flag and the level count.
    latch  the earlier rule: with trim moves on, a proposed state past 96
           trim LSBs sets the state and code of channels 2 to M to zero and
           stops the skew loop until the next acquire entry
    off    no runaway stop
    """

    def __init__(self, m, args, exact):
        self.m = m
        self.exact = exact
        self.rule = getattr(args, "run_rule", "stop")
        if getattr(args, "no_run_stop", False):
            self.rule = "off"
        limit = getattr(args, "run_lim", None)
        self.limit = run_lim_reset(getattr(args, "taps", 31)) if limit is None else limit
        self.hold = getattr(args, "stop_hold", STOP_HOLD_RESET)
        self.cap = getattr(args, "stop_cap", STOP_CAP_RESET)
        self.clean_lim = getattr(args, "stop_clean", STOP_CLEAN_RESET)
        self.sig = getattr(args, "stop_sig", STOP_SIG_RESET)
        self.qual_lim = getattr(args, "qual_lim", QUAL_LIM_RESET)
        self.qref = self.lref = 0
        self.qv = self.over = self.over_now = self.checked_now = self.level_move = False
        self.level_count = 0
        self.snapshot_state = [0] * m
        self.snapshot_code = [0] * m
        self.quality_blocks = []
        self.counter = 0
        self.wait = False
        self.first = False
        self.ref = None
        self.changes = 0
        self.releases = []
        self.exponent = 0
        self.clean = 0
        self.latched = False
        self.blocks = []
        self.stopped_commits = 0
        # Largest |w_c| of any adapting commit, loop-state LSBs
        self.largest = 0.0
        self.w = [0] * m

    def stopped(self):
        return self.latched if self.rule == "latch" else self.counter > 0 or self.wait

    def freeze(self, block, sigma):
        """A commit that the stop freezes; sigma is the block's signature, or None."""
        self.stopped_commits += 1
        if self.rule != "stop":
            return
        if self.counter:
            self.counter -= 1
        if self.first:
            self.first = False
            self.ref = sigma
            self.changes = 0
        elif sigma is not None and self.ref is not None:
            if abs(sigma - self.ref) > self.sig:
                self.changes = min(self.changes + 1, STOP_CHANGES)
            else:
                self.changes = 0
                self.ref = sigma
        release = self.ref is None or self.changes == STOP_CHANGES or self.sig == 0 or self.limit == 0
        if self.counter == 0 and release:
            self.wait = False
        if not self.stopped():
            self.releases.append(block)

    def relative(self, state_p, codes):
        base = state_p[0] - TRIM_STATE_LSB * codes[0]
        return [state_p[c] - TRIM_STATE_LSB * codes[c] - base for c in range(self.m)]

    def check(self, state_p, codes, trim_en):
        """True when the adapting commit with proposed states state_p is a runaway event."""
        w = self.relative(state_p, codes)
        self.w = w
        self.largest = max(self.largest, max(abs(v) for v in w[1:]))
        if self.rule == "latch":
            return trim_en and any(abs(v) > RUN_LIM_LATCH for v in state_p[1:])
        if self.rule != "stop" or self.limit == 0:
            return False
        past = any(abs(v) > TRIM_STATE_LSB * self.limit for v in w[1:])
        saturated = any(v <= STATE_MIN or v >= STATE_MAX for v in state_p[1:])
        return past or saturated

    def take_reference(self, v, level, state, codes):
        """V_ref, L_ref and the snapshot from a block measured with STATE and CODES."""
        self.qref = v
        self.lref = level
        self.snapshot_state = list(state)
        self.snapshot_code = list(codes)
        self.qv = True
        self.over = False
        self.level_count = 0

    def clear_reference(self):
        self.qv = self.over = False
        self.level_count = 0

    def quality_level(self, v, level, state, codes):
        """Level test, first at a commit after a quality block; sets level_move."""
        self.level_move = False
        if v is None:
            return
        if not self.qv or abs(level - self.lref) <= QUAL_LEVEL:
            self.level_count = 0
            return
        self.level_move = True
        self.level_count += 1
        if self.level_count == QUAL_LEVEL_MOVES:
            self.take_reference(v, level, state, codes)

    def quality_checked(self, v, jumped):
        """True when an adapting commit after a block with quality V is checked."""
        return (self.rule == "stop" and self.qual_lim != 0 and self.qv and v is not None
                and not self.level_move and not jumped)

    def quality_event(self, v, jumped):
        self.checked_now = self.quality_checked(v, jumped)
        self.over_now = self.checked_now and v > self.qref + self.qual_lim
        return self.checked_now and (v > self.qref + 2 * self.qual_lim or (self.over_now and self.over))

    def quality_update(self, v, level, stopped, state, codes):
        """Reference after a commit without an event; V is None when the block is no quality block."""
        if v is None or self.level_move:
            return
        if not self.qv or stopped:
            self.take_reference(v, level, state, codes)
        elif self.checked_now:
            self.over = self.over_now
            if v + self.qual_lim < self.qref:
                self.qref = v + self.qual_lim
                self.snapshot_state = list(state)
                self.snapshot_code = list(codes)

    def event(self, block, trim, state, trim_en, quality=False):
        """New loop states of a runaway commit; the codes change in trim.

        QUALITY is a quality event without a limit event, which writes the
        snapshot instead of zero relative correction and never waits.
        """
        self.blocks.append(block)
        if quality:
            self.quality_blocks.append(block)
        trim.clear()
        self.clear_reference()
        states = list(state)
        if self.rule == "latch":
            self.latched = True
            for c in range(1, self.m):
                trim.code[c] = 0
                states[c] = 0
            return states
        if quality:
            base_state, base_code = self.snapshot_state, self.snapshot_code
        else:
            base_state, base_code = [state[0]] * self.m, [trim.code[0]] * self.m
        for c in range(1, self.m):
            if trim_en:
                trim.code[c] = base_code[c]
                states[c] = base_state[c]
            else:
                value = base_state[c] + TRIM_STATE_LSB * (trim.code[c] - base_code[c])
                states[c] = sat_int(value, STATE_W) if self.exact else value
        self.counter = self.hold << min(self.exponent, self.cap)
        if self.hold:
            self.exponent = min(self.exponent + 1, self.cap)
        self.clean = 0
        self.wait = not quality and self.sig != 0 and self.counter != 0
        self.first = True
        self.ref = None
        self.changes = 0
        return states

    def adapted(self, moved):
        """An adapting commit without an event; MOVED when any trim code moved at it."""
        inside = all(2 * abs(v) <= TRIM_STATE_LSB * self.limit for v in self.w[1:])
        if moved or not (inside or (self.checked_now and not self.over_now)):
            self.clean = 0
        else:
            self.clean = min(self.clean + 1, 255)
        if self.clean >= self.clean_lim:
            self.exponent = 0

    def acquire_entry(self):
        self.counter = self.exponent = self.clean = 0
        self.wait = self.first = False
        self.clear_reference()
        self.ref = None
        self.changes = 0
        self.latched = False


class Settle:
    """Settle window of the skew loop, judged from the bit-accurate steps.

    Each adapting commit adds every channel's clamped step times 2^k of mu to
    the window sum and THR to the budget, and marks the window on a scaled
    step above 16*THR or on a clamp. After SETTLE_K commits the loop is
    settled when the window is unmarked and every sum is within the budget.
    """

    def __init__(self, m, args):
        self.m = m
        self.thr = getattr(args, "settle_skew", 65536)
        self.k = max(getattr(args, "settle_k", 4), 1)
        self.settled = False
        self.restart()

    def restart(self):
        self.count = 0
        self.budget = 0
        self.mark = False
        self.sums = [0] * self.m

    def commit(self, steps, clamped, mu_k):
        for c in range(self.m):
            scaled = steps[c] << mu_k
            self.sums[c] += scaled
            self.mark = self.mark or abs(scaled) > 16 * self.thr
        self.mark = self.mark or any(clamped)
        self.budget += self.thr
        self.count += 1
        if self.count >= self.k:
            self.settled = not self.mark and all(abs(v) <= self.budget for v in self.sums)
            self.restart()

    def clear(self):
        self.settled = False
        self.restart()


# DIFFERENTIATORS


def deriv_int(v, coef):
    half = len(coef)
    length = len(v) - 2 * half
    acc = np.zeros(length, dtype=np.int64)
    for i, c in enumerate(coef, start=1):
        acc += c * (v[half + i : half + i + length] - v[half - i : half - i + length])
    return (acc + (1 << (CF - 1))) >> CF


def deriv_float(v, coef):
    half = len(coef)
    length = len(v) - 2 * half
    acc = np.zeros(length)
    for i, c in enumerate(coef, start=1):
        acc += (c / float(1 << CF)) * (v[half + i : half + i + length] - v[half - i : half - i + length])
    return acc


# CORRELATORS


def frame_terms(y, good, m):
    """Per-frame P_1..P_{M-1} and R with their inclusion masks; y[0] is y(0) of the first frame."""
    frames = (len(y) - 1) // m
    body = y[1:].reshape(frames, m)
    body_good = good[1:].reshape(frames, m)
    before = y[0 : frames * m : m]
    before_good = good[0 : frames * m : m]
    v = np.column_stack([before, body])
    g = np.column_stack([before_good, body_good])
    terms = []
    masks = []
    for k in range(1, m):
        terms.append(v[:, k] * (v[:, k + 1] - v[:, k - 1]))
        masks.append(g[:, k - 1] & g[:, k] & g[:, k + 1])
    terms.append(v[:, 1] * (v[:, 3] - v[:, 1]))
    masks.append(g[:, 1] & g[:, 2] & g[:, 3])
    return terms, masks


def saturating_sum(per_cycle):
    running = np.cumsum(per_cycle)
    high = (1 << (ACC_W - 1)) - 1
    low = -(1 << (ACC_W - 1))
    if len(running) == 0:
        return 0
    if running.max() <= high and running.min() >= low:
        return int(running[-1])
    total = 0
    for value in per_cycle:
        total = sat_int(total + int(value), ACC_W)
    return total


def correlate(y, good, acc_mask, m, exact):
    """Block sums and counts. acc_mask marks the accumulated frames."""
    terms, masks = frame_terms(y, good, m)
    sums = []
    counts = []
    for term, mask in zip(terms, masks):
        use = mask & acc_mask
        counts.append(int(use.sum()))
        if exact:
            sums.append(float(np.sum(np.where(use, term, 0.0))))
        else:
            included = np.where(use, term, 0).astype(np.int64)
            per_cycle = included.reshape(-1, 2).sum(axis=1)
            sums.append(saturating_sum(per_cycle))
    return sums[: m - 1], sums[m - 1], counts


# SOLVER


def n_matrix(m):
    base = np.zeros(m)
    base[0], base[1], base[-1] = 2, -1, -1
    gamma = np.array([np.roll(base, r) for r in range(m - 1)])[:, 1:]
    n = m * np.linalg.inv(gamma)
    rounded = np.rint(n).astype(np.int64)
    if np.abs(n - rounded).max() > 1e-6:
        raise SystemExit("M * inverse(Gamma) is not integer")
    return rounded


def recip_entry(f):
    q = 129 + 2 * f
    return ((1 << 21) + q) // (2 * q)


def counts_unbalanced(counts):
    return min(counts) < max(counts) - max(counts) // 8


def solve_bit(d, r, counts, mu_k, m, n):
    steps = [0] * m
    if r == 0 or counts_unbalanced(counts):
        return steps
    mag = abs(r)
    e = mag.bit_length() - 1
    f = (mag >> (e - 6)) & 63 if e >= 6 else (mag << (6 - e)) & 63
    sh = 26 - mu_k - int(math.log2(m)) - 13 - e
    for c in range(2, m + 1):
        num = sum(int(n[c - 2][k]) * d[k] for k in range(m - 1))
        p = num * recip_entry(f)
        if r > 0:
            p = -p
        if sh >= 0:
            value = p << sh
        else:
            value = (p + (1 << (-sh - 1))) >> (-sh)
        steps[c - 1] = sat_int(value, STATE_W)
    return steps


def solve_double(d, r, counts, mu_k, m, n):
    if r == 0 or counts_unbalanced(counts):
        return [0.0] * m
    scale = 2.0 ** (26 - mu_k - math.log2(m))
    return [0.0] + [-float(np.dot(n[c - 2], d)) * scale / r for c in range(2, m + 1)]


def dt_from_state(state):
    return sat_int((state + 32) >> 6, DT_W)


# SIGNATURE


LOG = [math.floor(64 * math.log2(1 + (f + 0.5) / 64) + 0.5) for f in range(64)]


def signature_log(x):
    """λ(x) = 64·e + LOG[f], e the leading one of the integer x > 0 and f the six bits below it."""
    e = x.bit_length() - 1
    f = (x >> (e - 6)) & 63 if e >= 6 else (x << (6 - e)) & 63
    return 64 * e + LOG[f]


def signature(r, q1, exact):
    """σ of a block from R'ss and Q_1, None when either is zero; 64·log2 in the double chain."""
    if r == 0 or q1 == 0 or not (math.isfinite(r) and math.isfinite(q1)):
        return None
    if exact:
        return signature_log(abs(int(r))) - signature_log(int(q1))
    return 64.0 * math.log2(abs(r) / q1)


def power_sum(y, good, acc_mask, m):
    """Q_1 over the accumulated whole frames; y[0] is y(0) of the first frame."""
    frames = (len(y) - 1) // m
    body = y[1:].reshape(frames, m)
    whole = good[1:].reshape(frames, m).all(axis=1) & acc_mask
    first = body[whole, 0]
    if first.dtype.kind in "iu":
        # 16-bit samples over at most 2^16 frames fit 64 bits
        return int(np.sum(first.astype(np.int64) ** 2))
    return float(np.sum(first * first))


def pair_power(y, good, acc_mask, m, exact):
    """U, the power of y(m-1) + y(m) over the pairs of good samples of the accumulated frames."""
    frames = (len(y) - 1) // m
    v = np.column_stack([y[0 : frames * m : m], y[1:].reshape(frames, m)])
    g = np.column_stack([good[0 : frames * m : m], good[1:].reshape(frames, m)])
    use = g[:, :-1] & g[:, 1:] & acc_mask[:, None]
    if exact:
        pairs = v[:, :-1] + v[:, 1:]
        return float(np.sum(np.where(use, pairs * pairs, 0.0)))
    pairs = v[:, :-1].astype(np.int64) + v[:, 1:]
    # Terms below 2^32 over at most 2^16 frames of 16 pairs fit 64 bits
    total = int(np.sum(np.where(use, pairs * pairs, 0)))
    if total >= 1 << U_W:
        raise SystemExit(f"U = {total} does not fit its {U_W} bits")
    return total


def quality(u, q1, exact):
    """V = λ(U) − λ(Q_1) and λ(Q_1), both None when U or Q_1 is zero; 64·log2 in the double chain."""
    if u == 0 or q1 == 0 or not (math.isfinite(u) and math.isfinite(q1)):
        return None, None
    if exact:
        level = signature_log(int(q1))
        return signature_log(int(u)) - level, level
    return 64.0 * math.log2(u / q1), 64.0 * math.log2(q1)


# CORRECTION


def correct_bit(code, ovr_in, first, m, in_w, coef, dt, deriv2):
    """Bit-accurate y for a segment; returns y, good, the first output index and max |x2|."""
    half = len(coef)
    lvl = sat(code << (16 - in_w), 18)
    xd = deriv_int(lvl, coef)
    if deriv2:
        u = (xd + 4) >> 3
        x2 = deriv_int(u, coef)
        lvl_c = lvl[2 * half : len(lvl) - 2 * half]
        xd_c = xd[half : len(xd) - half]
    else:
        x2 = np.zeros(len(lvl) - 4 * half, dtype=np.int64)
        lvl_c = lvl[2 * half : len(lvl) - 2 * half]
        xd_c = xd[half : len(xd) - half]
    start = first + 2 * half
    channel = (np.arange(start, start + len(lvl_c)) % m).astype(np.int64)
    dt_lane = np.asarray(dt, dtype=np.int64)[channel]
    c2 = (dt_lane * dt_lane + (1 << 14)) >> 15
    # The x'' term is subtracted and rounded up, so floor of the negated product
    total = lvl_c * (1 << 19) - dt_lane * xd_c + ((-(c2 * x2)) >> 2)
    raw = (total + (1 << 18)) >> 19
    y = sat(raw, 16)
    bad = (raw != y) | ovr_in[2 * half : len(ovr_in) - 2 * half]
    return y, ~bad, start, float(np.abs(x2).max()) if len(x2) else 0.0


def correct_double(code, first, m, in_w, coef, dt_t, deriv2):
    half = len(coef)
    lvl = code.astype(np.float64) * float(1 << (16 - in_w))
    xd = deriv_float(lvl, coef)
    x2 = deriv_float(xd, coef) if deriv2 else np.zeros(len(lvl) - 4 * half)
    lvl_c = lvl[2 * half : len(lvl) - 2 * half]
    xd_c = xd[half : len(xd) - half]
    start = first + 2 * half
    channel = np.arange(start, start + len(lvl_c)) % m
    dt_lane = np.asarray(dt_t)[channel]
    return lvl_c - dt_lane * xd_c - 0.5 * dt_lane * dt_lane * x2


# BOUNDS


def sample_error_bound(coef, dt_t_max, x2_max):
    """Largest |y_bit - y_double| for one sample of the skew stage."""
    gain = sum(2 * abs(c) for c in coef) / float(1 << CF)
    x2_error = 8 * (0.5 + 0.5 * gain) + gain * 0.5
    return (
        0.5
        + 0.5 * dt_t_max
        + 0.5 * dt_t_max**2 * x2_error
        + 0.5 * x2_max / float(1 << 21)
        + 2.0**-19
    )


def term_bounds(y, good, acc_mask, m, e):
    """Deterministic bounds of |sum_bit - sum_double| from the per-sample bound e."""
    terms_v, masks = frame_terms(y, good, m)
    frames = (len(y) - 1) // m
    v = np.column_stack([y[0 : frames * m : m], y[1:].reshape(frames, m)])
    bounds = []
    for k in range(1, m):
        use = masks[k - 1] & acc_mask
        per = e * np.abs(v[:, k + 1] - v[:, k - 1]) + 2 * e * np.abs(v[:, k]) + 2 * e * e
        bounds.append(float(np.sum(per[use])))
    use = masks[m - 1] & acc_mask
    per = e * np.abs(v[:, 3] - v[:, 1]) + 2 * e * np.abs(v[:, 1]) + 2 * e * e
    bounds.append(float(np.sum(per[use])))
    del terms_v
    return bounds[: m - 1], bounds[m - 1]


# FIGURES


def tone_gain(coef, freq):
    """g = H(θ)/θ of the differentiator at freq (in fs), H its real response."""
    theta = 2 * math.pi * freq
    response = 2 * sum(c * math.sin(i * theta) for i, c in enumerate(coef, start=1)) / float(1 << CF)
    return response / theta


def figures(y, tones):
    """SFDR and SNDR of a coherent record, as dv/scripts/spectrum.py measures them."""
    n = len(y)
    power = np.abs(np.fft.rfft(np.asarray(y, dtype=np.float64))) ** 2
    signal = sorted({min(round(f * n) % n, n - round(f * n) % n) for f, _, _ in tones})
    other = np.ones(len(power), dtype=bool)
    other[0] = False
    other[signal] = False
    sfdr = 10 * math.log10(power[signal].max() / power[other].max())
    sndr = 10 * math.log10(power[signal].sum() / power[other].sum())
    return sfdr, sndr


def record_figures(args, coef, tones, delays, dt, first, exact=True):
    """SFDR and SNDR of the output record of RECORD samples from sample first,
    with the plant delays and the Δt of every channel (LSB 2^-19 T when exact,
    T otherwise)."""
    half = len(coef)
    count = args.record + 8 * half
    code, ovr = plant(first - 2 * half, count, args.m, args.in_w, tones, delays, args.noise, args.seed)
    if exact:
        y, _, _, _ = correct_bit(code, ovr, first - 2 * half, args.m, args.in_w, coef, dt, args.deriv2)
    else:
        y = correct_double(code, first - 2 * half, args.m, args.in_w, coef, dt, args.deriv2)
    return figures(y[: args.record], tones)


# BLOCK LOOP


def skew_phase_jumped(trim, mode):
    """The block is in an acquire skew phase in which some channel has jumped, by the state before the commit."""
    if mode != "acquire" or trim.mode != "acquire":
        return False
    return any(trim.jsign[1:])


def block_modes(args):
    """Mode of every block: --schedule, or --mode with track from --track-after on."""
    schedule = getattr(args, "schedule", None)
    if schedule:
        plan = []
        for item in schedule:
            name, _, count = item.partition(":")
            if name not in ("acquire", "track"):
                raise SystemExit(f"--schedule: {item} is not acquire:N or track:N")
            plan += [name] * int(count)
        return plan
    track_after = getattr(args, "track_after", None)
    return ["track" if track_after is not None and b >= track_after else args.mode for b in range(args.blocks)]


def run(args):
    m = args.m
    lanes = 2 * m
    coef = load_coefficients(args.taps, args.coefficients)
    half = len(coef)
    n = n_matrix(m)
    length = 1 << args.llog
    reach = 2 * half + 1

    if args.five_tone:
        tones = [(f, args.amplitude / 5, 0.3 * i) for i, f in enumerate(FIVE_TONES)]
        skew = FIVE_TONE_SKEW
    else:
        tones = [(f, args.amplitude, p) for f, p in zip(args.freq, args.phase or [0.0] * len(args.freq))]
        skew = args.skew
    if len(skew) != m:
        raise SystemExit(f"{len(skew)} skews given for M = {m}")

    inl = trim_inl(args.case_seed, args.inl_seed)
    trim_bit = Trim(m, args, exact=True)
    trim_double = Trim(m, args, exact=False)
    guard_bit = Runaway(m, args, exact=True)
    guard_double = Runaway(m, args, exact=False)
    settle = Settle(m, args)
    trim_en = bool(args.trim)
    plan = block_modes(args)
    auto = getattr(args, "auto", False)
    auto_track_from = None
    mode = None
    state = [0] * m
    state_double = [0.0] * m
    block_start = 0
    rows = []
    dtsat = 0
    clamps = 0
    gain = tone_gain(coef, tones[0][0]) if len(tones) == 1 else 1.0
    if not getattr(args, "record", None):
        args.record = 65536 if args.five_tone else 4096
    sndr_every = getattr(args, "sndr_every", 0)
    references = {}
    move = getattr(args, "move", None)
    moved_tones = [(float(move[1]), tones[0][1], tones[0][2])] if move else None
    if sndr_every:
        zero = [0.0] * m
        # The references start on a multiple of 65536 samples, in phase with every record
        references["zero_skew"] = record_figures(args, coef, tones, zero, [0] * m, 1 << 16)
        references["bypass"] = record_figures(args, coef, tones, plant_delays(skew, [0] * m, inl), [0] * m, 1 << 16)
        if move:
            references["zero_skew_moved"] = record_figures(args, coef, moved_tones, zero, [0] * m, 1 << 16)
            references["bypass_moved"] = record_figures(
                args, coef, moved_tones, plant_delays(skew, [0] * m, inl), [0] * m, 1 << 16)
    worst = dict(d=0.0, r=0.0, step=0.0, d_ratio=0.0, r_ratio=0.0, step_ratio=0.0)
    bit_only = getattr(args, "bit_only", False)
    sndr_from = getattr(args, "sndr_from", 0)
    for block in range(len(plan)):
        if move and block == int(move[0]):
            tones = moved_tones
        last_mode = mode
        mode = plan[block]
        if mode == "acquire" and auto_track_from is not None and block >= auto_track_from:
            mode = "track"
        if mode != last_mode:
            settle.restart()
        window_cycles = length if mode == "track" else length // 2
        window_first = block_start + SETTLE * lanes
        window_last = window_first + window_cycles * lanes
        block_start = window_last
        first = window_first - 1 - reach
        count = window_last - first + reach
        delays = plant_delays(skew, trim_bit.code, inl)
        code, ovr = plant(first, count, m, args.in_w, tones, delays, args.noise, args.seed)

        # Frames accumulated in the window
        frames = window_cycles * 2
        frame_group = np.tile([0, 1], window_cycles)
        if mode == "track":
            in_first_half = np.repeat(np.arange(window_cycles) < window_cycles // 2, 2)
            acc_mask = np.where(in_first_half, frame_group == 0, frame_group == 1)
        else:
            acc_mask = np.ones(frames, dtype=bool)

        dt = [dt_from_state(s) for s in state]
        dt_t = [v / float(1 << 19) for v in dt]
        y, good, start, x2_max = correct_bit(code, ovr, first, m, args.in_w, coef, dt, args.deriv2)
        offset = window_first - 1 - start
        y_win = y[offset : offset + frames * m + 1]
        good_win = good[offset : offset + frames * m + 1]
        d_bit, r_bit, counts = correlate(y_win, good_win, acc_mask, m, exact=False)
        step_bit = solve_bit(d_bit, r_bit, counts, args.mu_k, m, n)
        q1_bit = power_sum(y_win, good_win, acc_mask, m)
        sigma_bit = signature(r_bit, q1_bit, exact=True)
        u_bit = pair_power(y_win, good_win, acc_mask, m, exact=False)
        v_bit, level_bit = quality(u_bit, q1_bit, exact=True)
        if counts_unbalanced(counts) or max(counts) == 0:
            # Frame balance freezes the skew loop, so the block is no quality block
            v_bit = level_bit = None
        sigma_double = v_double = level_double = None

        if bit_only:
            # Grid runs read the bit-accurate chain alone
            e = 0.0
            d_diff, d_bound, r_diff, r_bound, step_diff, step_bound = [0.0], [1.0], 0.0, 1.0, 0.0, 1.0
            step_closed = [0.0] * m
        else:
            # Same dt, double arithmetic: the quantization difference of one block
            y_open = correct_double(code, first, m, args.in_w, coef, dt_t, args.deriv2)
            y_open_win = y_open[offset : offset + frames * m + 1]
            d_open, r_open, _ = correlate(y_open_win, good_win, acc_mask, m, exact=True)
            step_open = solve_double(d_open, r_open, counts, args.mu_k, m, n)

            e = sample_error_bound(coef, max(abs(v) for v in dt_t), x2_max)
            d_bound, r_bound = term_bounds(y_open_win, good_win, acc_mask, m, e)
            d_diff = [abs(a - b) for a, b in zip(d_bit, d_open)]
            r_diff = abs(r_bit - r_open)
            step_diff = max(abs(a - b) for a, b in zip(step_bit, step_open))
            step_bound = step_error_bound(d_open, r_open, d_bound, r_bound, args.mu_k, m, n, step_open)

            worst["d"] = max(worst["d"], max(d_diff))
            worst["r"] = max(worst["r"], r_diff)
            worst["step"] = max(worst["step"], step_diff)
            worst["d_ratio"] = max(worst["d_ratio"], max(a / b for a, b in zip(d_diff, d_bound)))
            worst["r_ratio"] = max(worst["r_ratio"], r_diff / r_bound)
            worst["step_ratio"] = max(worst["step_ratio"], step_diff / step_bound)

            # Closed loop in double, its own trajectory
            dt_double_t = [s / float(1 << 25) for s in state_double]
            code_closed = code
            if args.trim and trim_double.code != trim_bit.code:
                delays_double = plant_delays(skew, trim_double.code, inl)
                code_closed, _ = plant(first, count, m, args.in_w, tones, delays_double, args.noise, args.seed)
            y_closed = correct_double(code_closed, first, m, args.in_w, coef, dt_double_t, args.deriv2)
            y_closed_win = y_closed[offset : offset + frames * m + 1]
            d_closed, r_closed, counts_closed = correlate(y_closed_win, good_win, acc_mask, m, exact=True)
            step_closed = solve_double(d_closed, r_closed, counts_closed, args.mu_k, m, n)
            q1_double = power_sum(y_closed_win, good_win, acc_mask, m)
            sigma_double = signature(r_closed, q1_double, exact=False)
            u_double = pair_power(y_closed_win, good_win, acc_mask, m, exact=True)
            v_double, level_double = quality(u_double, q1_double, exact=False)
            if counts_unbalanced(counts_closed) or max(counts_closed) == 0:
                v_double = level_double = None

        step_lim = getattr(args, "step_lim", STEP_LIM_RESET)
        clamped = [False] * m
        if step_lim and getattr(args, "step_lim_mode", "clamp") == "scale":
            # Study option: the step vector shifted right as a whole until its largest entry fits
            big = max(abs(v) for v in step_bit)
            shift = 0
            while (big >> shift) > step_lim:
                shift += 1
            if shift:
                clamps += 1
                step_bit = [(v + (1 << (shift - 1))) >> shift for v in step_bit]
                step_closed = [v / float(1 << shift) for v in step_closed]
        elif step_lim:
            # The guard's step limit, ±STEP_LIM loop-state LSBs per channel
            clamps += sum(abs(v) > step_lim for v in step_bit)
            clamped = [abs(v) > step_lim for v in step_bit]
            trim_bit.clamped = [abs(v) > step_lim for v in step_bit]
            trim_double.clamped = [abs(v) > step_lim for v in step_closed]
            step_bit = [max(-step_lim, min(step_lim, v)) for v in step_bit]
            step_closed = [max(-step_lim, min(step_lim, v)) for v in step_closed]
        state_p = [sat_int(s + st, STATE_W) for s, st in zip(state, step_bit)]
        state_double_p = [s + st for s, st in zip(state_double, step_closed)]

        # Commit of the bit-accurate chain
        checked = False
        cause = None
        guard_bit.quality_level(v_bit, level_bit, state, trim_bit.code)
        qref_before = guard_bit.qref if guard_bit.qv else None
        level_move = guard_bit.level_move
        if guard_bit.stopped():
            guard_bit.freeze(block, sigma_bit)
            guard_bit.quality_update(v_bit, level_bit, True, state, trim_bit.code)
            trim_bit.frozen(mode)
        else:
            jumped = skew_phase_jumped(trim_bit, mode)
            limit = guard_bit.check(state_p, trim_bit.code, trim_en)
            quality_event = guard_bit.quality_event(v_bit, jumped)
            checked = guard_bit.checked_now
            if quality_event or limit:
                cause = "limit" if limit else "quality"
                state = guard_bit.event(block, trim_bit, state, trim_en, quality=not limit)
                settle.clear()
            else:
                settle.commit(step_bit, clamped, args.mu_k)
                dtsat += sum(v != s + st for v, s, st in zip(state_p, state, step_bit))
                bank_state, bank_code = list(state), list(trim_bit.code)
                state = trim_bit.update(state_p, mode) if trim_en else state_p
                guard_bit.adapted(trim_bit.code != bank_code)
                guard_bit.quality_update(v_bit, level_bit, False, bank_state, bank_code)

        # Commit of the double chain
        guard_double.quality_level(v_double, level_double, state_double, trim_double.code)
        if guard_double.stopped():
            guard_double.freeze(block, sigma_double)
            guard_double.quality_update(v_double, level_double, True, state_double, trim_double.code)
            trim_double.frozen(mode)
        else:
            jumped = skew_phase_jumped(trim_double, mode)
            limit = guard_double.check(state_double_p, trim_double.code, trim_en)
            if guard_double.quality_event(v_double, jumped) or limit:
                state_double = guard_double.event(block, trim_double, state_double, trim_en, quality=not limit)
            else:
                bank_state, bank_code = list(state_double), list(trim_double.code)
                state_double = trim_double.update(state_double_p, mode) if trim_en else state_double_p
                guard_double.adapted(trim_double.code != bank_code)
                guard_double.quality_update(v_double, level_double, False, bank_state, bank_code)

        # The commit in the first block of an acquire entry clears the stop after its own check
        if block + 1 < len(plan) and plan[block + 1] == "acquire" and plan[block] != "acquire":
            guard_bit.acquire_entry()
            guard_double.acquire_entry()
            settle.clear()
            auto_track_from = None

        # AUTO: the boundary after the next block reads this commit's settled and stop flags
        if auto and mode == "acquire" and auto_track_from is None and (settle.settled or guard_bit.stopped()):
            auto_track_from = block + 2
        fig_bit = fig_double = None
        if sndr_every and block >= sndr_from and ((block + 1) % sndr_every == 0 or block == len(plan) - 1):
            # The record opens the next block, after this commit has landed
            dt_next = [dt_from_state(v) for v in state]
            fig_bit = record_figures(args, coef, tones, plant_delays(skew, trim_bit.code, inl), dt_next, block_start)
            if not bit_only and np.all(np.isfinite(state_double)) and max(abs(v) for v in state_double) < 2.0**30:
                fig_double = record_figures(
                    args, coef, tones, plant_delays(skew, trim_double.code, inl),
                    [v / float(1 << 25) for v in state_double], block_start, exact=False,
                )
        # Skew left for the digital correction, relative to channel 1
        target_bit = plant_delays(skew, trim_bit.code, inl)
        target_double = plant_delays(skew, trim_double.code, inl)
        rows.append(
            dict(
                block=block,
                dt_bit=[dt_from_state(s) / float(1 << 19) for s in state],
                dt_double=[s / float(1 << 25) for s in state_double],
                step_bit=list(step_bit),
                code_bit=list(trim_bit.code),
                code_double=list(trim_double.code),
                target_bit=[v - target_bit[0] for v in target_bit],
                target_double=[v - target_double[0] for v in target_double],
                d_diff=max(d_diff),
                d_bound=max(d_bound),
                r_diff=r_diff,
                r_bound=r_bound,
                step_diff=step_diff,
                step_bound=step_bound,
                counts=counts,
                sample_bound=e,
                mode=mode,
                stop=guard_bit.counter if guard_bit.rule == "stop" else int(guard_bit.latched),
                wait=guard_bit.wait,
                sigma=sigma_bit,
                v=v_bit,
                qref=qref_before,
                checked=checked,
                level_move=level_move,
                cause=cause,
                gain=gain,
                fig_bit=fig_bit,
                fig_double=fig_double,
            )
        )
    worst["trim"] = dict(
        moves=trim_bit.moves, end_stops=trim_bit.end_stops, reverse_blocks=trim_bit.reverse_blocks,
        reverse_moves=trim_bit.reverse_moves, jumps=trim_bit.jumps, reverse_jumps=trim_bit.reverse_jumps,
        dtsat=dtsat, clamps=clamps, events=trim_bit.events, run_stops=len(guard_bit.blocks),
        run_blocks=guard_bit.blocks, stopped=guard_bit.stopped_commits, releases=guard_bit.releases,
        quality_blocks=guard_bit.quality_blocks,
        largest_w=guard_bit.largest / TRIM_STATE_LSB, settled=settle.settled, auto_track_from=auto_track_from,
    )
    worst["references"] = references
    return rows, worst, skew


def step_error_bound(d, r, d_bound, r_bound, mu_k, m, n, step_double):
    """Bound of |step_bit - step_double| from the sum bounds, the table and the final rounding."""
    if abs(r) <= r_bound:
        return float("inf")
    scale = 2.0 ** (26 - mu_k - math.log2(m))
    recip_error = 1 / 128 + 0.5 / 4112
    worst = 0.0
    for c in range(2, m + 1):
        row = n[c - 2]
        num = abs(float(np.dot(row, d)))
        num_err = float(np.dot(np.abs(row), d_bound))
        r_low = abs(r) - r_bound
        upper = (num + num_err) * scale / r_low * (1 + recip_error)
        exact = abs(step_double[c - 1])
        worst = max(worst, upper - exact, exact - (num - num_err) * scale / (abs(r) + r_bound) * (1 - recip_error))
    return worst + 0.5


# LOOP-GAIN PROBE


def one_block_step(args, coef, n, tones, skew, dt_lsb):
    """Double-precision step (T) and R'ss of one acquire block with plant skews skew (T) and Δt dt_lsb (2^-19 T)."""
    m = args.m
    half = len(coef)
    length = 1 << args.llog
    frames = length
    count = frames * m + 1 + 2 * (2 * half + 1) + m
    first = 1 << 20
    code, _ = plant(first, count, m, args.in_w, tones, skew, 0.0, args.seed)
    y = correct_double(code.astype(np.float64), first, m, args.in_w, coef, [v / float(1 << 19) for v in dt_lsb], args.deriv2)
    start = first + 2 * half
    # y index of a channel-M sample, so that frames start at channel 1
    offset = (m - 1 - start) % m
    y_win = y[offset : offset + frames * m + 1]
    good = np.ones(len(y_win), dtype=bool)
    d, r, counts = correlate(y_win, good, np.ones(frames, dtype=bool), m, exact=True)
    step = solve_double(d, r, counts, args.mu_k, m, n)
    return [v / float(1 << 25) for v in step], r


def gain_probe(args):
    """Measured gains of one block against the tone formulas, per frequency.

    K·g: Δt step per unit of residual, from a small Δt on channel 2 at zero skew.
    K:   Δt step per unit of plant skew, from a small skew on channel 2.
    g = (K·g)/K, and the formulas θ/sinθ and H(θ)/θ beside them. With --skew,
    the R'ss of the uncorrected plant relative to the zero-skew R'ss and the
    first step of every channel over μ times its skew follow.
    """
    coef = load_coefficients(args.taps, args.coefficients)
    n = n_matrix(args.m)
    mu = 2.0 ** -args.mu_k
    small = args.probe
    print(" k/512   θ/sinθ   g(H)    K meas   Kg meas  g meas   R'ss(skew)/R'ss(0)  first step/(μ·skew) per channel")
    for k in args.k:
        f = k / 512
        tones = [(f, args.amplitude, 0.0)]
        theta = 2 * math.pi * f
        zero = [0.0] * args.m
        step_k, r0 = one_block_step(args, coef, n, tones, [0.0, small] + [0.0] * (args.m - 2), [0] * args.m)
        dt_probe = [0, round(small * (1 << 19))] + [0] * (args.m - 2)
        step_kg, _ = one_block_step(args, coef, n, tones, zero, dt_probe)
        k_meas = step_k[1] / (mu * small)
        kg_meas = -step_kg[1] / (mu * dt_probe[1] / float(1 << 19))
        line = (f"{k:6d}  {theta / math.sin(theta):7.2f}  {tone_gain(coef, f):6.3f}  {k_meas:7.2f}  {kg_meas:7.2f}"
                f"  {kg_meas / k_meas:6.3f}")
        if args.skew_given:
            step_s, rs = one_block_step(args, coef, n, tones, args.skew, [0] * args.m)
            ratios = " ".join(f"{step_s[c] / (mu * args.skew[c]):+8.2f}" if args.skew[c] else "    -"
                              for c in range(1, args.m))
            line += f"  {rs / r0:18.3f}  {ratios}"
        print(line)
    return 0


# GRID OF SINGLE-TONE POINTS

# Case parameters of the grid presets: L, μ, acquire skew blocks, track blocks
PRESETS = {
    # sweep_ci_*: μ = 1/16, L = 4096, about 88 skew-phase blocks before the record
    "sweep": dict(llog=12, mu_k=4, acquire=88, track=0),
    # plan_reverse_move_*: μ = 1/32, L = 4096, about 48 skew blocks, then 41 track blocks
    "reverse": dict(llog=12, mu_k=5, acquire=48, track=41),
    # Every register at reset (L = 8192, μ = 1/64), acquire then track
    "reset": dict(llog=13, mu_k=6, acquire=150, track=100),
}


def grid_point(job):
    """Runs one (k, set) point of the grid and returns its summary."""
    k, set_name, base = job
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import sweep  # noqa: E402  (the named skew sets of the sweep)

    args = argparse.Namespace(**vars(base))
    preset = PRESETS[base.preset]
    args.llog = base.llog if base.llog_given else preset["llog"]
    args.mu_k = base.mu_k if base.mu_k_given else preset["mu_k"]
    acquire = preset["acquire"] if base.acquire_blocks is None else base.acquire_blocks
    track = preset["track"] if base.track_blocks is None else base.track_blocks
    args.blocks = acquire + track
    args.mode = "acquire"
    args.track_after = acquire if track else None
    args.five_tone = False
    args.freq = [k / 512]
    args.phase = [0.0]
    args.trim = not base.trim_off
    if set_name == "zero":
        # Zero plant skew and an ideal trim DAC: the loop's own bias
        args.skew = [0.0] * args.m
        args.inl_seed = 0
        args.case_seed = 0
    else:
        args.skew = sweep.skew_set(set_name)
        args.inl_seed = sweep.SET_SEEDS[set_name]
        args.case_seed = sweep.case_seed(k, set_name)
    args.sndr_every = 1
    args.bit_only = True
    # Figures of the last ten blocks, or of every block for --trace
    args.sndr_from = 0 if base.trace else args.blocks - 10
    with np.errstate(over="ignore", invalid="ignore"):
        rows, worst, _ = run(args)
    refs = worst["references"]
    sndr = [row["fig_bit"][1] for row in rows if row["fig_bit"]]
    trim = worst["trim"]
    # Lowest SNDR from the commit of the first runaway event on, with --trace
    after = [row["fig_bit"][1] for row in rows
             if base.trace and row["fig_bit"] and trim["run_blocks"] and row["block"] >= trim["run_blocks"][0]]
    last = rows[-1]
    codes = last["code_bit"]
    # Effective residual of the digital correction: analog skew minus g·Δt
    resid = max(abs(t - last["gain"] * d) for t, d in zip(last["target_bit"], last["dt_bit"]))
    tail = sndr[-10:]
    moved = "zero_skew_moved" in refs
    return dict(
        k=k, set=set_name, final=sndr[-1], tail_min=min(tail), zero=refs["zero_skew"][1],
        bypass=refs["bypass"][1], codes=codes[1:], end_stops=trim["end_stops"], dtsat=trim["dtsat"],
        jumps=trim["jumps"], reverse_jumps=trim["reverse_jumps"], moves=trim["moves"], stops=trim["run_stops"],
        stop_blocks=trim["run_blocks"], largest_w=trim["largest_w"], stopped=trim["stopped"],
        reverse_moves=trim["reverse_moves"], reverse_blocks=trim["reverse_blocks"], resid=resid,
        gain=last["gain"], sndr=sndr, events=trim["events"],
        max_code=max(max(abs(c) for c in row["code_bit"]) for row in rows),
        min_after=min(after) if after else None, releases=trim["releases"],
        zero_moved=refs["zero_skew_moved"][1] if moved else None,
        bypass_moved=refs["bypass_moved"][1] if moved else None,
        quality_blocks=trim["quality_blocks"], v=[row["v"] for row in rows],
        qref=[row["qref"] for row in rows], checked=[row["checked"] for row in rows],
        level_moves=[row["block"] for row in rows if row["level_move"]], modes=[row["mode"] for row in rows],
    )


def run_grid(args):
    """Final SNDR of single tones at k/512 fs on named skew sets, against zero skew and bypass."""
    import concurrent.futures

    jobs = [(k, name, args) for k in args.k for name in args.sets]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(grid_point, jobs))
    print(f"{'point':9} {'g':>5} {'final':>6} {'min10':>6} {'zero':>6} {'bypass':>6} {'resid T':>8}"
          f"  codes        maxc  jumps rev  moves rev blk  end sat  |w|max stops qual first  minev"
          f"  V0   Vend  verdict")
    passed = 0
    for r in results:
        within = r["final"] >= r["zero"] - 3.0 and r["final"] >= r["bypass"]
        runaway = r["end_stops"] > 0 or r["dtsat"] > 0
        verdict = ("within" if within else "MISS") + (" RUNAWAY" if runaway else "") + (" STOP" if r["stops"] else "")
        passed += within and not runaway
        first = r["stop_blocks"][0] if r["stop_blocks"] else "-"
        low = f"{r['min_after']:6.2f}" if r["min_after"] is not None else "     -"
        v_first, v_last = (f"{v:5d}" if v is not None else "    -" for v in (r["v"][0], r["v"][-1]))
        print(f"k{r['k']:03d}_{r['set']} {r['gain']:5.3f} {r['final']:6.2f} {r['tail_min']:6.2f}"
              f" {r['zero']:6.2f} {r['bypass']:6.2f} {r['resid']:8.1e}"
              f"  {' '.join(f'{c:+3d}' for c in r['codes']):12} {r['max_code']:4d}"
              f"  {r['jumps']:5d} {r['reverse_jumps']:3d}  {r['moves']:5d} {r['reverse_moves']:3d}"
              f" {r['reverse_blocks']:3d}  {r['end_stops']:3d} {r['dtsat']:3d}"
              f"  {r['largest_w']:6.1f} {r['stops']:5d} {len(r['quality_blocks']):4d} {first:>5} {low}"
              f" {v_first} {v_last}  {verdict}")
        if args.events:
            print("          moves (block, channel, move): "
                  + " ".join(f"({b},{c + 1},{v:+d})" for b, c, v in r["events"]))
            if r["stop_blocks"]:
                print("          runaway events at blocks: "
                      + " ".join(str(b) + ("q" if b in r["quality_blocks"] else "") for b in r["stop_blocks"])
                      + ", stops ended at blocks: " + (" ".join(str(b) for b in r["releases"]) or "-"))
        if args.trace:
            print("          SNDR by block: " + " ".join(f"{v:.1f}" for v in r["sndr"]))
            print("          V by block: " + " ".join("-" if v is None else str(v) for v in r["v"]))
    below = [r for r in results if r["final"] < r["bypass"] - 0.5]
    right = [r for r in results if not r["stops"] and not r["end_stops"] and not r["dtsat"] and r["final"] >= r["bypass"]]
    print(f"METRIC grid_within {passed} of {len(results)}")
    print(f"METRIC grid_below_bypass_0p5 {len(below)} events {sum(r['stops'] for r in results)}"
          f" points_with_event {sum(1 for r in results if r['stops'])}"
          f" quality_events {sum(len(r['quality_blocks']) for r in results)}"
          f" end_stops {sum(1 for r in results if r['end_stops'])} dtsat {sum(1 for r in results if r['dtsat'])}")
    if right:
        top = max(right, key=lambda r: r["largest_w"])
        print(f"METRIC grid_largest_w_right_sign {top['largest_w']:.1f} at k{top['k']:03d}_{top['set']}"
              f" of {len(right)} points")
    if args.json:
        Path(args.json).write_text(json.dumps(results, indent=1))
    return 0 if passed == len(results) else 1


def print_detail(rows, args):
    """Per-block Δt, code, analog skew and effective residual of every channel, in trim LSBs."""
    lsb = 512.0
    print("block mode     " + "  ".join(f"ch{c + 1}: code   Δt(LSB)  skew(LSB)  resid(LSB)"
                                      for c in range(1, args.m)) + "  stop   SNDR")
    for row in rows:
        parts = []
        for c in range(1, args.m):
            dt = row["dt_bit"][c] * lsb
            skew = row["target_bit"][c] * lsb
            parts.append(f"{row['code_bit'][c]:+9d} {dt:+9.3f} {skew:+10.3f} {skew - row['gain'] * dt:+11.4f}")
        fig = f"  {row['fig_bit'][1]:6.2f}" if row["fig_bit"] else ""
        print(f"{row['block']:5d} {row['mode']:8}" + "  ".join(parts) + f"  {row['stop']:4d}" + fig)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--m", type=int, default=4)
    parser.add_argument("--in-w", type=int, default=12)
    parser.add_argument("--taps", type=int, default=31)
    parser.add_argument("--deriv2", type=int, default=1)
    parser.add_argument("--llog", type=int, default=13)
    parser.add_argument("--mu-k", type=int, default=6)
    parser.add_argument("--mode", choices=["acquire", "track"], default="acquire")
    parser.add_argument("--blocks", type=int, default=40)
    parser.add_argument("--five-tone", action="store_true", help="tones and skews of the reference paper")
    parser.add_argument("--freq", type=float, nargs="*", default=[37 / 512])
    parser.add_argument("--phase", type=float, nargs="*")
    parser.add_argument("--amplitude", type=float, default=0.9, help="full scale, shared by five tones")
    parser.add_argument("--skew", type=float, nargs="*", default=[0.0, 0.02, -0.03, 0.01])
    parser.add_argument("--noise", type=float, default=0.0, help="RMS in input LSBs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coefficients", help="file with C_1..C_HALF, instead of the document")
    parser.add_argument("--track-after", type=int, help="blocks of acquire before track, with --mode acquire")
    parser.add_argument("--trim", action="store_true", help="trim codes under the handoff rules")
    parser.add_argument("--acq-wait", type=int, default=8, help="ACQ_WAIT, acquire blocks before jumps")
    parser.add_argument("--trim-thr", type=int, default=512, help="TRIM_THR in Δt LSBs")
    parser.add_argument("--trim-count", type=int, default=4, help="TRIM_COUNT in blocks")
    parser.add_argument("--trim-holdoff", type=int, default=16, help="TRIM_HOLDOFF in blocks")
    parser.add_argument("--acq-rule", choices=ACQ_RULES, default="bracket",
                        help="acquire jump rule, bracket as specified (see the Trim class)")
    parser.add_argument("--track-rule", choices=TRACK_RULES, default="latch",
                        help="track reverse-move rule, latch as specified (see the Trim class)")
    parser.add_argument("--step-lim", type=int, default=STEP_LIM_RESET,
                        help=f"STEP_LIM in loop-state LSBs, 0 none (reset {STEP_LIM_RESET})")
    parser.add_argument("--before", action="store_true",
                        help="the rules before this change: --acq-rule legacy --track-rule legacy --step-lim 0")
    parser.add_argument("--step-lim-mode", choices=["clamp", "scale"], default="clamp",
                        help="clamp each channel (the guard's rule) or shift the whole step vector (study)")
    parser.add_argument("--wait-clamp", type=int, default=0,
                        help="study: 1 lets a clamped step restart the channel's acquire wait and block its jump")
    parser.add_argument("--run-rule", choices=["stop", "latch", "off"], default="stop",
                        help="runaway stop: stop as specified, latch the earlier rule, off none (see Runaway)")
    parser.add_argument("--no-run-stop", action="store_true", help="the same as --run-rule off")
    parser.add_argument("--run-lim", type=int,
                        help="RUN_LIM in trim LSBs, 0 off (reset 120 up to 19 taps, 112 for 21, 104 for 23 and 25,"
                             " 96 for 27 and 29, 88 for 31)")
    parser.add_argument("--stop-hold", type=int, default=STOP_HOLD_RESET, help="STOP_HOLD in estimation commits")
    parser.add_argument("--stop-cap", type=int, default=STOP_CAP_RESET, help="STOP_CAP, largest stop exponent")
    parser.add_argument("--stop-clean", type=int, default=STOP_CLEAN_RESET,
                        help="STOP_CLEAN, clean adapting commits in a row that clear the exponent")
    parser.add_argument("--stop-sig", type=int, default=STOP_SIG_RESET,
                        help=f"STOP_SIG in 1/64 octave, 0 for the counter-only stop (reset {STOP_SIG_RESET})")
    parser.add_argument("--qual-lim", type=int, default=QUAL_LIM_RESET,
                        help=f"QUAL_LIM in 1/64 octave of U/Q_1, 0 turns the quality check off"
                             f" (reset {QUAL_LIM_RESET})")
    parser.add_argument("--move", nargs=2, type=float, metavar=("BLOCK", "FREQ"),
                        help="from block BLOCK on, one tone at FREQ (fs) of the same amplitude and phase")
    parser.add_argument("--auto", action="store_true",
                        help="LOOP_CFG.AUTO: acquire enters track once the skew loop is settled or stopped")
    parser.add_argument("--settle-k", type=int, default=4, help="SETTLE_K of the skew settle window")
    parser.add_argument("--settle-skew", type=int, default=65536, help="skew settle threshold THR, loop-state LSBs")
    parser.add_argument("--schedule", nargs="*",
                        help="modes of the run as acquire:N and track:N, in order, instead of --mode and --blocks")
    parser.add_argument("--inl-seed", type=int, default=0, help="INL seed of the trim command, 0 none")
    parser.add_argument("--case-seed", type=int, default=0, help="seed of the case, which the INL draw uses")
    parser.add_argument("--detail", action="store_true",
                        help="print per-block code, Δt, analog skew and residual per channel")
    parser.add_argument("--sndr-every", type=int, default=0,
                        help="SFDR and SNDR of the output every this many blocks (0: none)")
    parser.add_argument("--record", type=int, help="samples of a figure record (4096, 65536 five-tone)")
    parser.add_argument("--grid", action="store_true",
                        help="run single tones at --k /512 fs on the named --sets of sweep.py")
    parser.add_argument("--gain-probe", action="store_true",
                        help="measure K, K·g and g of one block at every --k, and with --skew the R'ss collapse")
    parser.add_argument("--probe", type=float, default=1e-3, help="probe skew and Δt of --gain-probe, T")
    parser.add_argument("--k", type=int, nargs="*", default=[9, 97, 201, 241, 249, 250, 252])
    parser.add_argument("--sets", nargs="*", default=["s00", "s01", "s02", "s03"],
                        help="skew sets of sweep.py, or zero for no plant skew")
    parser.add_argument("--preset", choices=sorted(PRESETS), default="sweep",
                        help="grid case parameters: sweep (mu 1/16), reverse (1/32, then track), reset")
    parser.add_argument("--acquire-blocks", type=int, help="grid: acquire skew blocks instead of the preset")
    parser.add_argument("--track-blocks", type=int, help="grid: track blocks instead of the preset")
    parser.add_argument("--events", action="store_true", help="grid: list every trim move")
    parser.add_argument("--trim-off", action="store_true", help="grid: trim moves off (TRIM_EN clear)")
    parser.add_argument("--trace", action="store_true", help="grid: print the SNDR of every block")
    parser.add_argument("-j", "--jobs", type=int, default=8)
    parser.add_argument("--json", help="write the per-block rows here")
    args = parser.parse_args()
    if args.before:
        args.acq_rule, args.track_rule, args.step_lim = "legacy", "legacy", 0
    args.llog_given = "--llog" in sys.argv
    args.mu_k_given = "--mu-k" in sys.argv
    args.skew_given = "--skew" in sys.argv

    if args.gain_probe:
        return gain_probe(args)

    if args.grid:
        return run_grid(args)

    rows, worst, skew = run(args)
    if args.detail:
        print_detail(rows, args)
    else:
        print("block  max|dd|/bound  |dR|/bound  |dstep|/bound   dt bit (T)  dt double (T)")
        for row in rows:
            print(
                f"{row['block']:5d}  {row['d_diff']:10.4g}/{row['d_bound']:<10.4g}"
                f" {row['r_diff']:9.4g}/{row['r_bound']:<10.4g}"
                f" {row['step_diff']:7.3g}/{row['step_bound']:<8.3g}"
                f" {' '.join(f'{v:+.6f}' for v in row['dt_bit'][1:])}"
                f"  {' '.join(f'{v:+.6f}' for v in row['dt_double'][1:])}"
                + (f"  codes {' '.join(str(c) for c in row['code_bit'][1:])}" if args.trim else "")
                + (f"  SFDR {row['fig_bit'][0]:.2f} SNDR {row['fig_bit'][1]:.2f}" if row["fig_bit"] else "")
            )
    final_dt = max(abs(a - b) for a, b in zip(rows[-1]["dt_bit"], rows[-1]["dt_double"]))
    residual_bit = max(abs(a - s) for a, s in zip(rows[-1]["dt_bit"], rows[-1]["target_bit"]))
    residual_double = max(abs(a - s) for a, s in zip(rows[-1]["dt_double"], rows[-1]["target_double"]))
    if args.trim:
        trim = worst["trim"]
        print(f"METRIC final_code_bit {' '.join(str(c) for c in rows[-1]['code_bit'])}")
        print(f"METRIC final_code_double {' '.join(str(c) for c in rows[-1]['code_double'])}")
        print(f"METRIC trim_moves {trim['moves']} end_stops {trim['end_stops']}"
              f" reverse_blocks {trim['reverse_blocks']} reverse_moves {trim['reverse_moves']}"
              f" jumps {trim['jumps']} reverse_jumps {trim['reverse_jumps']} dtsat {trim['dtsat']}")
    trim = worst["trim"]
    print(f"METRIC runaway_events {trim['run_stops']} blocks {' '.join(str(b) for b in trim['run_blocks']) or '-'}"
          f" quality {' '.join(str(b) for b in trim['quality_blocks']) or '-'}"
          f" stopped_commits {trim['stopped']} largest_w {trim['largest_w']:.2f}")
    if worst["references"]:
        refs = worst["references"]
        print(f"METRIC zero_skew_sfdr {refs['zero_skew'][0]:.2f} sndr {refs['zero_skew'][1]:.2f}")
        print(f"METRIC bypass_sfdr {refs['bypass'][0]:.2f} sndr {refs['bypass'][1]:.2f}")
        print(f"METRIC final_sfdr_bit {rows[-1]['fig_bit'][0]:.2f} sndr {rows[-1]['fig_bit'][1]:.2f}")
    print(f"METRIC worst_d_over_bound {worst['d_ratio']:.4g}")
    print(f"METRIC worst_r_over_bound {worst['r_ratio']:.4g}")
    print(f"METRIC worst_step_over_bound {worst['step_ratio']:.4g}")
    print(f"METRIC worst_step_diff {worst['step']:.4g}")
    print(f"METRIC final_dt_diff_T {final_dt:.3e}")
    print(f"METRIC final_residual_bit_T {residual_bit:.3e}")
    print(f"METRIC final_residual_double_T {residual_double:.3e}")
    if args.json:
        Path(args.json).write_text(json.dumps(dict(rows=rows, worst=worst), indent=1))
    ok = worst["d_ratio"] <= 1 and worst["r_ratio"] <= 1 and worst["step_ratio"] <= 1
    print("PASS" if ok else "FAIL: a bit-accurate result left its quantization bound")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
