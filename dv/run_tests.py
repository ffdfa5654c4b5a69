#!/usr/bin/env python3
"""Runs the SystemVerilog tests of dv/tests.list, and optionally pytest, in parallel."""

import argparse
import concurrent.futures
import hashlib
import heapq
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

# Scheduling weight of a test, build or pytest case without a time from an earlier run
DEFAULT_SECONDS = 60.0
TIMES_FILE = "times.tsv"
RESULTS_FILE = "results.tsv"
SCHEDULE_FILE = "schedule.tsv"
PYTEST_TIMEOUT = 1200
PYTEST_DURATION = re.compile(r"^(\d+\.\d+)s +(?:setup|call|teardown) +(\S.*)$", re.MULTILINE)
PYTEST_COUNT = re.compile(r"(\d+) (passed|failed|errors?|skipped|xfailed|xpassed)\b")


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


def read_times(*paths):
    """Seconds of earlier runs as {(kind, name): seconds}; the first file with a name wins."""
    times = {}
    for path in reversed([p for p in paths if p]):
        if not Path(path).exists():
            continue
        for raw in Path(path).read_text().splitlines():
            fields = raw.split("\t")
            if raw.startswith("#") or len(fields) != 3:
                continue
            try:
                times[(fields[0], fields[1])] = float(fields[2])
            except ValueError:
                continue
    return times


def write_times(path, times):
    lines = ["# Seconds of the last run, used only to start the longest work first"]
    lines += [f"{kind}\t{name}\t{seconds:.1f}" for (kind, name), seconds in sorted(times.items())]
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")


class Task:
    """Work for the pool: its weight in seconds, the slots it holds and what it waits for."""

    def __init__(self, name, weight, action, after=None, slots=1, owner=None):
        self.name = name
        self.owner = owner
        self.weight = weight
        self.action = action
        self.after = after
        self.slots = slots
        self.followers = []
        self.chain = None
        self.started = self.ended = None


def run_longest_first(tasks, jobs):
    """Runs the tasks on jobs slots and yields (task, result) as each one ends.

    A task becomes ready when the task it waits for has ended. The ready task
    with the longest chain (its own weight plus that of its longest follower)
    starts first. When it needs more slots than are free, the pool waits for
    them rather than let shorter work pass it.
    """
    for task in tasks:
        if task.after:
            task.after.followers.append(task)

    def chain(task):
        if task.chain is None:
            task.chain = task.weight + max((chain(f) for f in task.followers), default=0.0)
        return task.chain

    order = {id(task): number for number, task in enumerate(tasks)}
    ready = [(-chain(t), order[id(t)], t) for t in tasks if not t.after]
    heapq.heapify(ready)
    running = {}
    free = jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        while ready or running:
            while ready and min(ready[0][2].slots, jobs) <= free:
                task = heapq.heappop(ready)[2]
                slots = min(task.slots, jobs)
                free -= slots
                task.started = time.monotonic()
                running[pool.submit(task.action)] = (task, slots)
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task, slots = running.pop(future)
                task.ended = time.monotonic()
                free += slots
                for follower in task.followers:
                    heapq.heappush(ready, (-chain(follower), order[id(follower)], follower))
                yield task, future.result()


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
        self.build_seconds = {}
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
            code, output, seconds = run_command(command, build_dir / "build.log",
                                                self.args.build_timeout, self.args.cwd)
            self.build_seconds[key] = seconds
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


def pytest_command(*arguments):
    return shlex.join([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                       f"--rootdir={ROOT}", *arguments])


def collect_pytest(directories, out_dir):
    """Node ids that pytest collects in the folders, or (None, reason)."""
    missing = [d for d in directories if not (ROOT / d).is_dir()]
    if missing:
        return None, f"{' '.join(missing)} not found"
    log_path = Path(out_dir) / "pytest" / "collect.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    code, output, _ = run_command(pytest_command("--collect-only", *directories), log_path,
                                  PYTEST_TIMEOUT, ROOT)
    if code != 0:
        return None, f"collection ended with exit code {code}, see {log_path}"
    ids = []
    for line in output.splitlines():
        if not line.strip():
            break
        ids.append(line.strip())
    counts = re.findall(r"^(\d+) tests? collected", output, re.MULTILINE)
    if not counts or int(counts[-1]) != len(ids) or len(set(ids)) != len(ids):
        return None, f"collected {len(ids)} node ids, pytest reports {counts}, see {log_path}"
    return ids, None


def pytest_parts(ids, times, split_seconds):
    """Node ids in parts, one a test file, or several for a file that took over split_seconds."""
    files = {}
    for node in ids:
        files.setdefault(node.split("::", 1)[0], []).append(node)
    parts = []
    for name, nodes in files.items():
        seconds = [times.get(("pytest", node)) for node in nodes]
        if None in seconds or sum(seconds) <= split_seconds:
            parts.append(nodes)
            continue
        part, total = [], 0.0
        for node, weight in zip(nodes, seconds):
            if part and total + weight > split_seconds:
                parts.append(part)
                part, total = [], 0.0
            part.append(node)
            total += weight
        parts.append(part)
    return parts


def run_pytest_part(nodes, log_path):
    """Returns (passed, failed, problem, {node id: seconds}, seconds) of one pytest run.

    Every node id of the part must be reported. A run that does not report
    them all, exits with an unexpected code or times out counts its
    unreported cases as failed, and at least one.
    """
    command = pytest_command("--durations=0", "--durations-min=0", *nodes)
    code, output, seconds = run_command(command, log_path, PYTEST_TIMEOUT, ROOT)
    summary = output.strip().splitlines()[-1] if output.strip() else ""
    counts = {}
    for number, kind in PYTEST_COUNT.findall(summary):
        kind = "error" if kind == "errors" else kind
        counts[kind] = counts.get(kind, 0) + int(number)
    passed = counts.get("passed", 0)
    failed = counts.get("failed", 0) + counts.get("error", 0)
    reported = sum(counts.values())
    problem = None
    if code is None:
        problem = f"timed out after {PYTEST_TIMEOUT} s"
    elif code not in (0, 1) or (code == 1 and failed == 0):
        problem = f"exit code {code}"
    elif reported < len(nodes):
        problem = f"{reported} of {len(nodes)} cases reported"
    if problem:
        failed += max(1, len(nodes) - reported)
    # pytest leaves out phases under 5 ms
    durations = {} if problem else {node: 0.0 for node in nodes}
    for duration, node in PYTEST_DURATION.findall(output):
        durations[node.strip()] = durations.get(node.strip(), 0.0) + float(duration)
    return passed, failed, problem, durations, seconds


def pytest_tasks(directories, out_dir, times, split_seconds):
    """One task a part of the collected cases, or (None, reason)."""
    ids, problem = collect_pytest(directories, out_dir)
    if problem:
        return None, problem
    tasks = []
    for number, nodes in enumerate(pytest_parts(ids, times, split_seconds), 1):
        weight = sum(times.get(("pytest", node), DEFAULT_SECONDS) for node in nodes)
        log_path = Path(out_dir) / "pytest" / f"part{number}.log"
        tasks.append(Task(("pytest", (nodes, log_path)), weight,
                          lambda nodes=nodes, log_path=log_path: run_pytest_part(nodes, log_path)))
    return tasks, None


def report_pytest_part(nodes, log_path, result, stream=sys.stdout):
    passed, failed, problem, _, seconds = result
    files = sorted({node.split("::", 1)[0] for node in nodes})
    label = f"{' '.join(files)} ({len(nodes)} case{'' if len(nodes) == 1 else 's'})"
    print(f"pytest {label}: {passed} passed, {failed} failed ({seconds:.1f} s)", file=stream, flush=True)
    for line in Path(log_path).read_text(errors="replace").splitlines():
        if line.startswith(("FAILED ", "ERROR ")):
            print(f"FAIL pytest {line.split(' ', 1)[1]}", file=stream, flush=True)
    if problem:
        print(f"FAIL pytest {label}: {problem}, log {log_path}", file=stream, flush=True)


def input_digest(roots=("rtl", "dv")):
    """Digest of every file under the folders that a simulation may read."""
    digest = hashlib.sha256()
    for root in roots:
        for path in sorted((ROOT / root).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0")
                digest.update(path.read_bytes())
    return digest.hexdigest()


def test_signature(args, test):
    """The commands that run a test, with the run's own folders left as placeholders."""
    random_init = ""
    if test.random_init and args.random_init:
        random_init = expand(args.random_init, seed=test.seed, module=test.random_init)
    run = expand(args.run, files=test.files, top=test.top, seed=test.seed,
                 plusargs=" ".join(shlex.quote(arg) for arg in test.plusargs),
                 random_init=random_init, build="{build}", work="{work}")
    build = expand(args.build, files=test.files, top=test.top, build="{build}") if args.build else ""
    return f"{build} && {run}" if build else run


def read_results(path):
    """Outcomes of an earlier run as {test name: (outcome, signature)}, and its input digest."""
    results = {}
    digest = None
    if not path or not Path(path).exists():
        return results, digest
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("# inputs "):
            digest = raw.split()[2]
            continue
        fields = raw.split("\t")
        if raw.startswith("#") or len(fields) != 3:
            continue
        results[fields[0]] = (fields[1], fields[2])
    return results, digest


class Suite:
    """One test list run with its own commands, output folder and report."""

    def __init__(self, args, stream):
        self.args = args
        self.stream = stream
        self.tests = read_tests(args.list)
        self.known = read_known_issues(args.known)
        self.runner = Runner(args)
        self.passed = self.failed = self.known_failed = 0
        self.pytest_passed = self.pytest_failed = self.pytest_parts_run = 0
        self.pytest_seconds = 0.0
        self.outcomes = {}
        self.times_path = Path(args.out) / TIMES_FILE
        self.own_times = read_times(self.times_path)
        self.times = read_times(self.times_path, *args.times_from)

    def say(self, text):
        print(text, file=self.stream, flush=True)

    def select(self):
        """Applies --only. Returns False when it matches no test."""
        if self.args.only:
            patterns = self.args.only.split()
            self.tests = [t for t in self.tests if any(re.fullmatch(p, t.name) for p in patterns)]
            if not self.tests:
                self.say(f"FAIL no test matches {self.args.only!r}")
                self.failed += 1
                return False
        unknown_names = {name for name in self.known if not name.startswith("mutant_")}
        unknown_names -= {t.name for t in read_tests(self.args.list)}
        for name in sorted(unknown_names):
            self.say(f"note: known issue {name} names no test in {self.args.list}")
        return True

    def tasks(self):
        args = self.args
        tasks = []

        # pytest first, so that its parts win ties with tests that have no time either
        if args.pytest:
            parts, problem = pytest_tasks(args.pytest, args.out, self.times, args.pytest_split)
            if problem:
                self.say(f"FAIL pytest: {problem}")
                self.failed += 1
                parts = []
            tasks += parts

        builds = {}
        if args.build:
            for test in self.tests:
                key = (test.files, test.top)
                if key in builds or not (Path(args.cwd) / test.files).exists():
                    continue
                weight = self.times.get(("build", f"{test.files}:{test.top}"), DEFAULT_SECONDS)
                builds[key] = Task(("build", key), weight,
                                   lambda test=test: self.runner.build(test, test.files,
                                                                       Path(args.out)),
                                   slots=args.build_slots)
        tasks += builds.values()
        for test in self.tests:
            weight = self.times.get(("test", test.name), DEFAULT_SECONDS)
            tasks.append(Task(("test", test), weight, lambda test=test: self.runner.run(test),
                              after=builds.get((test.files, test.top))))
        for task in tasks:
            task.owner = self
        return tasks

    def report(self, task, result):
        kind, item = task.name
        if kind == "build":
            return
        if kind == "pytest":
            report_pytest_part(*item, result, self.stream)
            self.pytest_passed += result[0]
            self.pytest_failed += result[1]
            self.pytest_parts_run += 1
            self.pytest_seconds += result[4]
            self.own_times.update({("pytest", node): seconds for node, seconds in result[3].items()})
            return
        test = item
        ok, reason, seconds, log_path = result
        self.own_times[("test", test.name)] = seconds
        if ok:
            self.passed += 1
            self.outcomes[test.name] = "PASS"
            note = " (listed as a known issue)" if test.name in self.known else ""
            self.say(f"PASS {test.name} ({seconds:.1f} s){note}")
            return
        if test.name in self.known:
            self.known_failed += 1
            self.outcomes[test.name] = "KNOWN"
            self.say(f"KNOWN {test.name}: {reason} ({self.known[test.name]})")
            return
        self.failed += 1
        self.outcomes[test.name] = "FAIL"
        self.say(f"FAIL {test.name}: {reason}, log {log_path}")
        lines = Path(log_path).read_text(errors="replace").splitlines()
        for line in lines[-TAIL_LINES:]:
            self.say(f"    {line}")

    def finish(self, digest):
        """Writes the times and the outcomes, prints the summary and returns the exit code."""
        for (files, top), seconds in self.runner.build_seconds.items():
            self.own_times[("build", f"{files}:{top}")] = seconds
        write_times(self.times_path, self.own_times)
        lines = ["# Outcome and commands of each test of the last run",
                 f"# inputs {digest}"]
        lines += [f"{test.name}\t{self.outcomes[test.name]}\t{test_signature(self.args, test)}"
                  for test in self.tests if test.name in self.outcomes]
        (Path(self.args.out) / RESULTS_FILE).write_text("\n".join(lines) + "\n")
        if self.args.pytest:
            self.say(f"pytest: {self.pytest_passed} passed, {self.pytest_failed} failed "
                     f"({self.pytest_parts_run} parts, {self.pytest_seconds:.1f} s)")
            self.passed += self.pytest_passed
            self.failed += self.pytest_failed
        if self.known_failed:
            self.say(f"{self.known_failed} known issues failed and are not counted")
        self.say(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def write_schedule(path, tasks, start):
    """When each task of the pool started and ended, in seconds from the pool's start."""
    lines = ["# output folder, kind, name, slots, start and end seconds"]
    for task in sorted(tasks, key=lambda t: (t.started is None, t.started or 0.0)):
        if task.started is None:
            continue
        kind, item = task.name
        if kind == "test":
            name = item.name
        elif kind == "build":
            name = ":".join(item)
        else:
            name = Path(item[1]).stem
        lines.append(f"{task.owner.args.out}\t{kind}\t{name}\t{task.slots}\t"
                     f"{task.started - start:.1f}\t{task.ended - start:.1f}")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def parser_of_suite():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--log", default="", help="file for this run's report, else standard output")
    parser.add_argument("--build", default="", help="compile command template, if any")
    parser.add_argument("--run", required=True, help="run command template")
    parser.add_argument("--fail-pattern", default="", help="regular expression of error lines")
    parser.add_argument("--random-init", default="",
                        help="options for a random start state of {module}, for +random_init=")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-slots", type=int, default=1,
                        help="slots of --jobs that one build holds")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=600)
    parser.add_argument("--only", default="",
                        help="test names, or regular expressions of them, separated by spaces")
    parser.add_argument("--pytest", nargs="*", default=[], help="folders for pytest")
    parser.add_argument("--pytest-split", type=float, default=120.0,
                        help="seconds of a test file above which its cases run in several parts")
    parser.add_argument("--times-from", action="append", default=[],
                        help="times of another run, for what the times of --out lack; the first given wins")
    parser.add_argument("--cwd", default=str(ROOT))
    parser.epilog = ("Options after --beside describe a second run of the list, such as the "
                     "coverage runs, which shares this run's --jobs and reports to its own --log.")
    return parser


def main():
    argv = sys.argv[1:]
    beside_argv = None
    if "--beside" in argv:
        cut = argv.index("--beside")
        argv, beside_argv = argv[:cut], argv[cut + 1:]
    parser = parser_of_suite()
    args = parser.parse_args(argv)
    suites = [(args, sys.stdout if not args.log else open(args.log, "w"))]
    if beside_argv is not None:
        beside = parser.parse_args(beside_argv)
        if beside.pytest or not beside.log:
            parser.error("a run after --beside takes no --pytest and needs its own --log")
        Path(beside.log).parent.mkdir(parents=True, exist_ok=True)
        suites.append((beside, open(beside.log, "w")))

    digest = input_digest()
    runs = [Suite(suite_args, stream) for suite_args, stream in suites]
    tasks = []
    for suite in runs:
        if suite.select():
            tasks += suite.tasks()
    start = time.monotonic()
    for task, result in run_longest_first(tasks, args.jobs):
        task.owner.report(task, result)
    write_schedule(Path(args.out) / SCHEDULE_FILE, tasks, start)
    codes = [suite.finish(digest) for suite in runs]
    for _, stream in suites[1:]:
        stream.close()
    return codes[0]


if __name__ == "__main__":
    sys.exit(main())
