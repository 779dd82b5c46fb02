#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from pathlib import Path

TARGET_RATIO = 0.05
TOLERANCE = 1e-3
# Mode registers of each engine's units, whose top bit is the log-MAP enable of the block
MODE_NET = re.compile(r"^u_rx_path\.u_turbo_dec\.g_siso\[(\d)\]\.u_siso\.((?:u_\w+\.)?)logmap_q\[(\d+)\]$")


def fail(message):
    print(f"power report: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def simulation(path, gates):
    """Window length, enabled cycles of each clock-gate cell and block interval of one run"""
    text = read(path)
    window = re.search(r"^activity of (\d+) cycles", text, re.MULTILINE)
    if window is None:
        fail(f"{path} has no activity window")
    counts = {}
    for line in read(gates).splitlines():
        cell, count = line.split()
        counts[cell] = int(count)
    if not counts:
        fail(f"{gates} has no enabled-cycle count of any clock gate")

    # The counters' own final values, by names that the simulator may shorten, must be
    # the same counts.
    printed = sorted(int(count) for count in re.findall(r"^gate enabled cycles \S+ (\d+)$", text, re.MULTILINE))
    traced = sorted(counts.values())
    if len(printed) != len(traced) or any(abs(a - b) > 1 for a, b in zip(printed, traced)):
        fail(f"the enabled-cycle counts of {path} differ from those traced in {gates}")
    interval = re.search(r"^block interval: (\d+) intervals in the window, mean (\S+) worst (\d+)", text,
                         re.MULTILINE)
    root = re.search(r"^root clock enabled cycles (\d+)$", text, re.MULTILINE)
    return int(window.group(1)), counts, interval, int(root.group(1)) if root else None


# ANNOTATION
# Every pin must carry activity from the SAIF, apart from the constant pins of the list.
def constant_patterns(path):
    patterns = []
    for line in read(path).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            fail(f"{path}: pattern {pattern} has no reason")
        patterns.append(pattern)
    if not patterns:
        fail(f"{path} lists no pattern")
    return patterns


def check_annotation(name, text, patterns):
    annotated = re.search(r"^Annotated (\d+) pin activities", text, re.MULTILINE)
    counted = re.search(r"^unannotated\s+(\d+)$", text, re.MULTILINE)
    listing = re.search(r"^Unannotated pins:\n((?:[ \t]+\S+\n)*)", text, re.MULTILINE)
    if annotated is None or int(annotated.group(1)) == 0:
        fail(f"{name} reports no pin activity read from the SAIF")
    if counted is None or listing is None:
        fail(f"{name} has no count or no list of unannotated pins")
    pins = listing.group(1).split()
    if len(pins) != int(counted.group(1)):
        fail(f"{name} counts {counted.group(1)} unannotated pins but lists {len(pins)}")
    matched = {pattern: 0 for pattern in patterns}
    unlisted = []
    for pin in pins:
        pattern = next((pattern for pattern in patterns if fnmatch.fnmatchcase(pin, pattern)), None)
        if pattern is None:
            unlisted.append(pin)
        else:
            matched[pattern] += 1
    print(f"{name}: {annotated.group(1)} pins annotated from the SAIF, {len(pins)} not, "
          f"{len(pins) - len(unlisted)} of them constant pins of the list")
    for pattern, count in matched.items():
        print(f"{name}:   {count:>7} unannotated pins match {pattern}")
    for pin in unlisted[:20]:
        print(f"{name}: unannotated pin {pin} is not a listed constant pin")
    if unlisted:
        fail(f"{len(unlisted)} pins of {name} have no activity from the SAIF and are not listed as constant")
    limited = re.search(r"^unused activity: .*", text, re.MULTILINE)
    if limited is None:
        fail(f"{name} has no count of output pins below their simulated rate")
    print(f"{name}: {limited.group(0)}")


def total_power(name, text):
    period = re.search(r"^clock period (\S+) ns", text, re.MULTILINE)
    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.MULTILINE)
    if period is None or match is None:
        fail(f"{name} has no clock period or no Total line")
    try:
        return float(period.group(1)) * 1e-9, float(match.group(4))
    except ValueError:
        fail(f"unparsed clock period or Total line in {name}")


# CLOCK ACTIVITY
# A clock net must carry, in OpenSTA, two toggles and half a cycle of high time per cycle
# in which it ran, annotated from the SAIF, and every clock pin on it the same activity.
def clock_errors(net, density, duty, origin, loads, differing, ran, kind, cycles, period):
    density_expected = 2 * ran / (cycles * period)
    duty_expected = ran / (2 * cycles)
    errors = []
    if origin != "saif":
        errors.append(f"{net} has {origin} activity, not annotated")
    if abs(density - density_expected) > TOLERANCE * density_expected + 2 / (cycles * period):
        errors.append(f"{net} toggles {density:.6g} per second, its {ran} {kind} cycles give "
                      f"{density_expected:.6g}")
    if abs(duty - duty_expected) > TOLERANCE + 0.0005:
        errors.append(f"{net} has duty {duty:.3f}, its {kind} cycles give {duty_expected:.3f}")
    if loads == 0 or differing != 0:
        errors.append(f"{net} has {differing} of {loads} clock pins with another activity")
    return errors


# GATED CLOCKS
# Each gate output against the enabled cycles that its counter saw in the same run
def check_gates(name, text, period, cycles, counts):
    gates = {}
    pattern = (r"^gated clock (\S+) net (\S+) activity (\S+) (\S+) (\S+)\s+loads (\d+) differing (\d+)$")
    for cell, net, density, duty, origin, loads, differing in re.findall(pattern, text, re.MULTILINE):
        gates[cell] = (net, float(density), float(duty), origin, int(loads), int(differing))
    if not gates:
        fail(f"{name} lists no gated clock")
    errors = []
    for gate in sorted(set(counts) - set(gates)):
        errors.append(f"{gate} has {counts[gate]} enabled cycles but no gated net in the report")
    for gate in sorted(set(gates) - set(counts)):
        errors.append(f"{gate} is in the netlist but has no enabled-cycle count")
    for gate in sorted(set(gates) & set(counts)):
        errors += clock_errors(*gates[gate], counts[gate], "enabled", cycles, period)
    for error in errors[:20]:
        print(f"{name}: {error}")
    if errors:
        fail(f"{len(errors)} gated clock nets of {name} do not match their enabled cycles")
    enabled = sum(counts[gate] > 0 for gate in counts)
    print(f"{name}: {len(gates)} gated clock nets match their enabled cycles over {cycles} cycles "
          f"({enabled} enabled at some time)")


# ROOT CLOCK
# When the LDPC decoder's netlist runs alone, its clock port is the gated clock of the
# decoder, and it and every clock pin on it must carry two toggles per cycle in which
# the replay ran the clock.
def check_root(name, text, period, cycles, enabled):
    if enabled is None:
        fail(f"{name}: the simulation gives no count of cycles with the root clock running")
    match = re.search(r"^root clock clk_i activity (\S+) (\S+) (\S+)\s+loads (\d+) differing (\d+)$", text,
                      re.MULTILINE)
    if match is None:
        fail(f"{name} has no activity of the root clock")
    density, duty, origin, loads, differing = (float(match.group(1)), float(match.group(2)), match.group(3),
                                               int(match.group(4)), int(match.group(5)))
    errors = clock_errors("clk_i", density, duty, origin, loads, differing, enabled, "running", cycles, period)
    for error in errors:
        print(f"{name}: {error}")
    if errors:
        fail(f"the root clock of {name} does not match its running cycles")
    print(f"{name}: root clock and its {loads} clock pins match its {enabled} running cycles of {cycles}")


# DECODING MODE
# The log-MAP enable flop of the engines, from the named nets of the SAIF: never high in a
# max-log run, high through the whole window of a log-MAP run. Synthesis may merge the
# copies of the units and engines, which always hold the same value.
def check_mode(name, path, logmap):
    lines = read(path).splitlines()
    window = int(lines[0].split()[2])  # in the SAIF time unit
    bits = {}
    for line in lines[1:]:
        net, high, toggles = line.split()
        match = MODE_NET.match(net)
        if match:
            engine, bit = match.group(1) + match.group(2), int(match.group(3))
            if bit >= bits.get(engine, (-1,))[0]:
                bits[engine] = (bit, net, int(high), int(toggles))
    nets = {net: (high, toggles) for _, net, high, toggles in bits.values()}
    if not nets:
        return False
    for net, (high, toggles) in nets.items():
        if (logmap and (high < window or toggles > 1)) or (not logmap and high != 0):
            fail(f"{name}: {net} high for {high} of the window of {window} ({toggles} toggles) in a "
                 f"{'log-MAP' if logmap else 'max-log'} run")
    print(f"{name}: log-MAP enable {'high through' if logmap else 'low in'} the window in {', '.join(sorted(nets))}")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--constant", required=True)
    parser.add_argument("--decoder", choices=("top", "ldpc"), default="top",
                        help="ldpc for the LDPC decoder's netlist alone, whose runs have no turbo mode")
    parser.add_argument("work")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    work = Path(args.work)
    patterns = constant_patterns(Path(args.constant))

    results = {}
    for run in args.runs:
        report = work / f"power_{run}.rpt"
        text = read(report)
        check_annotation(report.name, text, patterns)
        driven = len(read(work / f"{run}.pins").splitlines()) - 1
        named = len(read(work / f"{run}.nets").splitlines()) - 1
        print(f"{report.name}: the SAIF holds {driven} cell and macro output pins, one per driven net, and "
              f"{named} named nets of the netlist")
        period, power = total_power(report.name, text)
        cycles, counts, interval, root = simulation(work / f"power_{run}_sim.log", work / f"{run}.gates")
        check_gates(report.name, text, period, cycles, counts)
        if args.decoder == "ldpc":
            check_root(report.name, text, period, cycles, root)
            if run.startswith("busy") and (power <= 0 or interval is None):
                fail(f"{run}: busy power {power} W, or no steady-state code-block interval in its window")
        elif run.startswith("busy"):
            logmap = run == "busy_logmap"
            if not check_mode(run, work / f"{run}.nets", logmap):
                if logmap or "busy_logmap" in args.runs:
                    fail(f"{run}: no log-MAP enable flop of the engines among the named nets")
                print(f"{run}: no log-MAP enable in the netlist, a design without the mode")
            if power <= 0 or interval is None:
                fail(f"{run}: busy power {power} W, or no steady-state block interval in its window")
        results[run] = (period, power, interval)

    block = "code block" if args.decoder == "ldpc" else "block"
    for run, (period, power, interval) in results.items():
        print(f"{run} power {power * 1e3:.3f} mW")
        if interval is not None and run.startswith("busy"):
            blocks, mean, worst = int(interval.group(1)), float(interval.group(2)), int(interval.group(3))
            print(f"{run} {block} interval {mean:.1f} cycles, mean of {blocks} in the window (worst {worst})")
            print(f"{run} energy per {block} {power * mean * period * 1e6:.2f} uJ (power x mean {block} interval x "
                  f"{period * 1e9:g} ns)")
    # The idle target is the whole block's, so the decoder alone gives its ratio only.
    if args.decoder == "ldpc" and "idle" in results and "busy" in results:
        print(f"LDPC decoder alone, idle / busy {results['idle'][1] / results['busy'][1] * 100:.2f} %")
    elif "idle" in results and "busy" in results:
        ratio = results["idle"][1] / results["busy"][1]
        print(f"idle / busy {ratio * 100:.2f} %, target under {TARGET_RATIO * 100:.0f} %")
        if ratio >= TARGET_RATIO:
            fail("idle power target missed")


if __name__ == "__main__":
    main()
