#!/usr/bin/env python3
"""Single-tone skew sweep on the M = 4 target build.

Every point is a tone at k/512 fs with one seeded skew set. A point passes when
its SNDR after convergence is within 3 dB of the SNDR of the same build with
zero plant skew, and no lower than the bypass SNDR of the same stimulus
measured at the start of the run. Points within two bins of a critical
frequency j*fs/(2M) are excluded. Acquire runs its offset and gain phases
first, then the skew phase with trim jumps on a trim DAC with a seeded
nonlinearity.

  --write-ci      write the CI subset (every eighth k, four sets) as test cases
  --full          write the full grid (k = 1 to 252, 20 sets) under the build
                  folder, run its points in parallel on the harness and merge
                  the results into the table of every set run so far
  --chain         run the bit-accurate chain of double_model.py as a closed loop
                  on the CI subset and print each point's SNDR beside the RTL's
                  pass limit
  --k, --sets     restrict --full or --chain to some frequencies and sets

The zero-skew reference comes from the bit-accurate chain of double_model.py on
the plant formula, which is exact for a coherent record because the
quantization error of a k/512 tone repeats every 512 samples. The expected
bypass SNDR comes from the same plant formula with the trim codes at zero.
"""

import argparse
import concurrent.futures
import math
import os
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import double_model as dm  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"

M = 4
IN_W = 12
TAPS = 31
BINS = 512
AMPLITUDE = 0.9
SKEW_RANGE = 0.04
LLOG = 12
MU_K = 4
BLOCKS = 100
RECORD = 4096
MARGIN_DB = 3.0
# Allowed distance of the harness's bypass SNDR from this script's, for
# samples that round the other way
BYPASS_TOL = 0.05
TRIM_LAT = 12
ACQ_WAIT = 8
# Most blocks that the offset and gain phases may take
PHASE_BLOCKS = 40
# AUTO clear, TRIM set, other LOOP_CFG fields at their reset values
LOOP_CFG = 0x2432
WINDOW_CFG = 0x000810 | (ACQ_WAIT << 16)

# Named skew sets, the first four form the CI subset
SET_SEEDS = {f"s{i:02d}": 7100 + i for i in range(20)}
CI_SETS = ["s00", "s01", "s02", "s03"]


def skew_set(name):
    rng = np.random.default_rng(SET_SEEDS[name])
    return [0.0] + [float(round(v, 6)) for v in rng.uniform(-SKEW_RANGE, SKEW_RANGE, M - 1)]


def critical(k):
    spacing = BINS // (2 * M)
    return any(abs(k - j * spacing) <= 2 for j in range(0, 2 * M + 1))


def config_word(llog, mu_k, x2_en=1, tlat=0):
    return llog | (mu_k << 8) | (x2_en << 16) | (tlat << 24)


# REFERENCE


def sndr(record, bins):
    spectrum = np.abs(np.fft.rfft(record)) ** 2
    signal = sum(spectrum[b] for b in bins)
    other = spectrum[1 : len(record) // 2 + 1].sum() - signal
    return 10 * math.log10(signal / other)


def zero_skew_sndr(k, coef):
    """SNDR of the bit-accurate chain with zero plant skew and Δt = 0."""
    freq = k / BINS
    half = len(coef)
    first = 0
    count = RECORD + 8 * half
    code, ovr = dm.plant(first, count, M, IN_W, [(freq, AMPLITUDE, 0.0)], [0.0] * M, 0.0, 1)
    y, _, start, _ = dm.correct_bit(code, ovr, first, M, IN_W, coef, [0] * M, 1)
    bin_index = k * RECORD // BINS
    return sndr(y[:RECORD].astype(np.float64), [bin_index])


def dac_inl(seed):
    """INL of every trim code in trim LSBs, drawn from the INL seed alone as the harness plant does."""
    return [((dm.mix64(0x1A1E ^ dm.mix64(seed ^ dm.mix64(c))) >> 11) + 0.5) / float(1 << 53) - 0.5
            for c in range(128)]


def bypass_sndr(k, set_name):
    """SNDR of the plant's codes with the set's skews and every trim code at zero."""
    delays = dm.plant_delays(skew_set(set_name), [0] * M, dac_inl(SET_SEEDS[set_name]))
    code, _ = dm.plant(0, RECORD, M, IN_W, [(k / BINS, AMPLITUDE, 0.0)], delays, 0.0, 1)
    return sndr(code.astype(np.float64), [k * RECORD // BINS])


def case_seed(k, set_name):
    return SET_SEEDS[set_name] * 1000 + k


def chain_sndr(k, set_name, coef, coefficients):
    """SNDR of the bit-accurate chain after BLOCKS closed-loop skew blocks, with the final Δt and codes."""
    skew = skew_set(set_name)
    args = argparse.Namespace(
        m=M, in_w=IN_W, taps=TAPS, deriv2=1, llog=LLOG, mu_k=MU_K, mode="acquire", blocks=BLOCKS,
        five_tone=False, freq=[k / BINS], phase=[0.0], amplitude=AMPLITUDE, skew=skew, noise=0.0,
        seed=1, coefficients=coefficients, json=None, trim=True, acq_wait=ACQ_WAIT, trim_thr=512,
        trim_count=4, trim_holdoff=255, inl_seed=SET_SEEDS[set_name], case_seed=case_seed(k, set_name),
    )
    # The double closed loop diverges above the differentiator's band and
    # overflows. Only the bit-accurate rows are used here, so that is ignored.
    with np.errstate(over="ignore", invalid="ignore"):
        rows, _, _ = dm.run(args)
    last = rows[-1]
    dt = [round(v * (1 << 19)) for v in last["dt_bit"]]
    inl = dm.trim_inl(args.case_seed, args.inl_seed)
    delays = dm.plant_delays(skew, last["code_bit"], inl)
    count = RECORD + 8 * len(coef)
    code, ovr = dm.plant(0, count, M, IN_W, [(k / BINS, AMPLITUDE, 0.0)], delays, 0.0, 1)
    y, _, _, _ = dm.correct_bit(code, ovr, 0, M, IN_W, coef, dt, 1)
    residual = max(abs(a - b) for a, b in zip(last["dt_bit"], last["target_bit"]))
    return sndr(y[:RECORD].astype(np.float64), [k * RECORD // BINS]), residual, last["code_bit"]


# CASE TEXT


def case_text(k, set_name, reference, bypass, suite):
    skew = skew_set(set_name)
    low = reference - MARGIN_DB
    blocks = BLOCKS + PHASE_BLOCKS
    lines = [
        "# Generated by dv/scripts/sweep.py --write-ci.",
        f"# Tone {k}/512 fs, skew set {set_name} (seed {SET_SEEDS[set_name]}), reduced L and μ, trim on",
        "build m4",
        f"suite {suite}",
        f"seed {case_seed(k, set_name)}",
        "needs estimator",
        f"timeout {(blocks + 4) * (512 + (1 << LLOG) // 2) + 30000 + RECORD}",
        f"tone {k}/{BINS} {AMPLITUDE}",
    ]
    lines += [f"skew {c + 1} {v}" for c, v in enumerate(skew) if c > 0]
    lines += [
        f"trim {TRIM_LAT} {SET_SEEDS[set_name]}",
        "reset 2",
        f"# bypass SNDR {bypass:.2f} dB from the plant formula",
        f"bypass_sndr {RECORD} {bypass - BYPASS_TOL:.2f} {bypass + BYPASS_TOL:.2f}",
        f"write CONFIG {hex(config_word(LLOG, MU_K, tlat=TRIM_LAT))}",
        f"write LOOP_CFG {hex(LOOP_CFG)}",
        f"write WINDOW_CFG {hex(WINDOW_CFG)}",
        "write CMD 0x1",
        "write CTRL 2",
        f"wait_phase 2 {PHASE_BLOCKS}",
        f"wait_boundary {BLOCKS}",
        f"# zero-skew reference {reference:.2f} dB from the bit-accurate chain",
        f"sndr {RECORD} {low:.2f} 200 above_bypass",
    ]
    return "\n".join(lines) + "\n"


def points(ks, sets):
    for k in ks:
        if critical(k):
            continue
        for name in sets:
            yield k, name


def write_cases(folder, ks, sets, suite, coef, prefix):
    folder.mkdir(parents=True, exist_ok=True)
    cases = {}
    references = {}
    for k, name in points(ks, sets):
        if k not in references:
            references[k] = zero_skew_sndr(k, coef)
        case = f"{prefix}_k{k:03d}_{name}"
        text = case_text(k, name, references[k], bypass_sndr(k, name), suite)
        (folder / f"{case}.case").write_text(text)
        cases[case] = (k, name, references[k])
    return cases


# FULL GRID

PHASE_NAMES = {0: "offset", 1: "gain", 2: "skew", 3: "no"}
COLUMNS = ["k", "set", "sndr", "reference", "bypass", "result", "reason", "revision"]
GRID = range(1, BINS // 2 - 3)
PHASE_MISS = re.compile(r"acquire phase 2 not reached within (\d+) blocks, phase (\d) at the last")


def revision():
    try:
        res = subprocess.run(["git", "-C", str(ROOT), "describe", "--always", "--dirty"],
                             capture_output=True, text=True, timeout=30)
    except (OSError, subprocess.TimeoutExpired):
        return "unknown"
    return res.stdout.strip() or "unknown"


def metric_values(metrics):
    words = metrics.split()
    return dict(zip(words[::2], words[1::2]))


def verdict(result):
    """Result and reason of one point. A point that failed for any reason is a miss."""
    ok, detail, _, misses = result
    if ok:
        return "within", ""
    phase = PHASE_MISS.search(detail)
    if phase:
        return "miss", (f"phase never reached skew, {PHASE_NAMES[int(phase[2])]} phase after "
                        f"{phase[1]} blocks")
    if misses:
        reasons = []
        for check, figure, low, _ in misses:
            if check == "sndr":
                reasons.append(f"SNDR below the {MARGIN_DB:g} dB limit of {low:.2f} dB")
            elif check == "bypass":
                reasons.append(f"SNDR {-figure:.2f} dB below bypass")
            else:
                reasons.append(f"{check} {figure:g} outside its limits")
        return "miss", ", ".join(reasons)
    return "miss", "failed: " + " ".join(detail.split())


def read_table(path):
    rows = {}
    if path.exists():
        lines = path.read_text().splitlines()
        for line in lines[1:]:
            fields = line.split("\t")
            if len(fields) == len(COLUMNS):
                rows[int(fields[0])] = dict(zip(COLUMNS, fields))
    return rows


def write_table(path, rows):
    lines = ["\t".join(COLUMNS)]
    lines += ["\t".join(rows[k][c] for c in COLUMNS) for k in sorted(rows)]
    path.write_text("\n".join(lines) + "\n")


def run_grid(build, ks, sets, coef, jobs, wall_limit):
    """Runs the points of the given sets in parallel and merges them into each set's table."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests  # noqa: E402

    folder = build / "cases"
    cases = write_cases(folder, ks, sets, "full", coef, "sweep_full")
    print(f"{len(cases)} points in {folder}, {jobs} jobs", flush=True)
    run_tests.BUILD = build / "top"
    binary, error = run_tests.build_variant("m4", jobs)
    results = {}
    if error:
        print(f"BUILD m4: {error}", flush=True)
        results = {name: (False, f"build m4: {error}", "", None) for name in cases}
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = {pool.submit(run_tests.run_case, name, folder / f"{name}.case", binary,
                                   wall_limit): name for name in cases}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                try:
                    results[name] = future.result()
                except Exception as e:  # a runner fault is a miss of the point
                    results[name] = (False, f"runner error: {e}", "", None)
                result, reason = verdict(results[name])
                print(f"{name}  {result}  {reason}", flush=True)

    tables = build / "results"
    tables.mkdir(parents=True, exist_ok=True)
    rev = revision()
    new = {name: {} for name in sets}
    for k in ks:
        if critical(k):
            for name in sets:
                new[name][k] = {"k": str(k), "set": name, "sndr": "-", "reference": "-",
                                "bypass": "-", "result": "excluded",
                                "reason": "within two bins of a critical frequency", "revision": rev}
    for case, (k, name, reference) in cases.items():
        values = metric_values(results[case][2])
        result, reason = verdict(results[case])
        new[name][k] = {"k": str(k), "set": name, "sndr": values.get("sndr_db", "-"),
                        "reference": f"{reference:.2f}",
                        "bypass": values.get("bypass_sndr_db", "-"),
                        "result": result, "reason": reason, "revision": rev}
    for name in sets:
        path = tables / f"{name}.tsv"
        rows = read_table(path)
        rows.update(new[name])
        write_table(path, rows)
    misses = [case for case in cases if verdict(results[case])[0] != "within"]
    return misses


def summary(build):
    """Writes results.txt from every set's table and returns its text."""
    tables = build / "results"
    every = {name: read_table(tables / f"{name}.tsv") for name in SET_SEEDS}
    run = [name for name in SET_SEEDS if every[name]]
    grid_points = sum(1 for k in GRID if not critical(k))
    out = [
        f"Single-tone sweep, M = 4 target build, k/{BINS} fs for k = {GRID[0]} to {GRID[-1]}",
        f"A point is within when its SNDR is within {MARGIN_DB:g} dB of the zero-skew "
        "reference and not below the bypass SNDR of the same run.",
        "",
        "Sets run: " + (" ".join(run) if run else "none"),
        "Sets not run: " + (" ".join(n for n in SET_SEEDS if n not in run) or "none"),
        "",
        f"{'set':4}  {'points run':>10}  {'within':>6}  {'miss':>4}  {'excluded':>8}  revision",
    ]
    total = {"run": 0, "within": 0, "miss": 0}
    for name in run:
        rows = every[name].values()
        counted = [r for r in rows if r["result"] != "excluded"]
        within = sum(r["result"] == "within" for r in counted)
        excluded = len(rows) - len(counted)
        revisions = " ".join(sorted({r["revision"] for r in rows}))
        out.append(f"{name:4}  {len(counted):>4} of {grid_points:<3}  {within:>6}  "
                   f"{len(counted) - within:>4}  {excluded:>8}  {revisions}")
        total["run"] += len(counted)
        total["within"] += within
        total["miss"] += len(counted) - within
    out.append(f"{'all':4}  {total['run']:>10}  {total['within']:>6}  {total['miss']:>4}")

    header = (f"{'k':>3}  {'f/fs':>6}  {'set':4}  {'SNDR':>6}  {'ref':>6}  {'bypass':>6}  "
              f"{'result':8}  reason")

    def line(r):
        k = int(r["k"])
        return (f"{k:>3}  {k / BINS:6.4f}  {r['set']:4}  {r['sndr']:>6}  {r['reference']:>6}  "
                f"{r['bypass']:>6}  {r['result']:8}  {r['reason']}")

    missed = [r for name in run for r in every[name].values() if r["result"] == "miss"]
    out += ["", f"Misses ({len(missed)})", header]
    out += [line(r) for r in sorted(missed, key=lambda r: (int(r["k"]), r["set"]))]
    out += ["", "Every point", header]
    for name in run:
        out += [line(every[name][k]) for k in sorted(every[name])]
    text = "\n".join(out) + "\n"
    (build / "results.txt").write_text(text)
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--write-ci", action="store_true")
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--chain", action="store_true")
    parser.add_argument("--k", type=int, nargs="*", help="frequencies of --full or --chain")
    parser.add_argument("--sets", nargs="*", help="skew sets of --full or --chain")
    parser.add_argument("--coefficients", help="file with C_1..C_HALF instead of the document")
    parser.add_argument("--build", default=str(ROOT / "build" / "sweep"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--wall-limit", type=int, default=900, help="seconds per point")
    args = parser.parse_args()
    if not (args.write_ci or args.full or args.chain):
        parser.error("give --write-ci, --full or --chain")
    unknown = [name for name in args.sets or [] if name not in SET_SEEDS]
    if unknown:
        parser.error(f"unknown skew sets {' '.join(unknown)}")

    coef = dm.load_coefficients(TAPS, args.coefficients)
    status = 0
    if args.write_ci:
        names = write_cases(CASES, range(1, 253, 8), CI_SETS, "ci", coef, "sweep_ci")
        print(f"{len(names)} CI sweep cases written")

    if args.full:
        build = Path(args.build).resolve()
        ks = args.k or list(GRID)
        outside = [k for k in ks if k not in GRID]
        if outside:
            parser.error(f"frequencies outside {GRID[0]} to {GRID[-1]}: "
                         f"{' '.join(map(str, outside))}")
        if all(critical(k) for k in ks):
            print("FAIL: every requested point is next to a critical frequency")
            return 1
        misses = run_grid(build, ks, args.sets or list(SET_SEEDS), coef, args.jobs, args.wall_limit)
        text = summary(build)
        print("\n" + text[:text.index("Every point")].rstrip())
        print(f"\nResults in {build / 'results.txt'} and {build / 'results'}")
        print(f"{len(misses)} misses in this run")
        status = 1 if misses else 0

    if args.chain:
        chosen = list(points(args.k or range(1, 253, 8), args.sets or CI_SETS))
        if not chosen:
            print("FAIL: every requested point is next to a critical frequency")
            return 1
        within = 0
        references = {}
        print(f"{'point':8}  {'chain SNDR':>10}  {'reference':>9}  residual (T)  codes")
        for k, name in chosen:
            if k not in references:
                references[k] = zero_skew_sndr(k, coef)
            value, residual, codes = chain_sndr(k, name, coef, args.coefficients)
            ok = value >= references[k] - MARGIN_DB
            within += ok
            print(f"k{k:03d}_{name}  {value:10.2f}  {references[k]:9.2f}  {residual:.3e}"
                  f"  {' '.join(f'{c:+d}' for c in codes[1:])}  {'within' if ok else 'miss'}",
                  flush=True)
        print(f"{within} of {len(chosen)} points within {MARGIN_DB:g} dB of the zero-skew reference")
    return status


if __name__ == "__main__":
    sys.exit(main())
