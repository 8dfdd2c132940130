#!/usr/bin/env python3
import argparse
import functools
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[1]
GENERATOR = "syn/pnr_table.py"
CONFIG = "syn/config.mk"
SDC = "syn/constraints.sdc"
HOLD_REPAIR = "syn/cts_hold.tcl"
PNR_BUILD = "m4"
RECORD = "sources.txt"
OLD_RECORD = "rtl_tree.txt"
RECORD_LINE = re.compile(r"elaborated ([0-9a-f]{40})")

# Every line of summary.txt, by the section of syn/pnr_report.tcl it sits in
LINES = {
    "title": re.compile(r"Layout of (\w+), build (\w+), ASAP7, (\d+) MHz"),
    "cells header": re.compile(r"Unit\s+Cells"),
    "total": re.compile(r"total\s+(\d+)"),
    "unrouted": re.compile(r"Unrouted nets: (\d+)"),
    "flops": re.compile(r"Registers other than DFFHQx4: (\d+)"),
    "drc": re.compile(r"Router DRC violations: (\d+)"),
    "check": re.compile(r"(Unclocked register pins|Unconstrained endpoints|Inputs without input delay"
                        r"|Outputs without output delay|Combinational loops): (\d+)"),
    "unknown check": re.compile(r"Timing check not understood: .+"),
    "slack": re.compile(r"Worst (setup|hold) slack at (WC|BC): (-?\d+\.\d) ps"),
    "no path": re.compile(r"Worst (setup|hold) slack at (WC|BC): no path"),
    "tns": re.compile(r"Total negative slack at WC: (-?\d+\.\d) ps over (\d+) endpoints"),
    "no setup": re.compile(r"No constrained setup path at WC\."),
    "units header": re.compile(r"Unit\s+Worst slack"),
    "paths header": re.compile(r"Slack\s+Startpoint\s+Endpoint"),
    "result": re.compile(r"Result: (pass|fail \(.+\))"),
}
CHECKS = {
    "Unclocked register pins": "unclocked_pins",
    "Unconstrained endpoints": "unconstrained_endpoints",
    "Inputs without input delay": "inputs_without_delay",
    "Outputs without output delay": "outputs_without_delay",
    "Combinational loops": "combinational_loops",
}
ROWS = {
    "cells header": re.compile(r"\S+\s+\d+"),
    "units header": re.compile(r"\S+\s+-?\d+\.\d"),
    "paths header": re.compile(r"-?\d+\.\d\s+\S+\s+\S+"),
}
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", re.M)


# UNIT KEY
# Variables of syn/config.mk that decide how the flow's synthesis reads a unit
FLOW_VARIABLES = ("SYNTH_HDL_FRONTEND", "DESIGN_NAME", "VERILOG_FILES", "VERILOG_TOP_PARAMS",
                  "VERILOG_DEFINES", "VERILOG_INCLUDE_DIRS", "SYNTH_BLACKBOXES", "SYNTH_SLANG_ARGS")
# Fixed arguments of read_slang in synth_preamble.tcl of the flow
SLANG_ARGS = ("-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions")
YOSYS_ERROR = re.compile(r"^ERROR\b|\berror:", re.I)
SOURCE_POSITION = re.compile(r"\s*attribute \\src\b")


def fail(unit, reason):
    sys.exit(f"error: unit {unit}: {reason}")


EXPORT = re.compile(r"^export\s+(\w+)", re.M)


def evaluate(unit, build, names):
    """Variables of one unit, evaluated by make from syn/config.mk as the flow includes it."""
    show = "".join(f"$(info {name}=$({name}))\n" for name in names) + "show: ;\n"
    # A parent make passes its own command-line variables down through MAKEFLAGS.
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    try:
        run = subprocess.run(["make", "--no-print-directory", "-s", "-f", str(ROOT / CONFIG),
                              "-f", "-", f"MTH_BUILD={build}", f"MTH_UNIT={unit}", "show"],
                             input=show, capture_output=True, text=True, cwd=ROOT, env=environment)
    except FileNotFoundError:
        fail(unit, "make is not on PATH")
    if run.returncode:
        fail(unit, f"make cannot read {CONFIG}: {run.stderr.strip()}")
    values = {}
    for line in run.stdout.splitlines():
        name, equals, value = line.partition("=")
        if not equals or name not in names:
            fail(unit, f"unexpected line from make on {CONFIG}: {line}")
        values[name] = value
    return values


@functools.cache
def flow_settings(unit, build=PNR_BUILD):
    """FLOW_VARIABLES of one unit, split into words."""
    settings = {name: value.split() for name, value in evaluate(unit, build, FLOW_VARIABLES).items()}
    if settings["SYNTH_HDL_FRONTEND"] != ["slang"]:
        frontend = " ".join(settings["SYNTH_HDL_FRONTEND"])
        fail(unit, f"{CONFIG} sets SYNTH_HDL_FRONTEND to '{frontend}', "
             "and the key reads the design only as the slang frontend does")
    if len(settings["DESIGN_NAME"]) != 1 or len(settings["VERILOG_TOP_PARAMS"]) % 2:
        fail(unit, f"{CONFIG} gives no single DESIGN_NAME or an odd VERILOG_TOP_PARAMS")
    return settings


def flow_exports(unit, build=PNR_BUILD):
    """Every variable that syn/config.mk exports to the flow, as it reads for this unit. The
    checkout's path is replaced, so the key does not depend on where the tree sits."""
    names = tuple(dict.fromkeys(EXPORT.findall((ROOT / CONFIG).read_text())))
    values = evaluate(unit, build, names)
    return [f"{name}={' '.join(values[name].split()).replace(str(ROOT), '<root>')}"
            for name in names]


def unit_module(unit, build=PNR_BUILD):
    return flow_settings(unit, build)["DESIGN_NAME"][0]


def elaborate_script(unit, build, rtlil):
    settings = flow_settings(unit, build)
    module = settings["DESIGN_NAME"][0]
    read = ["read_slang", *SLANG_ARGS, "--top", module]
    read += [f"-I{folder}" for folder in settings["VERILOG_INCLUDE_DIRS"]]
    read += settings["VERILOG_DEFINES"] + settings["VERILOG_FILES"]
    top = settings["VERILOG_TOP_PARAMS"]
    for name, value in zip(top[::2], top[1::2]):
        read += ["-G", f"{name}={value}"]
    for name in settings["SYNTH_BLACKBOXES"]:
        read += ["--blackboxed-module", name]
    read += settings["SYNTH_SLANG_ARGS"]

    # The flow reads the Liberty cells and the clock-gate map of the platform as
    # well. They are left out so the PDK does not enter the key, and a unit that
    # instantiates a cell then fails here as an unknown module.
    # The flow unsets init after read_slang to work around a yosys-slang fault with init attributes.
    return "\n".join([" ".join(read), "setattr -unset init", f"hierarchy -top {module}", "proc",
                      "opt_clean", f"write_rtlil {rtlil}", ""])


def elaborated(unit, build=PNR_BUILD):
    """SHA-1 of the unit's RTLIL after elaboration, without source positions, with the
    flow settings of the unit, the text of the constraints and the hold repair script."""
    with tempfile.TemporaryDirectory(prefix="mth_key_") as folder:
        script = pathlib.Path(folder) / "elaborate.ys"
        log = pathlib.Path(folder) / "yosys.log"
        rtlil = pathlib.Path(folder) / "unit.il"
        script.write_text(elaborate_script(unit, build, rtlil))
        try:
            run = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)],
                                 capture_output=True, text=True, cwd=ROOT)
        except FileNotFoundError:
            fail(unit, "yosys is not on PATH")

        # The slang diagnostics reach only the log, after the ERROR line.
        output = run.stdout + run.stderr
        if log.is_file():
            output += log.read_text(errors="replace")
        errors = list(dict.fromkeys(line.strip() for line in output.splitlines()
                                    if YOSYS_ERROR.search(line)))
        if run.returncode or errors or not rtlil.is_file():
            shown = "; ".join(errors[:5]) or output.strip()[-400:]
            fail(unit, f"yosys did not elaborate it (exit {run.returncode}): {shown}")
        text = rtlil.read_text()

    # Source positions move whenever another line of the file changes, and the
    # first comment line names the Yosys version, so both stay out of the key.
    lines = [line for line in text.splitlines()
             if not SOURCE_POSITION.match(line) and not line.startswith("#")]

    # The flow settings, the constraints and the hold repair decide the layout
    # as much as the logic does. The settings enter as the flow sees them for
    # this unit, so a setting of another unit leaves the key alone.
    lines += [f"# {CONFIG}", *flow_exports(unit, build)]
    for name in (SDC, HOLD_REPAIR):
        lines += [f"# {name}", *(ROOT / name).read_text().splitlines()]
    return hashlib.sha1("\n".join(lines).encode()).hexdigest()


def layout_key(folder):
    """Key that make pnr recorded in a layout folder, or None and the reason."""
    folder = pathlib.Path(folder)
    record = folder / RECORD
    if record.is_file():
        match = RECORD_LINE.fullmatch(record.read_text().strip())
        if match:
            return match[1], None
        return None, f"its {RECORD} is not a line 'elaborated <sha1>'"
    if (folder / OLD_RECORD).is_file():
        return None, f"it records the rtl/ tree in {OLD_RECORD}, not the elaborated unit"
    return None, f"it has no {RECORD}"


def parse_summary(path, unit, build):
    """Figures of a summary.txt, failing on any line it does not know."""
    values = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text:
            section = None
            continue
        kind = next((name for name, pattern in LINES.items() if pattern.fullmatch(text)), None)
        if kind is None:
            if section in ROWS and ROWS[section].fullmatch(text):
                continue
            sys.exit(f"error: {path} line {number} does not parse: {text}")
        match = LINES[kind].fullmatch(text)
        if kind.endswith("header"):
            section = kind
        elif kind == "title":
            if match[1] != unit_module(unit, build):
                sys.exit(f"error: {path} is the layout of {match[1]}, not of {unit}")
            values["title"] = text
        elif kind == "total":
            values["cells"] = match[1]
        elif kind in ("unrouted", "drc", "result", "flops"):
            values[kind] = match[1]
        elif kind == "check":
            values[CHECKS[match[1]]] = match[2]
        elif kind in ("slack", "no path"):
            values[f"{match[1]}_slack_{match[2].lower()}_ps"] = match[3] if kind == "slack" else "-"
        elif kind == "tns":
            values["setup_tns_wc_ps"] = match[1]
    needed = ["title", "cells", "unrouted", "drc", "flops", *CHECKS.values(), "setup_slack_wc_ps",
              "hold_slack_wc_ps", "setup_slack_bc_ps", "hold_slack_bc_ps", "result"]
    absent = [name for name in needed if name not in values]
    if absent:
        sys.exit(f"error: {path} gives no {', '.join(absent)}")
    return values


def wall_time(logs):
    """Seconds of the flow's steps, from the Elapsed time line of every step log."""
    steps = sorted(p for p in logs.glob("**/*.log")
                   if re.match(r"\d_", p.name) and not p.name.endswith(".tmp.log"))
    if not steps:
        sys.exit(f"error: no step logs of the flow under {logs}")
    total = 0.0
    for step in steps:
        match = ELAPSED.search(step.read_text(errors="replace"))
        if not match:
            sys.exit(f"error: {step} has no Elapsed time line")
        total += int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
    return round(total)


def main():
    parser = argparse.ArgumentParser(description="Table of one unit layout from its summary")
    parser.add_argument("--summary", help="summary.txt of make pnr")
    parser.add_argument("--unit")
    parser.add_argument("--command", help="command named in the table")
    parser.add_argument("--out")
    parser.add_argument("--logs", help="flow logs, the logs folder beside the summary if not given")
    parser.add_argument("--build", default=PNR_BUILD,
                        help=f"build of the layout, {PNR_BUILD} if not given")
    parser.add_argument("--record", help=f"{RECORD} that make pnr wrote for the layout, "
                        "the key of the checkout if not given")
    parser.add_argument("--print-revision", action="store_true",
                        help="print the key of --unit, the SHA-1 of its elaborated design")
    args = parser.parse_args()
    if args.print_revision:
        if not args.unit:
            parser.error("--print-revision needs --unit")
        print(f"elaborated {elaborated(args.unit, args.build)}")
        return
    if not (args.summary and args.unit and args.command and args.out):
        parser.error("give --summary, --unit, --command and --out")

    summary = pathlib.Path(args.summary)
    if not summary.is_file():
        sys.exit(f"error: no summary {summary}")
    values = parse_summary(summary, args.unit, args.build)
    values["wall_time_s"] = str(wall_time(pathlib.Path(args.logs or summary.parent / "logs")))
    if args.record:
        record = pathlib.Path(args.record)
        match = RECORD_LINE.fullmatch(record.read_text().strip()) if record.is_file() else None
        if not match:
            sys.exit(f"error: {record} is not a line 'elaborated <sha1>'")
        key = match[1]
    else:
        key = elaborated(args.unit, args.build)
    lines = [
        f"# Generated by {args.command} with {GENERATOR} on elaborated unit {key}",
        f"# {values.pop('title')}",
        "# Slack in ps, \"-\" where no path is constrained. The wall time is the sum of the",
        "# Elapsed time lines of the flow's step logs.",
        f"#{'quantity':<22}  value",
    ]
    order = ["cells", "unrouted", "drc", "flops", *CHECKS.values(), "setup_slack_wc_ps", "hold_slack_wc_ps",
             "setup_slack_bc_ps", "hold_slack_bc_ps", "setup_tns_wc_ps", "wall_time_s", "result"]
    names = {"unrouted": "unrouted_nets", "drc": "drc_violations", "flops": "other_registers"}
    for key in order:
        if key in values:
            lines.append(f"{names.get(key, key):<23}  {values[key]}")
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    scratch = out.with_name(out.name + ".tmp")
    scratch.write_text("\n".join(lines) + "\n")
    scratch.replace(out)
    print(f"pnr_table: wrote {out}")


if __name__ == "__main__":
    main()
