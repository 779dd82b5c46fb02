#!/usr/bin/env python3
import re
import sys
from pathlib import Path

TARGET_RATIO = 0.05
GATE_COUNTER = "u_power_gate_count"
GATE_INSTANCE = "u_cell"  # the library cell inside kfec_clock_gate
ENGINES = 2
SCOPE = "tb_top.dut."
TOLERANCE = 1e-3


def fail(message):
    print(f"power report: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def simulation(path):
    """Window length, enabled cycles of each clock gate and block interval of one run"""
    text = read(path)
    window = re.search(r"^activity of (\d+) cycles", text, re.MULTILINE)
    if window is None:
        fail(f"{path} has no activity window")
    counts = {}
    for name, count in re.findall(r"^gate enabled cycles (\S+) (\d+)$", text, re.MULTILINE):
        if not name.startswith(SCOPE) or not name.endswith("." + GATE_COUNTER):
            fail(f"{path}: gate count {name} is outside {SCOPE}")
        counts[name[len(SCOPE):-len(GATE_COUNTER) - 1]] = int(count)
    if not counts:
        fail(f"{path} has no enabled-cycle count of any clock gate")
    interval = re.search(r"^block interval: (\d+) intervals in the window, mean (\S+) worst (\d+)", text,
                         re.MULTILINE)
    return int(window.group(1)), counts, interval


def total_power(path):
    text = read(path)
    annotated = re.search(r"^Annotated (\d+) pin activities", text, re.MULTILINE)
    if annotated is None or int(annotated.group(1)) == 0:
        fail(f"{path} shows no pin activity read from simulation")
    unannotated = re.search(r"^unannotated\s+(\d+)", text, re.MULTILINE)
    if unannotated is None:
        fail(f"{path} has no count of unannotated pins")
    print(f"{path.name}: {annotated.group(1)} pins annotated from simulation, {unannotated.group(1)} not")
    limited = re.search(r"^unused activity: .*", text, re.MULTILINE)
    if limited is None:
        fail(f"{path} has no count of annotated pins below their simulated rate")
    print(f"{path.name}: {limited.group(0)}")
    period = re.search(r"^clock period (\S+) ns", text, re.MULTILINE)
    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.MULTILINE)
    if period is None or match is None:
        fail(f"{path} has no clock period or no Total line")
    try:
        return text, float(period.group(1)) * 1e-9, float(match.group(4))
    except ValueError:
        fail(f"unparsed clock period or Total line in {path}")


# GATED CLOCKS
# Each gate output must carry, in OpenSTA, two toggles and half a cycle of high time per
# enabled cycle of the same run, and every clock pin on its net the same activity.
def check_gates(name, text, period, cycles, counts):
    gates = {}
    pattern = (r"^gated clock (\S+) net (\S+) activity (\S+) (\S+) (\S+)\s+loads (\d+) differing (\d+)$")
    for cell, net, density, duty, origin, loads, differing in re.findall(pattern, text, re.MULTILINE):
        if not cell.endswith("." + GATE_INSTANCE):
            fail(f"{name}: gated clock cell {cell} is not inside a clock-gate wrapper")
        gates[cell[:-len(GATE_INSTANCE) - 1]] = (net, float(density), float(duty), origin, int(loads),
                                                 int(differing))
    errors = []
    for gate in sorted(set(counts) - set(gates)):
        errors.append(f"{gate} has {counts[gate]} enabled cycles but no gated net in the report")
    for gate in sorted(set(gates) - set(counts)):
        errors.append(f"{gate} is in the netlist but has no enabled-cycle count")
    for gate in sorted(set(gates) & set(counts)):
        net, density, duty, origin, loads, differing = gates[gate]
        density_expected = 2 * counts[gate] / (cycles * period)
        duty_expected = counts[gate] / (2 * cycles)  # high for half of each enabled cycle
        if origin != "saif":
            errors.append(f"{net} has {origin} activity, not annotated")
        if abs(density - density_expected) > TOLERANCE * density_expected + 1.0:
            errors.append(f"{net} toggles {density:.6g} per second, its {counts[gate]} enabled cycles "
                          f"give {density_expected:.6g}")
        if abs(duty - duty_expected) > TOLERANCE + 0.0005:
            errors.append(f"{net} has duty {duty:.3f}, its enabled cycles give {duty_expected:.3f}")
        if loads == 0 or differing != 0:
            errors.append(f"{net} has {differing} of {loads} loads with another activity")
    for error in errors:
        print(f"{name}: {error}")
    if errors:
        fail(f"{len(errors)} gated clock nets of {name} do not match their enabled cycles")
    enabled = sum(counts[gate] > 0 for gate in counts)
    print(f"{name}: {len(gates)} gated clock nets match their enabled cycles over {cycles} cycles "
          f"({enabled} enabled at some time)")


# DECODING MODE
# Busy cycles of each engine in the window by the mode its datapath held. A busy run must
# show its own mode only, and log-MAP the reset table only.
def check_mode(name, path, logmap):
    text = read(path)
    pattern = (r"^engine busy cycles (\S+) max-log (\d+) log-MAP reset table (\d+) "
               r"log-MAP other table (\d+)$")
    engines = re.findall(pattern, text, re.MULTILINE)
    if len(engines) != ENGINES:
        fail(f"{path} has busy-cycle counts of {len(engines)} decoder engines, expected {ENGINES}")
    for engine, maxlog, reset_table, other_table in engines:
        maxlog, reset_table, other_table = int(maxlog), int(reset_table), int(other_table)
        if logmap:
            wanted, unwanted = reset_table, maxlog + other_table
        else:
            wanted, unwanted = maxlog, reset_table + other_table
        if wanted == 0 or unwanted != 0:
            fail(f"{name}: engine {engine} was busy for {maxlog} cycles in max-log mode, {reset_table} in "
                 f"log-MAP mode with the reset table and {other_table} with another table")
    print(f"{name}: both engines busy in {'log-MAP mode with the reset table' if logmap else 'max-log mode'} "
          f"only")


def energy(log, period, power, interval):
    if power <= 0:
        fail(f"busy power of {log} is {power} W")
    if interval is None:
        fail(f"{log} has no steady-state block interval inside its window")
    return int(interval.group(1)), float(interval.group(2)), int(interval.group(3))


def main():
    if len(sys.argv) != 7:
        fail("usage: power_report.py <busy report> <idle report> <log-MAP busy report> <busy simulation log> "
             "<idle simulation log> <log-MAP busy simulation log>")
    busy_report, idle_report, logmap_report, busy_log, idle_log, logmap_log = (
        Path(argument) for argument in sys.argv[1:])
    runs = {}
    for run, report, log in (("busy", busy_report, busy_log), ("idle", idle_report, idle_log),
                             ("busy_logmap", logmap_report, logmap_log)):
        text, period, power = total_power(report)
        cycles, counts, interval = simulation(log)
        check_gates(report.name, text, period, cycles, counts)
        runs[run] = (period, power, interval)
    check_mode(busy_log.name, busy_log, False)
    check_mode(logmap_log.name, logmap_log, True)

    period, busy, interval = runs["busy"]
    idle = runs["idle"][1]
    blocks, mean, worst = energy(busy_log, period, busy, interval)
    logmap_period, logmap, logmap_interval = runs["busy_logmap"]
    logmap_blocks, logmap_mean, logmap_worst = energy(logmap_log, logmap_period, logmap, logmap_interval)
    ratio = idle / busy
    print(f"busy power {busy * 1e3:.3f} mW")
    print(f"idle power {idle * 1e3:.3f} mW")
    print(f"block interval {mean:.1f} cycles, mean of {blocks} in the busy window (worst {worst})")
    print(f"energy per block {busy * mean * period * 1e6:.2f} uJ (busy power x mean block interval x "
          f"{period * 1e9:g} ns)")
    print(f"log-MAP busy power {logmap * 1e3:.3f} mW")
    print(f"log-MAP block interval {logmap_mean:.1f} cycles, mean of {logmap_blocks} in the log-MAP busy "
          f"window (worst {logmap_worst})")
    print(f"log-MAP energy per block {logmap * logmap_mean * logmap_period * 1e6:.2f} uJ (log-MAP busy power "
          f"x its mean block interval x {logmap_period * 1e9:g} ns)")
    print(f"idle / busy {ratio * 100:.2f} %, target under {TARGET_RATIO * 100:.0f} %")
    if ratio >= TARGET_RATIO:
        fail("idle power target missed")


if __name__ == "__main__":
    main()
