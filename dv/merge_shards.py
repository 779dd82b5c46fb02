#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path

REQUIRED_BLOCKS = 2000
SHARD = re.compile(
    r"FIGURE_SHARD (\w+) shard (\d+) of (\d+) first (\d+) count (\d+) blocks (\d+) frame_errors (\d+) "
    r"half_iterations (\d+) passed_crc_but_wrong (\d+) target ([0-9.]+) ebn0_db (-?[0-9.]+)"
    r"(?: logmap_frame_errors (\d+) logmap_half_iterations (\d+))?"
    r"(?: syndrome_frame_errors (\d+) syndrome_iterations (\d+) float_mean ([0-9.]+) "
    r"float_tolerance ([0-9.]+))?")
BLOCK = re.compile(
    r"FIGURE_BLOCK (\d+) input ([0-9a-f]{8}) frame_error ([01]) half_iterations (\d+)"
    r"(?: logmap_frame_error ([01]) logmap_half_iterations (\d+))?"
    r"(?: syndrome_frame_error ([01]) syndrome_iterations (\d+))?")
FIELDS = ["figure", "shard", "shards", "first", "count", "blocks", "errors", "half_iterations",
          "wrong_ok", "target", "ebn0_db", "logmap_errors", "logmap_half_iterations",
          "syndrome_errors", "syndrome_iterations", "float_mean", "float_tolerance"]
# Figures of one mode, and the figure that decodes every block in both modes
FER_LINES = {"fig_fer": "fixed_point_fer_percent",
             "fig_fer_logmap": "logmap_fixed_point_fer_percent",
             "fig_ldpc_fer": "ldpc_fixed_point_fer_percent"}
ET_LINES = {"fig_et": "et_mean_iterations", "fig_et_logmap": "logmap_et_mean_iterations"}
TWO_MODES = "fig_gain"
# LDPC jobs report full iterations in the half-iteration field, and each block of this figure
# is decoded in CRC mode and again in zero-syndrome mode.
LDPC_ET = "fig_ldpc_et"


def wilson(errors, total, z=1.959964):
    p = errors / total
    denominator = 1 + z * z / total
    centre = (p + z * z / (2 * total)) / denominator
    half = z * math.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / denominator
    return max(centre - half, 0.0), centre + half


def read_shard(path, errors):
    """Return the shard line's fields and the blocks of one log, or None."""
    if not path.is_file():
        errors.append(f"{path} is missing")
        return None
    shard, blocks = None, {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("FIGURE_SHARD"):
            match = SHARD.fullmatch(line.strip())
            if not match or shard is not None:
                errors.append(f"{path}:{number}: {'second' if match else 'unparsed'} shard line")
                return None
            shard = dict(zip(FIELDS, match.groups()))
        elif line.startswith("FIGURE_BLOCK"):
            match = BLOCK.fullmatch(line.strip())
            if not match:
                errors.append(f"{path}:{number}: unparsed block line")
                return None
            index = int(match[1])
            if index in blocks:
                errors.append(f"{path}:{number}: block {index} twice")
                return None
            twin = (int(match[5]), int(match[6])) if match[5] is not None else None
            syndrome = (int(match[7]), int(match[8])) if match[7] is not None else None
            blocks[index] = (match[2], int(match[3]), int(match[4]), twin, syndrome)
    if shard is None:
        errors.append(f"{path} has no shard line")
        return None
    for key in FIELDS[1:9]:
        shard[key] = int(shard[key])
    two_modes = shard["logmap_errors"] is not None
    if two_modes != (shard["figure"] == TWO_MODES):
        errors.append(f"{path}: figure {shard['figure']} with{'' if two_modes else 'out'} "
                      "log-MAP results on its shard line")
        return None
    span = range(shard["first"], shard["first"] + shard["count"])
    if sorted(blocks) != list(span):
        errors.append(f"{path}: block lines do not cover blocks {span.start} to {span.stop - 1}")
    elif any((block[3] is not None) != two_modes for block in blocks.values()):
        errors.append(f"{path}: block lines and the shard line disagree on the modes")
    elif (sum(block[1] for block in blocks.values()) != shard["errors"]
          or sum(block[2] for block in blocks.values()) != shard["half_iterations"]):
        errors.append(f"{path}: block lines do not add up to the shard line")
    elif two_modes and (
            sum(block[3][0] for block in blocks.values()) != int(shard["logmap_errors"])
            or sum(block[3][1] for block in blocks.values()) != int(shard["logmap_half_iterations"])):
        errors.append(f"{path}: log-MAP results of the block lines do not add up to the shard line")
    syndrome = shard["syndrome_errors"] is not None
    if syndrome != (shard["figure"] == LDPC_ET):
        errors.append(f"{path}: figure {shard['figure']} with{'' if syndrome else 'out'} "
                      "syndrome-mode results on its shard line")
        return None
    if any((block[4] is not None) != syndrome for block in blocks.values()):
        errors.append(f"{path}: block lines and the shard line disagree on the syndrome mode")
    elif syndrome and (
            sum(block[4][0] for block in blocks.values()) != int(shard["syndrome_errors"])
            or sum(block[4][1] for block in blocks.values()) != int(shard["syndrome_iterations"])):
        errors.append(f"{path}: syndrome-mode results of the block lines do not add up to the shard line")
    return shard, blocks


def main():
    if len(sys.argv) < 3 or not sys.argv[1].isdigit():
        print("usage: dv/merge_shards.py <shards> <log of shard 0> <log of shard 1> ...")
        return 2
    expected = int(sys.argv[1])
    logs = [Path(name) for name in sys.argv[2:]]
    errors = []
    if len(logs) != expected:
        errors.append(f"{len(logs)} logs for {expected} shards")

    # SHARDS
    shards = [read_shard(path, errors) for path in logs]
    blocks = {}
    first = shards[0][0] if shards[0] else None
    for index, result in enumerate(shards):
        if result is None:
            continue
        shard, shard_blocks = result
        if shard["shard"] != index or shard["shards"] != expected:
            errors.append(f"{logs[index]} holds shard {shard['shard']} of {shard['shards']}, "
                          f"not {index} of {expected}")
        for key in ("figure", "blocks", "target", "ebn0_db"):
            if first and shard[key] != first[key]:
                errors.append(f"{logs[index]} has {key} {shard[key]}, shard 0 has {first[key]}")
        overlap = set(blocks) & set(shard_blocks)
        if overlap:
            errors.append(f"{len(overlap)} blocks of {logs[index]} are in an earlier shard as well")
        blocks.update(shard_blocks)
        twin = (f", log-MAP {shard['logmap_errors']} frame errors"
                if shard["logmap_errors"] is not None else "")
        print(f"shard {index}: blocks {shard['first']} to {shard['first'] + shard['count'] - 1}, "
              f"{shard['errors']} frame errors, {shard['half_iterations']} half-iterations{twin}")
    if first is None or any(result is None for result in shards):
        errors.append("not every shard could be read")
        for error in errors:
            print(f"merge: {error}")
        print("TEST FAILED: shards missing or unparsed")
        return 1

    # FIGURE
    total = len(blocks)
    if sorted(blocks) != list(range(first["blocks"])):
        errors.append(f"the shards hold {total} distinct blocks, not blocks 0 to {first['blocks'] - 1}")
    if total != REQUIRED_BLOCKS:
        errors.append(f"{total} blocks, the figure needs {REQUIRED_BLOCKS}")
    frame_errors = sum(block[1] for block in blocks.values())
    half_iterations = sum(block[2] for block in blocks.values())
    wrong_ok = sum(result[0]["wrong_ok"] for result in shards)
    target = float(first["target"])
    if wrong_ok:
        errors.append(f"{wrong_ok} blocks passed their CRC with a payload that differs from the one sent")
    if total == 0:
        errors.append("no blocks")
    elif first["figure"] in FER_LINES:
        fer = frame_errors / total
        low, high = wilson(frame_errors, total)
        print(f"FIGURE {FER_LINES[first['figure']]} {100 * fer:.2f} target {100 * target:.2f} errors "
              f"{frame_errors} blocks {total} wilson95 {100 * low:.2f} {100 * high:.2f} ebn0_db "
              f"{first['ebn0_db']} passed_crc_but_wrong {wrong_ok}")
        if fer > target:
            errors.append(f"frame error rate {100 * fer:.3f}% above the {100 * target:.2f}% target")
    elif first["figure"] in ET_LINES:
        iterations = half_iterations / 2 / total
        print(f"FIGURE {ET_LINES[first['figure']]} {iterations:.3f} target {target:.1f} blocks {total} "
              f"half_iterations {half_iterations} passed_crc_but_wrong {wrong_ok} frame_errors "
              f"{frame_errors} ebn0_db {first['ebn0_db']}")
        if iterations > target:
            errors.append(f"mean {iterations:.3f} full iterations, target {target:.1f}")
    elif first["figure"] == TWO_MODES:
        # No target: the verdict is that of the shards, whose blocks were held against the model.
        logmap_errors = sum(block[3][0] for block in blocks.values())
        only_maxlog = sum(block[1] and not block[3][0] for block in blocks.values())
        only_logmap = sum(block[3][0] and not block[1] for block in blocks.values())
        print(f"FIGURE logmap_gain maxlog_fer_percent {100 * frame_errors / total:.2f} "
              f"logmap_fer_percent {100 * logmap_errors / total:.2f} maxlog_errors {frame_errors} "
              f"logmap_errors {logmap_errors} only_maxlog_wrong {only_maxlog} only_logmap_wrong "
              f"{only_logmap} blocks {total} ebn0_db {first['ebn0_db']} passed_crc_but_wrong "
              f"{wrong_ok}")
    elif first["figure"] == LDPC_ET:
        iterations = half_iterations / total
        float_mean = float(first["float_mean"])
        tolerance = float(first["float_tolerance"])
        syndrome_errors = sum(block[4][0] for block in blocks.values())
        syndrome_iterations = sum(block[4][1] for block in blocks.values())
        print(f"FIGURE ldpc_et_mean_iterations {iterations:.3f} target {target:.1f} float_mean "
              f"{float_mean:.3f} blocks {total} iterations {half_iterations} passed_crc_but_wrong "
              f"{wrong_ok} frame_errors {frame_errors} syndrome_mean_iterations "
              f"{syndrome_iterations / total:.3f} syndrome_frame_errors {syndrome_errors} "
              f"ebn0_db {first['ebn0_db']}")
        if iterations > target:
            errors.append(f"mean {iterations:.3f} iterations, target {target:.1f}")
        if abs(iterations - float_mean) > tolerance:
            errors.append(f"mean {iterations:.3f} iterations, more than {tolerance} from the "
                          f"floating-point mean {float_mean:.3f}")
    else:
        errors.append(f"no verdict for figure {first['figure']}")
    for error in errors:
        print(f"merge: {error}")
    print("TEST FAILED: " + errors[0] if errors else "TEST PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
