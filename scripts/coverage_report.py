#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from Verilator coverage data."""

import argparse
import csv
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--unit", help="build folder of the unit runs")
    parser.add_argument("--top", help="run folder of the top-level harness")
    parser.add_argument("--merged", required=True, help="merged coverage file to write and read")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.csv")
    parser.add_argument("--generated", default="dv/coverage/generated.csv",
                        help="generated constant tables, left out of the gated figure")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.csv")
    parser.add_argument("--file-list", default="rtl/blw.f")
    parser.add_argument("--uncovered", help="write every unhit point to this file")
    parser.add_argument("--status", action="append", default=[], metavar="NAME=FILE",
                        help="exit status of a test runner, which must be 0")
    return parser.parse_args()


def unit_runs(folder):
    # A unit run counts when the runner saw TEST PASSED and the simulation exited with 0
    runs = []
    for name in sorted(os.listdir(folder)):
        tb_dir = os.path.join(folder, name)
        if not os.path.isdir(tb_dir):
            continue
        for seed in sorted(os.listdir(tb_dir)):
            run_dir = os.path.join(tb_dir, seed)
            data = os.path.join(run_dir, "coverage.dat")
            log = os.path.join(run_dir, "sim.log")
            status = os.path.join(run_dir, "status")
            passed = (
                os.path.isfile(log)
                and "TEST PASSED" in open(log, errors="replace").read()
                and os.path.isfile(status)
                and open(status).read().strip() == "0"
            )
            runs.append((f"{name} {seed}", [data], passed and os.path.isfile(data)))
    return runs


def top_runs(folder):
    runs = []
    for name in sorted(os.listdir(folder)):
        run_dir = os.path.join(folder, name)
        if not os.path.isdir(run_dir) or name.startswith("chain_model"):
            continue
        # A test that builds a second model for a reference run leaves a second file
        data = sorted(os.path.join(run_dir, entry) for entry in os.listdir(run_dir)
                      if re.fullmatch(r"coverage(_\d+)?\.dat", entry))
        result = os.path.join(run_dir, "result")
        passed = os.path.isfile(result) and open(result).read().startswith("PASS")
        runs.append((f"top {name}", data, passed and bool(data)))
    return runs


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path, root):
    # Sum every point over instances and parameter sets, keyed by its place in the source
    points = defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text.startswith("C "):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"coverage_report: cannot parse line of {path}: {text[:120]!r}")
            fields = parse_key(match.group(1))
            kind = fields.get("page", "").split("/")[0]
            source = os.path.relpath(os.path.normpath(fields.get("f", "")), root)
            key = (kind, source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            if kind == "v_user":
                key = key + (fields.get("h", ""),)
            points[key] += int(match.group(2))
            if kind in ("v_line", "v_branch"):
                spans[key] = fields.get("S", fields.get("l", "0"))
    return points, spans


def span_lines(span):
    lines = []
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def in_scope(source):
    return source.startswith("rtl/") and not source.startswith("rtl/chk/")


def flatten_file_list(path):
    # Source files of a .f list, with nested lists read relative to their own folder
    files = []
    base = os.path.dirname(path)
    for text in open(path):
        text = text.split("//")[0].strip()
        if not text:
            continue
        if text.startswith("-F ") or text.startswith("-f "):
            files.extend(flatten_file_list(os.path.normpath(os.path.join(base, text[3:].strip()))))
        elif not text.startswith("-") and not text.startswith("+"):
            files.append(os.path.normpath(os.path.join(base, text)))
    return files


def read_exclusions(path, root):
    rules = []
    problems = []
    with open(path, newline="") as handle:
        for number, row in enumerate(csv.DictReader(handle), start=2):
            if None in row:
                problems.append(f"{path}:{number}: too many fields, a reason with a comma must be quoted")
                continue
            source = (row.get("file") or "").strip()
            where = (row.get("line_or_pattern") or "").strip()
            reason = (row.get("reason") or "").strip()
            if not source or not where or not reason:
                problems.append(f"{path}:{number}: an exclusion needs a file, a line or pattern and a reason")
                continue
            if not os.path.isfile(os.path.join(root, source)):
                problems.append(f"{path}:{number}: no file {source}")
                continue
            text = open(os.path.join(root, source)).read().split("\n")
            if re.fullmatch(r"\d+(-\d+)?", where):
                first, _, last = where.partition("-")
                lines = set(range(int(first), int(last or first) + 1))
            elif " ... " in where:
                # From each line that matches the first pattern to the next that matches the second
                start, stop = (re.compile(part) for part in where.split(" ... ", 1))
                lines = set()
                index = 0
                while index < len(text):
                    if start.search(text[index]):
                        first = index
                        while index < len(text) and not stop.search(text[index]):
                            index += 1
                        lines.update(range(first + 1, index + 2))
                    index += 1
            else:
                regex = re.compile(where)
                lines = {index + 1 for index, body in enumerate(text) if regex.search(body)}
            if not lines:
                problems.append(f"{path}:{number}: pattern {where!r} matches no line of {source}")
                continue
            rules.append({"row": number, "file": source, "lines": lines, "reason": reason, "used": 0})
    return rules, problems


GENERATED_HEADER = re.compile(r"^//\s*Generated by (\S+?);")


def read_generated(path, root, listed):
    # A table counts as generated only when its first line names a generator that is in the tree
    tables = {}
    problems = []
    with open(path, newline="") as handle:
        for number, row in enumerate(csv.DictReader(handle), start=2):
            if None in row:
                problems.append(f"{path}:{number}: too many fields, a reason with a comma must be quoted")
                continue
            source = (row.get("file") or "").strip()
            reason = (row.get("reason") or "").strip()
            if not source or not reason:
                problems.append(f"{path}:{number}: a generated table needs a file and a reason")
                continue
            full = os.path.join(root, source)
            if not os.path.isfile(full):
                problems.append(f"{path}:{number}: no file {source}")
                continue
            match = GENERATED_HEADER.match(open(full).readline())
            if not match:
                problems.append(f"{path}:{number}: {source} does not begin with the line naming its generator")
                continue
            if not os.path.isfile(os.path.join(root, match.group(1))):
                problems.append(f"{path}:{number}: generator {match.group(1)} of {source} is not in the tree")
                continue
            tables[source] = (match.group(1), reason)

    # Every generated file of the design must be listed, so that none is counted by accident
    for source in listed:
        if not in_scope(source) or source in tables:
            continue
        full = os.path.join(root, source)
        if os.path.isfile(full) and GENERATED_HEADER.match(open(full).readline()):
            problems.append(f"{source} names a generator but is not listed in {os.path.relpath(path, root)}")
    return tables, problems


def main():
    args = parse_args()
    root = os.path.abspath(args.root)
    failures = []

    # Test runners: a failed test fails coverage too, because CI runs the lists only here
    for item in args.status:
        name, _, path = item.partition("=")
        if not os.path.isfile(path):
            failures.append(f"{name} tests: no exit status, the runner did not finish")
            continue
        status = open(path).read().strip()
        if status != "0":
            failures.append(f"{name} tests: runner exited with {status or 'nothing'}")

    # Runs that count
    runs = []
    for label, folder, finder in (("unit", args.unit, unit_runs), ("top", args.top, top_runs)):
        if folder is None:
            continue
        if not os.path.isdir(folder):
            failures.append(f"{label} runs missing: no folder {folder}")
            continue
        found = finder(folder)
        if not found:
            failures.append(f"{label} runs missing: nothing in {folder}")
        runs.extend(found)
    used = [path for _, data, ok in runs if ok for path in data]
    left_out = [label for label, _, ok in runs if not ok]
    counted = len(runs) - len(left_out)
    print(f"runs: {counted} counted, {len(left_out)} left out because they failed or wrote no data")
    for label in left_out:
        print(f"  left out: {label}")
    if not used:
        print("coverage: FAIL, no coverage data")
        return 1

    # Merge
    if os.path.exists(args.merged):
        os.remove(args.merged)
    merged = subprocess.run(["verilator_coverage", "--write", args.merged] + used, capture_output=True, text=True)
    if merged.returncode != 0 or not os.path.isfile(args.merged):
        print(merged.stdout + merged.stderr)
        print("coverage: FAIL, verilator_coverage could not merge the data")
        return 1
    points, spans = read_points(args.merged, root)

    rules, problems = read_exclusions(os.path.join(root, args.exclusions), root)
    failures.extend(problems)

    def excluded(source, lines):
        for rule in rules:
            if rule["file"] == source and rule["lines"] & set(lines):
                rule["used"] += 1
                return True
        return False

    # Lines: Verilator gives the statements of an if or case arm to its branch point and the
    # rest to line points, so a source line is hit when any point whose span holds it was hit
    line_hits = defaultdict(dict)
    branch_counts = defaultdict(lambda: [0, 0])
    uncovered = []
    excluded_points = 0
    for key, count in points.items():
        kind, source = key[0], key[1]
        if not in_scope(source):
            continue
        if kind in ("v_line", "v_branch"):
            for line in span_lines(spans[key]):
                if excluded(source, [line]):
                    excluded_points += 1
                    continue
                line_hits[source][line] = line_hits[source].get(line, False) or count > 0
        # Verilator gives if and ?: arms branch points but case arms only line points
        if kind == "v_branch" or (kind == "v_line" and key[4] == "case"):
            if excluded(source, [key[2]]):
                excluded_points += 1
                continue
            branch_counts[source][1] += 1
            if count > 0:
                branch_counts[source][0] += 1
            else:
                uncovered.append(f"{source}:{key[2]}: branch {key[4]} never taken")
    for source, lines in line_hits.items():
        for line, hit in lines.items():
            if not hit:
                uncovered.append(f"{source}:{line}: line never run")

    listed = [os.path.relpath(path, root) for path in flatten_file_list(os.path.join(root, args.file_list))]
    generated, problems = read_generated(os.path.join(root, args.generated), root, listed)
    failures.extend(problems)

    # Table per file. The gate applies to the total without the generated tables, and the
    # total with them is printed beside it.
    sources = sorted(set(line_hits) | set(branch_counts))
    total = [0, 0, 0, 0]
    total_all = [0, 0, 0, 0]
    folders = defaultdict(lambda: [0, 0, 0, 0])
    print()
    print(f"{'file':36} {'lines':>15} {'branches':>15}")
    for source in sources:
        line_hit = sum(1 for hit in line_hits[source].values() if hit)
        line_all = len(line_hits[source])
        branch_hit, branch_all = branch_counts[source]
        figures = [line_hit, line_all, branch_hit, branch_all]
        total_all = [a + b for a, b in zip(total_all, figures)]
        mark = "  generated" if source in generated else ""
        print(f"{source:36} {percent(line_hit, line_all):>15} {percent(branch_hit, branch_all):>15}{mark}")
        if source in generated:
            continue
        total = [a + b for a, b in zip(total, figures)]
        folder = os.path.dirname(source)
        folders[folder] = [a + b for a, b in zip(folders[folder], figures)]
    print()
    for folder, figures in sorted(folders.items()):
        print(f"{folder + '/':36} {percent(figures[0], figures[1]):>15} {percent(figures[2], figures[3]):>15}")
    print(f"{'total':36} {percent(total[0], total[1]):>15} {percent(total[2], total[3]):>15}")
    print(f"{'total with generated tables':36} {percent(total_all[0], total_all[1]):>15} "
          f"{percent(total_all[2], total_all[3]):>15}")
    print()
    print("Generated constant tables, left out of the total and its gate:")
    for source, (generator, reason) in sorted(generated.items()):
        print(f"  {source} (by {generator}): {reason}")

    silent = [source for source in listed if in_scope(source) and source not in sources and source not in generated]
    if silent:
        print(f"no coverage points in: {' '.join(silent)}")
    print(f"exclusions: {len(rules)} rules, {excluded_points} points excluded")
    for rule in rules:
        if rule["used"] == 0:
            failures.append(f"exclusion on line {rule['row']} of {args.exclusions} matches no coverage point")

    if total[1] == 0 or 100.0 * total[0] / total[1] < LINE_TARGET:
        failures.append(f"line coverage {percent(total[0], total[1])} is below {LINE_TARGET:.0f}%")
    if total[3] == 0 or 100.0 * total[2] / total[3] < BRANCH_TARGET:
        failures.append(f"branch coverage {percent(total[2], total[3])} is below {BRANCH_TARGET:.0f}%")

    # Cover points of the test plan
    user_hits = defaultdict(int)
    for key, count in points.items():
        if key[0] == "v_user":
            user_hits[key[4]] += count
    # Points that no test reaches yet are listed with a reason, and they still fail
    known = {}
    known_path = os.path.join(root, "dv", "coverage", "known_unhit.csv")
    if os.path.exists(known_path):
        with open(known_path, newline="") as handle:
            for row in csv.DictReader(handle):
                if not row.get("reason", "").strip():
                    failures.append(f"known unhit point {row['id']} has no reason")
                known[row["id"].strip()] = row.get("reason", "").strip()

    print()
    with open(os.path.join(root, args.cover_points), newline="") as handle:
        for row in csv.DictReader(handle):
            name = row["cover"].strip()
            if name not in user_hits:
                failures.append(f"cover point {row['id']}: {name} is not in the coverage data")
                print(f"cover {row['id']:28} {name:32} not compiled")
                continue
            hits = user_hits[name]
            print(f"cover {row['id']:28} {name:32} {hits}")
            if hits == 0 and row["id"] in known:
                print(f"KNOWN UNHIT {row['id']}: {known[row['id']]}")
                failures.append(f"cover point {row['id']} ({row['point']}) never hit, listed as known")
            elif hits == 0:
                failures.append(f"cover point {row['id']} ({row['point']}) never hit")
            elif row["id"] in known:
                print(f"NOTE {row['id']} is listed as known unhit but was hit")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(sorted(uncovered, key=sort_key)) + "\n")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def percent(hit, count):
    if count == 0:
        return "-"
    return f"{100.0 * hit / count:5.1f}% {hit}/{count}"


def sort_key(text):
    source, line, _ = text.split(":", 2)
    return (source, int(line))


if __name__ == "__main__":
    sys.exit(main())
