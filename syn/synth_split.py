#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter
from pathlib import Path

from power_units import LDPC_PARTS, LDPC_REST, attribute, connections, ldpc_part_of, output_pins


def fail(message):
    print(f"synth split: FAILED, {message}")
    sys.exit(1)


# Area of each cell of the libraries, and whether it is a flop, a latch or a macro
def cells_of(libs):
    cells = {}
    for lib in libs:
        text = Path(lib).read_text()
        macro = "sg13g2_sram" in lib
        starts = [match for match in re.finditer(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text, re.MULTILINE)]
        for index, match in enumerate(starts):
            body = text[match.end():starts[index + 1].start() if index + 1 < len(starts) else len(text)]
            area = re.search(r"^\s*area\s*:\s*([\d.eE+-]+)", body, re.MULTILINE)
            if area is None:
                fail(f"cell {match.group(1)} of {lib} has no area")
            if macro:
                kind = "macro"
            elif re.search(r"^\s*ff\s*\(", body, re.MULTILINE):
                kind = "flop"
            elif re.search(r"clock_gating_integrated_cell", body):
                kind = "gate"
            elif re.search(r"^\s*latch\s*\(", body, re.MULTILINE):
                kind = "latch"
            else:
                kind = "logic"
            cells[match.group(1)] = (float(area.group(1)), kind)
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--prefix", default="", help="hierarchy prefix of the LDPC decoder in the netlist")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("stat", type=Path, help="synthesis statistics of the flow, for the total area")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()
    for path in [args.netlist, args.stat] + [Path(lib) for lib in args.libs]:
        if not path.is_file():
            fail(f"{path} is missing")
    library = cells_of(args.libs)

    # INSTANCES
    text = args.netlist.read_text()
    instances = {}
    for match in re.finditer(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(", text, re.MULTILINE):
        if match.group(1) in ("module", "input", "output", "wire", "assign"):
            continue
        if match.group(1) not in library:
            fail(f"instance {match.group(2)} of {match.group(1)}, a cell in none of the libraries")
        instances[match.group(2).lstrip("\\")] = match.group(1)
    drives, reads = connections(args.netlist, output_pins(args.libs))
    if set(drives) != set(instances):
        fail(f"{len(set(drives) ^ set(instances))} instances are read differently by the two parsers")
    owners, (named, by_fanout, by_fanin) = attribute(instances, drives, reads, nets=True)

    # TOTAL AGAINST THE FLOW
    total_area = sum(library[cell][0] for cell in instances.values())
    chip = re.search(r"Chip area for (?:top )?module '\\\S+':\s*([\d.]+)", args.stat.read_text())
    if chip is None:
        fail(f"{args.stat} gives no chip area")
    if abs(total_area - float(chip.group(1))) > 1e-4 * float(chip.group(1)):
        fail(f"the cells add up to {total_area:.1f} um2, the flow reports {float(chip.group(1)):.1f} um2")

    # PARTS
    names = [part for part, _ in LDPC_PARTS] + [LDPC_REST]
    area = Counter()
    kinds = {part: Counter() for part in names}
    outside = 0
    for name, cell in instances.items():
        owner = owners.get(name)
        if args.prefix and not (owner or "").startswith(args.prefix):
            outside += 1
            continue
        part = ldpc_part_of(owner, args.prefix)
        area[part] += library[cell][0]
        kinds[part][library[cell][1]] += 1
        kinds[part]["cells"] += 1
    empty = [part for part in names if kinds[part]["cells"] == 0]
    if empty:
        fail(f"no cell in {', '.join(empty)}")

    counted = sum(kinds[part]["cells"] for part in names)
    decoder_area = sum(area.values())
    print(f"synth split of {args.netlist}: {len(instances)} cells, {total_area:.0f} um2 as the flow reports, "
          f"{counted} of them in the LDPC decoder{f' ({args.prefix})' if args.prefix else ''} and {outside} outside")
    print(f"synth split: {named} cells placed by name or by the named net they drive, {by_fanout} by the cells "
          f"they feed, {by_fanin} by the cells that feed them, {len(instances) - len(owners)} by neither")
    print(f"{'part':<18} {'cells':>8} {'flops':>7} {'gates':>6} {'macros':>6} {'area um2':>11} {'share':>6}")
    for part in names:
        count = kinds[part]
        print(f"{part:<18} {count['cells']:>8} {count['flop']:>7} {count['gate']:>6} {count['macro']:>6} "
              f"{area[part]:>11.0f} {100 * area[part] / decoder_area:>5.1f}%")
    totals = sum((kinds[part] for part in names), Counter())
    print(f"{'LDPC decoder':<18} {totals['cells']:>8} {totals['flop']:>7} {totals['gate']:>6} {totals['macro']:>6} "
          f"{decoder_area:>11.0f}")
    if totals["latch"]:
        print(f"synth split: {totals['latch']} latches besides the clock gates")


if __name__ == "__main__":
    main()
