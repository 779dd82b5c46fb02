#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "input_hold", "output_hold", "recovery", "removal")
FIGURES = ("nets routed", "nets unrouted", "cells", "cell_area", "macros", "macro_area", "die_area",
           "async_pins")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def number(text, line):
    try:
        return float(text)
    except ValueError:
        fail(f"unparsed number in kfec_pnr.rpt: {line}")


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py <work folder> <top>")
    work, top = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "ihp-sg13g2" / top / "base"
    logs = work / "logs" / "ihp-sg13g2" / top / "base"

    # FIGURES FROM THE ROUTED DESIGN
    figures = {}
    slacks = {}
    for line in read(reports / "kfec_pnr.rpt").splitlines():
        words = line.split()
        key = " ".join(words[:-1])
        if key in FIGURES and key not in figures:
            figures[key] = number(words[-1], line)
        elif (len(words) >= 3 and words[0] in CHECKS and words[1] in CORNERS
              and (words[0], words[1]) not in slacks):
            if words[2] == "none" and len(words) == 3:
                slacks[words[0], words[1]] = None
            else:
                slacks[words[0], words[1]] = (number(words[2], line), " ".join(words[3:]))
        else:
            fail(f"unparsed or repeated line in kfec_pnr.rpt: {line}")
    for key in FIGURES:
        if key not in figures:
            fail(f"kfec_pnr.rpt has no {key} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in slacks:
                fail(f"kfec_pnr.rpt has no {check} line for the {corner} corner")
        # A flop with an asynchronous reset and no recovery path means an untimed reset.
        needed = ("setup", "hold", "input_hold", "output_hold")
        if figures["async_pins"]:
            needed += ("recovery", "removal")
        for check in needed:
            if slacks[check, corner] is None:
                fail(f"no {check} path at the {corner} corner")

    # ROUTER DRC
    drc_text = read(reports / "5_route_drc.rpt")
    drc_count = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))
    route_metrics = json.loads(read(logs / "5_2_route.json"))
    metric = route_metrics.get("detailedroute__route__drc_errors")
    if metric is None:
        fail("5_2_route.json has no detailedroute__route__drc_errors")
    if int(metric) != drc_count:
        fail(f"5_route_drc.rpt lists {drc_count} violations but the router counted {metric}")

    # SUMMARY
    print(f"{top}: routed nets {figures['nets routed']:.0f}, unrouted {figures['nets unrouted']:.0f}, "
          f"router DRC violations {drc_count}")
    print(f"{top}: {figures['cells']:.0f} cells of {figures['cell_area']:.0f} um2, "
          f"{figures['macros']:.0f} macros of {figures['macro_area']:.0f} um2, "
          f"die {figures['die_area']:.0f} um2")
    negative = False
    for corner in CORNERS:
        for check in CHECKS:
            result = slacks[check, corner]
            if result is None:
                print(f"{top}: {check:11} {corner}: no path")
                continue
            slack, path = result
            negative |= slack < 0
            print(f"{top}: {check:11} {corner}: {slack:+.3f} ns  {path}")

    if figures["nets unrouted"] > 0 or drc_count > 0 or negative:
        print(f"{top}: layout FAILED")
        sys.exit(1)
    print(f"{top}: layout clean")


if __name__ == "__main__":
    main()
