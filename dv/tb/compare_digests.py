#!/usr/bin/env python3
"""Compare the port digests of two top-level test runs, test by test."""

import argparse
import os
import re
import sys

DIGEST = re.compile(r"MEASURE port_digest (\S+)\s*$")
PREFIXED = re.compile(r"^\s*(\S+): MEASURE port_digest (\S+)\s*$")
TALLIED = re.compile(r"^(PASS|FAIL|KNOWN) (\S+?):? ")
RESULT = re.compile(r"^TEST \S+ (PASS|FAIL)\b")


def is_top_level(name):
    # Log names are simulator.top.test.build.seed, and only the top-level bench prints a digest
    parts = name.split(".")
    return len(parts) == 5 and parts[1] == "tb_top"


def read_log(path):
    digests = []
    result = "no result line"
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = DIGEST.search(line)
            if match:
                digests.append(match.group(1))
            match = RESULT.match(line)
            if match:
                result = match.group(1)
    return digests, result


def read_folder(folder):
    """Every test log below a folder given to `make test-one` as OUT, or its one/ or logs/ folder."""
    runs = {}
    for root, _, files in os.walk(folder):
        if os.path.basename(root) != "logs":
            continue
        for file in files:
            if not file.endswith(".log"):
                continue
            name = file[: -len(".log")]
            if is_top_level(name):
                if name in runs:
                    sys.exit(f"{folder}: test {name} has two logs")
                runs[name] = read_log(os.path.join(root, file))
    return runs


def read_output(path):
    """The printed output of `make test-one`, or one test's own log."""
    runs = {}
    results = {}
    single = []
    result = "no result line"
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = PREFIXED.match(line)
            if match:
                runs.setdefault(match.group(1), [])
                runs[match.group(1)].append(match.group(2))
                continue
            match = TALLIED.match(line)
            if match:
                results[match.group(2)] = match.group(1)
                continue
            match = DIGEST.search(line)
            if match:
                single.append(match.group(1))
            match = RESULT.match(line)
            if match:
                result = match.group(1)
    # The tally prints the end of a failing log as it is, digest line included
    if single and not runs:
        return {os.path.splitext(os.path.basename(path))[0]: (single, result)}
    for name in results:
        runs.setdefault(name, [])
    return {name: (digests, results.get(name, "no result line")) for name, digests in runs.items() if is_top_level(name)}


def read_run(path):
    if os.path.isdir(path):
        return read_folder(path)
    if os.path.isfile(path):
        return read_output(path)
    sys.exit(f"{path}: no such folder or file")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("first", help="run folder, or a file of printed output or one log")
    parser.add_argument("second", help="run folder, or a file of printed output or one log")
    args = parser.parse_args()

    first = read_run(args.first)
    second = read_run(args.second)
    if not first and not second:
        print("no top-level test found in either run")
        return 1

    # A single log on each side is compared whatever the two files are called
    if len(first) == 1 and len(second) == 1 and os.path.isfile(args.first) and os.path.isfile(args.second):
        second = {next(iter(first)): next(iter(second.values()))}

    counts = dict(equal=0, different=0, missing=0)
    for name in sorted(set(first) | set(second)):
        sides = []
        for run in (first, second):
            digests, result = run.get(name, ([], "not run"))
            sides.append((digests, result))
        problem = ""
        for label, (digests, result) in zip(("first", "second"), sides):
            if len(digests) == 0:
                problem = f"missing in the {label} run ({result})"
            elif len(digests) > 1:
                problem = f"{len(digests)} digests in the {label} run"
        if problem:
            verdict = "missing"
            text = problem
        elif sides[0][0] == sides[1][0]:
            verdict = "equal"
            text = sides[0][0][0]
        else:
            verdict = "different"
            text = f"{sides[0][0][0]} {sides[1][0][0]}"
        if sides[0][1] != sides[1][1] and not problem:
            text += f" (results {sides[0][1]} and {sides[1][1]})"
        counts[verdict] += 1
        print(f"{verdict:9} {name} {text}")

    print(f"{counts['equal']} equal, {counts['different']} different, {counts['missing']} missing")
    return 1 if counts["different"] or counts["missing"] else 0


if __name__ == "__main__":
    sys.exit(main())
