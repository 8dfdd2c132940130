#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "syn"))
import pnr_table  # noqa: E402

PERIOD_PS = 3125
HALF_LOW_PS = 1562

# Groups of layout units whose power the requirement limits
GROUPS = (("estimator", ("mth_xcorr", "mth_gainoff")),
          ("solver", ("mth_solve",)),
          ("guard", ("mth_guard", "mth_guard_det")),
          ("trim", ("mth_trim",)))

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


def module_of(unit):
    return pnr_table.unit_module(unit)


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


# CLOCK PORTS
# A clock reaches the register and clock gate clock pins (CLK) directly, through
# the buffers and inverters of the clock tree, or through the ports of a
# submodule of a hierarchical netlist.
MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*\(", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(?:\\\S+|[\w$]+)\s*\(\s*(\..*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)", re.S)
ASSIGN = re.compile(r"^\s*assign\s+(\\\S+|[\w$]+)\s*=\s*(\\\S+|[\w$]+)\s*;", re.M)
PASS_CELL = re.compile(r"(BUF|INV|HB\d|CKINV)")


def clock_ports(path, unit, ports):
    """Input ports of the unit's module that drive a clock pin, in port order."""
    text = path.read_text()
    loads = {}
    for match in MODULE.finditer(text):
        body = text[match.end():text.index("endmodule", match.end())]
        nets = loads.setdefault(match[1], {})
        for cell, pins in INSTANCE.findall(body):
            connections = dict(PIN.findall(pins))
            for pin, net in connections.items():
                nets.setdefault(net, []).append((cell, pin, connections))
        for target, source in ASSIGN.findall(body):
            nets.setdefault(source, []).append((None, "A", {"Y": target}))

    def drives_clock(net):
        seen = set()
        pending = [(module_of(unit), net)]
        while pending:
            module, net = pending.pop()
            if (module, net) in seen:
                continue
            seen.add((module, net))
            for cell, pin, connections in loads[module].get(net, ()):
                if cell in loads:
                    pending.append((cell, pin))
                elif pin == "CLK":
                    return True
                elif pin == "A" and "Y" in connections and (cell is None or PASS_CELL.match(cell)):
                    pending.append((module, connections["Y"]))
        return False

    return [name for name, direction, width in ports
            if direction == "input" and width == 1 and drives_clock(name)]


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
def read_trace(path, wanted, clocks, end):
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
    keys = {}
    for path, unit in instances(m, deriv2):
        if unit not in args.units:
            continue
        netlist = netlist_of(args.pnr, unit)
        if not netlist.is_file():
            sys.exit(f"error: no routed netlist {netlist}")
        available.append((path, unit, netlist))
        if unit not in keys:
            keys[unit], unknown = pnr_table.layout_key(pathlib.Path(args.pnr) / unit)
            if not keys[unit]:
                sys.exit(f"error: the layout of {unit} in {args.pnr} cannot be replayed because "
                         f"{unknown}")

    # Layout key of each unit, checked again when its table is written
    out.mkdir(parents=True, exist_ok=True)
    for unit, key in keys.items():
        (out / f"{unit}.layout").write_text(f"{key}\n")

    benches = []
    wanted = set()
    clocks = set()
    found = {}
    for path, unit, netlist in available:
        ports = netlist_ports(netlist, unit)
        if unit not in found:
            found[unit] = clock_ports(netlist, unit, ports)
            if not found[unit]:
                sys.exit(f"error: no input of {unit} drives a clock pin in {netlist}")
            print(f"unit_power: clocks of {unit}: {' '.join(found[unit])}")
        benches.append((path, unit, netlist, ports, found[unit]))
        wanted.update(f"{path}.{name}" for name, _, _ in ports)
        clocks.update(f"{path}.{name}" for name in found[unit])

    end = args.start + args.cycles
    trace = read_trace(args.vcd, wanted, clocks, end)
    widths = next(trace)
    # An instance whose ports differ from its layout unit's cannot be
    # replayed (the x'' lanes are wider than the x' lanes the unit is laid out for).
    files = {}
    unmatched = {}
    for path, unit, netlist, ports, _ in benches:
        for name, _, width in ports:
            rtl_width = widths[f"{path}.{name}"]
            if rtl_width != width and path not in unmatched:
                unmatched[path] = (f"{name} is {rtl_width} bits in the RTL and {width} in "
                                   "the routed netlist")
    benches = [bench for bench in benches if bench[0] not in unmatched]

    for path, unit, netlist, ports, unit_clocks in benches:
        folder = out / tag(path)
        folder.mkdir(parents=True, exist_ok=True)
        write_bench(folder / "replay_tb.v", unit, ports, unit_clocks, args.start)
        (folder / "netlist").write_text(f"{netlist}\n")
        inputs = [f"{path}.{name}" for name, d, _ in ports
                  if d == "input" and name not in unit_clocks]
        outputs = [f"{path}.{name}" for name, d, _ in ports if d == "output"]
        files[path] = (open(folder / "stimulus.txt", "w"), inputs, outputs,
                       [f"{path}.{name}" for name in unit_clocks])

    # One pulse bit per clock port, the first clock leftmost
    recorded = 0
    for _, values, pulses in trace:
        for handle, inputs, outputs, unit_clocks in files.values():
            handle.write(f"{''.join(str(int(c in pulses)) for c in unit_clocks)} "
                         f"{hex_of(''.join(values[n] for n in inputs))} "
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
    print(f"unit_power: {len(available)} instances to replay, {len(unmatched)} of them with ports "
          "that differ from their netlist's")


# FLOP MODELS FOR VERILATOR
# Verilator turns the altos_dff table of the ASAP7 flops into a clocked process
# with blocking updates, so a flop fed by another flop, directly or through
# buffers, can take the value that flop loads on the same edge. The plain flops
# of the sequential models are replaced by nonblocking models for its bench.
PLAIN_FLOP = re.compile(r"^module\s+(DFF([HL])Q(N?)x\w+)\s*\(.*?^endmodule\b", re.M | re.S)


def flop_model(match):
    name, edge, inverted = match[1], match[2], match[3]
    output = "QN" if inverted else "Q"
    return "\n".join([
        f"module {name} ({output}, D, CLK);",
        f"  output reg {output};",
        "  input D, CLK;",
        "",
        f"  always @({'posedge' if edge == 'H' else 'negedge'} CLK) "
        f"{output} <= {'~' if inverted else ''}D;",
        "endmodule",
    ])


def write_cells(args):
    text = pathlib.Path(args.library).read_text()
    models, count = PLAIN_FLOP.subn(flop_model, text)
    if not count:
        sys.exit(f"error: no plain flop models in {args.library}")
    pathlib.Path(args.out).write_text(models)
    print(f"unit_power: {count} flop models of {pathlib.Path(args.library).name} "
          "replaced for Verilator")


# REPLAY BENCH
def write_bench(path, unit, ports, clocks, start):
    inputs = [(n, w) for n, d, w in ports if d == "input" and n not in clocks]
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
    last = len(clocks) - 1
    connections[:0] = [f"      .{name}(clk[{last - index}])" for index, name in enumerate(clocks)]
    counted = ",".join(f"{name}=%0d" for name in clocks)
    lines = [
        "`timescale 1ps / 1ps",
        "module replay_tb;",
        f"  reg [{last}:0] clk = {last + 1}'b0;",
        f"  reg [{last}:0] pulse;",
        f"  reg [{in_width - 1}:0] in_bus;",
        f"  reg [{out_width - 1}:0] expected;",
        f"  wire [{out_width - 1}:0] out_bus;",
        "  integer stimulus;",
        "  integer cycle;",
        "  integer mismatches;",
        "  integer unknown;",
        f"  integer pulses [0:{last}];",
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
        *[f"    pulses[{index}] = 0;" for index in range(last + 1)],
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
        f"      if (cycle >= {start}) begin",
        *[f"        pulses[{index}] = pulses[{index}] + pulse[{last - index}];"
          for index in range(last + 1)],
        "      end",
        "      clk = pulse;",
        f"      #{PERIOD_PS - HALF_LOW_PS};",
        "      clk = 0;",
        "      cycle = cycle + 1;",
        "      if (cycle % 10000 == 0) begin",
        '        $display("progress: cycle %0d", cycle);',
        "        $fflush;",
        "      end",
        "    end",
        "    $dumpall;",
        f'    $display("replay: cycles %0d window %0d pulses {counted} '
        'mismatches %0d unknown %0d",',
        f"             cycle, cycle - {start}, "
        f"{''.join(f'pulses[{index}], ' for index in range(last + 1))}mismatches, unknown);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    path.write_text("\n".join(lines) + "\n")


# UNIT TABLES
# One generated table per layout unit, with a row per instance. A row that
# did not run carries "-" in every field and its reason after a "#". The pulses
# field of a unit with one clock port is its pulse count, and that of a unit
# with several lists port=count for each of them (i_clk=139264,i_ctl_clk=9319).
RESULTS = ROOT / "dv" / "power" / "results"
GENERATOR = "dv/power/unit_power.py"
HEADER = re.compile(r"^# Generated by (.+) with dv/power/unit_power\.py on rtl/ tree "
                    r"([0-9a-f]{40}(?: modified [0-9a-f]{12})?|unknown)$")
UNIT_LINE = re.compile(r"^# Layout unit (\w+), ")
LAYOUT_KEY = re.compile(r", layout key ([0-9a-f]{40}), ")
LAYOUTS = ROOT / "syn" / "results"
LAYOUT_HEADER = re.compile(r"^# Generated by .+ with syn/pnr_table\.py on elaborated unit "
                           r"([0-9a-f]{40})$")
WINDOW_LINE = re.compile(r"^# Case (\S+), window of (\d+) cycles from cycle (\d+), "
                         r"track block (\d+) cycles$")
COLUMNS = ("instance", "total_mw", "internal_mw", "switching_mw", "leakage_mw", "window",
           "pulses", "mismatches", "unknown", "spef", "vcd_pins", "unannotated")
FIGURES = COLUMNS[1:5]
COUNTS = ("window", "mismatches", "unknown", "vcd_pins", "unannotated")
NEEDED = ("total_w", "internal_w", "switching_w", "leakage_w", "spef", "vcd_pins",
          "unannotated_pins", "idle_clocks", "window", "pulses", "mismatches", "unknown")
PULSE_PAIR = re.compile(r"(\w+)=(\d+)")


class TableError(Exception):
    pass


def clock_pulses(text):
    """[(port, pulses)] of a pulses field, the port None for a bare count."""
    if text.isdigit():
        return [(None, int(text))]
    pairs = [PULSE_PAIR.fullmatch(item) for item in text.split(",")]
    if not all(pairs):
        raise ValueError(f"pulses '{text}' is neither a count nor port=count pairs")
    return [(pair[1], int(pair[2])) for pair in pairs]


def shown(path):
    path = pathlib.Path(path).resolve()
    return path.relative_to(ROOT) if ROOT in path.parents else path


def rtl_revision():
    """The rtl/ revision exactly as the sweep tables record it."""
    sys.path.insert(0, str(ROOT / "dv" / "scripts"))
    import sweep
    return sweep.rtl_revision()


def layout_units(m, deriv2):
    return list(dict.fromkeys(unit for _, unit in instances(m, deriv2)))


def paths_of(unit, m, deriv2):
    return [path for path, owner in instances(m, deriv2) if owner == unit]


def problems(row, window):
    """Why a table row does not count, empty when it does."""
    if row["total_mw"] == "-":
        return [row["reason"] or "not replayed"]
    found = []
    if int(row["window"]) != window:
        found.append(f"replayed window of {row['window']} cycles")
    if int(row["mismatches"]) or int(row["unknown"]):
        found.append(f"outputs differ from the RTL in {row['mismatches']} cycles, unknown in "
                     f"{row['unknown']}")
    if int(row["unannotated"]):
        found.append(f"{row['unannotated']} pins without activity from the VCD")
    if row["spef"] != "yes":
        found.append("no SPEF next to the routed netlist")
    return found


def check_row(row, where):
    values = [row[c] for c in COLUMNS[1:]]
    if all(v == "-" for v in values):
        return
    try:
        for column in FIGURES:
            float(row[column])
        for column in COUNTS:
            int(row[column])
    except ValueError:
        raise TableError(f"{where}: a figure is not a number") from None
    try:
        clock_pulses(row["pulses"])
    except ValueError as e:
        raise TableError(f"{where}: {e}") from None
    if row["spef"] not in ("yes", "no"):
        raise TableError(f"{where}: spef '{row['spef']}' is neither yes nor no")


def read_table(path, unit, paths):
    """Command, revision, window and rows by instance of one unit's table."""
    if not path.exists():
        raise TableError(f"no table {shown(path)}")
    lines = path.read_text().splitlines()
    head = HEADER.match(lines[0]) if lines else None
    if not head:
        raise TableError(f"{shown(path)}: the first line does not name the command, "
                         f"{GENERATOR} and the rtl/ tree")
    named = UNIT_LINE.match(lines[1]) if len(lines) > 1 else None
    if not named or named[1] != unit:
        raise TableError(f"{shown(path)}: the second line does not name unit {unit}")
    layout = LAYOUT_KEY.search(lines[1])
    window = WINDOW_LINE.match(lines[2]) if len(lines) > 2 else None
    if not window:
        raise TableError(f"{shown(path)}: the third line does not give the case and window")
    rows = {}
    for number, line in enumerate(lines[3:], start=4):
        text, _, reason = line.partition("#")
        words = text.split()
        if not words:
            continue
        where = f"{shown(path)} line {number}"
        if len(words) != len(COLUMNS):
            raise TableError(f"{where}: {len(words)} fields instead of {len(COLUMNS)}")
        row = dict(zip(COLUMNS, words), reason=reason.strip())
        check_row(row, where)
        if row["instance"] not in paths or row["instance"] in rows:
            raise TableError(f"{where}: instance {row['instance']} is not expected here")
        rows[row["instance"]] = row
    absent = [p for p in paths if p not in rows]
    if absent:
        raise TableError(f"{shown(path)}: no row of {', '.join(absent)}")
    return {"command": head[1], "revision": head[2], "layout": layout[1] if layout else None,
            "case": window[1], "cycles": int(window[2]), "start": int(window[3]),
            "block": int(window[4]), "rows": rows}


def stale(table, revision, case=None):
    if revision == "unknown":
        return "the current rtl/ revision is unknown"
    if table["revision"] != revision:
        return f"table made on rtl/ tree {table['revision']}, current tree {revision}"
    if case and table["case"] != str(shown(case)):
        return f"table made with case {table['case']}"
    return None


def other_layout(table, unit):
    """Why a table does not measure the layout of the committed syn/results/pnr_<unit>.txt."""
    if not table["layout"]:
        return "table records no layout key"
    path = LAYOUTS / f"pnr_{unit}.txt"
    if not path.is_file():
        return f"no layout table {shown(path)}"
    lines = path.read_text().splitlines()
    head = LAYOUT_HEADER.match(lines[0]) if lines else None
    if not head:
        return f"the first line of {shown(path)} names no elaborated unit"
    if head[1] != table["layout"]:
        return f"table made on layout key {table['layout']}, {shown(path)} is of {head[1]}"
    return None


def failing(table):
    return [p for p, row in table["rows"].items() if problems(row, table["cycles"])]


def write_revision(args):
    print(rtl_revision())


def write_plan(args):
    """One line per layout unit: skip, replay or absent, then the reason."""
    m, deriv2 = build_params(args.flist)
    tables = pathlib.Path(args.tables)
    for unit in layout_units(m, deriv2):
        path = tables / f"{unit}.txt"
        table = None
        if args.rerun:
            why = "rerun requested"
        else:
            try:
                table = read_table(path, unit, paths_of(unit, m, deriv2))
                why = stale(table, args.revision, args.case)
                if not why and failing(table):
                    why = f"instances {' '.join(failing(table))} failed"
            except TableError as e:
                why = str(e)
        held = why or "table on the current rtl/ tree and case"
        if not netlist_of(args.pnr, unit).is_file():
            print(f"{unit} absent {held}, and no routed netlist in {args.pnr}")
            continue

        # Layouts are keyed on the elaborated unit
        recorded, unknown = pnr_table.layout_key(pathlib.Path(args.pnr) / unit)
        if not recorded:
            print(f"{unit} absent {held}, and the layout in {args.pnr} cannot be replayed because "
                  f"{unknown}")
            continue
        current = pnr_table.elaborated(unit)
        if recorded != current:
            print(f"{unit} absent {held}, and the layout in {args.pnr} is of elaborated unit "
                  f"{recorded}, current {current}")
            continue

        # A table counts only for the layout it measured
        if not why and not table["layout"]:
            why = "table records no layout key"
        elif not why and table["layout"] != current:
            why = f"table made on layout key {table['layout']}"
        if why:
            print(f"{unit} replay {why}, layout of the current elaborated unit {current}")
        else:
            print(f"{unit} skip table on the current rtl/ tree, case and layout key {current}")


def read_result(path):
    fields = {}
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            fields[words[0]] = words[1]
    return fields


def result_row(path, folder):
    """Table row of one replayed instance from its power.txt or its reason.txt."""
    row = dict.fromkeys(COLUMNS, "-")
    row.update(instance=path, reason="", notes=[])
    if (folder / "power.txt").is_file():
        fields = read_result(folder / "power.txt")
        absent = [key for key in NEEDED if key not in fields]
        if not absent:
            try:
                pulses = clock_pulses(fields["pulses"])
            except ValueError as e:
                row["reason"] = f"replay report: {e}"
                return row
            for column in FIGURES:
                row[column] = f"{float(fields[column[:-3] + '_w']) * 1e3:.6f}"
            row.update(window=fields["window"],
                       pulses=str(pulses[0][1]) if len(pulses) == 1 else fields["pulses"],
                       mismatches=fields["mismatches"], unknown=fields["unknown"],
                       spef=fields["spef"], vcd_pins=fields["vcd_pins"],
                       unannotated=fields["unannotated_pins"])
            if fields["idle_clocks"] != "none":
                row["notes"] = [f"no clock activity on {port}, which never pulsed"
                                for port in fields["idle_clocks"].split(",")]
            return row
        row["reason"] = f"OpenSTA report has no {', '.join(absent)}"
    elif (folder / "reason.txt").is_file():
        row["reason"] = " ".join((folder / "reason.txt").read_text().split())
    else:
        row["reason"] = "not replayed"
    return row


def write_tables(args):
    m, deriv2 = build_params(args.flist)
    work = pathlib.Path(args.work)
    replaced = []
    for unit in args.units:
        # No table is written when make pnr changed the layout key during the
        # replay, because its rows could then belong to either layout.
        record = work / f"{unit}.layout"
        key = record.read_text().strip() if record.is_file() else None
        now, _ = pnr_table.layout_key(pathlib.Path(args.pnr) / unit)
        if not key or now != key:
            print(f"unit_power: error: the layout of {unit} in {args.pnr} is not the one replayed, "
                  f"so its table is not written")
            replaced.append(unit)
            continue

        rows = [result_row(path, work / tag(path)) for path in paths_of(unit, m, deriv2)]
        width = max(len(r["instance"]) for r in rows + [{"instance": "#instance"}])
        lines = [
            f"# Generated by {args.command} with {GENERATOR} on rtl/ tree {args.revision}",
            f"# Layout unit {unit}, routed netlist 6_final.v of make pnr MTH_UNIT={unit}, "
            f"layout key {key}, WC libraries, power in mW",
            f"# Case {shown(args.case)}, window of {args.cycles} cycles from cycle {args.start}, "
            f"track block {args.block} cycles",
            f"{'#instance':{width}}  {'  '.join(f'{c:>{max(9, len(c))}}' for c in COLUMNS[1:])}",
        ]
        for row in rows:
            text = (f"{row['instance']:{width}}  "
                    f"{'  '.join(f'{row[c]:>{max(9, len(c))}}' for c in COLUMNS[1:])}")
            reasons = problems(row, args.cycles) + row["notes"]
            lines.append(text + (f"  # {', '.join(reasons)}" if reasons else ""))
        path = pathlib.Path(args.tables) / f"{unit}.txt"
        path.parent.mkdir(parents=True, exist_ok=True)
        scratch = path.with_name(path.name + ".tmp")
        scratch.write_text("\n".join(lines) + "\n")
        scratch.replace(path)
        print(f"unit_power: wrote {shown(path)}")
    if replaced:
        sys.exit(f"error: no table of {' '.join(replaced)}")


# SUMMARY
def write_summary(args):
    m, deriv2 = build_params(args.flist)
    args.revision = args.revision or rtl_revision()
    folder = pathlib.Path(args.tables)
    failures = []
    tables = {}
    for unit in layout_units(m, deriv2):
        try:
            table = read_table(folder / f"{unit}.txt", unit, paths_of(unit, m, deriv2))
        except TableError as e:
            failures.append(f"{unit}: {e}")
            continue
        why = stale(table, args.revision) or other_layout(table, unit)
        if why:
            failures.append(f"{unit}: {why}")
            continue
        tables[unit] = table
    windows = {(t["case"], t["cycles"], t["start"], t["block"]) for t in tables.values()}
    if len(windows) > 1:
        failures.append("the unit tables come from different cases or windows")

    header = (f"{'instance':36} {'unit':22} {'total mW':>10} {'internal':>10} {'switching':>10} "
              f"{'leakage':>10} {'clock %':>7}")
    rows = [header, "-" * len(header)]
    power = {}
    for path, unit in instances(m, deriv2):
        row = tables[unit]["rows"][path] if unit in tables else None
        reasons = problems(row, tables[unit]["cycles"]) if row else ["no current table"]
        if reasons:
            failures += [f"{path} ({unit}): {reason}" for reason in reasons if row]
            rows.append(f"{path:36} {unit:22} {'none':>10}")
            continue
        power[path] = float(row["total_mw"])
        shares = [(port, 100 * count / int(row["window"]))
                  for port, count in clock_pulses(row["pulses"])]
        if len(shares) == 1:
            clock = f"{shares[0][1]:7.2f}"
        else:
            clock = "  ".join(f"{port} {share:.2f}" for port, share in shares)
        rows.append(f"{path:36} {unit:22} {row['total_mw']:>10} {row['internal_mw']:>10} "
                    f"{row['switching_mw']:>10} {row['leakage_mw']:>10} {clock}")

    lines = [f"# Generated by {args.command} with {GENERATOR} on rtl/ tree {args.revision}"]
    if len(windows) == 1:
        case, cycles, start, block = windows.pop()
        lines.append(f"Case {case} in track at duty 1/16, window of {cycles} cycles "
                     f"({cycles // block} track blocks) from cycle {start}.")
    lines += [f"Routed netlists of make pnr MTH_UNIT=<unit> with the layout keys listed below, "
              f"WC libraries, unit tables in {shown(folder)}.",
              "Clock % is the share of window cycles in which the instance's clock pulsed, "
              "given per clock port for a unit with more than one.", ""]
    lines += rows + [""]

    total = sum(power.values())
    complete = not failures and total > 0
    limited = 0.0
    lines.append(f"{'group':34} {'mW':>10} {'share %':>8}")
    groups = list(GROUPS) + [("sequencer", ("mth_pwrseq",))]
    for name, units in groups:
        value = sum(power[p] for p, u in instances(m, deriv2) if u in units and p in power)
        if name != "sequencer":
            limited += value
        share = f"{100 * value / total:8.2f}" if complete else f"{'-':>8}"
        lines.append(f"{name + ' (' + ', '.join(units) + ')':34} {value:10.6f} {share}")
    share = f"{100 * limited / total:8.2f}" if complete else f"{'-':>8}"
    lines.append(f"{'estimator, solver, guard and trim':34} {limited:10.6f} {share}  (limit 10 %)")
    lines.append(f"{'sum over the unit instances':34} {total:10.6f}"
                 + ("" if complete else "  (incomplete, share not computed)"))

    lines += ["", f"{'unit':22} layout key"]
    lines += [f"{unit:22} {tables[unit]['layout'] if unit in tables else 'none'}"
              for unit in layout_units(m, deriv2)]
    lines += ["", "Left out of the sum:"] + [f"  {item}" for item in LEFT_OUT]
    lines += [f"FAIL {failure}" for failure in failures]

    out = pathlib.Path(args.out)
    scratch = out.with_name(out.name + ".tmp")
    scratch.write_text("\n".join(lines) + "\n")
    scratch.replace(out)
    print("\n".join(lines))
    if failures:
        absent = [unit for unit in layout_units(m, deriv2) if unit not in tables]
        sys.exit(f"error: {len(failures)} failures in {shown(out)}"
                 + (f", no current table of {' '.join(absent)}" if absent else ""))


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
    stimulus.add_argument("--units", nargs="+", required=True, help="layout units to replay")
    stimulus.set_defaults(run=write_stimulus)

    cells = commands.add_parser("cells", help="sequential cell models for the Verilator bench")
    cells.add_argument("--library", required=True, help="ASAP7 sequential cell models")
    cells.add_argument("--out", required=True)
    cells.set_defaults(run=write_cells)

    revision = commands.add_parser("revision", help="rtl/ revision as the tables record it")
    revision.set_defaults(run=write_revision)

    plan = commands.add_parser("plan", help="layout units to skip, replay or report absent")
    plan.add_argument("--flist", required=True)
    plan.add_argument("--pnr", required=True, help="folder of the unit layouts")
    plan.add_argument("--tables", default=str(RESULTS))
    plan.add_argument("--revision", required=True)
    plan.add_argument("--case", required=True, help="case file of the RTL run")
    plan.add_argument("--rerun", action="store_true", help="replay units whose tables are current")
    plan.set_defaults(run=write_plan)

    tables = commands.add_parser("tables", help="table of each replayed unit")
    tables.add_argument("--flist", required=True)
    tables.add_argument("--work", required=True)
    tables.add_argument("--units", nargs="+", required=True)
    tables.add_argument("--case", required=True)
    tables.add_argument("--start", type=int, required=True)
    tables.add_argument("--cycles", type=int, required=True)
    tables.add_argument("--block", type=int, required=True)
    tables.add_argument("--revision", required=True)
    tables.add_argument("--command", required=True, help="command named in the tables")
    tables.add_argument("--tables", default=str(RESULTS))
    tables.add_argument("--pnr", required=True, help="folder of the unit layouts")
    tables.set_defaults(run=write_tables)

    summary = commands.add_parser("summary", help="power of every instance from the unit tables")
    summary.add_argument("--flist", default=str(ROOT / "rtl" / "mth_m4.f"))
    summary.add_argument("--tables", default=str(RESULTS))
    summary.add_argument("--revision", help="rtl/ revision, the current one if not given")
    summary.add_argument("--command", default="python3 dv/power/unit_power.py summary")
    summary.add_argument("--out", default=str(ROOT / "dv" / "power" / "summary.txt"))
    summary.set_defaults(run=write_summary)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
