#!/usr/bin/env python3
import re
import sys

# Verilator's SAIF counts toggles and high time from $dumpvars on, but its duration and
# low time from time zero. The window is the high time of the scope's rst_ni, and every
# entry gets that duration. With --gated-clock the scope's clk_i is a gated clock, high
# for at most half the window, as the LDPC decoder's is when it runs alone. Only the scope is kept, below its path. The output pins of the library cells and macros are
# listed with their toggle counts, for the check of the rates that OpenSTA uses, and the
# named nets of the scope with their high time, for the check of the decoding mode. Bit 0
# of each clock-gate counter toggles once per enabled cycle, which gives each gate cell's
# count by its netlist name.

ENTRY = re.compile(r"^(\s*)\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TZ (\d+)\) \(TX (\d+)\)(.*)$")
TOGGLES = re.compile(r"\(TC (\d+)\)")
GATE_COUNTER = "u_power_gate_count"  # bound to each clock-gate cell, counting from zero in the window
UNITS = {"s": 1.0, "ms": 1e-3, "us": 1e-6, "ns": 1e-9, "ps": 1e-12, "fs": 1e-15}


def output_pins(libs):
    names = set()
    for lib in libs:
        text = open(lib).read()
        for group in re.finditer(r'(?:pin|bus)\s*\(\s*"?([\w\[\]]+)"?\s*\)\s*\{([^{}]*)', text):
            if re.search(r'direction\s*:\s*"?output', group.group(2)):
                names.add(re.sub(r"\[.*", "", group.group(1)))
    return names


def unescape(name):
    return name.replace("\\", "")


def escape(name):
    return name.replace("[", "\\[").replace("]", "\\]")


# Lines of a SAIF file with the instance path they sit in
def scoped(source):
    stack = []
    levels = []
    level = 0
    with open(source) as saif:
        for line in saif:
            opened = re.match(r"^\s*\(INSTANCE (\S+)", line)
            if opened:
                stack.append(opened.group(1))
                levels.append(level)
            yield stack, line
            level += line.count("(") - line.count(")")
            while levels and level <= levels[-1]:
                levels.pop()
                stack.pop()


def main():
    arguments = sys.argv[1:]
    gated = bool(arguments) and arguments[0] == "--gated-clock"
    if gated:
        arguments.pop(0)
    if len(arguments) < 4:
        sys.exit("usage: saif_window.py [--gated-clock] <in.saif> <scope a/b> <out.saif> <out prefix> <liberty>...")
    source, scope, target, prefix = arguments[:4]
    outputs = output_pins(arguments[4:])
    path = scope.split("/")

    # WINDOW
    # The reset port is high through the whole window, and the clock half of it.
    times = {}
    unit = None
    for stack, line in scoped(source):
        scale = re.match(r"^\(TIMESCALE (\d+) ?(s|ms|us|ns|ps|fs)\)", line)
        if scale:
            unit = int(scale.group(1)) * UNITS[scale.group(2)]
        entry = ENTRY.match(line)
        if stack == path and entry and entry.group(2) in ("clk_i", "rst_ni"):
            times[entry.group(2)] = int(entry.group(4))
            if len(times) == 2:
                break
    window = times.get("rst_ni", 0)
    if unit is None:
        sys.exit(f"saif_window: no TIMESCALE in {source}")
    if len(times) != 2 or window == 0:
        sys.exit(f"saif_window: no clk_i and rst_ni under {scope} in {source} ({times})")
    if gated and 2 * times["clk_i"] > window * (1 + 1e-3):
        sys.exit(f"saif_window: the gated clk_i under {scope} in {source} is high for more than half the window "
                 f"({times})")
    if not gated and abs(2 * times["clk_i"] - window) > 1e-3 * window:
        sys.exit(f"saif_window: no steady clk_i and rst_ni under {scope} in {source} ({times})")

    # REWRITE
    entries = 0
    pins = 0
    gates = 0
    with open(target, "w") as out, open(prefix + ".pins", "w") as pin_list, \
            open(prefix + ".nets", "w") as net_list, open(prefix + ".gates", "w") as gate_list:
        pin_list.write(f"window {window * unit:.9g}\n")
        net_list.write(f"window {window * unit:.9g} {window}\n")
        header = True
        for stack, line in scoped(source):
            # The scope's own subtree is kept under its path, and nothing else
            if stack and header:
                out.write("".join(f"(INSTANCE {name}\n" for name in path[:-1]))
                header = False
            if not header and stack[:len(path)] != path:
                continue
            entry = ENTRY.match(line)
            if line.startswith("(DURATION"):
                line = f"(DURATION {window})\n"
            elif entry:
                indent, name, _, high, floating, unknown, rest = entry.groups()
                low = max(window - int(high) - int(floating) - int(unknown), 0)
                line = f"{indent}({name} (T0 {low}) (T1 {high}) (TZ {floating}) (TX {unknown}){rest}\n"
                entries += 1
                toggles = TOGGLES.search(rest)
                toggles = toggles.group(1) if toggles else "0"
                name = unescape(name)
                if stack[:-1] == path and re.sub(r"\[.*", "", name) in outputs:
                    pin_list.write(f"{escape(unescape(stack[-1]))}/{name} {toggles}\n")
                    pins += 1
                elif stack == path:
                    net_list.write(f"{name} {high} {toggles}\n")
                elif stack[:-2] == path and stack[-1] == GATE_COUNTER and name == "enabled_cycles[0]":
                    gate_list.write(f"{unescape(stack[-2])} {toggles}\n")
                    gates += 1
            out.write(line)
        out.write(")" * (len(path) - 1) + "\n)\n")
    print(f"saif_window: window {window * unit * 1e9:.1f} ns, {entries} entries, {pins} cell output pins "
          f"under {scope}, {gates} clock-gate counters")


if __name__ == "__main__":
    main()
