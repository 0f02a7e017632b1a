#!/usr/bin/env python3
"""Run the SymbiYosys tasks side by side and fail unless every one passes."""

import argparse
import concurrent.futures
import os
import pathlib
import signal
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
    ("trk.sby", "order_wide"),
    ("trk.sby", "loss_wide"),
    ("trk.sby", "turn_wide"),
    ("trk.sby", "retag"),
    ("trk.sby", "progress"),
    ("trk.sby", "progress_domains"),
    ("trk.sby", "expiry"),
    ("trk.sby", "cover"),
    ("trk.sby", "cover_wide"),
    ("trk.sby", "cover_retag"),
    ("trk.sby", "cover_response"),
    ("sem.sby", "owner"),
    ("sem.sby", "cover"),
]

# Tasks that take minutes
LONG = {("trk.sby", "loss"), ("trk.sby", "order"), ("trk.sby", "turn"), ("trk.sby", "retag"),
        ("trk.sby", "expiry"), ("trk.sby", "progress_domains")}


def stop(proc, workdir):
    # sby stops its solvers on SIGTERM, but a solver started in a process group of its own can
    # outlive it, so any process still working in the task's folder is ended as well.
    proc.terminate()
    try:
        proc.wait(timeout=30)
    except subprocess.TimeoutExpired:
        proc.kill()
        proc.wait()
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            cwd = pathlib.Path(os.readlink(entry / "cwd"))
        except OSError:
            continue
        if cwd == workdir or workdir in cwd.parents:
            try:
                os.kill(int(entry.name), signal.SIGKILL)
            except OSError:
                pass


def run_task(sby_file, task, out, timeout):
    workdir = out / f"{pathlib.Path(sby_file).stem}_{task}"
    log = out / f"{pathlib.Path(sby_file).stem}_{task}.log"
    start = time.monotonic()
    # yosys-abc needs a writable TMPDIR
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", tempfile.gettempdir()))
    with open(log, "w") as handle:
        proc = subprocess.Popen(
            ["sby", "-f", "-d", str(workdir), sby_file, task],
            cwd=HERE, stdout=handle, stderr=subprocess.STDOUT, env=env)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            code = None
            stop(proc, workdir)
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
    parser.add_argument("--known", default="", help="file of checks allowed to fail")
    parser.add_argument("tasks", nargs="*", help="file:task pairs, all by default")
    args = parser.parse_args()

    # Proofs that end in FAIL because of an open RTL issue, named formal.FILE.TASK
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    tasks = TASKS
    if args.tasks:
        tasks = [(name.split(":")[0] + ".sby", name.split(":")[1]) for name in args.tasks]

    # The longest tasks start first, so that they do not run alone at the end
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        start_order = sorted(tasks, key=lambda item: item not in LONG)
        futures = {item: pool.submit(run_task, *item, out, args.timeout) for item in start_order}
        results = [futures[item].result() for item in tasks]

    # A listed proof counts only when it fails with a counterexample. A time-out, an error or
    # an unexpected pass still needs a look, so those fail the stage.
    passed = failed = known_failed = 0
    for sby_file, task, status, seconds, log in results:
        name = f"formal.{pathlib.Path(sby_file).stem}.{task}"
        note = ""
        if name in known and status == "FAIL":
            known_failed += 1
            note = "  (listed known issue)"
        elif name in known:
            failed += 1
            note = "  (listed as failing, remove it from the list)" if status == "PASS" else ""
        elif status == "PASS":
            passed += 1
        else:
            failed += 1
        print(f"{pathlib.Path(sby_file).stem}:{task:16s} {status:8s} {seconds:6.0f} s  {log}{note}")
    print(f"{passed} passed, {failed} failed")
    if known_failed:
        print(f"{known_failed} listed known issues failed as expected, not counted")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
