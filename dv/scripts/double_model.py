#!/usr/bin/env python3
"""Double-precision skew estimator beside a bit-accurate reference, block by block.

Both chains see the same plant samples. The bit-accurate chain follows the
specification (level stage at unity gain and zero offset, differentiators,
skew stage, correlators, solver, loop state). The double chain uses the same
coefficients as real numbers and no rounding or saturation anywhere. With
--trim both chains carry trim codes under the handoff rules, and the double
closed loop samples the plant with its own codes.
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
TRIM_DT_LSB = 1024
CODE_MIN = -64
CODE_MAX = 63
MASK64 = (1 << 64) - 1

FIVE_TONES = [200 / 2048, 373 / 2048, 552 / 2048, 741 / 2048, 937 / 2048]
FIVE_TONE_SKEW = [0.0, 0.005, -0.055, -0.03]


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


class Trim:
    """Trim codes of one chain under the handoff rules of the specification.

    Every block of the model is an adapting block of the skew loop, in the
    acquire skew phase or in track. Loop states are in loop-state LSBs,
    integers for the bit-accurate chain and floats for the double chain.
    """

    def __init__(self, m, args, exact):
        self.m = m
        self.args = args
        self.exact = exact
        self.code = [0] * m
        self.count = [0] * m
        self.sign = [0] * m
        self.last = [0] * m
        self.since = [0] * m
        self.adapted = 0
        self.end_stops = 0
        self.reverse_blocks = 0
        self.moves = 0
        self.reverse_moves = 0

    def dt(self, state):
        return dt_from_state(state) if self.exact else state / 64.0

    def update(self, state_p, mode):
        """Moves of one commit. Returns the new loop states."""
        args = self.args
        moves = [0] * self.m
        for c in range(1, self.m):
            dt_p = self.dt(state_p[c])
            if mode == "acquire":
                # An acquire commit forgets the last move and clears the count
                self.last[c] = self.count[c] = self.sign[c] = 0
                if self.adapted >= args.acq_wait:
                    whole = int(abs(dt_p) // TRIM_DT_LSB)
                    moves[c] = -whole if dt_p > 0 else whole
                continue
            self.since[c] += 1
            sign = (dt_p > 0) - (dt_p < 0)
            if abs(dt_p) <= args.trim_thr:
                self.count[c] = 0
            elif sign != self.sign[c]:
                self.count[c] = 1
            else:
                self.count[c] += 1
            self.sign[c] = sign if abs(dt_p) > args.trim_thr else 0
            if self.count[c] >= max(1, args.trim_count):
                move = -sign
                blocked = self.last[c] == -move and (
                    args.trim_holdoff == 255 or self.since[c] <= args.trim_holdoff
                )
                if blocked:
                    self.reverse_blocks += 1
                    self.count[c] = max(1, args.trim_count)
                else:
                    if self.last[c] == -move:
                        self.reverse_moves += 1
                    moves[c] = move
                    self.count[c] = 0
                    self.last[c] = move
                    self.since[c] = 0
        self.adapted += 1
        states = list(state_p)
        for c in range(1, self.m):
            if moves[c] == 0:
                continue
            new = max(CODE_MIN, min(CODE_MAX, self.code[c] + moves[c]))
            applied = new - self.code[c]
            if applied != moves[c]:
                self.end_stops += 1
            if applied:
                self.moves += 1
            self.code[c] = new
            shifted = states[c] + TRIM_STATE_LSB * applied
            states[c] = sat_int(shifted, STATE_W) if self.exact else shifted
        return states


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


# BLOCK LOOP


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
    state = [0] * m
    state_double = [0.0] * m
    block_start = 0
    rows = []
    worst = dict(d=0.0, r=0.0, step=0.0, d_ratio=0.0, r_ratio=0.0, step_ratio=0.0)
    for block in range(args.blocks):
        # Acquire blocks, then track from block track_after on when it is given
        track_after = getattr(args, "track_after", None)
        mode = "track" if track_after is not None and block >= track_after else args.mode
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

        state = [sat_int(s + st, STATE_W) for s, st in zip(state, step_bit)]
        state_double = [s + st for s, st in zip(state_double, step_closed)]
        if args.trim:
            state = trim_bit.update(state, mode)
            state_double = trim_double.update(state_double, mode)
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
            )
        )
    worst["trim"] = dict(
        moves=trim_bit.moves, end_stops=trim_bit.end_stops, reverse_blocks=trim_bit.reverse_blocks,
        reverse_moves=trim_bit.reverse_moves,
    )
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
    parser.add_argument("--trim-holdoff", type=int, default=255, help="TRIM_HOLDOFF in blocks")
    parser.add_argument("--inl-seed", type=int, default=0, help="INL seed of the trim command, 0 none")
    parser.add_argument("--case-seed", type=int, default=0, help="seed of the case, which the INL draw uses")
    parser.add_argument("--json", help="write the per-block rows here")
    args = parser.parse_args()

    rows, worst, skew = run(args)
    print("block  max|dd|/bound  |dR|/bound  |dstep|/bound   dt bit (T)  dt double (T)")
    for row in rows:
        print(
            f"{row['block']:5d}  {row['d_diff']:10.4g}/{row['d_bound']:<10.4g}"
            f" {row['r_diff']:9.4g}/{row['r_bound']:<10.4g}"
            f" {row['step_diff']:7.3g}/{row['step_bound']:<8.3g}"
            f" {' '.join(f'{v:+.6f}' for v in row['dt_bit'][1:])}"
            f"  {' '.join(f'{v:+.6f}' for v in row['dt_double'][1:])}"
            + (f"  codes {' '.join(str(c) for c in row['code_bit'][1:])}" if args.trim else "")
        )
    final_dt = max(abs(a - b) for a, b in zip(rows[-1]["dt_bit"], rows[-1]["dt_double"]))
    residual_bit = max(abs(a - s) for a, s in zip(rows[-1]["dt_bit"], rows[-1]["target_bit"]))
    residual_double = max(abs(a - s) for a, s in zip(rows[-1]["dt_double"], rows[-1]["target_double"]))
    if args.trim:
        trim = worst["trim"]
        print(f"METRIC final_code_bit {' '.join(str(c) for c in rows[-1]['code_bit'])}")
        print(f"METRIC final_code_double {' '.join(str(c) for c in rows[-1]['code_double'])}")
        print(f"METRIC trim_moves {trim['moves']} end_stops {trim['end_stops']}"
              f" reverse_blocks {trim['reverse_blocks']} reverse_moves {trim['reverse_moves']}")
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
