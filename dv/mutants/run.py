#!/usr/bin/env python3
"""Run every mutant of the table on its own copy of the RTL against the test that must catch it."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import expand, fields, verdict  # noqa: E402

MARKED = ("equivalent", "waived")


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    header = None
    rows = []
    for index, line in enumerate(lines):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        if len(fields) != len(header):
            sys.exit(f"{path}:{index + 1}: expected {len(header)} fields, got {len(fields)}")
        row = dict(zip(header, fields))
        row["index"] = index
        rows.append(row)
    return lines, header, rows


def test_entry(text):
    top, test, build, seed, packets = text.split()
    return dict(top=top, test=test, build=build, seed=int(seed), packets=int(packets))


def run_job(args, name, row):
    """Build and run one copy. Returns killed, survived, gone, no-build or timeout, and a note."""
    folder = os.path.join(args.out, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, "work"))
    for tree in ("rtl", "dv"):
        shutil.copytree(os.path.join(args.out, "source", tree), os.path.join(folder, tree))

    # Plant the fault where the drawn text is. A line that has only moved is found again by
    # its text, and where the text occurs several times, by the occurrence nearest the drawn
    # line, as long as no other occurrence is as near.
    entry = test_entry(row["test"])
    moved = ""
    if row.get("new") is not None:
        path = os.path.join(folder, row["file"])
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            same = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
            nearest = sorted(same, key=lambda line: abs(line - number))
            if not nearest or (len(nearest) > 1 and
                               abs(nearest[0] - number) == abs(nearest[1] - number)):
                return "gone", f"{row['file']}:{number} no longer reads as drawn"
            number = nearest[0]
            moved = f", line now {number}"
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))

    values = dict(fields(entry["top"], entry["build"], "work"), test=entry["test"],
                  seed=entry["seed"], packets=entry["packets"])
    steps = [("build", expand(args.build_cmd, **values)), ("run", expand(args.run_cmd, **values))]
    for step, command in steps:
        log = os.path.join(folder, f"{step}.log")
        try:
            result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                    timeout=args.timeout, check=False)
            output, code = result.stdout + result.stderr, result.returncode
        except subprocess.TimeoutExpired:
            output, code = None, None
        with open(log, "w", encoding="utf-8") as handle:
            handle.write(" ".join(command) + "\n" + (output or "wall-clock time-out\n"))
        if output is None:
            return "timeout", f"{step} ran past {args.timeout} s ({log})"
        if step == "build" and code != 0:
            return "no-build", f"build failed ({log})"

    if not args.keep:
        shutil.rmtree(os.path.join(folder, "work", "obj"), ignore_errors=True)
    good, reason = verdict(entry, code, output)
    return ("survived", log + moved) if good else ("killed", f"{reason}{moved} ({log})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--out", required=True)
    parser.add_argument("--build-cmd", required=True)
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--keep", action="store_true", help="keep the simulator build folders")
    parser.add_argument("--record", action="store_true", help="write the results to the table")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    lines, header, rows = read_table(args.table)
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    marked = [row for row in chosen if row["status"].startswith(MARKED)]
    pending = [row for row in chosen if not row["status"].startswith(MARKED)]

    # One snapshot of the sources for every copy, in case they change during the run
    shutil.rmtree(os.path.join(args.out, "source"), ignore_errors=True)
    for tree in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, tree), os.path.join(args.out, "source", tree),
                        ignore=shutil.ignore_patterns("__pycache__"))

    # Unchanged copies first, because a kill means nothing on a test that fails anyway
    tests = sorted({row["test"] for row in pending})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(zip(tests, pool.map(
            lambda test: run_job(args, "base_" + test.split()[0].replace(":", "_") + "_"
                                 + test.split()[2], {"test": test}), tests)))
    broken = {test for test, (status, _) in baseline.items() if status != "survived"}
    for test in sorted(broken):
        print(f"BASELINE FAIL {test}: {baseline[test][0]} {baseline[test][1]}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_job, args, row["id"], row)
                   for row in pending if row["test"] not in broken}
        results = {name: future.result() for name, future in futures.items()}

    tally = {}
    report = []
    for row in chosen:
        if row in marked:
            status = next(mark for mark in MARKED if row["status"].startswith(mark))
            note = row["status"][len(status):].lstrip(": ")
        elif row["test"] in broken:
            status, note = "no-baseline", f"{row['test']} fails without the mutant"
        else:
            status, note = results[row["id"]]
        tally[status] = tally.get(status, 0) + 1
        report.append((row, status))
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {status}: {note}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "results.tsv"), "w", encoding="utf-8") as handle:
        for row, status in report:
            handle.write(f"{row['id']}\t{status}\n")
    if args.record:
        column = header.index("status")
        for row, status in report:
            if row not in marked:
                fields = lines[row["index"]].split("\t")
                fields[column] = status
                lines[row["index"]] = "\t".join(fields)
        with open(args.table, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))

    print(f"{tally.get('killed', 0)} killed, {tally.get('survived', 0)} survived")
    others = {key: value for key, value in tally.items() if key not in ("killed", "survived")}
    if others:
        print(", ".join(f"{value} {key}" for key, value in sorted(others.items())))
    failing = {key for key in tally if key not in ("killed",) + MARKED}
    if tally.get("waived", 0) > 2:
        print("more than two rows are waived")
        failing.add("waived")
    return 1 if failing or broken or not chosen else 0


if __name__ == "__main__":
    sys.exit(main())
