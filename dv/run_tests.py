#!/usr/bin/env python3
import argparse
import concurrent.futures
import fcntl
import hashlib
import importlib.util
import itertools
import os
import queue
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
BUILD = ROOT / "build" / "dv"
CASES = DV / "tests" / "cases"
KNOWN = DV / "tests" / "known_failures.txt"
DURATIONS = DV / "tests" / "durations.txt"
DURATIONS_COMMAND = ("python3 dv/run_tests.py --suite ci --coverage build/coverage "
                     "--durations dv/tests/durations.txt")
UNIT_RUNNER = DV / "unit" / "run_unit.py"

# Unit configurations of the ci suite: every xcorr_solve and guard one and one deriv
# configuration per LANES, each matching the differentiator of a ci build.
UNIT_CI_DERIV = ("deriv_l8_w18_s0_t31", "deriv_l16_w21_s3_t23", "deriv_l32_w18_s0_t31")

# Variants without a source list of their own use rtl/mth.f with -G options.
EXPLICIT = {
    "m4_t15": {"M": 4, "IN_W": 12, "TAPS": 15, "DERIV2": 0},
    "m8_t27": {"M": 8, "IN_W": 13, "TAPS": 27, "DERIV2": 1},
    "m16_t19": {"M": 16, "IN_W": 14, "TAPS": 19, "DERIV2": 0},
    "m4_t23": {"M": 4, "IN_W": 12, "TAPS": 23, "DERIV2": 1},
}

TB_SOURCES = [
    DV / "tb" / "tb_main.cpp",
    DV / "model" / "mth_model.cpp",
    DV / "model" / "mth_model_coef.cpp",
    DV / "model" / "mth_est_model.cpp",
    DV / "model" / "mth_loop_model.cpp",
    DV / "plant" / "mth_plant.cpp",
    DV / "plant" / "ddc.cpp",
]
TB_HEADERS = [
    DV / "tb" / "tb_port.h",
    DV / "model" / "mth_model.h",
    DV / "model" / "mth_est_model.h",
    DV / "model" / "mth_loop_model.h",
    DV / "model" / "mth_deriv_coef.h",
    DV / "plant" / "mth_plant.h",
    DV / "plant" / "ddc.h",
]

# Folder of the coverage builds and data, when the models are instrumented
COVERAGE = None
COVERAGE_SCRIPT = DV / "coverage.py"
# Verilator's makefile compiles the code that runs once (construction,
# initial values, coverage tables) with OPT_SLOW, and it stays at -O0. That is
# half the generated code, and -O1 on it only lengthens the build.
CXX_OPT = "-O1"
# Level of the generated code that runs every cycle. It comes after OPT_FAST
# on the compile lines of the generated files only, so with --fast-build (-O0)
# the harness, the model and the plant stay at CXX_OPT.
MODEL_OPT = ""

# Checks that need no model run below the priority of the model builds,
# because every case waits for its model.
BACKGROUND = ["nice", "-n", "10"]

VERILATOR_FLAGS = [
    "--cc", "--exe", "--build", "-O3", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    # Lint is checked on its own; the testbench build must not stop on it.
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # By default Verilator joins its output into one file per build job, and
    # the few large files of the M = 16 build then compile for many minutes.
    "--output-groups", "0",
]


def shown(path):
    """Path for a message, relative to the repository when it is inside."""
    return path.relative_to(ROOT) if ROOT in path.parents else path


# CPU seconds of the processes that the current worker's task has run
ACCOUNT = threading.local()


def run_process(cmd, timeout=None, cwd=None):
    """Runs a command with its output captured and adds its CPU time, its own
    children included, to the account of the calling worker."""
    with tempfile.TemporaryFile("w+", errors="replace") as out, \
            tempfile.TemporaryFile("w+", errors="replace") as err:
        process = subprocess.Popen(cmd, stdout=out, stderr=err, cwd=cwd)
        expired = threading.Event()

        # A direct kill, because Popen.kill could reap the process before wait4
        def expire():
            expired.set()
            try:
                os.kill(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        ACCOUNT.cpu = getattr(ACCOUNT, "cpu", 0.0) + usage.ru_utime + usage.ru_stime
        if expired.is_set():
            raise subprocess.TimeoutExpired(cmd, timeout)
        out.seek(0)
        err.seek(0)
        return subprocess.CompletedProcess(cmd, process.returncode, out.read(), err.read())


def variant_args(name):
    """Source-list arguments and parameters of a build variant."""
    if name in EXPLICIT:
        params = EXPLICIT[name]
        args = ["-F", str(ROOT / "rtl" / "mth.f"), "--top", "mth_top"]
        args += [f"-G{k}={v}" for k, v in params.items()]
        return args, params, [ROOT / "rtl" / "mth.f"]
    flist = ROOT / "rtl" / f"mth_{name}.f"
    if not flist.exists():
        raise RuntimeError(f"no source list {shown(flist)}")
    params = {}
    for m in re.finditer(r"^-G(\w+)=(\d+)", flist.read_text(), re.M):
        params[m.group(1)] = int(m.group(2))
    for key in ("M", "IN_W", "TAPS", "DERIV2"):
        if key not in params:
            raise RuntimeError(f"{flist.name} does not set {key}")
    return ["-F", str(flist)], params, [flist, ROOT / "rtl" / "mth.f"]


def rtl_sources(flists):
    files = []
    for f in flists:
        for line in f.read_text().splitlines():
            line = line.split("//")[0].strip()
            if line.endswith(".sv"):
                files.append(f.parent / line)
    return files


def coverage_flags():
    """Verilator arguments that instrument a model and link the hook that writes its data."""
    spec = importlib.util.spec_from_file_location("coverage_script", COVERAGE_SCRIPT)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.instrumentation(COVERAGE)


def variant_folder(name):
    return (COVERAGE / name) if COVERAGE else (BUILD / name)


def variant_command(name, jobs):
    """Build command of a variant and the digest of its inputs, which leaves out the job count."""
    args, params, flists = variant_args(name)
    out = variant_folder(name)
    defines = " ".join(
        [f"-DMTH_{k}={v}" for k, v in params.items()] + [f'-DMTH_VARIANT=\\"{name}\\"']
    )
    includes = " ".join(f"-I{DV / d}" for d in ("tb", "model", "plant"))
    cmd = ["verilator"] + VERILATOR_FLAGS + args
    if COVERAGE:
        cmd += coverage_flags()
    cmd += ["--Mdir", str(out), "-o", "tb_mth"]
    cmd += ["-CFLAGS", " ".join(filter(None, [MODEL_OPT, "-std=c++17", defines, includes]))]
    cmd += ["-MAKEFLAGS", f"OPT_FAST={CXX_OPT} OPT_GLOBAL={CXX_OPT} OPT_SLOW=-O0"]
    cmd += [str(s) for s in TB_SOURCES]

    digest = hashlib.sha256(" ".join(cmd).encode())
    for f in rtl_sources(flists) + flists + TB_SOURCES + TB_HEADERS:
        if f.exists():
            digest.update(f.read_bytes())
    return cmd + ["-j", str(jobs)], digest.hexdigest()


def build_variant(name, jobs):
    """Builds one variant with jobs compile processes when an input changed. Returns (binary, error)."""
    try:
        cmd, digest = variant_command(name, jobs)
    except RuntimeError as e:
        return None, str(e)
    out = variant_folder(name)
    out.mkdir(parents=True, exist_ok=True)
    binary = out / "tb_mth"

    # Two runners building the same folder overwrite each other's precompiled
    # header and crash the compiler, so a build holds the folder's lock.
    with open(out / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = out / "stamp"
        if binary.exists() and stamp.exists() and stamp.read_text() == digest:
            return binary, None
        stamp.unlink(missing_ok=True)
        # A precompiled header left by an interrupted build crashes the compiler
        for header in out.glob("*.gch"):
            header.unlink()
        log = out / "build.log"
        with open(log, "w") as fh:
            rc = subprocess.run(cmd, cwd=out, stdout=fh, stderr=subprocess.STDOUT).returncode
        if rc != 0 or not binary.exists():
            return None, f"build failed, see {shown(log)}"
        stamp.write_text(digest)
    return binary, None


def model_check():
    """Builds and runs the model self-check. Returns (ok, detail, metrics)."""
    out = BUILD / "check"
    out.mkdir(parents=True, exist_ok=True)
    binary = out / "model_check"
    sources = [DV / "model" / "mth_model_check.cpp"] + TB_SOURCES[1:]
    cmd = BACKGROUND + ["g++", "-O2", "-std=c++17", "-Wall", "-Wextra"]
    cmd += [f"-I{DV / d}" for d in ("model", "plant")]
    cmd += [str(f) for f in sources] + ["-o", str(binary)]
    res = run_process(cmd)
    if res.returncode != 0:
        (out / "build.log").write_text(res.stdout + res.stderr)
        return False, "model self-check does not compile", "", None
    start = time.monotonic()
    res = run_process([str(binary)], timeout=600)
    (out / "model_check.log").write_text(res.stdout + res.stderr)
    lines = [l for l in res.stdout.splitlines() if l.strip()]
    if res.returncode == 0 and lines and lines[-1] == "PASS":
        return True, f"{time.monotonic() - start:.1f} s", "", None
    fails = [l for l in lines if l.startswith("FAIL")]
    return False, fails[0] if fails else f"exit status {res.returncode}", "", None


def regs_header_check():
    """Compiles sw/mth_regs.h as C, then builds and runs its check against the
    register map and the model's reset values. Returns (ok, detail, metrics)."""
    out = BUILD / "regs"
    out.mkdir(parents=True, exist_ok=True)
    header = ROOT / "sw" / "mth_regs.h"
    binary = out / "regs_header_check"
    sources = [DV / "tb" / "regs_header_check.cpp"]
    sources += [DV / "model" / f"{name}.cpp" for name in ("mth_model", "mth_model_coef",
                                                          "mth_est_model", "mth_loop_model")]
    cmd = BACKGROUND + ["g++", "-O1", "-std=c++17", "-Wall", "-Wextra", f"-I{DV / 'model'}",
                        f"-I{header.parent}"]
    cmd += [str(f) for f in sources] + ["-o", str(binary)]
    try:
        res = run_process(["gcc", "-fsyntax-only", "-x", "c", "-std=c99", "-Wall", "-Wextra",
                           "-Werror", str(header)])
        if res.returncode != 0:
            (out / "build.log").write_text(res.stdout + res.stderr)
            return False, f"{shown(header)} does not compile as C (log {shown(out / 'build.log')})", "", None
        res = run_process(cmd)
        if res.returncode != 0:
            (out / "build.log").write_text(res.stdout + res.stderr)
            return False, f"header check does not compile (log {shown(out / 'build.log')})", "", None
        start = time.monotonic()
        res = run_process([str(binary)], timeout=300)
    except (OSError, subprocess.TimeoutExpired) as e:
        return False, f"header check did not run: {e}", "", None
    log = out / "regs_header_check.log"
    log.write_text(res.stdout + res.stderr)
    lines = [l for l in res.stdout.splitlines() if l.strip()]
    if res.returncode == 0 and lines and lines[-1] == "PASS":
        return True, f"{time.monotonic() - start:.1f} s", "", None
    fails = [l for l in lines if l.startswith("FAIL")]
    detail = fails[0] if fails else f"exit status {res.returncode}"
    return False, f"{detail} (log {shown(log)})", "", None


def unit_configs(suite):
    """Names of the unit configurations of a suite, or an error text."""
    try:
        spec = importlib.util.spec_from_file_location("run_unit", UNIT_RUNNER)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        names = [c["name"] for c in module.CONFIGS]
    except Exception as e:  # any fault of the unit runner is a failure
        return None, f"cannot read the unit configurations: {e}"
    if suite == "full":
        return names, None
    chosen = [n for n in names
              if n.startswith(("xcorr_solve", "guard_", "skew_", "regs_status_", "pwrseq_", "clk_gate"))]
    missing = [n for n in UNIT_CI_DERIV if n not in names]
    if missing or not chosen:
        return None, "unit configurations missing: " + " ".join(missing or ["xcorr_solve"])
    return chosen + list(UNIT_CI_DERIV), None


def run_unit(name, wall_limit):
    """Builds and runs one unit configuration with the unit runner."""
    log = BUILD / "out" / f"unit_{name}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    cmd = BACKGROUND + [sys.executable, str(UNIT_RUNNER), "--build", str(BUILD / "unit"),
                        "--only", name, "--workers", "1"]
    start = time.monotonic()
    try:
        res = run_process(cmd, timeout=wall_limit)
    except subprocess.TimeoutExpired:
        return False, f"no result within {wall_limit} s", "", None
    log.write_text(res.stdout + res.stderr)
    ran = [l.split() for l in res.stdout.splitlines() if l.split()[:1] in (["pass"], ["FAIL"])]
    elapsed = f"{time.monotonic() - start:.1f} s"
    if len(ran) != 1 or ran[0][1] != name:
        return False, f"the unit runner did not run exactly {name} (log {shown(log)})", "", None
    if res.returncode == 0 and ran[0][0] == "pass":
        return True, elapsed, "", None
    detail = " ".join(ran[0][4:]) if len(ran[0]) > 4 else f"exit status {res.returncode}"
    return False, f"{detail} (log {shown(log)})", "", None


def read_case_header(path):
    build, suite = None, "full"
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if not words:
            continue
        if words[0] == "build" and len(words) == 2:
            build = words[1]
        elif words[0] == "suite" and len(words) == 2:
            suite = words[1]
    return build, suite


# Checks whose miss is a figure outside its limits, the only failures that a
# known-failure line can excuse, and how far a figure may fall below its
# listed value before the miss counts as new.
FIGURE_CHECKS = {"sfdr": 1.0, "sndr": 1.0, "read": None, "bypass": 1.0}
# Directive of a check whose name is not its own
CHECK_DIRECTIVE = {"bypass": "sndr"}
MISS_LINE = re.compile(r"^MISS (\S+) (\S+) (\S+) (\S+)$")
FAIL_LINE = re.compile(r"^FAIL: line (\d+) \((\S+)\): ")
# Text that Verilator prints for an assertion or $stop
RTL_ERROR = re.compile(r"%Error|%Fatal|Assertion failed|\$stop")


def read_known(case_dir):
    """Known failures by name and check as (figure, reason), and the lines that are not valid."""
    known = {}
    errors = []
    if not KNOWN.exists():
        return known, errors
    for number, line in enumerate(KNOWN.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 3)
        where = f"{shown(KNOWN)} line {number}"
        if len(words) < 4:
            errors.append(f"{where}: needs a name, a check, a figure and a reason")
            continue
        name, check, figure, reason = words
        if check not in FIGURE_CHECKS:
            errors.append(f"{where}: '{check}' is not a figure check ({', '.join(FIGURE_CHECKS)})")
            continue
        try:
            value = float(figure)
        except ValueError:
            errors.append(f"{where}: figure '{figure}' is not a number")
            continue
        if check in known.get(name, {}):
            errors.append(f"{where}: {name} is listed twice for {check}")
            continue
        if case_dir == CASES and not (CASES / f"{name}.case").exists():
            errors.append(f"{where}: {name} has no case file")
            continue
        known.setdefault(name, {})[check] = (value, reason)
    return known, errors


def miss_of(stdout, text, rc):
    """The figure checks that a failed run missed, as a list of (check, figure, low, high), or None.

    A run counts as a miss only when the harness ended on the failure of one
    figure directive, announced by a MISS line for each of its checks that
    missed, and nothing else went wrong.
    """
    lines = [l for l in stdout.splitlines() if l.strip()]
    if rc != 1 or len(lines) < 2 or RTL_ERROR.search(text):
        return None
    fail = FAIL_LINE.match(lines[-1])
    if not fail:
        return None
    misses = []
    for line in reversed(lines[:-1]):
        miss = MISS_LINE.match(line)
        if not miss:
            break
        if CHECK_DIRECTIVE.get(miss.group(1), miss.group(1)) != fail.group(2):
            return None
        try:
            misses.insert(0, (miss.group(1), float(miss.group(2)), float(miss.group(3)),
                              float(miss.group(4))))
        except ValueError:
            return None
    return misses or None


def excuse(name, result, known):
    """Why a failed test is excused by its known-failure line, or None when it is not."""
    ok, detail, metrics, misses = result
    if ok or name not in known or not misses:
        return None
    why = []
    for check, figure, low, high in misses:
        if check not in known[name]:
            return None
        listed, reason = known[name][check]
        margin = FIGURE_CHECKS[check]
        # A figure further outside its limits than listed is a new failure
        if margin is not None:
            if figure < low and figure < listed - margin:
                return None
            if figure > high and figure > listed + margin:
                return None
        why.append(f"{check} {figure:g}, listed {listed:g}: {reason}")
    return "; ".join(why)


def run_case(name, path, binary, wall_limit):
    out = BUILD / "out"
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{name}.log"
    start = time.monotonic()
    try:
        res = run_process([str(binary), str(path), "--root", str(ROOT), "--out", str(out)],
                          timeout=wall_limit)
    except subprocess.TimeoutExpired:
        return False, f"no result within {wall_limit} s", "", None
    text = res.stdout + res.stderr
    log.write_text(text)
    lines = [l for l in res.stdout.splitlines() if l.strip()]
    last = lines[-1] if lines else ""
    metrics = " ".join(
        l.split(None, 1)[1] for l in lines if l.startswith("METRIC ") and "cycles" not in l
    )
    elapsed = f"{time.monotonic() - start:.1f} s"
    if res.returncode == 0 and last == "PASS" and not RTL_ERROR.search(text):
        return True, elapsed, metrics, None
    miss = miss_of(res.stdout, text, res.returncode)
    if last.startswith("FAIL"):
        return False, last[5:].strip(), metrics, miss
    if last == "PASS":
        return False, f"PASS printed with an RTL error in the log ({shown(log)})", metrics, None
    return False, f"exit status {res.returncode}, no result line (log {shown(log)})", metrics, None


def case_weight(path, durations):
    """Expected run time of a case, from the durations table or else from its watchdog limit."""
    if path.stem in durations:
        return durations[path.stem]
    limit = 200000
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) == 2 and words[0] == "timeout":
            try:
                limit = int(words[1], 0)
            except ValueError:
                pass
    # About 20000 cycles a second on the m4 build
    return limit / 20000.0


def read_durations():
    """CPU seconds of each test from the committed table, and the lines that are not valid."""
    durations = {}
    errors = []
    if not DURATIONS.exists():
        return durations, errors
    for number, line in enumerate(DURATIONS.read_text().splitlines(), start=1):
        words = line.split("#")[0].split()
        if not words:
            continue
        try:
            if len(words) != 2:
                raise ValueError
            durations[words[0]] = float(words[1])
        except ValueError:
            errors.append(f"{shown(DURATIONS)} line {number}: needs a test name and its CPU seconds")
    return durations, errors


def write_durations(path, cpu, known_tests):
    """Merges the CPU seconds of this run into the table at path, leaving out tests that are gone."""
    table = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#")[0].split()
            if len(words) == 2:
                table[words[0]] = words[1]
    table.update({name: f"{value:.1f}" for name, value in cpu.items()})
    table = {name: value for name, value in table.items() if name in known_tests}
    header = (f"# CPU seconds of each test, generated by dv/run_tests.py with\n"
              f"# {DURATIONS_COMMAND}\n"
              f"# The runner starts the longest tests first.\n")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(header + "".join(f"{name} {table[name]}\n" for name in sorted(table)))


class Scheduler:
    """A fixed set of worker threads that always take the longest queued task next."""

    def __init__(self, workers):
        self.queue = queue.PriorityQueue()
        self.lock = threading.Lock()
        self.results = {}
        self.seconds = {}
        self.cpu = {}
        self.order = itertools.count()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, name, weight, function, *args):
        self.queue.put((-weight, next(self.order), name, function, args))

    def work(self):
        while True:
            _, _, name, function, args = self.queue.get()
            if function is None:
                return
            ACCOUNT.cpu = 0.0
            start = time.monotonic()
            try:
                result = function(*args)
            except Exception as e:  # a crash of the runner itself is a failure
                result = (False, f"runner error: {e}", "", None)
            with self.lock:
                self.results[name] = result
                self.seconds[name] = time.monotonic() - start
                self.cpu[name] = ACCOUNT.cpu

    def finish(self):
        # Stop entries sort after every task
        for _ in self.threads:
            self.queue.put((float("inf"), next(self.order), "", None, ()))
        for thread in self.threads:
            thread.join()
        return self.results, self.seconds, self.cpu


def update_record(ran, verdicts):
    """Adds the cases of this run to the coverage record, which make coverage reads."""
    path = COVERAGE / "record.txt"
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(COVERAGE / "record.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        entries = {}
        if path.exists():
            for line in path.read_text().splitlines():
                words = line.split()
                if len(words) == 4:
                    entries[words[0]] = words[1:]
        for name, (case_digest, stamp) in ran.items():
            entries[name] = [verdicts[name], case_digest, stamp]
        path.write_text("".join(f"{name} {' '.join(entries[name])}\n" for name in sorted(entries)))


def main():
    global BUILD, COVERAGE, MODEL_OPT
    ap = argparse.ArgumentParser(description="Build and run the top-level tests")
    ap.add_argument("tests", nargs="*", help="test names, all of the suite when empty")
    ap.add_argument("--suite", choices=("ci", "full"), default="ci")
    ap.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)) or 4)
    ap.add_argument("--wall-limit", type=int, default=900, help="seconds per test")
    ap.add_argument("--cases", type=Path, default=CASES, help="folder of the case files")
    ap.add_argument("--build", type=Path, default=BUILD, help="folder for builds and logs")
    ap.add_argument("--coverage", type=Path,
                    help="build the models with coverage and keep each case's data in this folder")
    ap.add_argument("--fast-build", action="store_true",
                    help="compile the generated model at -O0, which builds faster and runs slower")
    ap.add_argument("--durations", type=Path,
                    help="merge the CPU seconds of the tests that ran into this table")
    args = ap.parse_args()
    BUILD = args.build.resolve()
    if args.coverage:
        COVERAGE = args.coverage.resolve()
        (COVERAGE / "data").mkdir(parents=True, exist_ok=True)
        os.environ["MTH_COVERAGE_DIR"] = str(COVERAGE / "data")
    if args.fast_build:
        MODEL_OPT = "-O0"
    case_dir = args.cases.resolve()
    if not case_dir.is_dir():
        print(f"no case folder {args.cases}")
        print("0 passed, 1 failed")
        return 1

    cases = {}
    units = []
    failures = {}
    if args.tests:
        for name in args.tests:
            path = case_dir / f"{name}.case"
            if name.startswith("unit_"):
                units.append(name[len("unit_"):])
            elif path.exists():
                cases[name] = path
            elif name not in ("model_check", "regs_header_check"):
                failures[name] = "no case file"
    else:
        for path in sorted(case_dir.glob("*.case")):
            _, suite = read_case_header(path)
            if args.suite == "full" or suite == "ci":
                cases[path.stem] = path
        if args.cases.resolve() == CASES.resolve():
            units, err = unit_configs(args.suite)
            if err:
                units = []
                failures["unit"] = err

    variants = {}
    for name, path in cases.items():
        build, _ = read_case_header(path)
        if build is None:
            failures[name] = "case names no build"
        else:
            variants.setdefault(build, []).append(name)

    durations, duration_errors = read_durations()
    if duration_errors:
        failures["durations_table"] = "; ".join(duration_errors)

    # STANDALONE CHECKS
    # They need no model, so they keep the cores busy while the models build.
    # One missing from the durations table starts first.
    scheduler = Scheduler(args.jobs)
    if not args.tests or "model_check" in args.tests:
        scheduler.submit("model_check", durations.get("model_check", 1e6), model_check)
    if not args.tests or "regs_header_check" in args.tests:
        scheduler.submit("regs_header_check", durations.get("regs_header_check", 1e6),
                         regs_header_check)
    for unit in units:
        name = f"unit_{unit}"
        scheduler.submit(name, durations.get(name, 1e6), run_unit, unit, args.wall_limit)

    # MODEL BUILDS
    # One at a time with a compile job per core, largest case time first, so
    # that no model is still building when the other cases run out.
    expected = {v: sum(case_weight(cases[name], durations) for name in variants[v]) for v in variants}
    ordered = sorted(variants, key=lambda v: (-expected[v], v))
    stamps = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as pool:
        futures = {}
        for v in ordered:
            futures[pool.submit(build_variant, v, args.jobs)] = v
        for fut in concurrent.futures.as_completed(futures):
            v = futures[fut]
            binary, err = fut.result()
            if err:
                print(f"BUILD {v}: {err}", flush=True)
                for name in variants[v]:
                    failures[name] = f"build {v}: {err}"
                continue
            stamps[v] = (binary.parent / "stamp").read_text()
            for name in variants[v]:
                if COVERAGE:
                    (COVERAGE / "data" / f"{name}.dat").unlink(missing_ok=True)
                scheduler.submit(name, case_weight(cases[name], durations), run_case,
                                 name, cases[name], binary, args.wall_limit)
    results, seconds, cpu = scheduler.finish()
    for name, reason in failures.items():
        results[name] = (False, reason, "", None)
    if args.durations and case_dir == CASES.resolve():
        configs, _ = unit_configs("full")
        tests = {path.stem for path in CASES.glob("*.case")} | {"model_check", "regs_header_check"}
        tests |= {f"unit_{name}" for name in configs or []}
        write_durations(args.durations.resolve(), cpu, tests)

    known, known_errors = read_known(case_dir)
    for number, error in enumerate(known_errors):
        results[f"known_failures_{number}"] = (False, error, "", None)
    passed = failed = known_count = 0
    verdicts = {}
    for name in sorted(results):
        ok, detail, metrics, _ = results[name]
        extra = f" [{metrics}]" if metrics else ""
        # Worker time of the test, its build excluded
        took = f" ({seconds[name]:.1f} s)" if name in seconds and not ok else ""
        why = excuse(name, results[name], known)
        if ok and name in known:
            passed += 1
            verdicts[name] = "pass"
            print(f"FIXED  {name} ({detail}){extra}: remove it from the known failures")
        elif ok:
            passed += 1
            verdicts[name] = "pass"
            print(f"PASS   {name} ({detail}){extra}")
        elif why:
            known_count += 1
            verdicts[name] = "known"
            print(f"KNOWN  {name}{took}: {detail} ({why})")
        else:
            failed += 1
            verdicts[name] = "fail"
            listed = " (listed as a known failure of another check or figure)" if name in known else ""
            print(f"FAIL   {name}{took}: {detail}{listed}{extra}")

    # The longest tests decide the end of a run, so they are listed together
    longest = sorted(cpu, key=cpu.get, reverse=True)[:10]
    if longest:
        print("longest (CPU): " + ", ".join(f"{name} {cpu[name]:.0f} s" for name in longest))

    # Coverage record, for the default case folder only
    if COVERAGE and case_dir == CASES.resolve():
        ran = {}
        for name, path in cases.items():
            build, _ = read_case_header(path)
            if name in seconds and build in stamps:
                ran[name] = (hashlib.sha256(path.read_bytes()).hexdigest(), stamps[build])
        update_record(ran, verdicts)

    if known_count:
        print(f"{known_count} known failures ran")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
