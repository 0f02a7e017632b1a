#!/usr/bin/env python3
"""Build and run the test lists on one simulator and print the tally."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time


def read_lists(paths):
    tests = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) == 4:
                    words.insert(0, "tb_top")
                if len(words) != 5:
                    sys.exit(f"{path}:{number}: expected 4 or 5 fields, got {len(words)}")
                top, test, build, seed, packets = words
                if build not in ("ingress", "egress"):
                    sys.exit(f"{path}:{number}: unknown build {build}")
                tests.append(dict(top=top, test=test, build=build, seed=int(seed),
                                  packets=int(packets)))
    return tests


def expand(template, **values):
    return [word.format(**values) for word in shlex.split(template)]


def split_top(field):
    """A list's first field is a top module, optionally with its bench folder: tb_ram:ram_macro."""
    top, _, folder = field.partition(":")
    return top, folder or top[3:]


def bench_list(field):
    top, folder = split_top(field)
    return "dv/tb/files.f" if top == "tb_top" else f"dv/unit/{folder}/files.f"


def build_image(args, top, build):
    work = os.path.join(args.out, f"{top.replace(':', '_')}_{build}")
    os.makedirs(work, exist_ok=True)
    command = expand(args.build_cmd, top=split_top(top)[0], build=build, work=work, bench=bench_list(top),
                     define="ADC_EGRESS" if build == "egress" else "ADC_INGRESS")
    log = os.path.join(work, "build.log")
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                check=False)
    return work, result.returncode, log


def run_test(args, work, entry):
    name = f"{entry['test']}.{entry['build']}.{entry['seed']}"
    command = expand(args.run_cmd, top=split_top(entry["top"])[0], build=entry["build"],
                     work=work,
                     bench=bench_list(entry["top"]),
                     define="ADC_EGRESS" if entry["build"] == "egress" else "ADC_INGRESS",
                     test=entry["test"], seed=entry["seed"], packets=entry["packets"])
    log = os.path.join(args.out, "logs", f"{entry['top'].replace(':', '_')}.{name}.log")
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=args.timeout, check=False)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n" + output)
    return name, entry, code, output, time.monotonic() - start, log


def verdict(entry, code, output):
    """A run passes only with exit 0, its own PASS line and no FAIL or error line."""
    if code != 0:
        return False, f"exit code {code}"
    top = split_top(entry["top"])[0]
    if top == "tb_top":
        wanted = re.compile(rf"^TEST {re.escape(entry['test'])} PASS\s*$", re.M)
    else:
        wanted = re.compile(rf"^{re.escape(top)}: (\d+) passed, 0 failed\s*$", re.M)
    if re.search(r"^TEST \S+ FAIL|%Error|%Fatal|[Aa]ssertion \S+ failed", output, re.M):
        return False, "failure reported in log"
    match = wanted.search(output)
    if not match:
        return False, "no pass line"
    if top != "tb_top" and int(match.group(1)) == 0:
        return False, "unit test ran no check"
    return True, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--out", required=True)
    parser.add_argument("--build-cmd", required=True)
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="", help="file of tests allowed to fail")
    args = parser.parse_args()

    tests = read_lists(args.lists)
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)

    images = sorted({(t["top"], t["build"]) for t in tests})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(4, args.jobs)) as pool:
        for (top, build), (work, code, log) in zip(
                images, pool.map(lambda key: build_image(args, *key), images)):
            built[(top, build)] = (work, code, log)
            if code != 0:
                print(f"BUILD FAIL {top} {build} (see {log})")
                with open(log, encoding="utf-8", errors="replace") as handle:
                    print("".join(handle.readlines()[-20:]))

    passed = failed = known_failed = 0
    futures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for entry in tests:
            work, code, log = built[(entry["top"], entry["build"])]
            if code != 0:
                name = f"{entry['top']}.{entry['test']}.{entry['build']}.{entry['seed']}"
                if name in known:
                    known_failed += 1
                    print(f"KNOWN {name} (build failed)")
                else:
                    failed += 1
                    print(f"FAIL {name} (build failed)")
                continue
            futures.append(pool.submit(run_test, args, work, entry))
        for future in futures:
            name, entry, code, output, seconds, log = future.result()
            good, reason = verdict(entry, code, output)
            for line in output.splitlines():
                if line.startswith("MEASURE "):
                    print(f"  {entry['top']}.{name}: {line}")
            full = f"{entry['top']}.{name}"
            if good:
                passed += 1
                print(f"PASS {full} ({seconds:.0f} s)")
            elif full in known:
                known_failed += 1
                print(f"KNOWN {full}: {reason} (listed known issue, {log})")
            else:
                failed += 1
                print(f"FAIL {full}: {reason} ({log})")
                print("".join(output.splitlines(True)[-15:]))

    if known_failed:
        print(f"{known_failed} listed known issues failed as expected")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
