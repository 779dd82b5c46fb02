#!/usr/bin/env python3
import re
import sys
from pathlib import Path

TARGET_RATIO = 0.05


def fail(message):
    print(f"power report: {message}")
    sys.exit(1)


def total_power(path):
    if not path.is_file():
        fail(f"{path} is missing")
    text = path.read_text()
    annotated = re.search(r"^Annotated (\d+) pin activities", text, re.MULTILINE)
    if annotated is None or int(annotated.group(1)) == 0:
        fail(f"{path} shows no pin activity read from simulation")
    unannotated = re.search(r"^unannotated\s+(\d+)", text, re.MULTILINE)
    if unannotated is None:
        fail(f"{path} has no count of unannotated pins")
    print(f"{path.name}: {annotated.group(1)} pins annotated from simulation, "
          f"{unannotated.group(1)} not")
    # The gated clocks decide the idle figure, so each must carry simulated activity.
    clocks = re.findall(r"^gated clock (\S+) net (\S+) activity (\S+) (\S+) (\S+)$", text, re.MULTILINE)
    if not clocks:
        fail(f"{path} lists no gated clock")
    for cell, net, density, duty, origin in clocks:
        if origin != "saif":
            fail(f"{path}: gated clock {net} has {origin} activity, not simulated")
    toggling = sum(float(density) > 0 for _, _, density, _, _ in clocks)
    print(f"{path.name}: {len(clocks)} gated clocks annotated, {toggling} toggling")
    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.MULTILINE)
    if match is None:
        fail(f"{path} has no Total line")
    try:
        return float(match.group(4))
    except ValueError:
        fail(f"unparsed Total line in {path}: {match.group(0)}")


def main():
    if len(sys.argv) != 3:
        fail("usage: power_report.py <busy report> <idle report>")
    busy = total_power(Path(sys.argv[1]))
    idle = total_power(Path(sys.argv[2]))
    if busy <= 0:
        fail(f"busy power is {busy} W")
    ratio = idle / busy
    print(f"busy power {busy * 1e3:.3f} mW")
    print(f"idle power {idle * 1e3:.3f} mW")
    print(f"idle / busy {ratio * 100:.2f} %, target under {TARGET_RATIO * 100:.0f} %")
    if ratio >= TARGET_RATIO:
        print("idle power target missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
