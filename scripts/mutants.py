#!/usr/bin/env python3
"""One-line RTL faults: draw lines once with shuf, apply each fault to a copy, run its test."""
import argparse
import collections
import concurrent.futures
import csv
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

import known_lists

ROOT = pathlib.Path(__file__).resolve().parent.parent
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line; "<=" is left out because it is also the
# nonblocking assignment
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("(!", "("),
    ("~", ""),
]

# outcomes that count against the target: a time-out or a crash is no kill
NOT_KILLED = ("SURVIVED", "TIMED OUT", "CRASHED")

# bytes of random source, far more than shuf takes for a few thousand lines
SOURCE_BYTES = 1 << 20

# a mutant that runs past this many seconds has timed out, which is no kill
MUTANT_TIMEOUT = 400

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|full|empty|busy|done|enable|grant|hit|match|admit|stall)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|for\s*\(|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|wire\s*\[?[^=]*;$|reg\b|integer\b|genvar\b|`|end\b|begin\b|else\s*$|\)|\.|assert|a_)")


def rtl_files(unit):
    folder = ROOT / "rtl" / unit
    return sorted(folder.glob("*.v"))


def candidate_lines(unit):
    lines = []
    for path in rtl_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if not stripped or SKIP.match(stripped) or "<=" not in stripped and "=" not in stripped and "if" not in stripped:
                continue
            if any(old in text for old, _ in OPERATORS):
                lines.append((path.relative_to(ROOT).as_posix(), number, text))
    return lines


def random_source(label):
    # shuf reads its randomness from this file, so a fixed seed gives the same draw everywhere. The
    # stream comes from SHAKE-256 and never repeats, unlike a repeated string, which makes shuf
    # draw lines in neighbouring pairs.
    stream = hashlib.shake_256(f"bln-mutants {label}".encode()).digest(SOURCE_BYTES)
    handle = tempfile.NamedTemporaryFile(prefix="mutant_source_", delete=False)
    with handle:
        handle.write(stream)
    return pathlib.Path(handle.name)


def shuffled(items, label):
    source = random_source(label)
    try:
        text = "\n".join(f"{index}" for index in range(len(items))) + "\n"
        result = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True,
                                check=True)
    finally:
        source.unlink()
    return [items[int(index)] for index in result.stdout.split()]


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


def read_table(table):
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(table, rows):
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    table = ROOT / args.table
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    lines = [line for line in candidate_lines(args.unit) if (line[0], str(line[1])) not in taken]
    control = [line for line in lines if CONTROL_WORDS.search(line[2])]
    data = [line for line in lines if not CONTROL_WORDS.search(line[2])]
    want_control = (args.count + 1) // 2
    picked = shuffled(control, f"{args.seed} {args.unit} control")[:want_control]
    picked += shuffled(data, f"{args.seed} {args.unit} data")[: args.count - len(picked)]
    if len(picked) < args.count:
        spare = [line for line in shuffled(control, f"{args.seed} {args.unit} spare") if line not in picked]
        picked += spare[: args.count - len(picked)]
    for line in picked:
        rows.append(new_row(next_id, args.unit, line, args.test))
        next_id += 1
    write_table(table, rows)
    print(f"drew {len(picked)} lines of {args.unit}")


def new_row(number, unit, line, test):
    path, line_number, text = line
    old, new = mutate(text)
    return {
        "id": f"M{number:02d}",
        "unit": unit,
        "file": path,
        "line": str(line_number),
        "class": "control" if CONTROL_WORDS.search(text) else "data",
        "old": text.strip(),
        "new": text.strip().replace(old, new, 1),
        "test": test,
    }


def locate(row):
    # the line may have moved with edits above it, so the copy nearest its recorded number counts,
    # and it is gone only when its text is found nowhere in its file
    path = ROOT / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().splitlines()
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index + 1 - int(row["line"])))


def refill(args):
    table = ROOT / args.table
    rows = read_table(table)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    # rows whose line is gone
    standing = []
    for row in rows:
        index = locate(row)
        if index is None:
            print(f"{row['id']}\t{row['file']}:{row['line']}\tline gone, row removed")
            continue
        if index + 1 != int(row["line"]):
            print(f"{row['id']}\t{row['file']}:{row['line']}\tmoved to line {index + 1}")
            row["line"] = str(index + 1)
        standing.append(row)

    # the catching test of each unit, from its rows unless given
    tests = {}
    for row in standing:
        tests.setdefault(row["unit"], collections.Counter())[row["test"]] += 1
    tests = {unit: counts.most_common(1)[0][0] for unit, counts in tests.items()}
    for pair in args.test:
        unit, _, target = pair.partition("=")
        tests[unit] = target
    units = args.units.split()
    missing = [unit for unit in units if unit not in tests]
    if missing:
        raise SystemExit(f"no catching test known for {' '.join(missing)}, give one with --test UNIT=TARGET")

    # new rows across the units, half of the whole table in control logic
    wanted = max(0, args.total - len(standing))
    control_standing = sum(1 for row in standing if row["class"] == "control")
    want_control = min(wanted, max(0, (args.total + 1) // 2 - control_standing))
    taken = {(row["file"], row["old"]) for row in standing}
    pool = [(unit, line) for unit in units for line in candidate_lines(unit)
            if (line[0], line[2].strip()) not in taken]
    # a text that stands on several lines of one file cannot be found again after a move
    counts = collections.Counter((line[0], line[2].strip()) for _, line in pool)
    pool = [(unit, line) for unit, line in pool if counts[(line[0], line[2].strip())] == 1]
    control = [item for item in pool if CONTROL_WORDS.search(item[1][2])]
    data = [item for item in pool if not CONTROL_WORDS.search(item[1][2])]
    label = f"{args.seed} refill {next_id}"
    picked = shuffled(control, label + " control")[:want_control]
    picked += shuffled(data, label + " data")[: wanted - len(picked)]
    if len(picked) < wanted:
        picked += [item for item in shuffled(control, label + " spare") if item not in picked][: wanted - len(picked)]
    if len(picked) < wanted:
        raise SystemExit(f"only {len(picked)} candidate lines for {wanted} new rows")
    for unit, line in picked:
        row = new_row(next_id, unit, line, tests[unit])
        standing.append(row)
        print(f"{row['id']}\t{unit}\t{row['file']}:{row['line']}\t{row['class']}\tdrawn")
        next_id += 1
    write_table(table, standing)
    control_total = sum(1 for row in standing if row["class"] == "control")
    print(f"{len(standing)} rows stand, {control_total} in control logic")


def apply(args):
    rows = {row["id"]: row for row in read_table(ROOT / args.table)}
    row = rows.get(args.id)
    if row is None:
        raise SystemExit(f"no row {args.id} in {args.table}")
    index = locate(row)
    if index is None:
        raise SystemExit(f"{args.id}: line gone from {row['file']}")
    out = pathlib.Path(args.out).resolve()
    if (out / "rtl").exists():
        shutil.rmtree(out / "rtl")
    shutil.copytree(ROOT / "rtl", out / "rtl")
    target = out / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    print(f"{args.id}\t{row['unit']}\t{row['file']}:{index + 1}\tapplied to {out / 'rtl'}")
    return 0


def run_copy(name, work, test, row=None):
    # one make call on a copy of the tree, with the row applied when there is one
    copy = work / name
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    if row is not None:
        target = copy / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = locate(row)
        if index is None:
            shutil.rmtree(copy, ignore_errors=True)
            return "LINE GONE", ""
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        target.write_text("".join(lines))
    # the build folder is named, so that a BUILD given to the calling make does not send the run elsewhere
    subprocess.run(["make", "-C", str(copy), test, f"BUILD={copy / 'build'}", f"SIM_TIMEOUT={MUTANT_TIMEOUT}"],
                   capture_output=True, text=True)
    run_folder = copy / "build" / test
    verdict_file = run_folder / "verdict"
    verdict_text = verdict_file.read_text() if verdict_file.exists() else "MISSING"
    exit_code = (run_folder / "exit_code").read_text().strip() if (run_folder / "exit_code").exists() else ""
    log = (run_folder / "sim.log").read_text(errors="replace") if (run_folder / "sim.log").exists() else ""
    shutil.rmtree(copy, ignore_errors=True)
    reason = "; ".join(verdict_text.splitlines()[1:3])
    if verdict_text.startswith("PASS"):
        return "PASSED", reason
    if "no results file" not in verdict_text and verdict_text != "MISSING":
        return "FAILED", reason
    # without results: a time-out or a crash is no kill, and a run that never started never built
    if exit_code == "124":
        return "TIMED OUT", reason
    if "Running tests" not in log:
        return "NOT BUILT", reason
    return "CRASHED", reason


def run(args):
    rows = read_table(ROOT / args.table)
    units = set(args.units.split())
    ids = set(args.ids.split())
    selected = [row for row in rows if (units or ids) and (not units or row["unit"] in units) and
                (not ids or row["id"] in ids)]
    if not selected:
        print("no mutant rows for the given units and ids")
        return 1 if units or ids else 0
    try:
        waived = known_lists.waived_survivors(ROOT / "doc" / "known_issues.rst")
    except known_lists.ListError as error:
        print(f"mutants: {error}")
        return 1
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # each test once on the unmutated tree, beside the mutant runs
    tests = sorted({row["test"] for row in selected})
    jobs = [(f"original-{test}", test, None) for test in tests] + [(row["id"], row["test"], row) for row in selected]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_copy(job[0], work, job[1], job[2]), jobs))
    originals = dict(zip(tests, results[:len(tests)]))
    for test, (state, reason) in originals.items():
        print(f"original\t{test}\t{state}{' (' + reason + ')' if reason and state != 'PASSED' else ''}")

    # a row whose test does not pass on the original has tested nothing
    outcomes = []
    for row, (state, _) in zip(selected, results[len(tests):]):
        outcome = {"PASSED": "SURVIVED", "FAILED": "KILLED"}.get(state, state)
        if originals[row["test"]][0] != "PASSED" and outcome != "LINE GONE":
            outcome = "FAILS UNMUTATED"
        outcomes.append((row, outcome))
    survivors = 0
    for row, outcome in outcomes:
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{outcome}")
        if outcome in NOT_KILLED:
            survivors += 1
    killed = sum(1 for _, outcome in outcomes if outcome == "KILLED")
    print(f"mutants: {killed} killed, {survivors} not killed, {len(outcomes) - killed - survivors} not tested")
    unwaived = [row["id"] for row, outcome in outcomes if outcome in NOT_KILLED and row["id"] not in waived]
    for mutant in unwaived:
        print(f"not killed: {mutant} (not waived)")
    if len(waived) > 2:
        print(f"more than two waivers: {' '.join(sorted(waived))}")
        return 1
    # a row that was never built, whose line is gone or whose test fails unmutated was not tested at all
    untested = [row["id"] for row, outcome in outcomes if outcome in ("NOT BUILT", "LINE GONE", "FAILS UNMUTATED")]
    if untested:
        print(f"not tested: {' '.join(untested)}")
        return 1
    return 1 if unwaived else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants.tsv")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--test", required=True)
    refill_parser = commands.add_parser("refill")
    refill_parser.add_argument("--table", default="dv/mutants.tsv")
    refill_parser.add_argument("--units", required=True)
    refill_parser.add_argument("--total", type=int, default=30)
    refill_parser.add_argument("--seed", type=int, default=20261220)
    refill_parser.add_argument("--test", action="append", default=[], metavar="UNIT=TARGET")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants.tsv")
    run_parser.add_argument("--units", default="", help="units whose rows run, separated by spaces")
    run_parser.add_argument("--ids", default="", help="only these rows, such as \"M24 M25\"")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    apply_parser = commands.add_parser("apply", help="write a copy of rtl/ with one row applied")
    apply_parser.add_argument("--table", default="dv/mutants.tsv")
    apply_parser.add_argument("--id", required=True)
    apply_parser.add_argument("--out", required=True, help="folder that receives the copy as rtl/")
    args = parser.parse_args()
    if args.command == "apply":
        return apply(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "refill":
        refill(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
