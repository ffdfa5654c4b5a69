#!/usr/bin/env python3
"""Runs the SystemVerilog tests of dv/tests.list, and optionally pytest, in parallel."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_LINE = re.compile(r"^PASS\b", re.MULTILINE)
FAIL_LINE = re.compile(r"^FAIL\b", re.MULTILINE)
TAIL_LINES = 15


class Test:
    def __init__(self, name, files, top, seed, plusargs, line):
        self.name = name
        self.files = files
        self.top = top
        self.seed = seed
        self.random_init = ""
        self.plusargs = []
        for arg in plusargs:
            if arg.startswith("+random_init="):
                self.random_init = arg.split("=", 1)[1]
            else:
                self.plusargs.append(arg)
        self.line = line


def read_tests(path):
    """One test a line: name, file list, top module, seed, then plusargs."""
    tests = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < 4 or not fields[3].isdigit():
            raise SystemExit(f"{path}:{number}: expected 'name filelist top seed [plusargs]'")
        if fields[0] in names:
            raise SystemExit(f"{path}:{number}: test {fields[0]} listed twice")
        names.add(fields[0])
        tests.append(Test(fields[0], fields[1], fields[2], int(fields[3]), fields[4:], number))
    return tests


def read_known_issues(path):
    """One known issue a line: test name, then the reason."""
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: a known issue needs a test name and a reason")
        known[fields[0]] = fields[1]
    return known


def expand(template, **values):
    return template.format(**{key: str(value) for key, value in values.items()})


def run_command(command, log_path, timeout, cwd):
    """Returns (exit code or None on time-out, output, seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True, text=True,
                                   errors="replace")
        try:
            output, _ = process.communicate(timeout=timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            output, _ = process.communicate()
            code = None
        log.write(output)
    return code, output, time.monotonic() - start


class Runner:
    def __init__(self, args):
        self.args = args
        self.build_locks = {}
        self.build_results = {}
        self.lock = threading.Lock()
        self.fail_pattern = re.compile(args.fail_pattern, re.MULTILINE) if args.fail_pattern else None

    def build(self, test, files, out_dir):
        """Builds each (file list, top) once, for simulators that compile first."""
        key = (files, test.top)
        with self.lock:
            lock = self.build_locks.setdefault(key, threading.Lock())
        with lock:
            if key in self.build_results:
                return self.build_results[key]
            build_dir = out_dir / "build" / f"{Path(files).stem}.{test.top}"
            build_dir.mkdir(parents=True, exist_ok=True)
            command = expand(self.args.build, files=files, top=test.top, build=build_dir)
            code, output, _ = run_command(command, build_dir / "build.log", self.args.build_timeout,
                                          self.args.cwd)
            if code is None:
                result = (build_dir, f"build timed out after {self.args.build_timeout} s")
            elif code != 0:
                result = (build_dir, f"build failed with exit code {code}")
            else:
                result = (build_dir, None)
            self.build_results[key] = result
            return result

    def run(self, test, files=None, out_dir=None):
        """Returns (passed, reason, seconds, log path)."""
        files = files or test.files
        out_dir = Path(out_dir or self.args.out)
        work = out_dir / test.name
        work.mkdir(parents=True, exist_ok=True)
        log_path = work / "log"
        if not (Path(self.args.cwd) / files).exists():
            log_path.write_text(f"file list {files} not found\n")
            return False, f"file list {files} not found", 0.0, log_path
        build_dir = work
        if self.args.build:
            build_dir, error = self.build(test, files, out_dir)
            if error:
                log_path.write_text(f"{error}, see {build_dir / 'build.log'}\n")
                return False, error, 0.0, build_dir / "build.log"
        random_init = ""
        if test.random_init and self.args.random_init:
            random_init = expand(self.args.random_init, seed=test.seed, module=test.random_init)
        command = expand(self.args.run, files=files, top=test.top, seed=test.seed,
                         plusargs=" ".join(shlex.quote(arg) for arg in test.plusargs),
                         random_init=random_init, build=build_dir, work=work)
        code, output, seconds = run_command(command, log_path, self.args.timeout, self.args.cwd)
        if code is None:
            return False, f"timed out after {self.args.timeout} s", seconds, log_path
        if FAIL_LINE.search(output):
            return False, "printed FAIL", seconds, log_path
        if self.fail_pattern and self.fail_pattern.search(output):
            return False, "simulator reported an error", seconds, log_path
        if code != 0:
            return False, f"exit code {code}", seconds, log_path
        if not PASS_LINE.search(output):
            return False, "no PASS line", seconds, log_path
        return True, "", seconds, log_path


def run_pytest(directories, out_dir):
    """Returns (passed, failed) from pytest's own summary."""
    missing = [d for d in directories if not (ROOT / d).is_dir()]
    if missing:
        print(f"FAIL pytest: {' '.join(missing)} not found")
        return 0, 1
    log_path = Path(out_dir) / "pytest.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", *directories]
    code, output, seconds = run_command(shlex.join(command), log_path, 1200, ROOT)
    summary = output.strip().splitlines()[-1] if output.strip() else ""
    counts = {kind: 0 for kind in ("passed", "failed", "error", "errors")}
    for number, kind in re.findall(r"(\d+) (passed|failed|errors?)\b", summary):
        counts[kind] += int(number)
    passed = counts["passed"]
    failed = counts["failed"] + counts["error"] + counts["errors"]
    for line in output.splitlines():
        if line.startswith(("FAILED ", "ERROR ")):
            print(f"FAIL pytest {line.split(' ', 1)[1]}")
    if code not in (0, 1) or (code == 1 and failed == 0):
        print(f"FAIL pytest: exit code {code}, see {log_path}")
        failed += 1
    print(f"pytest: {passed} passed, {failed} failed ({seconds:.1f} s)")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--build", default="", help="compile command template, if any")
    parser.add_argument("--run", required=True, help="run command template")
    parser.add_argument("--fail-pattern", default="", help="regular expression of error lines")
    parser.add_argument("--random-init", default="",
                        help="options for a random start state of {module}, for +random_init=")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=600)
    parser.add_argument("--only", default="",
                        help="test names, or regular expressions of them, separated by spaces")
    parser.add_argument("--pytest", nargs="*", default=[], help="folders for pytest")
    parser.add_argument("--cwd", default=str(ROOT))
    args = parser.parse_args()

    tests = read_tests(args.list)
    known = read_known_issues(args.known)
    if args.only:
        patterns = args.only.split()
        tests = [t for t in tests if any(re.fullmatch(p, t.name) for p in patterns)]
        if not tests:
            print(f"FAIL no test matches {args.only!r}")
            print("0 passed, 1 failed")
            return 1
    unknown_names = {name for name in known if not name.startswith("mutant_")}
    unknown_names -= {t.name for t in read_tests(args.list)}
    for name in sorted(unknown_names):
        print(f"note: known issue {name} names no test in {args.list}")

    passed = failed = known_failed = 0
    runner = Runner(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # pytest runs beside the simulations
        pytest_future = pool.submit(run_pytest, args.pytest, args.out) if args.pytest else None
        futures = {pool.submit(runner.run, test): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            ok, reason, seconds, log_path = future.result()
            if ok:
                passed += 1
                note = " (listed as a known issue)" if test.name in known else ""
                print(f"PASS {test.name} ({seconds:.1f} s){note}", flush=True)
                continue
            if test.name in known:
                known_failed += 1
                print(f"KNOWN {test.name}: {reason} ({known[test.name]})", flush=True)
                continue
            failed += 1
            print(f"FAIL {test.name}: {reason}, log {log_path}", flush=True)
            lines = Path(log_path).read_text(errors="replace").splitlines()
            for line in lines[-TAIL_LINES:]:
                print(f"    {line}")

    if pytest_future:
        pytest_passed, pytest_failed = pytest_future.result()
        passed += pytest_passed
        failed += pytest_failed
    if known_failed:
        print(f"{known_failed} known issues failed and are not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
