#!/usr/bin/env python3
"""Run every task of the proofs in formal/ and report one line per task."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODE_NAMES = {"prove": "k-induction", "bmc": "bounded", "cover": "cover", "live": "liveness"}


def read_tasks(job):
    """Task names of a .sby file with the mode and depth each one runs."""
    section = None
    names = []
    options = {}
    for line in job.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            section = heading.group(1)
            continue
        if section == "tasks":
            names.append(line.split()[0])
        elif section == "options":
            match = re.fullmatch(r"(?:(\w+)\s*:\s*)?(\w+)\s+(\S+)", line)
            if match:
                task, key, value = match.groups()
                options.setdefault(task, {})[key] = value
    tasks = []
    for name in names or [None]:
        settings = dict(options.get(None, {}))
        settings.update(options.get(name, {}))
        tasks.append((name, settings.get("mode", "?"), settings.get("depth", "20")))
    return tasks


def run_task(job, task, out_dir, timeout):
    """Run one task in its own folder and return its status word."""
    name = job.stem if task is None else f"{job.stem}_{task}"
    work = out_dir / name
    command = ["sby", "-f", job.name, "-d", str(work.resolve())]
    if task is not None:
        command.append(task)
    start = time.monotonic()
    with open(out_dir / f"{name}.log", "w") as log:
        process = subprocess.Popen(command, cwd=job.parent, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The solvers run as children of sby, so the whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.monotonic() - start, work
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return status, time.monotonic() - start, work


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="build folder for the proofs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds a task may take")
    parser.add_argument("--expect", default="", help="proof names that must exist")
    parser.add_argument("--only", default="", help="proof names to run, every proof if empty")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent
    args.out.mkdir(parents=True, exist_ok=True)
    jobs = sorted(root.glob("*/*.sby"))
    found = {job.stem for job in jobs}
    expected = args.expect.split()
    if args.only:
        wanted = args.only.split()
        jobs = [job for job in jobs if job.stem in wanted]
        expected = wanted

    passed = 0
    failed = 0
    for name in expected:
        if name not in found:
            print(f"FAIL formal {name}: no formal/{name}/{name}.sby")
            failed += 1
    if not jobs:
        print("FAIL formal: no proofs found")
        failed += 1

    work = [(job, task, mode, depth) for job in jobs for task, mode, depth in read_tasks(job)]
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Longest tasks first, judged by depth, so the wall time is not set by a late start
        order = sorted(work, key=lambda item: -int(item[3]) if item[3].isdigit() else 0)
        futures = {item: pool.submit(run_task, item[0], item[1], args.out, args.timeout)
                   for item in order}
        for job, task, mode, depth in work:
            status, seconds, folder = futures[(job, task, mode, depth)].result()
            label = job.stem if task is None else f"{job.stem} {task}"
            detail = f"{MODE_NAMES.get(mode, mode)}, depth {depth}, {seconds:.0f} s"
            if status == "PASS":
                print(f"PASS formal {label} ({detail})")
                passed += 1
            else:
                print(f"FAIL formal {label} ({detail}): {status}, see {folder}")
                failed += 1
    print(f"formal wall time {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
