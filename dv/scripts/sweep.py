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
  --full          run the full grid (k = 1 to 252, 20 sets) in parallel on the
                  harness and write one table per set to dv/sweep, skipping
                  sets whose table was made on the current rtl/ tree
  --summary       summarize the set tables, misses grouped by cause
  --chain         run the bit-accurate chain of double_model.py as a closed loop
                  on the CI subset and print each point's SNDR beside the RTL's
                  pass limit
  --k, --sets     restrict --full or --chain to some frequencies and sets
  --tables        folder of the set tables instead of dv/sweep

The zero-skew reference comes from the bit-accurate chain of double_model.py on
the plant formula, which is exact for a coherent record because the
quantization error of a k/512 tone repeats every 512 samples. The expected
bypass SNDR comes from the same plant formula with the trim codes at zero.
"""

import argparse
import concurrent.futures
import hashlib
import math
import os
import re
import shlex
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
GRID = range(1, BINS // 2 - 3)
PHASE_MISS = re.compile(r"acquire phase 2 not reached within (\d+) blocks, phase (\d) at the last")
TABLES = ROOT / "dv" / "sweep"
GENERATOR = "dv/scripts/sweep.py"
COLUMNS = ["k", "sndr", "zero_skew", "bypass", "point", "result", "below_bypass"]
HEADER = re.compile(r"^# Generated by (.+) with dv/scripts/sweep\.py on rtl/ tree "
                    r"([0-9a-f]{40}(?: modified [0-9a-f]{12})?|unknown)$")
# A point this far below its bypass SNDR is flagged in the tables
BYPASS_FLAG_DB = 0.5
# Misses from this k up are put down to the estimator's capture range near fs/2
CAPTURE_K = 246
NEIGHBOUR_BINS = 4


class TableError(Exception):
    pass


def shown(path):
    return path.relative_to(ROOT) if ROOT in path.parents else path


def git(*words):
    res = subprocess.run(["git", "-C", str(ROOT), *words], capture_output=True, timeout=120)
    if res.returncode != 0:
        raise RuntimeError(res.stderr.decode(errors="replace").strip())
    return res.stdout


def rtl_revision():
    """Tree hash of rtl/ at HEAD, with a digest of the uncommitted changes under rtl/ when there are any."""
    try:
        tree = git("rev-parse", "HEAD:rtl").decode().strip()
        diff = git("diff", "HEAD", "--binary", "--no-color", "--no-ext-diff", "--no-textconv",
                   "--", "rtl")
        untracked = git("ls-files", "-z", "--others", "--exclude-standard", "--", "rtl")
        digest = hashlib.sha1(diff)
        changed = bool(diff)
        for name in sorted(n for n in untracked.split(b"\0") if n):
            digest.update(name + b"\0" + (ROOT / name.decode()).read_bytes())
            changed = True
    except (OSError, RuntimeError, subprocess.TimeoutExpired):
        return "unknown"
    return f"{tree} modified {digest.hexdigest()[:12]}" if changed else tree


def short(revision):
    words = revision.split()
    return " ".join([words[0][:12]] + words[1:])


def command_line():
    """This script's command line, with paths inside the repository made relative."""
    words = ["python3", GENERATOR]
    for word in sys.argv[1:]:
        path = Path(word)
        if path.is_absolute() and path.resolve().is_relative_to(ROOT):
            word = str(path.resolve().relative_to(ROOT))
        words.append(shlex.quote(word))
    return " ".join(words)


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


def excluded_row(k):
    return {"k": str(k), "sndr": "-", "zero_skew": "-", "bypass": "-", "point": "excluded",
            "result": "-", "below_bypass": "-", "reason": ""}


def point_row(k, reference, result):
    """Table row of one judged point. Missing only its bypass figure keeps a point within."""
    _, _, metrics, misses = result
    values = metric_values(metrics)
    sndr_text = values.get("sndr_db", "-")
    bypass_text = values.get("bypass_sndr_db", "-")
    outcome, reason = verdict(result)
    within = outcome == "within" or bool(misses) and all(m[0] == "bypass" for m in misses)
    below = "-"
    if sndr_text != "-" and bypass_text != "-":
        below = "yes" if float(sndr_text) < float(bypass_text) - BYPASS_FLAG_DB else "no"
    return {"k": str(k), "sndr": sndr_text, "zero_skew": f"{reference:.2f}", "bypass": bypass_text,
            "point": "judged", "result": "within" if within else "missed", "below_bypass": below,
            "reason": reason.replace("\n", " ")}


def table_path(folder, name):
    return folder / f"set_{name}.txt"


def write_table(path, name, command, revision, rows):
    skews = " ".join(f"{v:+.6f}" for v in skew_set(name))
    lines = [
        f"# Generated by {command} with {GENERATOR} on rtl/ tree {revision}",
        f"# Skew set {name} (seed {SET_SEEDS[name]}), skews {skews} T, tones at k/{BINS} fs, "
        "M = 4 target build",
        f"#{'k':>4}  {'sndr':>6}  {'zero_skew':>9}  {'bypass':>6}  {'point':<8}  {'result':<6}  "
        "below_bypass",
    ]
    for k in sorted(rows):
        r = rows[k]
        line = (f"{r['k']:>5}  {r['sndr']:>6}  {r['zero_skew']:>9}  {r['bypass']:>6}  "
                f"{r['point']:<8}  {r['result']:<6}  {r['below_bypass']}")
        lines.append(line + (f"  # {r['reason']}" if r["reason"] else ""))

    # Write beside the table and rename, so an interrupted run leaves the old table whole
    path.parent.mkdir(parents=True, exist_ok=True)
    scratch = path.with_name(path.name + ".tmp")
    scratch.write_text("\n".join(lines) + "\n")
    scratch.replace(path)


def is_number(text):
    try:
        float(text)
    except ValueError:
        return False
    return True


def check_row(row, where):
    try:
        k = int(row["k"])
    except ValueError:
        raise TableError(f"{where}: k '{row['k']}' is not a whole number") from None
    if k not in GRID:
        raise TableError(f"{where}: k {k} outside {GRID[0]} to {GRID[-1]}")
    figures = [row[c] for c in ("sndr", "zero_skew", "bypass")]
    if critical(k):
        if row["point"] != "excluded" or any(v != "-" for v in figures) \
                or row["result"] != "-" or row["below_bypass"] != "-":
            raise TableError(f"{where}: k {k} is next to a critical frequency and must be excluded")
        return
    if row["point"] != "judged":
        raise TableError(f"{where}: k {k} must be judged, not '{row['point']}'")
    if not is_number(row["zero_skew"]):
        raise TableError(f"{where}: zero-skew SNDR '{row['zero_skew']}' is not a number")
    for column in ("sndr", "bypass"):
        if row[column] != "-" and not is_number(row[column]):
            raise TableError(f"{where}: {column} '{row[column]}' is neither a number nor -")
    if row["result"] not in ("within", "missed"):
        raise TableError(f"{where}: result '{row['result']}' is neither within nor missed")
    if row["result"] == "within" and row["sndr"] == "-":
        raise TableError(f"{where}: a point within needs its SNDR")
    known = row["sndr"] != "-" and row["bypass"] != "-"
    if row["below_bypass"] not in (("yes", "no") if known else ("-",)):
        raise TableError(f"{where}: below_bypass '{row['below_bypass']}' does not fit the figures")


def read_table(path):
    """Command, rtl/ revision and rows by k of one set's table."""
    if not path.exists():
        raise TableError(f"{shown(path)} does not exist")
    try:
        lines = path.read_text().splitlines()
    except (OSError, UnicodeDecodeError) as e:
        raise TableError(f"{shown(path)}: {e}") from None
    head = HEADER.match(lines[0]) if lines else None
    if not head:
        raise TableError(f"{shown(path)}: the first line does not name the command, "
                         f"{GENERATOR} and the rtl/ tree")
    rows = {}
    for number, line in enumerate(lines[1:], start=2):
        text, _, reason = line.partition("#")
        words = text.split()
        if not words:
            continue
        where = f"{shown(path)} line {number}"
        if len(words) != len(COLUMNS):
            raise TableError(f"{where}: {len(words)} fields instead of {len(COLUMNS)}")
        row = dict(zip(COLUMNS, words), reason=reason.strip())
        check_row(row, where)
        if int(row["k"]) in rows:
            raise TableError(f"{where}: k {row['k']} appears twice")
        rows[int(row["k"])] = row
    if not rows:
        raise TableError(f"{shown(path)}: no rows")
    return {"command": head[1], "revision": head[2], "rows": rows}


def stale(table, revision, ks):
    """Why a set's table must be run again, or None when it holds every k of ks on the current rtl/."""
    if revision == "unknown":
        return "the current rtl/ revision is unknown"
    if table["revision"] != revision:
        return (f"table made on rtl/ tree {short(table['revision'])}, "
                f"current tree {short(revision)}")
    missing = [k for k in ks if k not in table["rows"]]
    if missing:
        return f"table holds {len(ks) - len(missing)} of the {len(ks)} frequencies asked for"
    return None


def run_grid(build, tables, ks, sets, coef, jobs, wall_limit, command, rerun):
    """Runs every set whose table is not current and writes each set's table once its points are done."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests  # noqa: E402

    revision = rtl_revision()
    print(f"rtl/ tree {revision}, tables in {shown(tables)}", flush=True)
    todo = []
    for name in sets:
        path = table_path(tables, name)
        if rerun:
            why = "rerun requested"
        elif not path.exists():
            why = "no table"
        else:
            try:
                why = stale(read_table(path), revision, ks)
            except TableError as e:
                why = f"table unreadable ({e})"
        if why:
            todo.append(name)
            print(f"{name}: run, {why}", flush=True)
        else:
            print(f"{name}: skipped, table on the current rtl/ tree", flush=True)
    if not todo:
        return 0

    folder = build / "cases"
    cases = write_cases(folder, ks, todo, "full", coef, "sweep_full")
    print(f"{len(cases)} point{'s' * (len(cases) != 1)} in {folder}, {jobs} jobs", flush=True)
    run_tests.BUILD = build / "top"

    # An edit of rtl/ during the build leaves the binary's revision in doubt,
    # so the build is repeated, and it rebuilds only when its sources changed
    for _ in range(3):
        binary, error = run_tests.build_variant("m4", jobs)
        if error:
            print(f"FAIL: build m4: {error}, no table written", flush=True)
            return 1
        now = rtl_revision()
        if now == revision:
            break
        print(f"rtl/ changed during the build, now {short(now)}, building again", flush=True)
        revision = now
    else:
        print("FAIL: rtl/ kept changing during the build, no table written", flush=True)
        return 1

    # Points are queued set by set, so each set's table is written as early as possible
    order = sorted(cases, key=lambda case: (SET_SEEDS[cases[case][1]], cases[case][0]))
    left = {name: sum(1 for case in cases if cases[case][1] == name) for name in todo}
    rows = {name: {k: excluded_row(k) for k in ks if critical(k)} for name in todo}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_tests.run_case, case, folder / f"{case}.case", binary,
                               wall_limit): case for case in order}
        for future in concurrent.futures.as_completed(futures):
            case = futures[future]
            k, name, reference = cases[case]
            try:
                result = future.result()
            except Exception as e:  # a runner fault is a miss of the point
                result = (False, f"runner error: {e}", "", None)
            rows[name][k] = point_row(k, reference, result)
            print(f"{case}  {rows[name][k]['result']}  {rows[name][k]['reason']}", flush=True)
            left[name] -= 1
            if left[name] == 0:
                path = table_path(tables, name)
                write_table(path, name, command, revision, rows[name])
                print(f"{name}: wrote {shown(path)}", flush=True)
    return 0


# SUMMARY


def miss_cause(k):
    if k >= CAPTURE_K:
        return "capture"
    spacing = BINS // (2 * M)
    if any(abs(k - j * spacing) <= NEIGHBOUR_BINS for j in range(0, 2 * M + 1)):
        return "critical"
    return "other"


CAUSES = {
    "capture": f"Misses in the estimator's capture range near fs/2 (k of {CAPTURE_K} and above)",
    "critical": f"Misses within {NEIGHBOUR_BINS} bins of a critical frequency",
    "other": "Other misses",
}


def summary(folder, revision):
    """Summary of every set table in folder."""
    paths = sorted(folder.glob("set_*.txt"))
    if not paths:
        raise TableError(f"no set tables in {shown(folder)}")
    tables = {}
    for path in paths:
        name = path.stem[len("set_"):]
        if name not in SET_SEEDS:
            raise TableError(f"{shown(path)}: there is no skew set {name}")
        tables[name] = read_table(path)

    names = [name for name in SET_SEEDS if name in tables]
    absent = [name for name in SET_SEEDS if name not in tables]
    older = [name for name in names if stale(tables[name], revision, []) is not None]
    partial = [name for name in names if len(tables[name]["rows"]) < len(GRID)]
    out = [
        f"Single-tone sweep, M = 4 target build, k/{BINS} fs for k = {GRID[0]} to {GRID[-1]}, "
        f"tables in {shown(folder)}",
        f"Current rtl/ tree {revision}",
        "",
        f"{'set':4}  {'rtl/ tree':<12}  {'rows':>4}  {'judged':>6}  {'within':>6}  {'missed':>6}  "
        "below bypass",
    ]
    judged_total = within_total = 0
    missed = []
    below = []
    for name in names:
        rows = tables[name]["rows"]
        judged = [r for r in rows.values() if r["point"] == "judged"]
        within = sum(r["result"] == "within" for r in judged)
        missed += [(int(r["k"]), name, r) for r in judged if r["result"] == "missed"]
        flagged = [(int(r["k"]), name, r) for r in judged if r["below_bypass"] == "yes"]
        below += flagged
        judged_total += len(judged)
        within_total += within
        note = "" if name not in older else "  older rtl/"
        out.append(f"{name:4}  {short(tables[name]['revision'])[:12]:<12}  {len(rows):>4}  "
                   f"{len(judged):>6}  {within:>6}  {len(judged) - within:>6}  "
                   f"{len(flagged):>12}{note}")
    out += [
        "",
        f"{within_total} of {judged_total} judged points within {MARGIN_DB:g} dB of the zero-skew "
        f"SNDR over {len(names)} of {len(SET_SEEDS)} sets",
        "Sets without a table: " + (" ".join(absent) or "none"),
        "Sets on an older rtl/: " + (" ".join(older) or "none"),
        "Sets with a partial table: " + (" ".join(
            f"{name} ({len(tables[name]['rows'])} of {len(GRID)})" for name in partial) or "none"),
    ]

    header = f"{'k':>4}  {'f/fs':>6}  {'set':4}  {'sndr':>6}  {'zero_skew':>9}  {'bypass':>6}  reason"

    def line(k, name, r):
        return (f"{k:>4}  {k / BINS:6.4f}  {name:4}  {r['sndr']:>6}  {r['zero_skew']:>9}  "
                f"{r['bypass']:>6}  {r['reason']}")

    for cause, title in CAUSES.items():
        group = sorted((m for m in missed if miss_cause(m[0]) == cause), key=lambda m: (m[0], m[1]))
        out += ["", f"{title} ({len(group)})"]
        out += [header] + [line(*m) for m in group] if group else ["none"]
    out += ["", f"Points more than {BYPASS_FLAG_DB:g} dB below their bypass SNDR ({len(below)})"]
    below.sort(key=lambda m: (m[0], m[1]))
    out += [header] + [line(*m) for m in below] if below else ["none"]
    return "\n".join(out) + "\n"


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
    parser.add_argument("--summary", action="store_true")
    parser.add_argument("--tables", default=str(TABLES), help="folder of the set tables")
    parser.add_argument("--rerun", action="store_true", help="run sets whose tables are current")
    parser.add_argument("--command", help="command named in the tables, this command line if not given")
    args = parser.parse_args()
    if not (args.write_ci or args.full or args.chain or args.summary):
        parser.error("give --write-ci, --full, --chain or --summary")
    unknown = [name for name in args.sets or [] if name not in SET_SEEDS]
    if unknown:
        parser.error(f"unknown skew sets {' '.join(unknown)}")

    coef = dm.load_coefficients(TAPS, args.coefficients)
    status = 0
    if args.write_ci:
        names = write_cases(CASES, range(1, 253, 8), CI_SETS, "ci", coef, "sweep_ci")
        print(f"{len(names)} CI sweep cases written")

    tables = Path(args.tables).resolve()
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
        sets = args.sets or list(SET_SEEDS)
        status = run_grid(build, tables, ks, sets, coef, args.jobs, args.wall_limit,
                          args.command or command_line(), args.rerun)

        # Judge the sets asked for from their tables, whether run now or earlier
        revision = rtl_revision()
        missed = 0
        for name in sets:
            try:
                table = read_table(table_path(tables, name))
            except TableError as e:
                print(f"FAIL: {name}: {e}")
                status = 1
                continue
            why = stale(table, revision, ks)
            if why:
                print(f"FAIL: {name}: {why}")
                status = 1
            missed += sum(table["rows"][k]["result"] == "missed" for k in ks
                          if k in table["rows"])
        try:
            text = summary(tables, revision)
        except TableError as e:
            print(f"FAIL: summary: {e}")
            return 1
        build.mkdir(parents=True, exist_ok=True)
        (build / "results.txt").write_text(text)
        print("\n" + text.rstrip())
        print(f"\n{missed} misses among the points asked for")
        status = 1 if missed else status

    if args.summary:
        try:
            text = summary(tables, rtl_revision())
        except TableError as e:
            print(f"FAIL: {e}")
            return 1
        print(text.rstrip())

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
