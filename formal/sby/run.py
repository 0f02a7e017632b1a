#!/usr/bin/env python3
"""Run the SymbiYosys tasks side by side and fail unless every one passes."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import tempfile
import time

HERE = pathlib.Path(__file__).resolve().parent

# File and task of every proof, in the order of the report
TASKS = [
    ("trk.sby", "order"),
    ("trk.sby", "loss"),
    ("trk.sby", "turn"),
    ("trk.sby", "progress"),
    ("trk.sby", "expiry"),
    ("trk.sby", "cover"),
    ("sem.sby", "owner"),
    ("sem.sby", "cover"),
]


def run_task(sby_file, task, out, timeout):
    workdir = out / f"{pathlib.Path(sby_file).stem}_{task}"
    log = out / f"{pathlib.Path(sby_file).stem}_{task}.log"
    start = time.monotonic()
    # yosys-abc needs a writable TMPDIR
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", tempfile.gettempdir()))
    with open(log, "w") as handle:
        try:
            result = subprocess.run(
                ["sby", "-f", "-d", str(workdir), sby_file, task],
                cwd=HERE, stdout=handle, stderr=subprocess.STDOUT, env=env, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NONE"
    if code is None:
        status = "TIMEOUT"
    elif code != 0 and status == "PASS":
        status = f"ERROR({code})"
    return sby_file, task, status, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=480)
    parser.add_argument("tasks", nargs="*", help="file:task pairs, all by default")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    tasks = TASKS
    if args.tasks:
        tasks = [(name.split(":")[0] + ".sby", name.split(":")[1]) for name in args.tasks]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, f, t, out, args.timeout) for f, t in tasks]
        results = [future.result() for future in futures]

    failed = 0
    for sby_file, task, status, seconds, log in results:
        print(f"{pathlib.Path(sby_file).stem}:{task:10s} {status:8s} {seconds:6.0f} s  {log}")
        if status != "PASS":
            failed += 1
    print(f"{len(results) - failed} of {len(results)} proofs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
