#!/usr/bin/env python3
"""Draw the mutants of dv/mutants/mutants.tsv and run them on copies of the repository."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import sqlite3
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
BUILD = ROOT / "build" / "mutants"

SEED = 20260412
ROWS_PER_CLASS = 15
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test"]
UNITS = [
    "mth_ingress",
    "mth_correct",
    "mth_deriv",
    "mth_xcorr",
    "mth_solve",
    "mth_guard_bank",
    "mth_regs",
    "mth_clk_gate",
    "mth_gainoff",
    "mth_guard_det",
    "mth_guard",
    "mth_trim",
    "mth_pwrseq",
]
TIMEOUT_S = 1800
# The cores this process may run on, which taskset or a container can limit
JOBS = len(os.sched_getaffinity(0)) or 4

# Control logic: a line that names state, a counter, an enable or a flag.
CONTROL_WORDS = {
    "state", "count", "cnt", "en", "enable", "valid", "busy", "done", "req",
    "pending", "wrap", "last", "commit", "start", "mode", "flag", "timer",
    "ready", "phase", "sel", "load", "capture", "clean", "step", "idx", "index",
}


# FAULT OPERATORS
def op_swap_eq(text):
    if "==" in text:
        return text.replace("==", "!=", 1)
    if "!=" in text:
        return text.replace("!=", "==", 1)
    return None


def op_invert_cond(text):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        match = re.search(r"=\s*\(", text) if "?" in text else None
        if not match:
            return None
    start = match.end() - 1
    depth = 0
    for pos in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[pos], 0)
        if depth == 0:
            return text[:start] + "(!" + text[start:pos + 1] + ")" + text[pos + 1:]
    return None


def op_off_by_one(text):
    match = re.search(r"\b(\d+)'d(\d+)\b", text)
    if match:
        value = int(match.group(2)) + 1
        return text[:match.start(2)] + str(value) + text[match.end(2):]
    code = text.split("//")[0]
    for match in re.finditer(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code):
        if in_size(text, match.start()):
            continue
        value = int(match.group(1)) + 1
        return text[:match.start(1)] + str(value) + text[match.end(1):]
    return None


def in_size(text, pos):
    """True inside a cast width or a replication count, such as (W + 1)'(x)."""
    depth = 0
    for start in range(pos, -1, -1):
        depth += {")": 1, "(": -1}.get(text[start], 0)
        if depth < 0:
            break
    else:
        return False
    depth = 0
    for end in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[end], 0)
        if depth == 0:
            return text[end + 1:].lstrip()[:1] in ("'", "{")
    return False


def op_swap_add_sub(text):
    for match in re.finditer(r" ([+-]) ", text):
        if not in_size(text, match.start()):
            sign = "-" if match.group(1) == "+" else "+"
            return text[:match.start(1)] + sign + text[match.end(1):]
    return None


def op_drop_term(text):
    match = re.search(r"\s*(&&|\|\||&|\|)\s*!?~?[\w.]+(\[[^\]]*\])?(?=\s*[);])", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def op_bit_index(text):
    match = re.search(r"\[(\d+)\]", text)
    if not match:
        return None
    index = int(match.group(1))
    index = index + 1 if index == 0 else index - 1
    return text[:match.start(1)] + str(index) + text[match.end(1):]


def op_swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&"), (" & ", " | "), (" | ", " & ")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def op_stuck_enable(text):
    match = re.match(r"(\s*)([\w.\[\]]+)(\s*<?=\s*)(.+);(.*)$", text)
    if not match or not is_control(match.group(2)):
        return None
    stuck = "'1" if match.group(4).strip() in ("'0", "1'b0") else "'0"
    return f"{match.group(1)}{match.group(2)}{match.group(3)}{stuck};{match.group(5)}"


OPERATORS = [
    ("invert_cond", op_invert_cond),
    ("swap_eq", op_swap_eq),
    ("off_by_one", op_off_by_one),
    ("swap_add_sub", op_swap_add_sub),
    ("drop_term", op_drop_term),
    ("bit_index", op_bit_index),
    ("swap_and_or", op_swap_and_or),
    ("stuck_enable", op_stuck_enable),
]


def is_control(text):
    for name in re.findall(r"[A-Za-z_]\w*", text):
        if set(name.lower().split("_")) & CONTROL_WORDS:
            return True
    return False


def unit_of(path):
    for unit in sorted(UNITS, key=len, reverse=True):
        if path.stem == unit or path.stem.startswith(unit + "_"):
            return unit
    return None


# CANDIDATE LINES
# Logic lines of the unit files. Declarations, loop headers, generate
# conditions, reset conditions, functions and assertion blocks are left out.
def candidates():
    rows = []
    for path in sorted(RTL.glob("mth_*.sv")):
        unit = unit_of(path)
        if unit is None or path.stem.endswith("_pkg"):
            continue
        skipping = False
        in_function = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0].strip()
            # Assertions and the cell-level clock gate are not simulated as logic.
            if code.startswith(("`ifndef SYNTHESIS", "`ifdef MTH_ASAP7_CELLS")):
                skipping = True
            if skipping:
                if code.startswith(("`endif", "`else")):
                    skipping = False
                continue
            # Function bodies mostly build constant tables at elaboration.
            if re.match(r"(function|task)\b", code):
                in_function = True
            if in_function:
                if re.match(r"end(function|task)\b", code):
                    in_function = False
                continue
            if not code or code.startswith(("`", "input", "output", "parameter", "localparam",
                                             "logic", "typedef", "module", "import", "int",
                                             "end", "case", "default", "begin", "assert", "genvar",
                                             "for")):
                continue
            if re.search(r":\s*g_\w+\s*$", code):
                continue
            if not re.search(r"=|\bif\b", code) or re.search(r"\bif\s*\(\s*!i_rst_n\s*\)", code):
                continue
            applicable = [(name, op) for name, op in OPERATORS if op(text) not in (None, text)]
            if not applicable:
                continue
            name, op = applicable[number % len(applicable)]
            rows.append(dict(
                unit=unit,
                file=str(path.relative_to(ROOT)),
                line=str(number),
                old=text.strip(),
                new=op(text).strip(),
                operator=name,
                **{"class": "control" if is_control(code) else "data"},
                test="",
            ))
    return rows


def shuffled(items, seed):
    """Order items with shuf, seeded by a keystream derived from the seed."""
    keys = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"<(openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 </dev/zero 2>/dev/null)"
    result = subprocess.run(["bash", "-c", f"shuf --random-source={source}"],
                            input=keys, capture_output=True, text=True, check=True)
    return [items[int(k)] for k in result.stdout.split()]


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    if header != COLUMNS:
        sys.exit(f"error: {TABLE} header is not {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


def lines_added_since(revision):
    """(file, line) of every rtl/ line that the change since REVISION added or changed."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    added = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and path:
            first = int(match.group(1))
            count = int(match.group(2) or 1)
            added.update((path, n) for n in range(first, first + count))
    return added


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    pool = [c for c in candidates() if (c["file"], c["old"]) not in taken]
    if args.units:
        pool = [c for c in pool if c["unit"] in args.units.split(",")]
    if args.since:
        added_lines = lines_added_since(args.since)
        pool = [c for c in pool if (c["file"], int(c["line"])) in added_lines]
    units = sorted({c["unit"] for c in pool})
    print(f"drawing from units: {' '.join(units)}")
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    added = []
    for cls in ("control", "data"):
        members = shuffled([c for c in pool if c["class"] == cls], args.seed)
        limit = -(-args.per_class // len(units))
        per_unit = {}
        picked = []
        # Spread over the units first, then fill up in the same order.
        for cand in members:
            if len(picked) < args.per_class and per_unit.get(cand["unit"], 0) < limit:
                per_unit[cand["unit"]] = per_unit.get(cand["unit"], 0) + 1
                picked.append(cand)
        for cand in members:
            if len(picked) < args.per_class and cand not in picked:
                picked.append(cand)
        added += picked
    for cand in added:
        cand["id"] = f"m{next_id:02d}"
        next_id += 1
    write_table(rows + added)
    print(f"added {len(added)} rows to {TABLE.relative_to(ROOT)} (seed {args.seed})")
    return 0


# RUN
def locate(row, lines):
    """Line index of the row's text: its recorded line, else its only occurrence."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return hits[0] if len(hits) == 1 else None


def test_command(test, copy):
    runner, _, name = test.partition(":")
    if runner == "unit":
        return [sys.executable, str(copy / "dv" / "unit" / "run_unit.py"), "--only", name,
                "--workers", "1", "--build", str(copy / "build" / "unit")]
    if runner == "tests":
        return [sys.executable, str(copy / "dv" / "run_tests.py"), name, "-j", "2", "--fast-build",
                "--wall-limit", str(TIMEOUT_S), "--build", str(copy / "build" / "dv")]
    if runner == "eqy":
        return ["eqy", "-f", "-j", "2", "-d", str(copy / "build" / "eqy"), str(copy / name)]
    return None


def make_copy(name):
    copy = BUILD / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    # Tests read documents and scripts too, so take everything but the builds.
    for part in ROOT.iterdir():
        if part.name in ("build", ".git"):
            continue
        if part.is_dir():
            shutil.copytree(part, copy / part.name)
        else:
            shutil.copy2(part, copy / part.name)
    # A known failure passes the suite whatever it sees, so the copy has none.
    known = copy / "dv" / "tests" / "known_failures.txt"
    if known.exists():
        known.write_text("")
    return copy


def run_test(test, copy):
    """Outcome of one test on a copy: pass, fail, no-build, timeout or no-test."""
    log = copy / ("test_" + re.sub(r"\W", "_", test) + ".log")
    if test.startswith("proof:"):
        return run_mcy(test, copy, log)
    command = test_command(test, copy)
    if command is None:
        return "no-test", f"no runner for '{test}'"
    try:
        # Yosys abc hangs on a long TMPDIR, which the proof rows run into.
        env = dict(os.environ, TMPDIR="/tmp")
        env.update(compiler_cache())
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=env,
                                timeout=TIMEOUT_S + 600)
    except subprocess.TimeoutExpired:
        return "timeout", f"over {TIMEOUT_S} s"
    output = result.stdout + result.stderr
    log.write_text(" ".join(command) + "\n" + output)
    if re.search(r"build failed", output):
        return "no-build", "the test did not build"
    if re.search(r"no result within|DONE \(TIMEOUT", output):
        return "timeout", f"over {TIMEOUT_S} s"
    # An equivalence run passes only when every partition was proved.
    if test.startswith("eqy:") and result.returncode == 0 and "DONE (PASS" not in output:
        return "fail", "eqy did not report PASS"
    if result.returncode != 0:
        failed = [line for line in output.splitlines() if line.startswith(("FAIL", "fail"))]
        return "fail", (failed or output.strip().splitlines() or [""])[-1][:160]
    return "pass", ""


def run_mcy(test, copy, log):
    """Outcome of a proof row, whose miter runs as the equivalence test of an mcy project.

    The project is the .mcy file beside the row's sby file. Its design already
    holds the row's fault, so its only mutation is none. The row passes only
    when every mutation of the project is tagged EQ.
    """
    config = (copy / test.partition(":")[2]).with_suffix(".mcy")
    if shutil.which("mcy") is None or not config.exists():
        return "no-test", "mcy or " + config.name + " is missing"
    project = copy / "build" / "mcy"
    shutil.rmtree(project, ignore_errors=True)
    project.mkdir(parents=True)
    shutil.copy(config, project / "config.mcy")

    # A timeout kills mcy's whole process group, so no sby or abc run is
    # left behind.
    env = dict(os.environ, TMPDIR="/tmp")
    deadline = time.time() + TIMEOUT_S
    output = ""
    for command in (["mcy", "init"], ["mcy", "run", "-j", "1"]):
        process = subprocess.Popen(command, cwd=project, env=env, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            stdout, _ = process.communicate(timeout=max(deadline - time.time(), 1))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            stdout, _ = process.communicate()
            log.write_text(output + " ".join(command) + "\n" + stdout)
            return "timeout", f"over {TIMEOUT_S} s"
        output += " ".join(command) + "\n" + stdout
        if process.returncode != 0:
            log.write_text(output)
            return "fail", f"{' '.join(command)} failed"
    log.write_text(output)

    database = sqlite3.connect(project / "database" / "db.sqlite3")
    try:
        mutations = database.execute("SELECT COUNT(*) FROM mutations").fetchone()[0]
        results = [r for r, in database.execute("SELECT result FROM results")]
        tags = [t for t, in database.execute("SELECT tag FROM tags")]
    finally:
        database.close()
    if mutations and len(results) == mutations and tags == ["EQ"] * mutations:
        return "pass", ""
    if "TIMEOUT" in results:
        return "timeout", "the proof ran past its limit"
    return "fail", f"mcy results {' '.join(results) or 'none'}, tags {' '.join(tags) or 'none'}"


def compiler_cache():
    """Environment that puts ccache in front of the model compiles, when it is installed.

    Every copy compiles the same harness, model and Verilator runtime. The
    base folder makes their paths relative, so the copies share cache entries.
    """
    if shutil.which("ccache") is None:
        return {}
    return {
        "OBJCACHE": "ccache",
        "CCACHE_DIR": str(BUILD / "ccache"),
        "CCACHE_BASEDIR": str(BUILD),
        "CCACHE_NOHASHDIR": "1",
    }


def run_one(row):
    copy = make_copy(row["id"])
    target = copy / row["file"]
    text = target.read_text()
    lines = text.splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return "gone", "line not found"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    built = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-F",
                            str(copy / "rtl" / "mth_default.f")],
                           capture_output=True, text=True)
    if built.returncode != 0:
        (copy / "mutant.log").write_text(built.stdout + built.stderr)
        return "no-build", "lint of the mutated copy failed"

    # A proof compares the mutated module with the unchanged one, renamed.
    # Equivalence runs read the two designs apart, so they keep the name.
    if row["test"].startswith(("proof:", "eqy:")):
        gold = copy / "build" / "gold" / target.name
        gold.parent.mkdir(parents=True, exist_ok=True)
        if row["test"].startswith("proof:"):
            text = re.sub(r"^module\s+(\w+)", r"module \1_gold", text, count=1, flags=re.M)
        gold.write_text(text)
        outcome, note = run_test(row["test"], copy)
        return {"fail": "differs", "pass": "proved"}.get(outcome, outcome), note

    outcome, note = run_test(row["test"], copy)
    return {"fail": "killed", "pass": "survived"}.get(outcome, outcome), note


def run(args):
    global BUILD
    BUILD = args.build.resolve()
    rows = read_table()
    if args.units == "ci":
        if not CI_UNITS.exists():
            sys.exit(f"error: {CI_UNITS} is missing")
        lines = [line.split("#")[0].strip() for line in CI_UNITS.read_text().splitlines()]
        units = [line for line in lines if line]
    elif args.units == "all":
        units = UNITS
    else:
        units = args.units.split(",")
    rows = [r for r in rows if r["unit"] in units and (not args.only or r["id"] in args.only)]
    if not rows:
        print(f"no mutant for units: {' '.join(units) or 'none'}")
        return 1
    start = time.time()
    BUILD.mkdir(parents=True, exist_ok=True)
    print("compiler cache: " + ("ccache" if compiler_cache() else "none, ccache is not installed"))

    # BASELINE AND MUTANTS
    # A kill counts only when the same test passes on the unchanged RTL. The
    # baseline runs alongside the rows, and a row whose test fails its
    # baseline is marked bad-test once both are known, whatever it did.
    baseline = {}
    tests = sorted({r["test"] for r in rows if r["test"].startswith(("unit:", "tests:"))})
    copy = make_copy("baseline")

    def unchanged(test):
        begin = time.time()
        outcome, note = run_test(test, copy)
        return outcome, note, time.time() - begin

    def mutant(row):
        begin = time.time()
        if row["test"] == "waived":
            outcome, note = "waived", "see the waivers"
        else:
            outcome, note = run_one(row)
        return outcome, note, time.time() - begin

    # Proofs and full-block builds take longest, so they start first.
    kind_order = {"proof": 0, "tests": 1, "unit": 2}
    tasks = [(kind_order.get(test.partition(":")[0], 3), 0, test, None) for test in tests]
    tasks += [(kind_order.get(row["test"].partition(":")[0], 3), 1, row["id"], row) for row in rows]
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for _, _, name, row in sorted(tasks, key=lambda task: task[:3]):
            if row is None:
                futures[pool.submit(unchanged, name)] = (name, None)
            else:
                futures[pool.submit(mutant, row)] = (name, row)
        for future in concurrent.futures.as_completed(futures):
            name, row = futures[future]
            if row is None:
                outcome, note, seconds = future.result()
                baseline[name] = outcome
                print(f"baseline {name:36s} {outcome} {seconds:6.1f} s  {note}", flush=True)
                continue
            outcome, note, seconds = future.result()
            results[name] = outcome
            print(f"{name} {row['unit']:15s} {row['operator']:13s} {outcome:10s} "
                  f"{seconds:6.1f} s  {note}", flush=True)

    for row in rows:
        if row["test"] in baseline and baseline[row["test"]] != "pass":
            print(f"{row['id']} bad-test, baseline {baseline[row['test']]}, "
                  f"mutant {results[row['id']]}", flush=True)
            results[row["id"]] = "bad-test"

    with open(BUILD / "results.tsv", "w") as out:
        out.write("id\tunit\ttest\tresult\n")
        for row in rows:
            out.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{results[row['id']]}\n")

    counts = {}
    for outcome in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print(" ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    print(f"wall time {time.time() - start:.0f} s")

    # A row passes when it is killed, proved equivalent or waived.
    good = sum(counts.get(k, 0) for k in ("killed", "proved", "waived"))
    print(f"mutants: {good} passed, {len(rows) - good} failed")
    return 0 if good == len(rows) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows drawn from the current RTL")
    draw_parser.add_argument("--seed", type=int, default=SEED)
    draw_parser.add_argument("--per-class", type=int, default=ROWS_PER_CLASS)
    draw_parser.add_argument("--units", help="comma-separated units to draw from, all when absent")
    draw_parser.add_argument("--since", help="draw only from rtl/ lines added since this git revision")
    run_parser = sub.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--units", default="all", help="all, ci or a comma-separated list")
    run_parser.add_argument("--only", nargs="*", help="row ids")
    run_parser.add_argument("-j", "--jobs", type=int, default=JOBS, help="mutants run at once")
    run_parser.add_argument("--build", type=Path, default=BUILD,
                            help="folder of the copies, the compiler cache and the results")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
