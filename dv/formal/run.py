#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL_ROOT = Path(__file__).resolve().parent
STATUS = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def list_tasks(job):
    # A job without a [tasks] section runs once under its own name
    result = subprocess.run(
        ["sby", "--dumptasks", job.name], cwd=job.parent, capture_output=True, text=True,
        check=False,
    )
    if result.returncode != 0:
        raise SystemExit(f"{job.name}: cannot list tasks\n{result.stderr}")
    tasks = result.stdout.split()
    return tasks if tasks else [None]


def run_task(job, task, build, timeout):
    label = f"{job.stem}:{task}" if task else job.stem
    workdir = build / (f"{job.stem}_{task}" if task else job.stem)
    log = build / f"{workdir.name}.log"
    command = ["sby", "-f", "-d", str(workdir), job.name] + ([task] if task else [])
    start = time.monotonic()
    try:
        result = subprocess.run(
            command, cwd=job.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
            text=True, stdin=subprocess.DEVNULL, timeout=timeout, check=False,
        )
        output = result.stdout
        found = STATUS.findall(output)
        status = found[-1][0] if found else "ERROR"
        if result.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        status = "TIMEOUT"
    log.write_text(output)
    return label, status, time.monotonic() - start, log


def main():
    parser = argparse.ArgumentParser(description="Run every formal job and task")
    parser.add_argument("--build", default="build/formal", type=Path)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1500, help="seconds per task")
    parser.add_argument("names", nargs="*", help="job names, all when empty")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("run_formal: sby is not on PATH, no proof was run")
        return 1

    jobs = sorted(FORMAL_ROOT.glob("*.sby"))
    if args.names:
        jobs = [job for job in jobs if job.stem in args.names]
    if not jobs:
        print("run_formal: no formal job found")
        return 1

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    plan = [(job, task) for job in jobs for task in list_tasks(job)]
    print(f"run_formal: {len(plan)} tasks with {args.jobs} in parallel")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda item: run_task(*item, build, args.timeout), plan))

    # An undecided proof counts as a failure
    failed = 0
    for label, status, seconds, log in results:
        state = "PASSED" if status == "PASS" else "FAILED"
        failed += state == "FAILED"
        print(f"{state} {label} {status} {seconds:.0f} s")
        if state == "FAILED":
            print(f"  log: {log}")
    print(f"formal: {len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
