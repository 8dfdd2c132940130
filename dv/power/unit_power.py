#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

PERIOD_PS = 3125
HALF_LOW_PS = 1562

# Units whose power the requirement limits
CONTROL_UNITS = ("mth_xcorr", "mth_gainoff", "mth_guard_det", "mth_solve", "mth_guard", "mth_trim",
                 "mth_pwrseq")

LEFT_OUT = ("top-level wiring between the units",
            "clock tree above the units",
            "clock gates u_est_gate, u_ctl_gate and g_deriv2.u_x2_gate",
            "delay lines and output register of mth_correct",
            "active set, commit selection and sideband pipe of u_correct.u_skew",
            "input and history registers of u_deriv and g_deriv2.u_deriv2")


def instances(m, deriv2):
    """(path under mth_top, layout unit) of every unit instance of the block."""
    table = [
        ("u_regs", "mth_regs"),
        ("u_pwrseq", "mth_pwrseq"),
        ("u_ingress", "mth_ingress"),
        ("u_correct.u_coef", "mth_correct_coef"),
        ("u_correct.u_level", "mth_correct_level"),
    ]
    table += [(f"u_correct.u_skew.g_lane[{lane}].u_lane", "mth_correct_skew_lane")
              for lane in range(2 * m)]
    table += [(f"u_deriv.g_lane[{lane}].u_lane", "mth_deriv_lane") for lane in range(2 * m)]
    if deriv2:
        table += [(f"g_deriv2.u_deriv2.g_lane[{lane}].u_lane", "mth_deriv_lane_x2")
                  for lane in range(2 * m)]
    table += [
        ("u_xcorr", "mth_xcorr"),
        ("u_solve", "mth_solve"),
        ("u_gainoff", "mth_gainoff"),
        ("u_guard_det", "mth_guard_det"),
        ("u_guard", "mth_guard"),
        ("u_trim", "mth_trim"),
    ]
    return table


# Layout units that are a second parameter set of another module
MODULE = {"mth_deriv_lane_x2": "mth_deriv_lane"}


def module_of(unit):
    return MODULE.get(unit, unit)


def tag(path):
    return re.sub(r"[.\[\]]+", "_", path).strip("_")


def build_params(flist):
    params = {}
    for line in pathlib.Path(flist).read_text().splitlines():
        match = re.fullmatch(r"\s*-G(\w+)=(\d+)\s*", line)
        if match:
            params[match.group(1)] = int(match.group(2))
    if "M" not in params or "DERIV2" not in params:
        sys.exit(f"error: {flist} does not set M and DERIV2")
    return params["M"], bool(params["DERIV2"])


def netlist_of(pnr, unit):
    return pathlib.Path(pnr) / unit / "results" / "asap7" / unit / "base" / "6_final.v"


def netlist_ports(path, unit):
    """[(name, direction, width)] of the unit's module in a routed netlist."""
    text = path.read_text()
    start = re.search(rf"^module\s+{module_of(unit)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"error: no module {unit} in {path}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;", body, re.M):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((name, direction, width))
    if not ports:
        sys.exit(f"error: no ports of {unit} found in {path}")
    return ports


# TRACE CONFIGURATION
def write_vlt(args):
    m, deriv2 = build_params(args.flist)
    patterns = []
    for path, _ in instances(m, deriv2):
        scope = "mth_top." + re.sub(r"\[\d+\]", "*", path)
        for prefix in ("i_", "o_"):
            pattern = f"{scope}.{prefix}*"
            if pattern not in patterns:
                patterns.append(pattern)
    lines = ["`verilator_config", 'tracing_off -scope "*"']
    lines += [f'tracing_on -scope "{pattern}"' for pattern in patterns]
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


# PORT TRACE
def read_trace(path, wanted, end):
    """Port widths of a Verilator VCD, then (cycle, values, pulses) of every cycle before end.

    values holds every wanted signal at the low phase of the cycle, where the
    inputs of the cycle are stable, and pulses the clock ports that are high
    after the rising edge.
    """
    ids = {}
    widths = {}
    scopes = []
    trace = open(path)
    for line in trace:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scopes.append(words[2])
        elif words[0] == "$upscope":
            scopes.pop()
        elif words[0] == "$var":
            name = ".".join(scopes[2:] + [words[4]])
            if name in wanted:
                ids.setdefault(words[3], []).append(name)
                widths[name] = int(words[2])
        elif words[0] == "$enddefinitions":
            break
    missing = sorted(set(wanted) - set(widths))
    if missing:
        sys.exit(f"error: {len(missing)} unit ports not in {path}, first {missing[:5]}")
    yield widths

    clocks = [name for name in widths if name.endswith(".i_clk")]
    current = {name: "0" * widths[name] for name in widths}
    sample = 0
    low = None

    def samples_before(time):
        nonlocal sample, low
        while sample < 2 * end and (sample // 2) * PERIOD_PS + (sample % 2) * HALF_LOW_PS < time:
            if sample % 2 == 0:
                low = dict(current)
            else:
                yield sample // 2, low, {name for name in clocks if current[name] == "1"}
            sample += 1

    for line in trace:
        if line[0] == "#":
            yield from samples_before(int(line[1:]))
            if sample >= 2 * end:
                break
            continue
        if line[0] == "b":
            bits, code = line[1:].split()
        elif line[0] in "01":
            bits, code = line[0], line[1:].strip()
        else:
            continue
        for name in ids.get(code, ()):
            current[name] = bits.rjust(widths[name], "0")[-widths[name]:]
    trace.close()
    yield from samples_before(end * PERIOD_PS)


def hex_of(bits):
    return format(int(bits, 2), "x") if bits else "0"


def write_stimulus(args):
    m, deriv2 = build_params(args.flist)
    out = pathlib.Path(args.out)
    available = []
    missing = []
    for path, unit in instances(m, deriv2):
        netlist = netlist_of(args.pnr, unit)
        if netlist.is_file():
            available.append((path, unit, netlist))
        else:
            missing.append((path, unit))

    benches = []
    wanted = set()
    for path, unit, netlist in available:
        ports = netlist_ports(netlist, unit)
        benches.append((path, unit, netlist, ports))
        wanted.update(f"{path}.{name}" for name, _, _ in ports)

    end = args.start + args.cycles
    trace = read_trace(args.vcd, wanted, end)
    widths = next(trace)
    # An instance whose ports differ from its layout unit's cannot be
    # replayed (the x'' lanes are wider than the x' lanes the unit is laid out for).
    files = {}
    unmatched = {}
    for path, unit, netlist, ports in benches:
        for name, _, width in ports:
            rtl_width = widths[f"{path}.{name}"]
            if rtl_width != width and path not in unmatched:
                unmatched[path] = (f"{name} is {rtl_width} bits in the RTL and {width} in "
                                   f"{netlist}")
    benches = [bench for bench in benches if bench[0] not in unmatched]

    for path, unit, netlist, ports in benches:
        folder = out / tag(path)
        folder.mkdir(parents=True, exist_ok=True)
        write_bench(folder / "replay_tb.v", unit, ports, args.start, args.cycles)
        (folder / "netlist").write_text(f"{netlist}\n")
        inputs = [f"{path}.{name}" for name, d, _ in ports if d == "input" and name != "i_clk"]
        outputs = [f"{path}.{name}" for name, d, _ in ports if d == "output"]
        files[path] = (open(folder / "stimulus.txt", "w"), inputs, outputs, f"{path}.i_clk")

    recorded = 0
    for _, values, pulses in trace:
        for handle, inputs, outputs, clock in files.values():
            handle.write(f"{int(clock in pulses)} {hex_of(''.join(values[n] for n in inputs))} "
                         f"{hex_of(''.join(values[n] for n in outputs))}\n")
        recorded += 1
    for handle, _, _, _ in files.values():
        handle.close()
    if recorded != end:
        sys.exit(f"error: {args.vcd} holds {recorded} cycles, {end} expected")

    with open(out / "instances.txt", "w") as table:
        for path, unit, _ in available:
            if path in unmatched:
                (out / tag(path)).mkdir(parents=True, exist_ok=True)
                (out / tag(path) / "reason.txt").write_text(unmatched[path] + "\n")
                table.write(f"{tag(path)} {path} {unit} unmatched\n")
            else:
                table.write(f"{tag(path)} {path} {unit} present\n")
        for path, unit in missing:
            table.write(f"{tag(path)} {path} {unit} missing\n")
    print(f"unit_power: {len(available)} instances with a routed netlist, {len(missing)} without, "
          f"{len(unmatched)} whose ports differ from their netlist's")


# REPLAY BENCH
def write_bench(path, unit, ports, start, cycles):
    inputs = [(n, w) for n, d, w in ports if d == "input" and n != "i_clk"]
    outputs = [(n, w) for n, d, w in ports if d == "output"]
    in_width = sum(w for _, w in inputs)
    out_width = sum(w for _, w in outputs)
    connections = []
    position = in_width
    for name, width in inputs:
        connections.append(f"      .{name}(in_bus[{position - 1}:{position - width}])")
        position -= width
    position = out_width
    for name, width in outputs:
        connections.append(f"      .{name}(out_bus[{position - 1}:{position - width}])")
        position -= width
    if any(n == "i_clk" for n, _, _ in ports):
        connections.insert(0, "      .i_clk(clk)")
    lines = [
        "`timescale 1ps / 1ps",
        "module replay_tb;",
        "  reg clk = 1'b0;",
        "  reg pulse;",
        f"  reg [{in_width - 1}:0] in_bus;",
        f"  reg [{out_width - 1}:0] expected;",
        f"  wire [{out_width - 1}:0] out_bus;",
        "  integer stimulus;",
        "  integer cycle;",
        "  integer mismatches;",
        "  integer unknown;",
        "  integer pulses;",
        "",
        f"  {module_of(unit)} dut (",
        ",\n".join(connections),
        "  );",
        "",
        "  initial begin",
        '    stimulus = $fopen("stimulus.txt", "r");',
        "    cycle = 0;",
        "    mismatches = 0;",
        "    unknown = 0;",
        "    pulses = 0;",
        '    while ($fscanf(stimulus, "%b %h %h\\n", pulse, in_bus, expected) == 3) begin',
        f"      if (cycle == {start}) begin",
        '        $dumpfile("unit.vcd");',
        "        $dumpvars(0, dut);",
        "      end",
        "      #1000;",
        f"      if (cycle >= {start}) begin",
        "        if (^out_bus === 1'bx) unknown = unknown + 1;",
        "        else if (out_bus !== expected) begin",
        "          if (mismatches < 5)",
        '            $display("replay: cycle %0d outputs %h, RTL %h", cycle, out_bus, expected);',
        "          mismatches = mismatches + 1;",
        "        end",
        "      end",
        f"      #{HALF_LOW_PS - 1000};",
        f"      if (pulse && cycle >= {start}) pulses = pulses + 1;",
        "      if (pulse) clk = 1'b1;",
        f"      #{PERIOD_PS - HALF_LOW_PS};",
        "      clk = 1'b0;",
        "      cycle = cycle + 1;",
        "      if (cycle % 10000 == 0) begin",
        '        $display("progress: cycle %0d", cycle);',
        "        $fflush;",
        "      end",
        "    end",
        "    $dumpall;",
        '    $display("replay: cycles %0d window %0d pulses %0d mismatches %0d unknown %0d",',
        f"             cycle, {cycles}, pulses, mismatches, unknown);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    path.write_text("\n".join(lines) + "\n")


# SUMMARY
def read_result(path):
    """Power figures in watts from a unit's power.txt."""
    fields = {}
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            fields[words[0]] = words[1]
    return fields


def write_summary(args):
    work = pathlib.Path(args.work)
    rows = []
    failures = []
    for line in (work / "instances.txt").read_text().splitlines():
        name, path, unit, state = line.split()
        result = work / name / "power.txt"
        if state == "missing":
            failures.append(f"{path} ({unit}): no routed netlist")
            rows.append((path, unit, None, None))
            continue
        if state == "unmatched":
            reason = (work / name / "reason.txt").read_text().strip()
            failures.append(f"{path} ({unit}): ports differ from the routed netlist, {reason}")
            rows.append((path, unit, None, None))
            continue
        if not result.is_file():
            failures.append(f"{path} ({unit}): no power report")
            rows.append((path, unit, None, None))
            continue
        fields = read_result(result)
        needed = ("total_w", "internal_w", "switching_w", "leakage_w", "spef", "vcd_pins",
                  "unannotated_pins", "window", "pulses", "mismatches", "unknown")
        absent = [key for key in needed if key not in fields]
        if absent:
            failures.append(f"{path} ({unit}): report has no {', '.join(absent)}")
            rows.append((path, unit, None, None))
            continue
        if int(fields["window"]) != args.cycles:
            failures.append(f"{path} ({unit}): replayed window of {fields['window']} cycles")
        if int(fields["unannotated_pins"]):
            failures.append(f"{path} ({unit}): {fields['unannotated_pins']} pins without "
                            "activity from the VCD")
        if int(fields["mismatches"]) or int(fields["unknown"]):
            failures.append(f"{path} ({unit}): replay outputs differ from the RTL in "
                            f"{fields['mismatches']} cycles, unknown in {fields['unknown']}")
        rows.append((path, unit, fields, None))

    lines = ["Generated by make power (dv/power/run_power.sh, dv/power/unit_power.py summary).",
             f"RTL tree {args.rtl_tree}.",
             "Five-tone case in track at duty 1/16 after a factory load of the converged set.",
             f"Window of {args.cycles} cycles ({args.cycles // args.block} blocks) from cycle "
             f"{args.start} of the recorded run.",
             f"Routed netlists from {args.pnr}, WC libraries.",
             "Clock % is the share of window cycles in which the unit's clock pulsed.", ""]
    header = (f"{'instance':36} {'unit':18} {'total mW':>9} {'internal':>9} {'switching':>9} "
              f"{'leakage':>9} {'clock %':>7} {'SPEF':>4} {'VCD pins':>8}")
    lines.append(header)
    lines.append("-" * len(header))
    control = 0.0
    sequencer = 0.0
    block = 0.0
    for path, unit, fields, _ in rows:
        if fields is None:
            lines.append(f"{path:36} {unit:18} {'none':>9}")
            continue
        power = [float(fields[k]) * 1e3 for k in ("total_w", "internal_w", "switching_w",
                                                   "leakage_w")]
        clock = 100 * int(fields["pulses"]) / int(fields["window"])
        lines.append(f"{path:36} {unit:18} {power[0]:9.4f} {power[1]:9.4f} {power[2]:9.4f} "
                     f"{power[3]:9.5f} {clock:7.2f} {fields['spef']:>4} {fields['vcd_pins']:>8}")
        block += power[0]
        if unit in CONTROL_UNITS:
            control += power[0]
        if unit == "mth_pwrseq":
            sequencer += power[0]
    lines.append("")
    complete = not failures
    lines.append(f"estimator, solver, guard, trim and sequencer units: {control:.4f} mW")
    lines.append(f"sum over the unit instances above: {block:.4f} mW"
                 + ("" if complete else " (incomplete)"))
    if complete and block > 0:
        lines.append(f"share: {100 * control / block:.2f} % (limit 10 %)")
        lines.append(f"share without the sequencer: {100 * (control - sequencer) / block:.2f} %")
    else:
        lines.append("share: not computed, instances are missing")
    lines.append("")
    lines.append("left out of the sum:")
    lines += [f"  {item}" for item in LEFT_OUT]
    for failure in failures:
        lines.append(f"FAIL {failure}")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if failures:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description="Power of the layout units of mth_top")
    commands = parser.add_subparsers(dest="command", required=True)

    vlt = commands.add_parser("vlt", help="Verilator trace configuration of the unit ports")
    vlt.add_argument("--flist", required=True)
    vlt.add_argument("--out", required=True)
    vlt.set_defaults(run=write_vlt)

    stimulus = commands.add_parser("stimulus", help="per-instance stimulus and replay bench")
    stimulus.add_argument("--flist", required=True)
    stimulus.add_argument("--vcd", required=True)
    stimulus.add_argument("--pnr", required=True, help="folder of the unit layouts")
    stimulus.add_argument("--start", type=int, required=True, help="first cycle of the window")
    stimulus.add_argument("--cycles", type=int, required=True, help="cycles in the window")
    stimulus.add_argument("--out", required=True)
    stimulus.set_defaults(run=write_stimulus)

    summary = commands.add_parser("summary", help="power table of the instances")
    summary.add_argument("--work", required=True)
    summary.add_argument("--start", type=int, required=True)
    summary.add_argument("--cycles", type=int, required=True)
    summary.add_argument("--block", type=int, required=True)
    summary.add_argument("--pnr", required=True)
    summary.add_argument("--out", required=True)
    summary.add_argument("--rtl-tree", default="unknown", help="git tree of rtl/ for the record")
    summary.set_defaults(run=write_summary)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
