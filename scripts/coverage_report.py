#!/usr/bin/env python3
"""Merge the coverage of every run, apply the waivers and judge the RTL's line and branch figures."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

import known_lists

Point = collections.namedtuple("Point", "path line column kind name span")


def parse_points(data_file, root):
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(data_file.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise SystemExit(f"coverage: unparsed line {number} of {data_file}: {text[:120]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        path = pathlib.Path(fields["f"])
        if not path.is_absolute() or root not in path.parents:
            continue
        relative = path.relative_to(root).as_posix()
        if not relative.startswith("rtl/"):
            continue
        # clones of one module and instances in several builds share a source point
        point = Point(relative, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""),
                      fields.get("S", fields["l"]))
        points[point] += int(match.group(2))
    return points


def parse_user_points(data_file, root):
    # cover properties of the bound checkers, summed over instances and builds
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in data_file.read_text().splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") != "user":
            continue
        path = pathlib.Path(fields["f"])
        relative = path.relative_to(root).as_posix() if root in path.parents else path.as_posix()
        points[(fields.get("o", ""), relative)] += int(match.group(2))
    return points


def read_plan(items):
    plan = []
    for item in items:
        name, _, labels = item.partition("=")
        if not name:
            raise SystemExit(f"coverage: plan point needs a name: {item}")
        plan.append((name, labels.split(",") if labels else []))
    return plan


def span_lines(span):
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(waiver_file, root):
    waivers = []
    for number, text in enumerate(waiver_file.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
        if len(parts) < 3 or not match:
            raise SystemExit(f"coverage: waiver line {number} needs a file, a line range and a reason: {text}")
        if not (root / parts[0]).is_file():
            raise SystemExit(f"coverage: waiver line {number} names a missing file {parts[0]}")
        first = int(match.group(1))
        waivers.append((parts[0], first, int(match.group(2) or first), parts[2]))
    return waivers


def ranges(lines):
    runs = []
    for line in sorted(set(lines)):
        if runs and line == runs[-1][1] + 1:
            runs[-1][1] = line
        else:
            runs.append([line, line])
    return ", ".join(f"{first}" if first == last else f"{first}-{last}" for first, last in runs)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path, required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--plan", action="append", default=[], metavar="POINT=LABEL,...",
                        help="a test plan cover point and the cover properties that count it")
    parser.add_argument("runs", nargs="+", type=pathlib.Path)
    args = parser.parse_args()
    root = args.root.resolve()
    problems = []

    # run verdicts, where a target of the failing-tests table may fail, and the accepted cover misses
    try:
        known = known_lists.failing_tests(args.known)
        known_points = known_lists.accepted_bins(args.known)
    except known_lists.ListError as error:
        raise SystemExit(f"coverage: {error}")
    verdicts = []
    data_files = []
    for run in args.runs:
        verdict_file = run / "verdict"
        verdict = verdict_file.read_text().strip().splitlines() if verdict_file.exists() else ["MISSING"]
        reason = "; ".join(verdict[1:3])
        if verdict[0] != "PASS" and "test-" + run.name.removeprefix("unit-") in known:
            reason = "known issue, " + reason
        elif verdict[0] != "PASS":
            problems.append(f"run {run.name} did not pass: {reason or verdict[0]}")
        verdicts.append((run.name, verdict[0], reason))
        if (run / "coverage.dat").is_file():
            data_files.append(run / "coverage.dat")
        else:
            problems.append(f"run {run.name} wrote no coverage data")
    if not data_files:
        raise SystemExit("coverage: no run wrote coverage data")

    # merge and annotate
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data_files],
        ["verilator_coverage", "--write-info", str(args.out / "coverage.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(args.out / "annotated"), "--annotate-all", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise SystemExit(f"coverage: {' '.join(command[:2])} failed: {result.stderr.strip()[:400]}")
    points = parse_points(merged, root)
    if not points:
        raise SystemExit("coverage: the merged data holds no point of rtl/")
    user_points = parse_user_points(merged, root)
    plan = read_plan(args.plan)

    # the runs that hit each cover property
    hit_by = collections.defaultdict(list)
    for data_file in data_files:
        for (label, _), count in parse_user_points(data_file, root).items():
            if count > 0 and data_file.parent.name not in hit_by[label]:
                hit_by[label].append(data_file.parent.name)

    # waivers
    waivers = read_waivers(args.waivers, root)
    waived = {}
    for point in points:
        for index, (path, first, last, _) in enumerate(waivers):
            if point.path == path and first <= point.line <= last:
                waived[point] = index
                break
    for index, waiver in enumerate(waivers):
        if index not in waived.values():
            problems.append(f"waiver {waiver[0]} {waiver[1]}-{waiver[2]} matches no coverage point")

    # figures per unit
    figures = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    gaps = collections.defaultdict(lambda: {"line": [], "branch": [], "kinds": collections.Counter()})
    for point, count in points.items():
        if point in waived or point.kind not in ("line", "branch"):
            continue
        unit = point.path.split("/")[1] if point.path.count("/") > 1 else "."
        for key in (unit, "total"):
            figures[key][point.kind][1] += 1
            figures[key][point.kind][0] += count > 0
        if count == 0:
            gaps[point.path][point.kind].extend(span_lines(point.span) if point.span else [point.line])
            gaps[point.path]["kinds"][point.name] += 1

    report = [f"coverage of rtl/ from {len(data_files)} runs, target {args.target:g}% of line and branch points",
              "line points are statement blocks and the if, else and case arms that Verilator files as lines,",
              "branch points are if/else pairs (an absent else included) and both arms of every ?:,",
              "and a continuous assignment carries no point", ""]
    report.append(f"{'unit':<12}{'line':>22}{'branch':>22}")
    for unit in sorted(figures, key=lambda name: (name == "total", name)):
        cells = []
        for kind in ("line", "branch"):
            hit, total = figures[unit][kind]
            cells.append(f"{percent(hit, total):6.1f}% {hit:>6}/{total:<6}" if total else "-")
        report.append(f"{unit:<12}{cells[0]:>22}{cells[1]:>22}")

    report += ["", "waivers"]
    for index, (path, first, last, reason) in enumerate(waivers):
        count = sum(1 for value in waived.values() if value == index)
        report.append(f"  {path} {first}-{last} ({count} points): {reason}")
    if not waivers:
        report.append("  none")

    measured = {point.path for point in points}
    unmeasured = sorted(path.relative_to(root).as_posix() for path in (root / "rtl").rglob("*.v")
                        if path.relative_to(root).as_posix() not in measured)
    report += ["", "rtl files with no coverage point in these builds"] + [f"  {path}" for path in unmeasured or ["none"]]

    # cover properties, every one must be hit, and every test plan point must have one
    hits = collections.Counter()
    for (label, _), count in user_points.items():
        hits[label] += count
    report += ["", "cover properties (a miss is accepted only in the known-issues list of unhit bins)"]
    for (label, path), count in sorted(user_points.items()):
        note = ""
        if count == 0:
            note = " known issue" if label in known_points else " NOT HIT"
            if label not in known_points:
                problems.append(f"cover property {label} was never hit")
        report.append(f"  {label:<32}{count:>10}  {path}{note}")
    if not user_points:
        report.append("  none")
        problems.append("the merged data holds no cover property")
    report += ["", "test plan cover points"]
    for name, labels in plan:
        missing = [label for label in labels if label not in hits]
        if missing:
            problems.append(f"plan point {name} names cover properties that no build holds: {' '.join(missing)}")
        if labels:
            state = "hit" if all(hits[label] > 0 for label in labels) else "not all hit"
            report.append(f"  {name}: {state}, {sum(hits[label] > 0 for label in labels)} of {len(labels)} bins")
            for label in labels:
                runs = hit_by[label]
                where = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
                report.append(f"    {label:<30}{hits[label]:>10}  {where or 'no run'}")
            continue
        accepted = f"cover-{name}" in known_points
        report.append(f"  {name}: not measured, no cover property{' (known issue)' if accepted else ''}")
        if not accepted:
            problems.append(f"plan point {name} has no cover property")

    report += ["", "runs"] + [f"  {name}: {verdict}{' (' + reason + ')' if reason else ''}"
                              for name, verdict, reason in verdicts]

    report += ["", "uncovered points by file, most first"]
    order = sorted(gaps, key=lambda path: (-sum(gaps[path]["kinds"].values()), path))
    for path in order:
        missing = sum(gaps[path]["kinds"].values())
        kinds = ", ".join(f"{name} {count}" for name, count in gaps[path]["kinds"].most_common())
        report.append(f"  {path}: {missing} points ({kinds})")
        report.append(f"    lines {ranges(gaps[path]['line'] + gaps[path]['branch'])}")

    total = figures["total"]
    for kind in ("line", "branch"):
        value = percent(*total[kind])
        if not total[kind][1]:
            problems.append(f"no {kind} point of rtl/ was measured")
        elif value < args.target:
            problems.append(f"{kind} coverage {value:.1f}% is below the target of {args.target:g}%")
    report += ["", "problems"] + [f"  {problem}" for problem in problems or ["none"]]
    report.append("coverage: " + ("FAIL" if problems else "PASS"))
    (args.out / "report.txt").write_text("\n".join(report) + "\n")

    # console: all but the full gap list
    start = report.index("uncovered points by file, most first")
    end = report.index("problems")
    print("\n".join(report[:start + 1 + min(2 * 10, end - start - 2)]))
    print(f"  full list in {args.out / 'report.txt'}, annotated sources in {args.out / 'annotated'}")
    print("\n".join(report[end - 1:]))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
