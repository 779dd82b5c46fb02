#!/usr/bin/env python3
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
UNITS = HERE / "units.txt"
SEED = HERE / "seed.txt"
WAIVERS = HERE / "waivers.txt"
EQUIVALENT = HERE / "equivalent.txt"
HEADER = ["id", "file", "line", "old", "new", "test"]
COPIED = ["Makefile", "rtl", "dv", "syn"]
TEST_TIMEOUT = 900
# Every copy shares one compiler cache, so a row recompiles only what its change touches.
CCACHE_DIR = os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache"))

CONTROL_WORDS = {"state", "en", "enable", "valid", "ready", "count", "counter", "cnt"}
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|function|endfunction|task|endtask|import|package|endpackage|"
    r"genvar|assert|assume|cover|`)\b")
ASSIGNED = re.compile(r"^\s*(?:else\s+)?(?:if\s*\(.*\)\s*)?(\w+)(?:\[[^\]]*\])*(?:\.\w+)*\s*(<=|=)[^=]")


def invert_condition(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[start + 4:index]
            return code[:start] + "if (!(" + inner + "))" + code[index + 1:]
    return None


def change_constant(code):
    match = re.search(r"(\d+)'([dh])([0-9a-fA-F]+)\b", code)
    if not match:
        return None
    base = 10 if match.group(2) == "d" else 16
    value = int(match.group(3), base) + 1
    digits = str(value) if base == 10 else format(value, "x")
    return code[:match.start(3)] + digits + code[match.end(3):]


def drop_term(code):
    match = re.search(r"\s*(&&|\|\||&|\||\+|-)\s*!?[\w.]+(\[[^\]]*\])?(?=\s*[);])", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def replace_first(pattern, replacement):
    def apply(code):
        if re.search(pattern, code) is None:
            return None
        return re.sub(pattern, replacement, code, count=1)
    return apply


def compare_only(apply):
    """Apply a comparison fault only when the line has no non-blocking assignment."""
    def guarded(code):
        assigned = ASSIGNED.match(code)
        if assigned and assigned.group(2) == "<=":
            return None
        return apply(code)
    return guarded


OPERATORS = [
    ("swap == and !=", replace_first(r" == ", " != ")),
    ("swap != and ==", replace_first(r" != ", " == ")),
    ("swap < and <=", compare_only(replace_first(r" < ", " <= "))),
    ("swap <= and <", compare_only(replace_first(r" <= ", " < "))),
    ("swap > and >=", replace_first(r" > ", " >= ")),
    ("swap >= and >", replace_first(r" >= ", " > ")),
    ("swap + and -", replace_first(r" \+ ", " - ")),
    ("swap - and +", replace_first(r" - ", " + ")),
    ("swap && and ||", replace_first(r" && ", " || ")),
    ("swap || and &&", replace_first(r" \|\| ", " && ")),
    ("swap & and |", replace_first(r" & ", " | ")),
    ("swap | and &", replace_first(r" \| ", " & ")),
    ("invert a condition", invert_condition),
    ("change a constant by one", change_constant),
    ("flip a bit constant", replace_first(r"1'b([01])", lambda m: "1'b" + str(1 - int(m.group(1))))),
    ("drop a term", drop_term),
]


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    return [dict(zip(HEADER, line.split("\t"))) for line in lines[1:] if line.strip()]


def unit_files(source):
    """Return the RTL files of a file list, or the one RTL file named."""
    if not source.endswith(".f"):
        return [source]
    files = []
    for line in (ROOT / source).read_text().splitlines():
        word = line.split("#")[0].split("//")[0].strip()
        if word and not word.startswith("-"):
            files.append(word)
    return files


def candidate_lines(path):
    """Return (control, other) lists of (line number, code) that some fault applies to."""
    control, other = [], []
    in_process = False
    depth = 0
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        code = text.split("//")[0].rstrip()
        if re.search(r"\balways_(ff|comb|latch)\b", code):
            in_process, depth = True, 0
        if not code.strip() or "\t" in text or DECLARATION.match(code):
            continue
        if any(apply(code) is not None for _, apply in OPERATORS):
            assigned = ASSIGNED.match(code)
            is_control = (in_process and assigned is not None
                          and CONTROL_WORDS & set(assigned.group(1).lower().split("_")))
            (control if is_control else other).append((number, text))
        if in_process:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0 and (code.rstrip().endswith(";") or re.search(r"\bend\b", code)):
                in_process = False
    return control, other


def shuffled(items, random_source, count):
    if not items or count == 0:
        return []
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_source}"],
        input=lines, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


# For every unit of units.txt not yet in the table, shuf draws its share of
# lines, by default half of them (rounded up) in control logic, with a random
# source derived from seed.txt.
# Each line takes one applicable fault of OPERATORS, chosen by its row number.
# Rows are only ever appended.
def draw():
    rows = read_table()
    drawn_units = {row["id"].rsplit("-", 1)[0] for row in rows}
    # A line already in the table is not drawn again.
    taken = {(row["file"], int(row["line"])) for row in rows}
    seed = SEED.read_text().strip().encode()
    stream = b"".join(hashlib.sha256(seed + index.to_bytes(4, "big")).digest()
                      for index in range(1 << 14))
    new_rows = []
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(stream)
        random_source.flush()
        for line in UNITS.read_text().splitlines():
            fields = line.split("#")[0].split()
            if not fields or fields[0] in drawn_units:
                continue
            unit, test, share = fields[0], fields[1], int(fields[2])
            control_share = int(fields[3]) if len(fields) > 3 else (share + 1) // 2
            source = fields[4] if len(fields) > 4 else f"rtl/kfec_{unit}.f"
            control, other = [], []
            for path in unit_files(source):
                unit_control, unit_other = candidate_lines(path)
                control += [(path, number, text) for number, text in unit_control
                            if (path, number) not in taken]
                other += [(path, number, text) for number, text in unit_other
                          if (path, number) not in taken]
            picked = shuffled(control, random_source.name, min(control_share, share))
            picked += shuffled(other, random_source.name, share - len(picked))
            for index, (path, number, text) in enumerate(picked, start=1):
                code = text.split("//")[0].rstrip()
                applicable = [apply for _, apply in OPERATORS if apply(code) is not None]
                mutated = applicable[index % len(applicable)](code) + text[len(code):]
                new_rows.append([f"{unit}-{index:02d}", path, str(number), text, mutated, test])
    if not TABLE.exists():
        TABLE.write_text("\t".join(HEADER) + "\n")
    with TABLE.open("a") as table:
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


def read_reasons(path):
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                reasons[name] = reason.strip()
    return reasons


# One row in its own copy of the tree: KILLED, SURVIVED, NOT RUN or STALE.
def run_row(row):
    path = ROOT / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        return "STALE", f"{row['file']}:{number} no longer holds the old text"
    copy = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)
    lines[number - 1] = row["new"] + "\n"
    (copy / row["file"]).write_text("".join(lines))
    # A test field of <tb>/<test>+<test>... runs those tests in turn until one fails.
    testbench, tests = row["test"].split("/")
    report, returncode = "", 0
    for test in tests.split("+"):
        result = subprocess.run(["dv/run_tests.sh", testbench, test], cwd=copy,
                                capture_output=True, text=True,
                                env={**os.environ, "JOBS": "1", "CCACHE_DIR": CCACHE_DIR,
                                     "TEST_TIMEOUT": str(TEST_TIMEOUT)})
        report += result.stdout
        returncode = result.returncode
        if returncode != 0:
            break
    if re.search(r"^FAIL\s+\S+/build", report, re.M):
        return "NOT RUN", "build error"
    if "timeout after" in report:
        return "NOT RUN", "time-out"
    if returncode != 0:
        return "KILLED", ""
    return "SURVIVED", ""


# Each row is applied to a copy of the tree and its test run there. A failing
# test kills the mutant; a build error or a wall-clock time-out does not.
# A survivor listed in equivalent.txt has been proved equivalent by the proof
# command given there, so it counts as EQUIVALENT and needs no waiver. Rows
# run side by side, JOBS of them at a time.
def run(selected):
    rows = [row for row in read_table() if not selected or row["id"] in selected]
    waivers = read_reasons(WAIVERS)
    equivalent = read_reasons(EQUIVALENT)
    if not rows:
        print("no mutants listed")
        return 1
    workers = max(1, int(os.environ.get("JOBS", "1")))
    # Rows on the largest testbenches start first, because their builds take longest.
    sources = {}
    for row in rows:
        testbench = row["test"].split("/")[0]
        if testbench not in sources:
            listing = subprocess.run(["syn/filelist.sh", f"dv/tb_{testbench}/tb.f"], cwd=ROOT,
                                     capture_output=True, text=True)
            sources[testbench] = len(listing.stdout.splitlines())
    order = sorted(rows, key=lambda row: -sources[row["test"].split("/")[0]])
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_row, order)))
    outcomes = [verdicts[row["id"]] for row in rows]
    counts = {"KILLED": 0, "EQUIVALENT": 0, "SURVIVED": 0, "NOT RUN": 0, "STALE": 0}
    unwaived = 0
    for row, (verdict, detail) in zip(rows, outcomes):
        if verdict == "SURVIVED" and row["id"] in equivalent:
            verdict = "EQUIVALENT"
        elif verdict == "SURVIVED" and row["id"] in waivers:
            detail = f"waived: {waivers[row['id']]}"
        elif verdict == "SURVIVED":
            unwaived += 1
        counts[verdict] += 1
        label = f"{verdict} ({detail})" if detail else verdict
        print(f"{label:<11} {row['id']}: {row['file']}:{row['line']}  {row['new'].strip()}")
    print(f"{counts['KILLED']} killed, {counts['EQUIVALENT']} equivalent, "
          f"{counts['SURVIVED']} survived, {counts['NOT RUN']} not run, {counts['STALE']} stale")
    return 0 if counts["STALE"] == 0 and counts["NOT RUN"] == 0 and unwaived == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) >= 2 and sys.argv[1] == "draw":
        draw()
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(set(sys.argv[2:])))
    else:
        print("usage: mutants.py draw | run [id...]")
        sys.exit(2)
