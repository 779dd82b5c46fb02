#!/usr/bin/env python3
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case"}
COVER_FILES = ("dv/tb_top/kfec_tb_cover.sv", "dv/tb_turbo_dec/tb_turbo_dec_cover.svh")
EXCLUSIONS = Path("dv/coverage/exclusions.txt")
KNOWN_FAILURES = Path("dv/known_failures.txt")
POINT = re.compile(r"^C '(.*)' (\d+)$")
# dv/run_tests.sh ends the verdict of a test that ran from the plain build this way.
WITHOUT_COVERAGE = ", without coverage)"


def fail(message):
    print(f"coverage: {message}")
    return 1


# A test with +shards=<n> writes its data from simulations <test>.0 to <test>.<n-1>.
def listed_tests():
    for tests in sorted(Path("dv").glob("tb_*/tests.txt")):
        for line in tests.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                shards = [int(word[8:]) for word in words[1:] if re.fullmatch(r"\+shards=\d+", word)]
                count = shards[-1] if shards else 1
                runs = [f"{words[0]}.{shard}" for shard in range(count)] if count > 1 else [words[0]]
                yield tests.parent.name, words[0], runs


def rtl_path(path):
    parts = Path(path).parts
    if "rtl" not in parts:
        return None
    relative = "/".join(parts[len(parts) - parts[::-1].index("rtl") - 1:])
    if relative.endswith("_checker.sv") or relative == "rtl/kfec_check_enable.sv":
        return None
    return relative


def expand_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        match = re.fullmatch(r'(rtl/\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)', line)
        if not match:
            raise ValueError(f'{EXCLUSIONS}:{number}: expected <file>:<line>[-<line>] "<text>" <reason>')
        first = int(match[2])
        source = Path(match[1]).read_text().splitlines()
        if first > len(source) or match[4] not in source[first - 1]:
            raise ValueError(f"{EXCLUSIONS}:{number}: line {first} of {match[1]} no longer reads '{match[4]}'")
        exclusions.append([match[1], first, int(match[3] or first), 0])
    return exclusions


def main():
    if len(sys.argv) != 2:
        return fail("usage: dv/coverage/report.py <build root of the coverage run>")
    root = Path(sys.argv[1])
    errors = []

    # TEST RESULTS AND DATA
    # A known failure runs but need not pass, and its data counts only if it wrote any. A
    # test of the plain build writes none.
    known = set()
    if KNOWN_FAILURES.is_file():
        for line in KNOWN_FAILURES.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                known.add(words[0])
    data = []
    without = []
    tests = list(listed_tests())
    for tb, test, runs in tests:
        result = root / tb / f"{test}.result"
        verdict = result.read_text().strip() if result.is_file() else "no result"
        plain = verdict.endswith(WITHOUT_COVERAGE)
        dats = [] if plain else [root / tb / f"{run}.dat" for run in runs]
        missing = [dat.name for dat in dats if not dat.is_file()]
        if plain:
            without.append(f"{tb}/{test}")
        if f"{tb}/{test}" in known and not verdict.startswith("PASS"):
            data_note = "its data merged"
            if plain:
                data_note = "run without coverage"
            elif missing:
                data_note = "no data from " + " ".join(missing)
            print(f"coverage: {tb}/{test} is a known failure ({verdict}), {data_note}")
        elif not verdict.startswith("PASS"):
            errors.append(f"{tb}/{test} did not pass: {verdict}")
        elif missing:
            errors.append(f"{tb}/{test} wrote no coverage data in {' '.join(missing)}")
        data += [str(dat) for dat in dats if dat.is_file()]
    if without:
        print(f"coverage: {len(without)} tests ran from the plain build, without coverage: "
              f"{' '.join(without)}")
    if not tests or not data:
        errors.append("no coverage data")
        for error in errors:
            print(f"coverage: {error}")
        return 1

    merged = root / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged), *data],
                           capture_output=True, text=True)
    if merge.returncode != 0 or not merged.is_file():
        return fail(f"verilator_coverage --write failed: {merge.stderr.strip()}")

    # POINTS
    points = defaultdict(int)
    lines_of = defaultdict(set)
    covers = defaultdict(int)
    for number, line in enumerate(merged.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            return fail(f"{merged}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for field in match[1].split("\x01"):
            if field:
                key, separator, value = field.partition("\x02")
                if not separator:
                    return fail(f"{merged}:{number}: cannot parse field '{field}'")
                fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            return fail(f"{merged}:{number}: point without file, line or type")
        count = int(match[2])
        kind = fields["t"]
        if fields["f"].endswith(COVER_FILES):
            if kind == "covergroup":
                covers[fields["h"]] += count
            elif kind == "user":
                covers[fields["o"]] += count
            continue
        path = rtl_path(fields["f"])
        if path is None or kind not in ("line", "branch"):
            continue
        arm = fields.get("o", "")
        kind = "branch" if kind == "branch" or arm in BRANCH_ARMS else "line"
        key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, arm)
        points[key] += count
        lines_of[key] = expand_lines(fields.get("S", ""))

    # EXCLUSIONS
    try:
        exclusions = read_exclusions()
    except (OSError, ValueError) as error:
        return fail(str(error))

    def excluded(path, line):
        for exclusion in exclusions:
            if exclusion[0] == path and exclusion[1] <= line <= exclusion[2]:
                exclusion[3] += 1
                return True
        return False

    # FIGURES
    line_hits = defaultdict(lambda: True)
    branches = defaultdict(lambda: [0, 0])
    uncovered = []
    for key, count in sorted(points.items()):
        path, line, column, kind, arm = key
        if excluded(path, line):
            continue
        if kind == "branch":
            branches[path][1] += 1
            branches[path][0] += count > 0
            if count == 0:
                uncovered.append(f"{path}:{line}:{column} branch {arm}")
        for source_line in lines_of[key]:
            if not excluded(path, source_line):
                line_hits[(path, source_line)] &= count > 0
    for exclusion in exclusions:
        if exclusion[3] == 0:
            errors.append(f"exclusion {exclusion[0]}:{exclusion[1]} matches no coverage point")

    files = defaultdict(lambda: [0, 0])
    for (path, line), hit in sorted(line_hits.items()):
        files[path][1] += 1
        files[path][0] += hit
        if not hit:
            uncovered.append(f"{path}:{line} line")
    (root / "uncovered.txt").write_text("".join(f"{item}\n" for item in uncovered))

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"{'file':32} {'lines':>18} {'branches':>18}")
    for path in sorted(set(files) | set(branches)):
        line_pair, branch_pair = files[path], branches[path]
        print(f"{Path(path).name:32} {line_pair[0]:6}/{line_pair[1]:<5} {percent(line_pair):5.1f} %"
              f" {branch_pair[0]:6}/{branch_pair[1]:<5} {percent(branch_pair):5.1f} %")
    total_lines = [sum(pair[0] for pair in files.values()), sum(pair[1] for pair in files.values())]
    total_branches = [sum(pair[0] for pair in branches.values()),
                      sum(pair[1] for pair in branches.values())]
    if not total_lines[1] or not total_branches[1]:
        errors.append("no RTL coverage points in the data")
    print(f"{'total':32} {total_lines[0]:6}/{total_lines[1]:<5} {percent(total_lines):5.1f} %"
          f" {total_branches[0]:6}/{total_branches[1]:<5} {percent(total_branches):5.1f} %")
    print(f"{len(exclusions)} exclusions, {len(data)} tests merged, unhit points in {root / 'uncovered.txt'}")

    # COVER POINTS
    if not covers:
        errors.append(f"no cover points from {' or '.join(COVER_FILES)} in the data")
    for name, count in sorted(covers.items()):
        print(f"cover {name:56} {count:10}")
        if count == 0:
            errors.append(f"cover point {name} not hit")

    if percent(total_lines) < TARGET:
        errors.append(f"line coverage {percent(total_lines):.1f} % is under {TARGET:.0f} %")
    if percent(total_branches) < TARGET:
        errors.append(f"branch coverage {percent(total_branches):.1f} % is under {TARGET:.0f} %")
    for error in errors:
        print(f"coverage: {error}")
    print("coverage: " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
