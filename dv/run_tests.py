#!/usr/bin/env python3
"""Build and run test lists on one or more simulators and print one tally."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time


def read_list(path, sim):
    tests = []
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
            if build not in BUILDS:
                sys.exit(f"{path}:{number}: unknown build {build}")
            tests.append(dict(sim=sim, top=top, test=test, build=build, seed=int(seed),
                              packets=int(packets)))
    return tests


BUILDS = ("ingress", "egress", "ingress_reduced", "egress_reduced")


def reduced_defines():
    """The reduced sizes, joined for one +define+ option, from the RTL's own list."""
    with open("rtl/adc_reduced.f", encoding="utf-8") as handle:
        words = [line.split("#", 1)[0].strip() for line in handle]
    return "".join(word[len("+define"):] for word in words if word.startswith("+define+"))


def expand(template, **values):
    return [word.format(**values) for word in shlex.split(template)]


def split_top(field):
    """A list's first field is a top module, optionally with its bench folder: tb_ram:ram_macro."""
    top, _, folder = field.partition(":")
    return top, folder or top[3:]


def fields(entry_top, build, work):
    top, folder = split_top(entry_top)
    bench = "dv/tb/files.f" if top == "tb_top" else f"dv/unit/{folder}/files.f"
    define = "ADC_EGRESS" if build.startswith("egress") else "ADC_INGRESS"
    if build.endswith("_reduced"):
        define += reduced_defines()
    # The top level compiles to one very large function, which the C++ compiler takes many
    # minutes to optimize, so it is built without optimization and the units with it.
    optimize = "-O0" if top == "tb_top" else "-O1"
    return dict(top=top, folder=folder, build=build, work=work, bench=bench, define=define, optimize=optimize)


def build_image(args, sim, top, build):
    work = os.path.join(args.out, sim, f"{top.replace(':', '_')}_{build}")
    os.makedirs(work, exist_ok=True)
    command = expand(args.commands[sim][0], **fields(top, build, work))
    log = os.path.join(work, "build.log")
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, check=False)
    if result.returncode == 0:
        drop_objects(os.path.join(work, "obj"))
    return work, result.returncode, log, time.monotonic() - start


def drop_objects(folder):
    """Delete a built image's generated sources and objects, which take gigabytes over a full run."""
    if not os.path.isdir(folder):
        return
    for name in os.listdir(folder):
        if name.endswith((".o", ".a", ".cpp", ".h", ".d", ".gch")):
            os.remove(os.path.join(folder, name))


def test_name(entry):
    return f"{entry['sim']}.{entry['top']}.{entry['test']}.{entry['build']}.{entry['seed']}"


def listed(name, known):
    # A known failure may be listed without the simulator, so that it holds for every one
    return name in known or name.split(".", 1)[1] in known


def run_test(args, work, entry):
    command = expand(args.commands[entry["sim"]][1], test=entry["test"], seed=entry["seed"],
                     packets=entry["packets"], **fields(entry["top"], entry["build"], work))
    log = os.path.join(args.out, "logs", test_name(entry).replace(":", "_") + ".log")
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
    return entry, code, output, time.monotonic() - start, log


def verdict(entry, code, output):
    """A run passes only with exit 0, its own pass line and no failure line."""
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
    parser.add_argument("--sim", nargs=3, action="append", required=True,
                        metavar=("NAME", "BUILD_CMD", "RUN_CMD"))
    parser.add_argument("--list", nargs=2, action="append", required=True,
                        metavar=("SIM", "FILE"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="", help="file of tests allowed to fail")
    args = parser.parse_args()
    args.commands = {name: (build, run) for name, build, run in args.sim}

    tests = []
    for sim, path in args.list:
        if sim not in args.commands:
            sys.exit(f"no commands for simulator {sim}")
        tests += read_list(path, sim)
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)

    # The top-level images and the large unit benches take longest to build, so they start
    # first, and each image's tests start as soon as it is built.
    heavy = ("tb_top", "tb_trk", "tb_dsp", "tb_sem")

    def cost(key):
        top = key[1].split(":", 1)[0]
        return (heavy.index(top) if top in heavy else len(heavy), key)

    images = sorted({(t["sim"], t["top"], t["build"]) for t in tests}, key=cost)
    by_image = {}
    for entry in tests:
        by_image.setdefault((entry["sim"], entry["top"], entry["build"]), []).append(entry)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as builders, \
         concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        builds = {builders.submit(build_image, args, *key): key for key in images}
        futures = []
        for done in concurrent.futures.as_completed(builds):
            key = builds[done]
            work, code, log, seconds = done.result()
            print(f"BUILD {'ok' if code == 0 else 'FAIL'} {' '.join(key)} ({seconds:.0f} s)", flush=True)
            if code != 0:
                with open(log, encoding="utf-8", errors="replace") as handle:
                    print("".join(handle.readlines()[-20:]))
            for entry in by_image[key]:
                if code != 0:
                    name = test_name(entry)
                    if listed(name, known):
                        known_failed += 1
                        print(f"KNOWN {name} (build failed, listed known issue)")
                    else:
                        failed += 1
                        print(f"FAIL {name} (build failed)")
                    continue
                futures.append(runners.submit(run_test, args, work, entry))
        for future in concurrent.futures.as_completed(futures):
            entry, code, output, seconds, log = future.result()
            good, reason = verdict(entry, code, output)
            name = test_name(entry)
            for line in output.splitlines():
                if line.startswith("MEASURE "):
                    print(f"  {name}: {line}")
            if good:
                passed += 1
                print(f"PASS {name} ({seconds:.0f} s)", flush=True)
            elif listed(name, known):
                known_failed += 1
                print(f"KNOWN {name}: {reason} (listed known issue, {log})")
            else:
                failed += 1
                print(f"FAIL {name}: {reason} ({log})")
                print("".join(output.splitlines(True)[-15:]))

    if known_failed:
        print(f"{known_failed} listed known issues failed as expected, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
