#!/usr/bin/env python3
"""Single-tone skew sweep on the M = 4 target build.

Every point is a tone at k/512 fs with one seeded skew set. A point passes when
its SNDR after convergence is within 3 dB of the SNDR of the same build with
zero plant skew. Points within two bins of a critical frequency j*fs/(2M) are
skipped.

  --write-ci      write the CI subset (every eighth k, four sets) as test cases
  --full          write the full grid (k = 1 to 252, 20 sets) under the build
                  folder and run it through the harness runner
  --chain         run the bit-accurate chain of double_model.py as a closed loop
                  on the CI subset and print each point's SNDR beside the RTL's
                  pass limit
  --k, --sets     restrict --full or --chain to some frequencies and sets

The zero-skew reference comes from the bit-accurate chain of double_model.py on
the plant formula, which is exact for a coherent record because the
quantization error of a k/512 tone repeats every 512 samples.
"""

import argparse
import math
import os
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
MU_K = 3
BLOCKS = 80
RECORD = 4096
MARGIN_DB = 3.0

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


def chain_sndr(k, set_name, coef, coefficients):
    """SNDR of the bit-accurate chain after BLOCKS closed-loop blocks, with the final Δt."""
    skew = skew_set(set_name)
    args = argparse.Namespace(
        m=M, in_w=IN_W, taps=TAPS, deriv2=1, llog=LLOG, mu_k=MU_K, mode="acquire", blocks=BLOCKS,
        five_tone=False, freq=[k / BINS], phase=[0.0], amplitude=AMPLITUDE, skew=skew, noise=0.0,
        seed=1, coefficients=coefficients, json=None,
    )
    # The double closed loop diverges above the differentiator's band and
    # overflows. Only the bit-accurate rows are used here, so that is ignored.
    with np.errstate(over="ignore", invalid="ignore"):
        rows, _, _ = dm.run(args)
    dt = [round(v * (1 << 19)) for v in rows[-1]["dt_bit"]]
    count = RECORD + 8 * len(coef)
    code, ovr = dm.plant(0, count, M, IN_W, [(k / BINS, AMPLITUDE, 0.0)], skew, 0.0, 1)
    y, _, _, _ = dm.correct_bit(code, ovr, 0, M, IN_W, coef, dt, 1)
    residual = max(abs(a - b) for a, b in zip(rows[-1]["dt_bit"], skew))
    return sndr(y[:RECORD].astype(np.float64), [k * RECORD // BINS]), residual


# CASE TEXT


def case_text(k, set_name, reference, suite):
    skew = skew_set(set_name)
    low = reference - MARGIN_DB
    lines = [
        f"# Tone {k}/512 fs, skew set {set_name} (seed {SET_SEEDS[set_name]}), reduced L and μ",
        "build m4",
        f"suite {suite}",
        f"seed {SET_SEEDS[set_name] * 1000 + k}",
        "needs estimator",
        f"timeout {(BLOCKS + 4) * (512 + (1 << LLOG) // 2) + 20000}",
        f"tone {k}/{BINS} {AMPLITUDE}",
    ]
    lines += [f"skew {c + 1} {v}" for c, v in enumerate(skew) if c > 0]
    lines += [
        "reset 2",
        f"write CONFIG {hex(config_word(LLOG, MU_K))}",
        "write CMD 0x1",
        "write CTRL 2",
        f"wait_boundary {BLOCKS}",
        f"# zero-skew reference {reference:.2f} dB from the bit-accurate chain",
        f"sndr {RECORD} {low:.2f} 200",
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
    names = []
    references = {}
    for k, name in points(ks, sets):
        if k not in references:
            references[k] = zero_skew_sndr(k, coef)
        case = f"{prefix}_k{k:03d}_{name}"
        (folder / f"{case}.case").write_text(case_text(k, name, references[k], suite))
        names.append(case)
    return names


def run_cases(folder, build, names, jobs):
    """Runs cases from folder through the harness runner, with its own build folder."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests  # noqa: E402

    sys.argv = ["run_tests.py", "-j", str(jobs), "--cases", str(folder), "--build", str(build)] + names
    return run_tests.main()


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--write-ci", action="store_true")
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--chain", action="store_true")
    parser.add_argument("--k", type=int, nargs="*", help="frequencies of --full or --chain")
    parser.add_argument("--sets", nargs="*", help="skew sets of --full or --chain")
    parser.add_argument("--coefficients", help="file with C_1..C_HALF instead of the document")
    parser.add_argument("--build", default=str(ROOT / "build" / "dv-est" / "sweep"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 4)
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
        sets = args.sets or list(SET_SEEDS)
        folder = Path(args.build) / "cases"
        names = write_cases(folder, args.k or range(1, 253), sets, "full", coef, "sweep_full")
        if not names:
            print("FAIL: every requested point is next to a critical frequency")
            return 1
        print(f"{len(names)} points in {folder}", flush=True)
        status = run_cases(folder, Path(args.build) / "top", names, args.jobs)

    if args.chain:
        chosen = list(points(args.k or range(1, 253, 8), args.sets or CI_SETS))
        if not chosen:
            print("FAIL: every requested point is next to a critical frequency")
            return 1
        within = 0
        references = {}
        print(f"{'point':8}  {'chain SNDR':>10}  {'reference':>9}  residual (T)")
        for k, name in chosen:
            if k not in references:
                references[k] = zero_skew_sndr(k, coef)
            value, residual = chain_sndr(k, name, coef, args.coefficients)
            ok = value >= references[k] - MARGIN_DB
            within += ok
            print(f"k{k:03d}_{name}  {value:10.2f}  {references[k]:9.2f}  {residual:.3e}"
                  f"  {'within' if ok else 'miss'}", flush=True)
        print(f"{within} of {len(chosen)} points within {MARGIN_DB:g} dB of the zero-skew reference")
    return status


if __name__ == "__main__":
    sys.exit(main())
