#!/usr/bin/env python3
"""Merge the coverage files of the test runs per build, apply the exclusions and check the goals."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
# Builds judged against the goals. The reduced builds of the unit tests count toward the RTL
# cover properties and are shown for information, but have no covergroups and no goal.
JUDGED = ("ingress", "egress")
INFO_KEYS = ("TN", "SF", "FN", "FNDA", "FNF", "FNH", "DA", "LF", "LH", "BRDA", "BRF", "BRH")


class Failure(Exception):
    pass


def read_exclusions(path):
    """Each line: file PATH REASON, or cover BUILD NAME REASON (BUILD is a build or 'all')."""
    files, covers = [], []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 3)
            if words[0] == "file" and len(words) >= 3:
                files.append(dict(where=f"{path}:{number}", pattern=words[1], reason=" ".join(words[2:]), used=0))
            elif words[0] == "cover" and len(words) == 4:
                covers.append(dict(where=f"{path}:{number}", build=words[1], name=words[2], reason=words[3], used=0))
            else:
                raise Failure(f"{path}:{number}: not an exclusion: {line}")
    return files, covers


def read_points(path):
    """Cover points the plan requires: a bin name or pattern, then its description."""
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 1)
            if len(words) != 2:
                raise Failure(f"{path}:{number}: expected a bin name and a description")
            points.append(tuple(words))
    return points


def read_known(path):
    if not path or not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {line.split("#", 1)[0].strip() for line in handle} - {""}


def run_log(out, entry):
    return os.path.join(out, "logs", run_tests.test_name(entry).replace(":", "_") + ".log")


def check_run(out, entry, known):
    """A listed run must have left its log with a pass verdict. A listed known failure may fail,
    and its coverage file then counts only if the run got as far as writing it."""
    name = run_tests.test_name(entry)
    log = run_log(out, entry)
    if not os.path.isfile(log):
        return f"{name}: no run log {log}"
    with open(log, encoding="utf-8", errors="replace") as handle:
        output = handle.read().split("\n", 1)[-1]
    good, reason = run_tests.verdict(entry, 0, output)
    if good or run_tests.listed(name, known):
        return ""
    return f"{name}: {reason} ({log})"


def coverage_files(out, lists, known):
    """The coverage file of every listed run, by build. A missing file, a missing log or a run
    without its pass line fails the stage unless the test is a listed known failure."""
    by_build = collections.defaultdict(list)
    problems = []
    for path in lists:
        for entry in run_tests.read_list(path, "verilator"):
            work = os.path.join(out, "verilator", f"{entry['top'].replace(':', '_')}_{entry['build']}")
            name = os.path.join(work, f"{entry['test']}.{entry['seed']}.dat")
            test = run_tests.test_name(entry)
            problem = check_run(out, entry, known)
            if problem:
                problems.append(problem)
            elif os.path.isfile(name) and os.path.getsize(name) > 0:
                if run_tests.listed(test, known):
                    print(f"coverage of {test} counted (listed known failure whose run wrote its file)")
                by_build[entry["build"]].append(name)
            elif run_tests.listed(test, known):
                print(f"no coverage from {test} (listed known failure)")
            else:
                problems.append(f"{test}: missing coverage file {name}")
    if problems:
        raise Failure("runs without a usable result:\n  " + "\n  ".join(problems))
    absent = [build for build in JUDGED if not by_build.get(build)]
    if absent:
        raise Failure(f"no coverage files for the build {', '.join(absent)}")
    return by_build


def parse_point(key, where):
    """A point key of the coverage database is a list of \\x01name\\x02value fields."""
    fields = {}
    for item in key.split("\x01")[1:]:
        name, sep, value = item.partition("\x02")
        if not sep:
            raise Failure(f"{where}: unparsed field {item!r}")
        fields[name] = value
    return fields


def read_database(path):
    """Covergroup bins and RTL cover properties with their counts."""
    bins = collections.Counter()
    covers = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = pattern.match(line)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            fields = parse_point(match.group(1), f"{path}:{number}")
            kind = fields.get("t")
            if kind == "covergroup":
                bins[fields["h"]] += int(match.group(2))
            elif kind == "user" and fields.get("f", "").startswith("rtl/"):
                covers[f"{os.path.basename(fields['f'])}:{fields['o']}"] += int(match.group(2))
            elif kind not in ("line", "branch", "user"):
                raise Failure(f"{path}:{number}: unknown point type {kind}")
    return bins, covers


def read_info(path):
    """Line and branch counts of the RTL from the LCOV file: {file: (lines, branches)}."""
    result = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line == "end_of_record":
                current = None
                continue
            key, sep, value = line.partition(":")
            if not sep or key not in INFO_KEYS:
                raise Failure(f"{path}:{number}: unparsed line")
            if key == "SF":
                current = result.setdefault(value, ({}, {}))
            elif key == "DA":
                line_no, count = value.split(",")[:2]
                current[0][int(line_no)] = max(current[0].get(int(line_no), 0), int(count))
            elif key == "BRDA":
                line_no, block, branch, taken = value.split(",")
                hits = 0 if taken == "-" else int(taken)
                current[1][(int(line_no), block, branch)] = hits
    return {name: counts for name, counts in result.items() if name.startswith("rtl/")}


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_build(build, dats, args, file_exclusions, cover_exclusions, points, log):
    """Writes the build's report and returns its failures and RTL cover property counts. A build
    outside JUDGED is shown for information: its figures and bins are listed, not judged."""
    judged = build in JUDGED
    failures = []
    work = os.path.join(args.out, build)
    os.makedirs(work, exist_ok=True)
    merged = os.path.join(work, "merged.dat")
    info = os.path.join(work, "merged.info")

    # The merge skips lines it cannot read, so every run's file is checked first
    for name in dats:
        read_database(name)
    for command in (["verilator_coverage", "--write", merged] + dats,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", os.path.join(work, "annotated"), "--annotate-min", "1", merged]):
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            raise Failure(f"{' '.join(command[:2])} failed:\n{result.stdout}{result.stderr}")

    files = read_info(info)
    bins, covers = read_database(merged)
    if not files:
        raise Failure(f"{build}: no RTL lines in {merged}")
    if judged and not bins:
        raise Failure(f"{build}: no covergroup bins in {merged}")

    title = "" if judged else ", for information only (no goal, no cover points)"
    log(f"\n== {build}: {len(dats)} runs{title} ==\n")
    log(f"{'File':32} {'Lines':>14} {'Branches':>14}  Note")
    totals = [0, 0, 0, 0]
    missed = []
    for name in sorted(files):
        lines, branches = files[name]
        rule = next((rule for rule in file_exclusions if fnmatch.fnmatch(name, rule["pattern"])), None)
        counts = (sum(1 for c in lines.values() if c), len(lines), sum(1 for c in branches.values() if c), len(branches))
        note = ""
        if rule:
            rule["used"] += 1
            note = f"excluded ({rule['where']})"
        else:
            totals = [a + b for a, b in zip(totals, counts)]
            missed += [f"{name}:{n}" for n, c in sorted(lines.items()) if not c]
            missed += [f"{name}:{n} branch {b}" for (n, _, b), c in sorted(branches.items()) if not c]
        log(f"{name:32} {counts[0]:6}/{counts[1]:<7} {counts[2]:6}/{counts[3]:<7}  {note}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    log(f"{'Total':32} {totals[0]:6}/{totals[1]:<7} {totals[2]:6}/{totals[3]:<7}")
    log(f"COVERAGE {build} lines {line_pct:.1f}% ({totals[0]}/{totals[1]}) "
        f"branches {branch_pct:.1f}% ({totals[2]}/{totals[3]}){'' if judged else ' (information)'}")
    with open(os.path.join(work, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    if judged:
        if line_pct < LINE_GOAL:
            failures.append(f"{build}: line coverage {line_pct:.1f}% is below {LINE_GOAL:.0f}%")
        if branch_pct < BRANCH_GOAL:
            failures.append(f"{build}: branch coverage {branch_pct:.1f}% is below {BRANCH_GOAL:.0f}%")

    # Covergroup bins. Only the plan's bins of a judged build must be hit; the others are shown.
    required = set()
    if judged:
        for pattern, _ in points:
            matched = fnmatch.filter(bins, pattern)
            if not matched:
                failures.append(f"{build}: required cover point {pattern} is not in the coverage database")
            required.update(matched)
    log(f"\n{'Covergroup bin':64} {'Hits':>9}  Note")
    for name in sorted(bins):
        count = bins[name]
        rule = find_rule(cover_exclusions, build, name) if name in required else None
        note = ""
        if name not in required:
            note = "information"
        elif rule:
            rule["used"] += 1
            note = f"excluded ({rule['where']})" + (", hit" if count else "")
        elif count == 0:
            failures.append(f"{build}: cover point {name} was never hit")
            note = "UNHIT"
        log(f"{name:64} {count:9}  {note}")
    if not bins:
        log("(none: the runs of this build have no covergroups)")
    return failures, covers


def find_rule(rules, build, name):
    return next((rule for rule in rules if rule["build"] in (build, "all") and fnmatch.fnmatch(name, rule["name"])), None)


def check_rtl_covers(by_build, cover_exclusions, log):
    """An RTL cover property must be hit in one build at least, reduced ones included, because
    most units are built alike and a cover property names an event of the design, not a size."""
    failures = []
    builds = sorted(by_build)
    log("\nRTL cover properties over every build")
    log(f"{'RTL cover property':52} " + " ".join(f"{build:>15}" for build in builds) + f" {'Total':>9}  Note")
    names = sorted(set().union(*by_build.values()))
    if not names:
        failures.append("no RTL cover property in any coverage file")
    for name in names:
        counts = [by_build[build].get(name, 0) for build in builds]
        count = sum(counts)
        rule = find_rule(cover_exclusions, "all", name)
        note = ""
        if rule:
            rule["used"] += 1
            note = f"excluded ({rule['where']})" + (", hit" if count else "")
        elif count == 0:
            failures.append(f"RTL cover property {name} was never hit")
            note = "UNHIT"
        log(f"{name:52} " + " ".join(f"{c:15}" for c in counts) + f" {count:9}  {note}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="output folder of the test runner")
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", action="append", required=True, help="test list that was run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known", default="", help="file of tests allowed to fail")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    report = open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8")

    def log(text):
        print(text)
        report.write(text + "\n")

    try:
        file_exclusions, cover_exclusions = read_exclusions(args.exclusions)
        points = read_points(args.points)
        by_build = coverage_files(args.runs, args.list, read_known(args.known))
        failures = []
        rtl_covers = {}
        for build in sorted(by_build, key=lambda build: (build not in JUDGED, build)):
            found, rtl_covers[build] = report_build(build, by_build[build], args, file_exclusions, cover_exclusions,
                                                    points, log)
            failures += found
        failures += check_rtl_covers(rtl_covers, cover_exclusions, log)
        for rule in file_exclusions + cover_exclusions:
            if not rule["used"]:
                failures.append(f"{rule['where']}: exclusion matches nothing")
    except (Failure, OSError, ValueError, KeyError, UnicodeDecodeError) as error:
        log(f"COVERAGE FAIL: {error}")
        return 1
    for failure in failures:
        log(f"FAIL {failure}")
    log(f"coverage {'FAIL' if failures else 'PASS'} (report in {os.path.join(args.out, 'report.txt')})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
