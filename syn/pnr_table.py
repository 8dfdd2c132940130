#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
GENERATOR = "syn/pnr_table.py"

# Layout units laid out from another module, whose summary names the module
MODULE = {"mth_deriv_lane_x2": "mth_deriv_lane"}

# Every line of summary.txt, by the section of syn/pnr_report.tcl it sits in
LINES = {
    "title": re.compile(r"Layout of (\w+), build (\w+), ASAP7, (\d+) MHz"),
    "cells header": re.compile(r"Unit\s+Cells"),
    "total": re.compile(r"total\s+(\d+)"),
    "unrouted": re.compile(r"Unrouted nets: (\d+)"),
    "drc": re.compile(r"Router DRC violations: (\d+)"),
    "slack": re.compile(r"Worst (setup|hold) slack at (WC|BC): (-?\d+\.\d) ps"),
    "no path": re.compile(r"Worst (setup|hold) slack at (WC|BC): no path"),
    "tns": re.compile(r"Total negative slack at WC: (-?\d+\.\d) ps over (\d+) endpoints"),
    "no setup": re.compile(r"No constrained setup path at WC\."),
    "units header": re.compile(r"Unit\s+Worst slack"),
    "paths header": re.compile(r"Slack\s+Startpoint\s+Endpoint"),
    "result": re.compile(r"Result: (pass|fail \(.+\))"),
}
ROWS = {
    "cells header": re.compile(r"\S+\s+\d+"),
    "units header": re.compile(r"\S+\s+-?\d+\.\d"),
    "paths header": re.compile(r"-?\d+\.\d\s+\S+\s+\S+"),
}
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", re.M)


def rtl_revision():
    """The rtl/ revision exactly as the sweep tables record it."""
    sys.path.insert(0, str(ROOT / "dv" / "scripts"))
    import sweep
    return sweep.rtl_revision()


def parse_summary(path, unit):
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
            if match[1] != MODULE.get(unit, unit):
                sys.exit(f"error: {path} is the layout of {match[1]}, not of {unit}")
            values["title"] = text
        elif kind == "total":
            values["cells"] = match[1]
        elif kind in ("unrouted", "drc", "result"):
            values[kind] = match[1]
        elif kind in ("slack", "no path"):
            values[f"{match[1]}_slack_{match[2].lower()}_ps"] = match[3] if kind == "slack" else "-"
        elif kind == "tns":
            values["setup_tns_wc_ps"] = match[1]
    needed = ["title", "cells", "unrouted", "drc", "setup_slack_wc_ps", "hold_slack_wc_ps",
              "setup_slack_bc_ps", "hold_slack_bc_ps", "result"]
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
    parser.add_argument("--rtl-tree", help="rtl/ revision of the layout, the current one if not given")
    parser.add_argument("--print-revision", action="store_true", help="print the rtl/ revision")
    args = parser.parse_args()
    if args.print_revision:
        print(rtl_revision())
        return
    if not (args.summary and args.unit and args.command and args.out):
        parser.error("give --summary, --unit, --command and --out")

    summary = pathlib.Path(args.summary)
    if not summary.is_file():
        sys.exit(f"error: no summary {summary}")
    values = parse_summary(summary, args.unit)
    values["wall_time_s"] = str(wall_time(pathlib.Path(args.logs or summary.parent / "logs")))
    revision = args.rtl_tree or rtl_revision()
    lines = [
        f"# Generated by {args.command} with {GENERATOR} on rtl/ tree {revision}",
        f"# {values.pop('title')}",
        "# Slack in ps, \"-\" where no path is constrained. The wall time is the sum of the",
        "# Elapsed time lines of the flow's step logs.",
        f"#{'quantity':<18}  value",
    ]
    order = ["cells", "unrouted", "drc", "setup_slack_wc_ps", "hold_slack_wc_ps",
             "setup_slack_bc_ps", "hold_slack_bc_ps", "setup_tns_wc_ps", "wall_time_s", "result"]
    names = {"unrouted": "unrouted_nets", "drc": "drc_violations"}
    for key in order:
        if key in values:
            lines.append(f"{names.get(key, key):<19}  {values[key]}")
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    scratch = out.with_name(out.name + ".tmp")
    scratch.write_text("\n".join(lines) + "\n")
    scratch.replace(out)
    print(f"pnr_table: wrote {out}")


if __name__ == "__main__":
    main()
