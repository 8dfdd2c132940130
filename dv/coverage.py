#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the ci suite's cases."""

import argparse
import hashlib
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
RUNNER = ROOT / "dv" / "run_tests.py"
LIMIT = 90.0

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# EXCLUSIONS
# Whole files, by name, each with its reason.
EXCLUDED_FILES = {
    "mth_deriv_coef_pkg.sv": "generated constant table, read only at elaboration",
    "mth_solve_tab_pkg.sv": "generated constant table, read only at elaboration",
}

# The assertion section of every module, from `ifndef SYNTHESIS to its
# `endif, is dropped because synthesis never sees it. The helper functions of
# its assertions take their failing arm only when an assertion fires.
SKIP_ASSERTIONS = True

# Functions, as (file, function, reason). Every line from the function header
# to its endfunction is dropped.
ELABORATION = "runs only at elaboration, for localparams and generate conditions"
EXCLUDED_FUNCTIONS = [
    ("mth_deriv_lane.sv", name, ELABORATION)
    for name in ("digit_count", "row_digit", "row_coef", "row_shift", "row_neg", "constant_row",
                 "level_rows", "level_count", "level_base")
] + [
    ("mth_solve.sv", name, ELABORATION)
    for name in ("n_entry", "csd_term", "term_count", "most_terms", "top_position",
                 "row_weight_max", "term_nz_table", "term_neg_table", "term_shift_table",
                 "row_bias_table")
] + [
    ("mth_regs_config.sv", "built_lanes", ELABORATION),
]

# Single branch arms, as (file, regular expression on the line, arm, reason).
EXCLUDED_ARMS = [
    ("mth_guard.sv", r"\(4 \* g \+ k < M\) \?", "cond_else",
     "a group reaches past channel M only when M is not a multiple of 4, and M is 4, 8 or 16"),
]

# An exclusion that matches nothing fails the run, so a stale entry is seen at once.

# HARNESS HOOK
# The harness never writes the coverage data and does not pass its arguments
# to the Verilator context, so +verilator+coverage+file+ has no effect. A
# forced include specializes std::default_delete for the model, which lets the
# data be written while the harness deletes the model and its context is still
# alive. The file is named after the case on the command line.
HOOK_HEADER = """\
#pragma once
#include <memory>
class Vmth_top;
template <>
struct std::default_delete<Vmth_top> {
  void operator()(Vmth_top* model) const;
};
"""

HOOK_SOURCE = """\
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <string>
#include <unistd.h>

#include "Vmth_top.h"
#include "verilated_cov.h"

namespace {

std::string case_name() {
  std::ifstream in("/proc/self/cmdline", std::ios::binary);
  const std::string text((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  std::string name = "pid_" + std::to_string(getpid());
  size_t start = 0;
  while (start < text.size()) {
    const size_t end = text.find('\\0', start);
    const std::string arg = text.substr(start, end - start);
    const size_t slash = arg.rfind('/');
    const std::string base = slash == std::string::npos ? arg : arg.substr(slash + 1);
    if (base.size() > 5 && base.compare(base.size() - 5, 5, ".case") == 0) {
      name = base.substr(0, base.size() - 5);
    }
    if (end == std::string::npos) break;
    start = end + 1;
  }
  return name;
}

}  // namespace

void std::default_delete<Vmth_top>::operator()(Vmth_top* model) const {
  const char* dir = std::getenv("MTH_COVERAGE_DIR");
  if (dir != nullptr) {
    model->contextp()->coveragep()->write(std::string(dir) + "/" + case_name() + ".dat");
  }
  delete model;
}
"""


def instrumentation(build):
    """Verilator arguments of a coverage build, with the hook kept under build/hook."""
    # The runner rebuilds on a changed command, so the hook folder is named by its content
    digest = hashlib.sha256((HOOK_HEADER + HOOK_SOURCE).encode()).hexdigest()[:12]
    hook = build / "hook" / digest
    hook.mkdir(parents=True, exist_ok=True)
    for name, text in (("cov_hook.h", HOOK_HEADER), ("cov_hook.cpp", HOOK_SOURCE)):
        path = hook / name
        if not path.exists() or path.read_text() != text:
            path.write_text(text)
    return COVERAGE_FLAGS + [
        "-CFLAGS", f"-include {hook / 'cov_hook.h'}",
        # A precompiled header is not used behind a forced include
        "-MAKEFLAGS", "VK_PCH_I_FAST= VK_PCH_I_SLOW=",
        str(hook / "cov_hook.cpp"),
    ]


def load_runner(build):
    spec = importlib.util.spec_from_file_location("run_tests", RUNNER)
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    runner.COVERAGE = build
    return runner


def ci_cases(runner):
    cases = {}
    for path in sorted(runner.CASES.glob("*.case")):
        build, suite = runner.read_case_header(path)
        if suite == "ci":
            cases[path.stem] = (build, path)
    return cases


def read_record(build):
    """Verdict, case digest and model stamp of every case in the last instrumented runs."""
    record = {}
    path = build / "record.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 4:
                record[words[0]] = tuple(words[1:])
    return record


def stale_cases(runner, cases, build):
    """Cases whose data is missing or was taken from another case text or model."""
    record = read_record(build)
    stamps = {}
    stale = []
    for name, (build_name, path) in cases.items():
        if build_name not in stamps:
            try:
                stamps[build_name] = runner.variant_command(build_name, 1)[1]
            except RuntimeError:
                stamps[build_name] = None
        entry = record.get(name)
        if (entry is None or stamps[build_name] is None
                or entry[1] != hashlib.sha256(path.read_bytes()).hexdigest()
                or entry[2] != stamps[build_name]
                or not (build / "data" / f"{name}.dat").is_file()):
            stale.append(name)
    return stale


# DATA FILES
def read_points(path):
    """Points of one Verilator coverage file as a list of (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.startswith("C "):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"{path} line {number} cannot be parsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def lines_of(spec):
    """Source lines of a line point's range text such as 36-37,40."""
    lines = []
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.extend(range(int(low), int(high) + 1))
        elif part:
            lines.append(int(part))
    return lines


def function_lines(text, name):
    """Line numbers from the header of function name to its endfunction."""
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    for index, line in enumerate(text):
        if header.search(line):
            for end in range(index, len(text)):
                if re.match(r"^\s*endfunction\b", text[end]):
                    return set(range(index + 1, end + 2))
    return set()


def assertion_lines(text):
    """Line numbers of the `ifndef SYNTHESIS sections."""
    lines = set()
    depth = 0
    start = None
    for index, line in enumerate(text):
        word = line.strip()
        if word.startswith(("`ifdef", "`ifndef")):
            depth += 1
            if start is None and word.split()[:2] == ["`ifndef", "SYNTHESIS"]:
                start, level = index, depth
        elif word.startswith("`endif"):
            if start is not None and depth == level:
                lines.update(range(start + 1, index + 2))
                start = None
            depth -= 1
    return lines


def summarize(points):
    """Per-file results over rtl/ after the exclusions, and the exclusions that matched nothing."""
    excluded = {}
    unused = []
    for name, function, _ in EXCLUDED_FUNCTIONS:
        path = RTL / name
        lines = function_lines(path.read_text().splitlines(), function) if path.exists() else set()
        if not lines:
            unused.append(f"{name} function {function}")
        excluded.setdefault(name, set()).update(lines)
    if SKIP_ASSERTIONS:
        for path in RTL.glob("*.sv"):
            lines = assertion_lines(path.read_text().splitlines())
            excluded.setdefault(path.name, set()).update(lines)
    arm_hits = [0] * len(EXCLUDED_ARMS)

    # Instances and builds of one point are merged
    merged = {}
    for fields, count in points:
        key = (fields.get("f", ""), fields.get("page", "").split("/")[0], fields.get("l", "0"),
               fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
        merged[key] = merged.get(key, 0) + count

    sources = {}
    files = {}
    for (filename, kind, line, column, comment, spec), count in merged.items():
        path = Path(filename)
        if kind not in ("v_line", "v_branch") or path.parent.resolve() != RTL:
            continue
        if path.name in EXCLUDED_FILES or int(line) in excluded.get(path.name, ()):
            continue
        if path.name not in sources:
            sources[path.name] = path.read_text().splitlines()
        text = sources[path.name]
        source = text[int(line) - 1] if int(line) <= len(text) else ""
        matches = [i for i, (name, pattern, arm, _) in enumerate(EXCLUDED_ARMS)
                   if name == path.name and arm == comment and re.search(pattern, source)]
        if matches:
            arm_hits[matches[0]] += 1
            continue
        entry = files.setdefault(path.name, {"lines": {}, "branches": {}})
        # A line counts as hit when every point that covers it was hit
        if kind == "v_line":
            for number in lines_of(spec) or [int(line)]:
                entry["lines"][number] = entry["lines"].get(number, True) and count > 0
        # Branches are the arms of every if, conditional operator and case
        if kind == "v_branch" or comment == "case":
            entry["branches"][(int(line), column, comment)] = count > 0
    for (name, pattern, arm, _), hits in zip(EXCLUDED_ARMS, arm_hits):
        if hits == 0:
            unused.append(f"{name} {arm} /{pattern}/")
    return files, sources, unused


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, sources, worst):
    print(f"{'File':24} {'Lines':>14} {'%':>6} {'Branches':>14} {'%':>6}")
    total = [0, 0, 0, 0]
    rows = []
    for name in sorted(files):
        lines = files[name]["lines"]
        branches = files[name]["branches"]
        line_hit = sum(1 for v in lines.values() if v)
        branch_hit = sum(1 for v in branches.values() if v)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches)))
        total[0] += line_hit
        total[1] += len(lines)
        total[2] += branch_hit
        total[3] += len(branches)
        print(f"{name:24} {line_hit:>6} / {len(lines):<5} {percent(line_hit, len(lines)):6.1f}"
              f" {branch_hit:>6} / {len(branches):<5} {percent(branch_hit, len(branches)):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':24} {total[0]:>6} / {total[1]:<5} {line_total:6.1f}"
          f" {total[2]:>6} / {total[3]:<5} {branch_total:6.1f}")

    # Uncovered lines of the worst files
    rows = [r for r in rows if r[1] < r[2] or r[3] < r[4]]
    rows.sort(key=lambda r: min(percent(r[1], r[2]), percent(r[3], r[4])))
    for name, *_ in rows[:worst]:
        text = sources[name]
        missed = sorted(n for n, v in files[name]["lines"].items() if not v)
        missed_branches = sorted((n, c) for (n, _, c), hit in files[name]["branches"].items()
                                 if not hit)
        print(f"\n{name}: {len(missed)} lines and {len(missed_branches)} branches not hit")
        for number in missed[:8]:
            print(f"  line {number:4}  {text[number - 1].strip()[:90]}")
        for number, comment in missed_branches[:8]:
            print(f"  branch {number:4} {comment:9}  {text[number - 1].strip()[:80]}")
    return line_total, branch_total, total[1], total[3]


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("tests", nargs="*", help="ci cases to run, all of them when empty")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 4)
    ap.add_argument("--build", type=Path, default=ROOT / "build" / "coverage")
    ap.add_argument("--wall-limit", type=int, default=1800, help="seconds per case")
    ap.add_argument("--worst", type=int, default=4, help="files whose misses are listed")
    ap.add_argument("--rerun", action="store_true",
                    help="run every case again, even when its data is current")
    ap.add_argument("--report-only", action="store_true",
                    help="merge and report the data files of the last run")
    args = ap.parse_args()
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"error: {tool} is not on PATH")
            return 1

    start = time.monotonic()
    build = args.build.resolve()
    runner = load_runner(build)
    data = build / "data"
    cases = ci_cases(runner)
    if args.tests:
        unknown = [name for name in args.tests if name not in cases]
        if unknown:
            print("error: not a ci case: " + " ".join(unknown))
            return 1
        cases = {name: cases[name] for name in args.tests}
    if not cases:
        print("error: no ci case found")
        return 1

    # CASE RUNS
    # make test runs the ci suite on these same instrumented models and keeps
    # each case's data, so only the cases whose data is missing or stale run here.
    if not args.report_only:
        stale = list(cases) if args.rerun else stale_cases(runner, cases, build)
        reused = len(cases) - len(stale)
        if reused:
            print(f"reused the data of {reused} of {len(cases)} ci cases from the last "
                  "instrumented run", flush=True)
        if stale:
            log = build / "run.log"
            command = [sys.executable, str(RUNNER), "--coverage", str(build), "-j", str(args.jobs),
                       "--wall-limit", str(args.wall_limit)] + sorted(stale)
            print(f"running {len(stale)} of the ci cases, log {log}", flush=True)
            with open(log, "w") as out:
                subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
            for line in log.read_text().splitlines():
                if line.startswith(("BUILD", "FAIL", "KNOWN", "runner")) or " passed, " in line:
                    print(line)
            print(f"ran them in {time.monotonic() - start:.0f} s", flush=True)

    verdicts = [entry[0] for name, entry in read_record(build).items() if name in cases]
    failed = [name for name, entry in read_record(build).items()
              if name in cases and entry[0] == "fail"]
    print(f"verdicts of the {len(cases)} ci cases: {verdicts.count('pass')} passed, "
          f"{verdicts.count('known')} known failures, {len(failed)} failed, "
          f"{len(cases) - len(verdicts)} without a verdict", flush=True)

    # Data files
    # Data left from another model or case text counts as missing.
    missing = [name for name in cases if not (data / f"{name}.dat").is_file()]
    if not args.report_only:
        missing = stale_cases(runner, cases, build)
    points = []
    unreadable = []
    for name in cases:
        path = data / f"{name}.dat"
        if name in missing:
            continue
        try:
            found = read_points(path)
        except (OSError, ValueError, UnicodeDecodeError) as error:
            unreadable.append(f"{name}: {error}")
            continue
        if not found:
            unreadable.append(f"{name}: no coverage point")
        points.extend(found)

    # Merged data and annotated sources
    merged = build / "merged.dat"
    present = [str(data / f"{name}.dat") for name in cases if name not in missing]
    status = 0
    if present:
        merged.unlink(missing_ok=True)
        shutil.rmtree(build / "annotated", ignore_errors=True)
        res = subprocess.run(["verilator_coverage", "--write", str(merged),
                              "--annotate", str(build / "annotated"), "--annotate-min", "1"]
                             + present, capture_output=True, text=True)
        if res.returncode != 0 or not merged.is_file():
            print(f"error: verilator_coverage failed: {res.stderr.strip()}")
            status = 1

    files, sources, unused = summarize(points)
    print()
    line_total, branch_total, line_count, branch_count = report(files, sources, args.worst)

    print()
    for text in unused:
        print(f"error: exclusion {text} matches nothing")
        status = 1
    for name, reason in EXCLUDED_FILES.items():
        print(f"excluded {name}: {reason}")
    if SKIP_ASSERTIONS:
        print("excluded: the assertion section of every module")
    for name, function, reason in EXCLUDED_FUNCTIONS:
        print(f"excluded {name} {function}: {reason}")
    for name, pattern, arm, reason in EXCLUDED_ARMS:
        print(f"excluded {name} {arm} /{pattern}/: {reason}")
    user = [(fields.get("f", ""), fields.get("l", ""), fields.get("o", ""), count)
            for fields, count in points if fields.get("page", "").startswith("v_user")]
    if user:
        # Instances of one cover point are merged
        hits = {}
        for filename, line, comment, count in user:
            key = (Path(filename).name, line, comment)
            hits[key] = hits.get(key, 0) + count
        missed_user = [key for key, count in hits.items() if count == 0]
        print(f"cover points: {len(hits) - len(missed_user)} of {len(hits)} hit")
        for name, line, comment in sorted(missed_user):
            print(f"  not hit: {name}:{line} {comment}")
        if missed_user:
            status = 1
    else:
        print("cover points: the RTL has none")

    if failed:
        print(f"{len(failed)} cases failed their checks, and their coverage still counts: "
              + " ".join(sorted(failed)))
    for name in missing:
        print(f"error: no current coverage data from {name}")
    for text in unreadable:
        print(f"error: coverage data {text}")
    if missing or unreadable or line_count == 0 or branch_count == 0:
        status = 1
    print(f"line coverage {line_total:.1f} %, branch coverage {branch_total:.1f} %, "
          f"limit {LIMIT:.0f} %, {time.monotonic() - start:.0f} s")
    if line_total < LIMIT or branch_total < LIMIT:
        status = 1
    print("coverage: " + ("pass" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
