#!/usr/bin/env python3
"""Draws one-line RTL faults and runs each against the test that should catch it."""

import argparse
import collections
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.csv")
TABLE_SIZE = 46
UNITS = os.path.join(ROOT, "dv", "mutants", "units.csv")
MAX_WAIVERS = 2
PROOF_SECONDS = 1800
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
REMOVED_FIELDS = FIELDS + ["reason"]

# Fixed operator list, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("add-to-sub", r"(?<=\w|\)|\]) \+ (?=\w|\()", " - "),
    ("sub-to-add", r"(?<=\w|\)|\]) - (?=\w|\()", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("shift-right-more", r">>> ?(\d+)", None),
]


def mutate(text):
    """Returns (operator, new text) for the first operator that changes the line."""
    for name, pattern, repl in OPERATORS:
        match = re.search(pattern, text)
        if not match:
            continue
        if repl is None:
            amount = int(match.group(1)) + 1
            new = text[: match.start()] + ">>> " + str(amount) + text[match.end() :]
        else:
            new = text[: match.start()] + repl + text[match.end() :]
        if new != text:
            return name, new
    return None


def logic_line(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    skip = ("module", "endmodule", "input", "output", "import", "localparam", "parameter", "logic",
            "typedef", "`", "assert", "cover", "end", "begin", "case", "default")
    return not stripped.startswith(skip)


def read_units():
    with open(UNITS, newline="") as handle:
        return list(csv.DictReader(handle))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffled(lines, seed):
    """Orders candidate lines with shuf, reproducibly from the seed."""
    source = os.path.join(ROOT, "dv", "mutants", "random_source")
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    os.remove(source)
    return [line for line in result.stdout.split("\n") if line]


def read_removed():
    if not os.path.exists(REMOVED):
        return []
    with open(REMOVED, newline="") as handle:
        return list(csv.DictReader(handle))


def draw(args):
    """Adds rows until each kind holds half of the table; rows already drawn stay."""
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows + read_removed()}
    candidates = {"control": [], "datapath": []}
    tests = {}
    for unit in read_units():
        if unit["unit"] not in args.units:
            continue
        tests[unit["unit"]] = unit["test"]
        path = os.path.join(ROOT, unit["file"])
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if logic_line(text) and mutate(text) and (unit["file"], text) not in taken:
                    candidates[unit["kind"]].append("%s|%s|%d" % (unit["unit"], unit["file"], number))
    ids = [int(row["id"]) for row in rows + read_removed()]
    next_id = 1 + max(ids or [0])
    for kind in ("control", "datapath"):
        wanted = args.count // 2 - sum(1 for row in rows if row["kind"] == kind)
        picked = set()
        for pick in shuffled(candidates[kind], args.seed + kind):
            if wanted <= 0:
                break
            unit, path, number = pick.split("|")
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            # A line that occurs twice in its file cannot be found again after an edit
            if (path, text) in picked or len(locate(path, text)) != 1:
                continue
            picked.add((path, text))
            operator, new = mutate(text)
            rows.append({"id": next_id, "unit": unit, "kind": kind, "file": path, "line": number,
                         "operator": operator, "old": text, "new": new, "test": tests[unit]})
            next_id += 1
            wanted -= 1
    write_table(rows)
    print("table holds %d mutants" % len(rows))


def locate(path, text):
    """Line numbers (from 1) at which the exact text stands in a file of the tree."""
    full = os.path.join(ROOT, path)
    if not os.path.exists(full):
        return []
    with open(full) as handle:
        return [number for number, line in enumerate(handle.read().split("\n"), start=1)
                if line == text]


def prune(args):
    """Moves rows whose line is gone to the removed table, and follows lines that moved."""
    rows = read_table()
    removed = read_removed()
    kept = []
    for row in rows:
        found = locate(row["file"], row["old"])
        if int(row["line"]) in found:
            kept.append(row)
            continue
        if len(found) == 1:
            if str(found[0]) != row["line"]:
                print("mutant %s: line moved from %s to %d" % (row["id"], row["line"], found[0]))
                row["line"] = str(found[0])
            kept.append(row)
            continue
        if not found:
            reason = args.reason or "the line is no longer in %s" % row["file"]
        else:
            reason = "the line now occurs %d times in %s and cannot be placed" % (len(found), row["file"])
        print("mutant %s leaves the table: %s" % (row["id"], reason))
        removed.append(dict(row, reason=reason))
    write_table(kept)
    with open(REMOVED, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=REMOVED_FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(removed)
    print("table holds %d mutants, %d removed in all" % (len(kept), len(removed)))


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    for part in ("rtl", "dv/tb", "dv/sim", "dv/tests", "dv/mutants", "scripts"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(dest, part))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "gold", "rtl"))


def apply(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def read_keyed(name, fields):
    path = os.path.join(ROOT, "dv", "mutants", name)
    if not os.path.exists(path):
        return {}
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        if any(not row.get(field) for field in fields):
            raise SystemExit("%s: row %s lacks one of %s" % (name, row, ", ".join(fields)))
    return {row["id"]: row for row in rows}


def prove(dest, row, proof):
    """Runs the equivalence proof of one mutant; only a finished proof that passed counts."""
    source = os.path.join(ROOT, "dv", "mutants", proof)
    workdir = os.path.join(dest, "proof")
    shutil.rmtree(workdir, ignore_errors=True)
    # An eqy script compares the two copies by partitions; a SymbiYosys script runs a
    # hand-written miter of both copies whose invariants the partitions cannot carry
    if proof.endswith(".sby"):
        command = ["sby", "-f", os.path.join(dest, "dv", "mutants", proof), "-d", workdir]
    else:
        command = ["eqy", "-j", str(os.cpu_count() or 1), "-f", source, "-d", workdir]
    try:
        result = subprocess.run(command, cwd=dest, capture_output=True, text=True, timeout=PROOF_SECONDS)
        log = result.stdout + result.stderr
        passed = result.returncode == 0 and "DONE (PASS" in log and os.path.exists(
            os.path.join(workdir, "PASS"))
    except (OSError, subprocess.TimeoutExpired) as error:
        log = "proof did not finish: %s\n" % error
        passed = False
    with open(os.path.join(dest, "proof.log"), "w") as handle:
        handle.write(log)
    return passed


def run(args):
    rows = read_table()
    waived = {key: row["reason"] for key, row in read_keyed("waivers.csv", ("id", "reason")).items()}
    equivalent = read_keyed("equivalent.csv", ("id", "proof", "reason"))
    if len(waived) > MAX_WAIVERS:
        print("mutants: %d waivers, at most %d are allowed" % (len(waived), MAX_WAIVERS))
        return 1
    if len(rows) != TABLE_SIZE and not args.only:
        print("mutants: the table holds %d rows, not %d; run prune and draw" % (len(rows), TABLE_SIZE))
        return 1
    build = os.path.abspath(args.build)
    fail_line = re.compile(args.fail_pattern, re.MULTILINE)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]

    def run_row(row):
        dest = os.path.join(build, "m%s" % row["id"])
        copy_tree(dest)
        if not apply(dest, row):
            return "LINE NOT FOUND"
        env = dict(os.environ, SIM_UNIT=args.sim)
        result = subprocess.run([os.path.join(dest, "scripts", "run_unit_tests.sh"),
                                 os.path.join(dest, "build"), row["test"]],
                                env=env, capture_output=True, text=True)
        log = result.stdout + result.stderr
        with open(os.path.join(dest, "run.log"), "w") as handle:
            handle.write(log)
        if result.returncode == 0 and row["id"] in equivalent:
            state = "proved equivalent" if prove(dest, row, equivalent[row["id"]]["proof"]) \
                else "PROOF FAILED"
        elif result.returncode == 0:
            state = "waived" if row["id"] in waived else "SURVIVED"
        elif sim_logs_match(dest, BUILD_ERROR):
            state = "BUILD ERROR"
        elif "wall-clock limit" in log:
            state = "TIMED OUT"
        elif re.search(r"simulation failed|no TEST PASSED", log) and sim_logs_match(dest, fail_line):
            state = "killed"
        else:
            state = "NO VERDICT"
        shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return state

    # Rows run side by side; each has its own copy of the tree
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        states = list(pool.map(run_row, rows))

    counts = collections.Counter(states)
    for row, state in zip(rows, states):
        print("mutant %s %-17s %s:%s %s -> %s" % (row["id"], state, row["file"], row["line"],
                                                row["old"].strip(), row["new"].strip()))
    broken = counts["BUILD ERROR"] + counts["LINE NOT FOUND"]
    undecided = counts["TIMED OUT"] + counts["NO VERDICT"]
    print("mutants: %d killed, %d proved equivalent, %d survived, %d proofs failed, %d waived, "
          "%d did not build, %d without a verdict" % (counts["killed"], counts["proved equivalent"],
                                                     counts["SURVIVED"], counts["PROOF FAILED"],
                                                     counts["waived"], broken, undecided))
    clean = counts["SURVIVED"] == 0 and broken == 0 and counts["PROOF FAILED"] == 0 and undecided == 0
    return 0 if clean else 1


# Compiler messages in a simulation log: the copy did not build, which is no kill
BUILD_ERROR = re.compile(r"syntax error|%Error-|error: .*(undeclared|unknown|expected)")


def sim_logs_match(dest, pattern):
    """True when a simulation log of the copy holds text that the pattern finds.

    A kill needs the simulator's report of a failed check, an assertion or the watchdog,
    which a wall-clock limit, a crash or a stop from outside does not leave.
    """
    # Line by line, because a mutant that fires an assertion in every cycle can leave a
    # log of many gigabytes
    for folder, _, files in os.walk(os.path.join(dest, "build")):
        for name in files:
            if name == "sim.log":
                with open(os.path.join(folder, name), errors="replace") as handle:
                    if any(pattern.search(line) for line in handle):
                        return True
    return False


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", default="billow")
    draw_parser.add_argument("--count", type=int, default=TABLE_SIZE)
    draw_parser.add_argument("units", nargs="+")
    prune_parser = sub.add_parser("prune")
    prune_parser.add_argument("--reason", help="reason written for every row that leaves")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--fail-pattern", required=True,
                            help="regular expression for a log line of the simulator that reports "
                                 "a failed check, an assertion or a fatal stop")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--only", help="comma-separated ids, to rerun a few rows")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prune":
        prune(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
