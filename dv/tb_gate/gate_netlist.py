#!/usr/bin/env python3
import argparse
import re
from collections import Counter

# Verilator's inlining time grows with the square of the instances of one module, and the
# whole top has 143,000 buffers. Each group of GROUP instances of a cell therefore gets its
# own renamed copy of the cell module: the library's, or the model in kfec_gate_cells.sv.
GROUP = 500
MODULE = re.compile(r"^module\s+(\w+).*?^endmodule\b", re.M | re.S)
INSTANCE = re.compile(r"^(\s*)(sg13g2_\w+)(\s)")


def read_modules(path):
    with open(path) as source:
        return {match.group(1): match.group(0) for match in MODULE.finditer(source.read())}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("library")
    parser.add_argument("models")
    parser.add_argument("netlist_out")
    parser.add_argument("cells_out")
    args = parser.parse_args()

    library = read_modules(args.library)
    models = read_modules(args.models)
    cells = {**library, **models}

    # NETLIST
    counts = Counter()

    def rename(match):
        cell = match.group(2)
        if cell not in cells:
            return match.group(0)
        group = counts[cell] // GROUP
        counts[cell] += 1
        return f"{match.group(1)}{cell}__{group}{match.group(3)}"

    with open(args.netlist) as source, open(args.netlist_out, "w") as target:
        for line in source:
            target.write(INSTANCE.sub(rename, line, count=1))

    # CELL COPIES
    # The modelled cells also keep their own names, because some models instantiate others.
    with open(args.cells_out, "w") as target:
        target.write("`timescale 1ns / 10ps\n\n")
        for name, text in models.items():
            target.write(text + "\n\n")
        for cell in sorted(counts):
            for group in range((counts[cell] + GROUP - 1) // GROUP):
                copy = re.sub(rf"^module\s+{cell}\b", f"module {cell}__{group}", cells[cell], count=1)
                target.write(copy + "\n\n")

    total = sum(counts.values())
    print(f"{total} cell instances of {len(counts)} cells, in groups of {GROUP}")


if __name__ == "__main__":
    main()
