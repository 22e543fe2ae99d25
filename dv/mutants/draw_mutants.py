#!/usr/bin/env python3
"""Usage: dv/mutants/draw_mutants.py TABLE [--count N] [--files GLOB ...] [--changed-since COMMIT] [--dry-run]"""

import argparse
import fnmatch
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
SEED = "tewkesbury-tdc mutants"

# Packages and wrappers carry no unit logic. The RAM wrappers select and gate
# their macros' clocks, so they are drawn from.
EXCLUDED_FILES = {
    "rtl/tw_pkg.sv",
    "rtl/tw_reg_pkg.sv",
    "rtl/tw_clock_gate.sv",
    "rtl/tw_sync.sv",
}

HEADER = (
    "# Deliberate test bugs. Each row is one fault that the mutant run applies "
    "to a copy of the tree, never to the design itself."
)
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

SKIPPED_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|package\b|input\b|output\b"
    r"|parameter\b|localparam\b|typedef\b|function\b|genvar\b|for\s*\()"
)
DECLARATION = re.compile(r"^\s*(logic|bit|int|[a-z_]+_[te])\b[^=]*;\s*$")
ENUM_ITEM = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*=")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|\$past|\$rose|\$fell|\$stable)\b")
ASSERTION_SECTION = re.compile(r"^\s*//\s*ASSERTIONS\b")
CONTROL = re.compile(
    r"\b(if|else|case)\b|state|valid|ready|full|empty|stall|ptr|count|grant|busy"
    r"|done|enable|_en\b|load|req|ack|wake|gate|owner|guard|swap|pending|open|close"
)


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def read_operators():
    operators = []
    for line in (HERE / "operators.tsv").read_text().splitlines()[1:]:
        name, pattern, replacement = line.split("\t")
        operators.append((name, re.compile(pattern), replacement))
    return operators


def run_exists(test):
    bench, _, run = test.partition(":")
    runs = ROOT / "dv" / "tb" / bench / "runs.txt"
    if not run or not runs.exists():
        return False
    return any(line.split()[:1] == [run] for line in runs.read_text().splitlines())


def read_tests():
    tests = []
    for line in (HERE / "tests.tsv").read_text().splitlines()[1:]:
        pattern, test = line.split("\t")
        if not run_exists(test):
            sys.exit(f"tests.tsv: {test} is not a testbench and one of its runs")
        tests.append((pattern, test))
    return tests


def code_part(text):
    return text.split("//", 1)[0]


def negate_if(text):
    start = text.index("if (") + len("if (")
    depth = 1
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return text[:start] + "!(" + text[start:position] + ")" + text[position:]
    return None


def apply(operator, text):
    name, pattern, replacement = operator
    code = code_part(text)
    match = pattern.search(code)
    if not match:
        return None
    if name == "if_negated":
        mutated = negate_if(code)
        if mutated is None:
            return None
        return mutated + text[len(code):]
    return code[: match.start()] + match.expand(replacement) + code[match.end():] + text[len(code):]


def added_lines(commit, name):
    # Lines of the work tree that are new or changed against the commit. A
    # file that the commit lacks is new as a whole.
    known = subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{commit}:{name}"],
                           capture_output=True).returncode == 0
    if not known:
        return None
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", commit, "--", name],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def candidates(operators, taken, files, since=None):
    found = []
    for path in sorted((ROOT / "rtl").glob("tw_*.sv")):
        name = str(path.relative_to(ROOT))
        if not any(fnmatch.fnmatch(name, pattern) for pattern in files):
            continue
        if name in EXCLUDED_FILES or re.search(r"^\s*package\b", path.read_text(), re.M):
            continue
        changed = added_lines(since, name) if since else None
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if ASSERTION_SECTION.match(text):
                in_assertions = True
            if in_assertions or (name, str(number)) in taken:
                continue
            if changed is not None and number not in changed:
                continue
            if SKIPPED_LINE.match(text) or DECLARATION.match(text) or ENUM_ITEM.match(text) or ASSERTION.search(text):
                continue
            usable = [op for op in operators if apply(op, text) is not None]
            if usable:
                kind = "control" if CONTROL.search(code_part(text)) else "data"
                found.append((name, number, text, kind, usable))
    return found


def random_source(label, directory):
    # shuf reads its randomness from this file, so one label gives one draw.
    path = pathlib.Path(directory) / hashlib.sha256(label.encode()).hexdigest()[:16]
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{SEED}/{label}/{block}".encode()).digest())
    return path


def shuffle(items, count, label, directory):
    if count <= 0 or not items:
        return []
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_source(label, directory)}"],
        input=keys,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(key)] for key in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="+", default=["rtl/tw_*.sv"],
                        help="draw only from these files, for a unit's share when it joins")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = read_table(table)
    # Rows leave the table, so the next draw follows the highest number in it.
    draw = max((int(row["id"].split("-")[0][1:]) for row in rows), default=0) + 1
    taken = {(row["file"], row["line"]) for row in rows}
    operators = read_operators()
    tests = read_tests()
    found = candidates(operators, taken, args.files, args.changed_since)
    control = [item for item in found if item[3] == "control"]
    data = [item for item in found if item[3] == "data"]

    with tempfile.TemporaryDirectory() as directory:
        control_count = min(len(control), (args.count + 1) // 2)
        data_count = min(len(data), args.count - control_count)
        control_count = min(len(control), args.count - data_count)
        picked = shuffle(control, control_count, f"draw{draw}/control", directory)
        picked += shuffle(data, data_count, f"draw{draw}/data", directory)
        picked.sort(key=lambda item: (item[0], item[1]))

        new_rows = []
        for index, (name, number, text, kind, usable) in enumerate(picked, start=1):
            mutant_id = f"d{draw}-{index:02d}"
            operator = shuffle(usable, 1, f"draw{draw}/{mutant_id}", directory)[0]
            test = next(test for pattern, test in tests if fnmatch.fnmatch(name, pattern))
            new_rows.append([mutant_id, name, str(number), kind, operator[0], text, apply(operator, text), test])

    print(f"draw {draw}: {len(control)} control and {len(data)} data lines eligible, "
          f"{len(new_rows)} drawn", file=sys.stderr)
    lines = ["\t".join(row) for row in new_rows]
    if args.dry_run:
        print("\n".join(lines))
        return
    write_header = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as stream:
        if write_header:
            stream.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        stream.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
