#!/usr/bin/env python3
"""Per-bit toggle rate and duty of a Verilator SAIF, as a table for syn/power.tcl."""
import argparse
import re
import sys

TOKEN = re.compile(r"\(|\)|\"[^\"]*\"|[^\s()]+")


def tokens(path):
    with open(path) as handle:
        for line in handle:
            if line.startswith("//"):
                continue
            yield from TOKEN.findall(line)


def parse(path):
    """Returns the header fields and (scope, net, T1, TC) of every net."""
    header = {}
    nets = []
    stack = []
    scopes = []
    stream = tokens(path)
    for token in stream:
        if token == "(":
            keyword = next(stream)
            stack.append(keyword)
            if keyword == "INSTANCE":
                scopes.append(next(stream))
            elif keyword in ("TIMESCALE", "DURATION", "DIVIDER"):
                header[keyword] = next(stream)
            elif len(stack) >= 2 and stack[-2] == "NET":
                counts = {}
                depth = 1
                while depth:
                    item = next(stream)
                    if item == "(":
                        field = next(stream)
                        counts[field] = int(next(stream))
                        if next(stream) != ")":
                            raise ValueError(f"{path}: bad field {field} of {keyword}")
                    elif item == ")":
                        depth -= 1
                stack.pop()
                nets.append(("/".join(scopes), keyword, counts["T1"], counts["TC"]))
        elif token == ")":
            if not stack:
                raise ValueError(f"{path}: unbalanced parentheses")
            if stack.pop() == "INSTANCE":
                scopes.pop()
    if stack:
        raise ValueError(f"{path}: file ends inside {stack[-1]}")
    return header, nets


def declared_ranges(path):
    """Bit ranges by SAIF-style path, from the header of a VCD of the same build."""
    ranges = {}
    scopes = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scopes.append(words[2])
            elif words[0] == "$upscope":
                scopes.pop()
            elif words[0] == "$var":
                # $var type size id name [range] $end
                match = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", words[5]) if len(words) > 6 else None
                if match:
                    ranges["/".join(scopes + [words[4]])] = (int(match.group(1)), int(match.group(2)))
            elif words[0] == "$enddefinitions":
                break
    return ranges


def time_in_ps(text):
    match = re.fullmatch(r"(\d+)\s*(fs|ps|ns|us)", text.strip())
    if not match:
        raise ValueError(f"timescale '{text}' not understood")
    scale = {"fs": 1e-3, "ps": 1.0, "ns": 1e3, "us": 1e6}[match.group(2)]
    return int(match.group(1)) * scale


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("saif")
    parser.add_argument("--scope", default="TOP/mth_top", help="SAIF scope of the netlist top")
    parser.add_argument("--clock", default="TOP/mth_top/i_clk", help="SAIF path of the clock")
    parser.add_argument("--period-ps", type=float, required=True)
    parser.add_argument("--cycles", type=int, required=True, help="recorded clock cycles")
    parser.add_argument("--declarations", required=True, help="VCD header of the same build")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    header, nets = parse(args.saif)
    ranges = declared_ranges(args.declarations)
    if not ranges:
        sys.exit(f"error: no declared range in {args.declarations}")
    unit = time_in_ps(header.get("TIMESCALE", "1ps"))

    # Verilator's DURATION runs from time zero rather than from the opening
    # of the file, so the window is taken from the recorded cycle count and
    # checked against the toggles of the clock.
    clock = [n for n in nets if f"{n[0]}/{n[1]}" == args.clock]
    if len(clock) != 1:
        sys.exit(f"error: no clock {args.clock} in {args.saif}")
    clock_toggles = clock[0][3]
    if abs(clock_toggles - 2 * args.cycles) > 2:
        sys.exit(f"error: {clock_toggles} clock toggles for {args.cycles} cycles")
    window_ps = args.cycles * args.period_ps

    # The SAIF counts the bits of a vector from zero, and the netlist names
    # them by their declared index (above_r[3:1]), so the index is moved to
    # the declared range.
    prefix = args.scope + "/"
    written = 0
    unranged = 0
    with open(args.out, "w") as out:
        out.write(f"# cycles {args.cycles}\n")
        for scope, net, high, toggles in nets:
            if scope != args.scope and not scope.startswith(prefix):
                continue
            local = scope[len(prefix):] if scope.startswith(prefix) else ""
            bit = re.fullmatch(r"(.*)\\\[(\d+)\\\]", net)
            name = net
            if bit:
                declared = ranges.get(f"{scope}/{bit.group(1)}")
                if declared is None:
                    unranged += 1
                    continue
                msb, lsb = declared
                index = lsb + int(bit.group(2)) if msb >= lsb else lsb - int(bit.group(2))
                name = f"{bit.group(1)}[{index}]"
            path = f"{local}/{name}" if local else name
            activity = toggles / args.cycles
            duty = min(1.0, high * unit / window_ps)
            out.write(f"{path} {activity:.6g} {duty:.6g}\n")
            written += 1
    if written == 0:
        sys.exit(f"error: no net of {args.saif} lies under scope {args.scope}")
    if unranged:
        sys.exit(f"error: {unranged} vector bits of {args.saif} have no declared range")
    print(f"saif_activity: {written} bits over {args.cycles} cycles from {args.saif}")


if __name__ == "__main__":
    main()
