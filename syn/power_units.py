#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter, deque
from pathlib import Path

# Units by the hierarchy prefix of the flattened instance names, first match taken. The
# unit clock gates drive whole units before the clock tree is built, so they stand apart.
UNITS = [
    ("unit clock gates", r"(?:[\w\[\]]+\.)*?u_\w*clock(?:_gate)?\."),
    ("turbo decoder engines", r"u_rx_path\.u_turbo_dec\.g_siso\["),
    ("turbo memories", r"u_rx_path\.u_turbo_dec\.u_mem\."),
    ("turbo decoder control", r"u_rx_path\.u_turbo_dec\."),
    ("LLR buffer", r"u_rx_path\.u_llr_buf\."),
    ("loader", r"u_rx_path\.u_loader\."),
    ("Viterbi decoder", r"u_rx_path\.u_viterbi\."),
    ("decode output", r"u_rx_path\.u_output\."),
    ("LDPC decoder", r"u_rx_path\.u_ldpc_dec\."),
    ("receive path, other", r"u_rx_path\."),
    ("transmit path", r"u_tx_path\."),
    ("DMA read", r"u_dma_rd\."),
    ("DMA write", r"u_dma_wr\."),
    ("descriptor fetch", r"u_desc_fetch\."),
    ("registers and statistics", r"u_csr\."),
    ("queue scheduler", r"u_queue_sched\."),
    ("interrupts", r"u_irq\."),
    ("power controller", r"u_power_ctrl\."),
]
REST = "rest"
# Parts of each engine by the prefix below the engine, clock gates included. The window
# unit holds the LIFO, and the rest of it is the NII compression and store and the
# engine's control.
ENGINE = re.compile(
    r"u_rx_path\.u_turbo_dec\.g_siso\[(\d+)\]\.u_siso\.(?:(u_fwd|u_bwd|u_llr|u_win\.u_lifo)\.)?")
ENGINE_PARTS = {"u_fwd": "forward", "u_bwd": "backward", "u_llr": "output", "u_win.u_lifo": "LIFO",
                None: "NII and control"}
ENGINES = 2
# Trellis steps of one engine per K = 6,144 block at eight iterations: 16 half-iterations
# of K/2 steps
STEPS = 16 * 6144 // 2
UNIT_PATTERN = [(name, re.compile(pattern)) for name, pattern in UNITS]
# Parts of the LDPC decoder by the prefix below it, first match taken. The cyclic shifter
# feeds only the stage-1 APP register, whose flops give its cells their name. The decision
# copies keep their own one-bit shifter. Control is the rest: block and iteration control,
# layer scheduler, channel copy and CRC check.
LDPC = "u_rx_path.u_ldpc_dec."
LDPC_PARTS = [
    ("APP memory", r"u_cnu\.u_app_ram\."),
    ("check messages", r"u_cnu\.u_msg_ram\."),
    ("edge signs", r"u_cnu\.(?:u_sign_ram\.|sign_q\[|s1_sign_q\[|sign_rd_valid_q)"),
    ("layer FIFO", r"u_cnu\.u_fifo_ram\."),
    ("decision copies", r"u_hd\."),
    ("code tables", r"u_table\."),
    ("cyclic shifter", r"u_cnu\.app_q\["),
    ("check-node lanes", r"u_cnu\."),
]
LDPC_REST = "control"
LDPC_PATTERN = [(name, re.compile(pattern)) for name, pattern in LDPC_PARTS]
ANONYMOUS = re.compile(r"_\d+_$")
MODULES_SHOWN = 15


def fail(message):
    print(f"power units: {message}")
    sys.exit(1)


def unit_of(name):
    for unit, pattern in UNIT_PATTERN:
        if pattern.match(name):
            return unit
    return REST


# Part of the LDPC decoder that a cell's owner names, below the decoder's prefix
def ldpc_part_of(owner, prefix):
    if owner is None or not owner.startswith(prefix):
        return LDPC_REST
    for part, pattern in LDPC_PATTERN:
        if pattern.match(owner, len(prefix)):
            return part
    return LDPC_REST


def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        name, _, rest = text[1:].partition(" ")
        return name + rest.strip()
    return text


def output_pins(libs):
    names = set()
    for lib in libs:
        text = open(lib).read()
        for group in re.finditer(r'(?:pin|bus)\s*\(\s*"?([\w\[\]]+)"?\s*\)\s*\{([^{}]*)', text):
            if re.search(r'direction\s*:\s*"?output', group.group(2)):
                names.add(re.sub(r"\[.*", "", group.group(1)))
    return names


# Nets each cell drives and reads
def connections(netlist, outputs):
    drives = {}
    reads = {}
    cell = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
    for match in cell.finditer(open(netlist).read()):
        if match.group(1) == "module":
            continue
        instance = match.group(2).lstrip("\\")
        driven = drives.setdefault(instance, [])
        read = reads.setdefault(instance, [])
        for pin, connection in re.findall(r"\.(\w+)\s*\(\s*((?:[^()]|\{[^}]*\})*?)\s*\)", match.group(3)):
            bits = connection.strip("{}").split(",") if connection.startswith("{") else [connection]
            target = driven if pin in outputs else read
            target.extend(net_name(bit) for bit in bits if bit.strip())
    return drives, reads


# Module of a named cell, with generate indices dropped so that copies add up
def module_of(name):
    return re.sub(r"\[\d+\]", "[]", name.rsplit(".", 1)[0]) if "." in name else "(top)"


# A cell that synthesis left without a hierarchical name goes with the nearest named
# cell that its output reaches, because logic sits in the unit whose flops it feeds. A
# cell whose output reaches no named cell goes with the nearest named cell before it.
# With nets set, an unnamed cell that drives a named net takes the net's name first, so
# that the arithmetic of a datapath stays with its own wires rather than with the memory
# words its result is written to.
def attribute(names, drives, reads, nets=False):
    units = {name: name for name in names if not ANONYMOUS.match(name)}
    if nets:
        for name in names:
            if name not in units:
                wire = next((net for net in drives.get(name, []) if not ANONYMOUS.match(net)), None)
                if wire is not None:
                    units[name] = wire
    named = len(units)
    driver = {}
    loads = {}
    for cell, nets in drives.items():
        for net in nets:
            driver[net] = cell
    for cell, nets in reads.items():
        for net in nets:
            loads.setdefault(net, []).append(cell)

    queue = deque(units)
    while queue:
        cell = queue.popleft()
        for net in reads.get(cell, []):
            source = driver.get(net)
            if source is not None and source not in units:
                units[source] = units[cell]
                queue.append(source)
    by_fanout = len(units) - named

    queue = deque(units)
    while queue:
        cell = queue.popleft()
        for net in drives.get(cell, []):
            for load in loads.get(net, []):
                if load not in units:
                    units[load] = units[cell]
                    queue.append(load)
    by_fanin = len(units) - named - by_fanout
    return units, (named, by_fanout, by_fanin)


def ldpc_table(label, what, owners, powers, prefix, block):
    """Power and energy per code block of each LDPC part, from each cell's net-placed owner"""
    power = Counter()
    cells = Counter()
    for name, owner in owners.items():
        part = ldpc_part_of(owner, prefix)
        power[part] += powers[name]
        cells[part] += 1
    empty = [part for part, _ in LDPC_PARTS + [(LDPC_REST, None)] if cells[part] == 0]
    if empty:
        fail(f"no cell of the LDPC decoder in {', '.join(empty)}")
    summed = sum(power.values())
    print(f"{label} power of the LDPC decoder by part{what}, energy per code block")
    print(f"{'part':<26} {'cells':>8} {'mW':>9} {'share':>7} {'uJ/block':>9}")
    for part in [part for part, _ in LDPC_PARTS] + [LDPC_REST]:
        print(f"{part:<26} {cells[part]:>8} {power[part] * 1e3:>9.3f} {100 * power[part] / summed:>6.1f}% "
              f"{power[part] * block * 1e6:>9.3f}")
    print(f"{'LDPC decoder':<26} {len(owners):>8} {summed * 1e3:>9.3f} {'':>7} {summed * block * 1e6:>9.3f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", default="busy")
    parser.add_argument("--top", default="kfec_top", help="kfec_ldpc_dec for the decoder's netlist alone")
    parser.add_argument("--decoder", choices=("turbo", "ldpc"), default="turbo",
                        help="the decoder of the run, whose block gives the energy per block")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("instances", type=Path, help="power of each instance")
    parser.add_argument("report", type=Path, help="OpenSTA power report")
    parser.add_argument("log", type=Path, help="simulation log with the block interval")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()
    label = args.label
    alone = args.top == "kfec_ldpc_dec"
    for path in (args.netlist, args.instances, args.report, args.log):
        if not path.is_file():
            fail(f"{path} is missing")
    powers = {}
    for line in args.instances.read_text().splitlines():
        name, power = line.split()
        powers[name] = float(power)
    text = args.report.read_text()
    total = re.search(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", text, re.MULTILINE)
    if total is None:
        fail(f"{args.report} has no Total line")
    total = float(total.group(1))
    period = re.search(r"^clock period (\S+) ns", text, re.MULTILINE)
    interval = re.search(r"^block interval: \d+ intervals in the window, mean (\S+)", args.log.read_text(),
                         re.MULTILINE)
    if period is None or interval is None:
        fail(f"no clock period in {args.report} or no block interval in {args.log}")
    block = float(interval.group(1)) * float(period.group(1)) * 1e-9

    drives, reads = connections(args.netlist, output_pins(args.libs))
    if set(drives) != set(powers):
        fail(f"{len(set(powers) ^ set(drives))} instances differ between {args.instances} and {args.netlist}")
    summed = sum(powers.values())
    if abs(summed - total) > 1e-3 * total:
        fail(f"instance powers add up to {summed * 1e3:.3f} mW, the report's total is {total * 1e3:.3f} mW")
    by_net, (named, by_fanout, by_fanin) = attribute(powers, drives, reads, nets=True)

    # DECODER ALONE
    if alone:
        print(f"{label} power of kfec_ldpc_dec alone: {named} cells placed by name or by the named net they "
              f"drive, {by_fanout} by the cells they feed, {by_fanin} by the cells that feed them, "
              f"{len(powers) - len(by_net)} by neither")
        ldpc_table(label, "", {name: by_net.get(name) for name in powers}, powers, "", block)
        print_modules(label, powers, by_net, summed)
        return

    units, (named, by_fanout, by_fanin) = attribute(powers, drives, reads)
    power = Counter()
    cells = Counter()
    parts = Counter()
    part_cells = Counter()
    engines = set()
    ldpc_owners = {}
    for name, value in powers.items():
        owner = units.get(name)
        unit = unit_of(owner) if owner is not None else REST
        power[unit] += value
        cells[unit] += 1
        if unit == "LDPC decoder":
            ldpc_owners[name] = by_net.get(name)
        engine = ENGINE.match(owner) if owner is not None else None
        if engine:
            engines.add(engine.group(1))
            parts[ENGINE_PARTS[engine.group(2)]] += value
            part_cells[ENGINE_PARTS[engine.group(2)]] += 1

    print(f"{label} power by unit: {named} cells placed by name, {by_fanout} by the cells they feed, "
          f"{by_fanin} by the cells that feed them, {len(powers) - len(units)} by neither")
    order = sorted((unit for unit in power if unit != REST), key=lambda unit: -power[unit])
    print(f"{'unit':<26} {'cells':>8} {'mW':>9} {'share':>7} {'uJ/block':>9}")
    for unit in order + [REST]:
        print(f"{unit:<26} {cells[unit]:>8} {power[unit] * 1e3:>9.3f} {100 * power[unit] / summed:>6.1f}% "
              f"{power[unit] * block * 1e6:>9.3f}")
    print(f"{'total':<26} {len(powers):>8} {summed * 1e3:>9.3f} {'':>7} {summed * block * 1e6:>9.3f}")
    # ENGINE PARTS
    if len(engines) != ENGINES:
        fail(f"cells of {len(engines)} decoder engines found, expected {ENGINES}")
    if args.decoder == "turbo":
        engine_total = sum(parts.values())
        print(f"{label} power of the engine parts, both engines, with their clock gates, and energy per trellis "
              f"step of one engine ({STEPS} steps per block)")
        print(f"{'part':<26} {'cells':>8} {'mW':>9} {'mW/engine':>10} {'pJ/step':>8}")
        for part in ENGINE_PARTS.values():
            print(f"{part:<26} {part_cells[part]:>8} {parts[part] * 1e3:>9.3f} "
                  f"{parts[part] / ENGINES * 1e3:>10.3f} {parts[part] / ENGINES * block / STEPS * 1e12:>8.2f}")
        print(f"{'engines':<26} {sum(part_cells.values()):>8} {engine_total * 1e3:>9.3f} "
              f"{engine_total / ENGINES * 1e3:>10.3f} {engine_total / ENGINES * block / STEPS * 1e12:>8.2f}")
    # LDPC PARTS
    # The cells of the unit, split again with the named nets as further anchors
    if ldpc_owners:
        ldpc_table(label, ", cells of the unit above", ldpc_owners, powers, LDPC, block)
    elif args.decoder == "ldpc":
        fail("no cell of the LDPC decoder in the netlist")
    print_modules(label, powers, units, summed)


def print_modules(label, powers, units, summed):
    modules = Counter()
    for name, value in powers.items():
        owner = units.get(name)
        modules[module_of(owner) if owner is not None else REST] += value
    print(f"{label} power of the {MODULES_SHOWN} largest modules, generate copies added together")
    for module, value in modules.most_common(MODULES_SHOWN):
        print(f"{value * 1e3:>9.3f} mW {100 * value / summed:>5.1f}% {module}")


if __name__ == "__main__":
    main()
