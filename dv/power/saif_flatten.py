#!/usr/bin/env python3
import re
import sys

# OpenSTA takes SAIF activity only for pins, and a flattened netlist has no pins with RTL
# names. Each RTL net whose name the netlist kept is written as the output pin that drives
# it, as <cell>/<pin> under the scope, next to the ports.
#
# Verilator's SAIF counts toggles and high time from $dumpvars on, but its duration and
# low time from time zero. The window is twice the high time of the scope's clk_i.

NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_$\[\]\\.]*$")
GATE_CELL = "sg13g2_lgcp_1"
GATE_INSTANCE = "u_cell"  # the library cell inside kfec_clock_gate
GATE_OUTPUT = "GCLK"
GATE_COUNTER = "u_power_gate_count"


def parse(text):
    tokens = re.findall(r"\(|\)|[^\s()]+", re.sub(r"//.*", "", text))
    stack = [[]]
    for token in tokens:
        if token == "(":
            stack.append([])
        elif token == ")":
            node = stack.pop()
            stack[-1].append(node)
        else:
            stack[-1].append(token)
    return next(node for node in stack[0] if isinstance(node, list))


def find(node, path):
    for child in node:
        if isinstance(child, list) and child[:2] == ["INSTANCE", path[0]]:
            return child if len(path) == 1 else find(child, path[1:])
    return None


def nets(instance, prefix):
    for child in instance[2:]:
        if not isinstance(child, list):
            continue
        if child[0] == "NET":
            for net in child[1:]:
                yield prefix + net[0].replace("\\", ""), {item[0]: int(item[1]) for item in net[1:]}
        elif child[0] == "INSTANCE":
            yield from nets(child, prefix + child[1] + ".")


def output_pins(libs):
    names = set()
    for lib in libs:
        text = open(lib).read()
        for group in re.finditer(r'(?:pin|bus)\s*\(\s*"?([\w\[\]]+)"?\s*\)\s*\{([^{}]*)', text):
            if re.search(r'direction\s*:\s*"?output', group.group(2)):
                names.add(re.sub(r"\[.*", "", group.group(1)))
    return names


def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        name, _, rest = text[1:].partition(" ")
        return name + rest.strip()
    return text


# Output pin of each named net of the netlist, and the instance name of each cell of a type
def drivers(netlist, outputs, kinds):
    driver = {}
    cells = {kind: [] for kind in kinds}
    cell = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
    for match in cell.finditer(open(netlist).read()):
        instance = match.group(2).lstrip("\\")
        if match.group(1) in cells:
            cells[match.group(1)].append(instance)
        for pin, connection in re.findall(r"\.(\w+)\s*\(\s*((?:[^()]|\{[^}]*\})*?)\s*\)", match.group(3)):
            if pin not in outputs:
                continue
            if connection.startswith("{"):
                bits = [net_name(bit) for bit in connection.strip("{}").split(",")]
                for index, bit in enumerate(reversed(bits)):
                    driver.setdefault(bit, (instance, f"{pin}[{index}]"))
            elif connection:
                driver.setdefault(net_name(connection), (instance, pin))
    return driver, cells


def escape(name):
    return name.replace("[", "\\[").replace("]", "\\]")


def gate_counts(log, scope):
    """Enabled cycles of each clock gate in the window, by the gate's path below the scope"""
    text = open(log).read()
    window = re.search(r"^activity of (\d+) cycles", text, re.MULTILINE)
    if window is None:
        sys.exit(f"saif_flatten: no activity window in {log}")
    prefix = scope.replace("/", ".") + "."
    counts = {}
    for path, count in re.findall(r"^gate enabled cycles (\S+) (\d+)$", text, re.MULTILINE):
        if not path.startswith(prefix) or not path.endswith("." + GATE_COUNTER):
            sys.exit(f"saif_flatten: gate count {path} is outside {scope}")
        counts[path[len(prefix):-len(GATE_COUNTER) - 1]] = int(count)
    return int(window.group(1)), counts


def main():
    if len(sys.argv) < 7:
        sys.exit("usage: saif_flatten.py <in.saif> <scope a/b> <netlist> <simulation log> <out.saif> "
                 "<liberty>...")
    source, scope, netlist, log, target = sys.argv[1:6]
    path = scope.split("/")
    instance = find(parse(open(source).read()), path)
    if instance is None:
        sys.exit(f"saif_flatten: no instance {scope} in {source}")
    rtl = dict(nets(instance, ""))
    if "clk_i" not in rtl or rtl["clk_i"].get("TC", 0) < 2:
        sys.exit(f"saif_flatten: no toggling clk_i under {scope}")
    window = 2 * rtl["clk_i"]["T1"]
    driver, cells = drivers(netlist, output_pins(sys.argv[6:]), [GATE_CELL])
    ports = {name: times for name, times in rtl.items() if "." not in name}
    pins = {}
    unusable = 0
    for name, times in rtl.items():
        if name in driver:
            cell, pin = driver[name]
            if NAME.match(cell):
                pins.setdefault(cell, {})[pin] = times
            else:
                unusable += 1

    # GATED CLOCKS
    # A gate output carries two edges in each cycle of the window whose rising edge finds
    # the gate's latched enable high, whatever RTL net its netlist name happens to match.
    cycles, counts = gate_counts(log, scope)
    gates = {cell[:-len(GATE_INSTANCE) - 1]: cell for cell in cells[GATE_CELL]}
    if any(not cell.endswith("." + GATE_INSTANCE) for cell in cells[GATE_CELL]):
        sys.exit(f"saif_flatten: a {GATE_CELL} cell of the netlist is not the {GATE_INSTANCE} "
                 "of a clock-gate wrapper")
    missing = sorted(set(gates) - set(counts))
    unmatched = sorted(set(counts) - set(gates))
    if missing or unmatched:
        sys.exit(f"saif_flatten: clock gates without an enabled-cycle count {missing[:5]}, "
                 f"counts without a gate cell {unmatched[:5]} ({len(missing)} and {len(unmatched)})")
    replaced = 0
    for gate, cell in sorted(gates.items()):
        enabled = counts[gate]
        simulated = rtl.get(gate + ".clk_o", {}).get("TC")
        # The simulator's own toggle count of the RTL gate output checks the counter. The
        # window edges may add one edge at each end.
        if simulated is None or abs(simulated - 2 * enabled) > 2:
            sys.exit(f"saif_flatten: gate {gate} has {enabled} enabled cycles, but its RTL output "
                     f"toggled {simulated} times in the window")
        previous = pins.get(cell, {}).get(GATE_OUTPUT)
        if previous is not None and abs(previous.get("TC", 0) - 2 * enabled) > 2:
            replaced += 1
            print(f"saif_flatten: gate {gate} output was matched by name to a net with "
                  f"{previous.get('TC', 0)} toggles, annotated with {2 * enabled}")
        pins.setdefault(cell, {})[GATE_OUTPUT] = {"T1": enabled * window // (2 * cycles), "TC": 2 * enabled}

    def entry(name, times):
        t1 = times.get("T1", 0)
        tx = times.get("TX", 0) + times.get("TZ", 0)
        t0 = max(window - t1 - tx, 0)
        return f"({escape(name)} (T0 {t0}) (T1 {t1}) (TX {tx}) (TC {times.get('TC', 0)}))\n"

    with open(target, "w") as out:
        out.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n')
        out.write(f"(TIMESCALE 1ps)\n(DURATION {window})\n")
        out.write("".join(f"(INSTANCE {name}\n" for name in path))
        out.write("(NET\n" + "".join(entry(name, times) for name, times in ports.items()) + ")\n")
        for cell, cell_pins in pins.items():
            out.write(f"(INSTANCE {cell}\n(NET\n")
            out.write("".join(entry(pin, times) for pin, times in cell_pins.items()))
            out.write("))\n")
        out.write(")" * len(path) + "\n)\n")

    # Toggle counts of the annotated cell pins, in OpenSTA's pin names, for the check of
    # the rates it uses
    with open(re.sub(r"\.saif$", "", target) + ".annotated", "w") as out:
        out.write(f"window {window}\n")
        for cell, cell_pins in pins.items():
            for pin, times in cell_pins.items():
                out.write(f"{escape(cell)}/{pin} {times.get('TC', 0)}\n")
    matched = sum(len(cell_pins) for cell_pins in pins.values())
    print(f"saif_flatten: {len(rtl)} RTL nets under {scope}, window {window} ps, "
          f"{matched} matched to a driving cell pin of the netlist, {unusable} unusable cell names, "
          f"{len(driver)} named netlist nets driven by a cell")
    print(f"saif_flatten: {len(gates)} gated clocks annotated from enabled-cycle counts over {cycles} "
          f"cycles, {replaced} of them differing from their match by name")


if __name__ == "__main__":
    main()
