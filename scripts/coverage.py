#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the shipped RTL over the test list."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_known_issues, read_tests  # noqa: E402

COVER_DIR = ROOT / "dv" / "cover"
DATA_FILE = "coverage.dat"

# Verilator names each point by the construct it sits on. Arms of an if,
# case or conditional operator are branches, straight-line blocks are lines.
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = {"block", "line"}

# Units of the architecture, by file name
UNITS = [
    ("host interface", ["rsl_host*"]),
    ("slot sequencer", ["rsl_slot_seq", "rsl_seq_*"]),
    ("LLR gather", ["rsl_llr_gather", "rsl_gather_*"]),
    ("decoder core", ["rsl_dec_core", "rsl_rate_recover", "rsl_rate_history", "rsl_code_*",
                      "rsl_sc_*", "rsl_path_mem", "rsl_metric_sort", "rsl_crc_et*", "rsl_pbch_*"]),
    ("result writer", ["rsl_result_writer"]),
    ("UCI encoder", ["rsl_uci_*"]),
    ("shared", ["rsl_pkg", "rsl_polar_pkg", "rsl_fifo", "rsl_ram_sp", "rsl_ram_1r1w"]),
    ("top", ["rsl_top"]),
]

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
BIND = re.compile(r"^\s*bind\s+(\w+)\s+(\w+)", re.MULTILINE)
COVER = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
LOGIC = re.compile(r"^\s*always\w*\b", re.MULTILINE)


class CoverageError(Exception):
    pass


def expand_file_list(path, seen=None):
    """Source files of a Verilator file list, following -f."""
    seen = seen if seen is not None else set()
    files = []
    path = Path(path)
    if path in seen:
        return files
    seen.add(path)
    for raw in (ROOT / path).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if fields[0] == "-f" and len(fields) > 1:
            files += expand_file_list(fields[1], seen)
        elif not line.startswith(("-", "+")):
            files.append(line)
    return files


def cover_files(file_list):
    """Checker files whose bind targets are all in the file list."""
    modules = set()
    for name in expand_file_list(file_list):
        source = ROOT / name
        if source.suffix in (".sv", ".v") and source.exists():
            modules.update(MODULE.findall(source.read_text()))
    chosen = []
    for checker in sorted(COVER_DIR.glob("*.sv")):
        targets = {target for target, _ in BIND.findall(checker.read_text())}
        if targets and targets <= modules:
            chosen.append(str(checker.relative_to(ROOT)))
    return chosen


def cover_points():
    """Named cover points of the checkers, as {name: checker file}."""
    points = {}
    for checker in sorted(COVER_DIR.glob("*.sv")):
        for name in COVER.findall(checker.read_text()):
            if name in points:
                raise CoverageError(f"cover point {name} is named twice")
            points[name] = checker.relative_to(ROOT)
    return points


def read_points(path):
    """Coverage points of one data file as a list of (fields, count)."""
    points = []
    text = Path(path).read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(text[1:], 2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unreadable line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: point without '{key}'")
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """One exclusion a line: file pattern, lines (N, N-M, all or ifndef-SYNTHESIS), reason."""
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            raise CoverageError(f"{path}:{number}: expected 'file lines reason'")
        pattern, lines, reason = fields
        if not re.fullmatch(r"\d+(-\d+)?|all|ifndef-SYNTHESIS", lines):
            raise CoverageError(f"{path}:{number}: lines must be N, N-M, all or ifndef-SYNTHESIS")
        exclusions.append({"line": number, "pattern": pattern, "lines": lines, "reason": reason,
                           "matched": 0})
    return exclusions


def synthesis_off_lines(path):
    """Line numbers inside `ifndef SYNTHESIS blocks of a source file."""
    inside = set()
    depth = 0
    start = None
    for number, line in enumerate((ROOT / path).read_text().splitlines(), 1):
        word = line.strip().split()[0] if line.strip() else ""
        if word in ("`ifdef", "`ifndef"):
            depth += 1
            if start is None and line.split()[1:2] == ["SYNTHESIS"] and word == "`ifndef":
                start = depth
        elif word == "`endif":
            if start == depth:
                start = None
            depth -= 1
        if start is not None:
            inside.add(number)
    return inside


def excluded_by(exclusions, source, line, cache):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(source, exclusion["pattern"]):
            continue
        lines = exclusion["lines"]
        if lines == "all":
            hit = True
        elif lines == "ifndef-SYNTHESIS":
            if source not in cache:
                cache[source] = synthesis_off_lines(source)
            hit = line in cache[source]
        else:
            low, _, high = lines.partition("-")
            hit = int(low) <= line <= int(high or low)
        if hit:
            return exclusion
    return None


def unit_of(source):
    stem = Path(source).stem
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(stem, pattern) for pattern in patterns):
            return unit
    return stem


def test_results(log_path):
    """Test name to PASS, FAIL or KNOWN, from the test runner's output."""
    results = {}
    for line in Path(log_path).read_text(errors="replace").splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN) ([\w.-]+)", line)
        if match:
            results[match.group(2).rstrip(":")] = match.group(1)
    return results


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    checks = []  # (passed, text)

    def check(passed, text):
        checks.append((passed, text))
        print(f"{'PASS' if passed else 'FAIL'} {text}", flush=True)

    out_dir = Path(args.out)
    tests = read_tests(ROOT / args.list)
    if args.only:
        patterns = args.only.split()
        tests = [t for t in tests if any(re.fullmatch(p, t.name) for p in patterns)]
    known = read_known_issues(ROOT / args.known)
    results = test_results(args.log)

    # Tests: every one must have run and passed, or be a known issue
    failed = [t.name for t in tests if results.get(t.name) != "PASS" and t.name not in known]
    missing_result = [t.name for t in tests if t.name not in results]
    passed_tests = [t for t in tests if results.get(t.name) == "PASS"]
    check(not failed and not missing_result,
          f"tests: {len(passed_tests)} of {len(tests)} passed"
          + (f", failed or not run: {' '.join(sorted(set(failed + missing_result)))}"
             if failed or missing_result else ""))

    # Coverage data of each passing test
    data_files = []
    problems = []
    per_test = {}
    for test in passed_tests:
        path = out_dir / test.name / DATA_FILE
        if not path.exists():
            problems.append(f"{test.name}: no {DATA_FILE}")
            continue
        try:
            per_test[test.name] = read_points(path)
        except CoverageError as error:
            problems.append(str(error))
            continue
        data_files.append(path)
    check(not problems and bool(data_files),
          f"coverage data: {len(data_files)} files" + (f", {'; '.join(problems)}" if problems else ""))
    if not data_files:
        return summary(checks)

    # Merge
    merged = out_dir / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(p) for p in data_files]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0 or not merged.exists():
        check(False, f"merge: verilator_coverage exit code {run.returncode}: {run.stderr.strip()[-300:]}")
        return summary(checks)
    points = read_points(merged)

    # Line and branch points of the shipped RTL, one per source location
    rtl_files = set(expand_file_list(args.rtl))
    exclusions = read_exclusions(ROOT / args.exclusions)
    cache = {}
    locations = {}
    unknown_kinds = set()
    files_with_points = set()
    for fields, count in points:
        source = fields["f"]
        if fields["t"] not in ("line", "branch") or source not in rtl_files:
            continue
        kind = fields["o"]
        if kind in BRANCH_KINDS:
            category = "branch"
        elif kind in LINE_KINDS:
            category = "line"
        else:
            unknown_kinds.add(kind)
            continue
        files_with_points.add(source)
        key = (source, int(fields["l"]), fields.get("n", ""), kind)
        exclusion = excluded_by(exclusions, source, int(fields["l"]), cache)
        if exclusion:
            exclusion["matched"] += 1
            continue
        if key not in locations:
            locations[key] = [category, 0]
        locations[key][1] += count
    if unknown_kinds:
        check(False, f"coverage data: unknown point kinds {' '.join(sorted(unknown_kinds))}")

    # A shipped file with logic but no point was never built into a test
    for source in sorted(rtl_files - files_with_points):
        if LOGIC.search((ROOT / source).read_text()):
            check(False, f"{source} has logic but no coverage point in any test")

    for exclusion in exclusions:
        if not exclusion["matched"]:
            check(False, f"exclusion at {args.exclusions}:{exclusion['line']} "
                         f"({exclusion['pattern']} {exclusion['lines']}) matches no point")

    # Per unit and per file
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    uncovered = []
    for (source, line, column, kind), (category, count) in sorted(locations.items()):
        for table in (totals[unit_of(source)], totals["rsl_top (whole)"], files[source]):
            table[category][1] += 1
            table[category][0] += count > 0
        if count == 0:
            uncovered.append(f"{source}:{line}:{column} {category} {kind}")
    (out_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")

    print(f"\n{'unit':<18} {'lines':<17} {'branches':<17}")
    for unit in sorted(totals, key=lambda u: (u == "rsl_top (whole)", u)):
        line_hit, line_total = totals[unit]["line"]
        branch_hit, branch_total = totals[unit]["branch"]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        note = ""
        if unit != "rsl_top (whole)" and (line_pct < args.line_min or branch_pct < args.branch_min):
            note = f"  below {args.line_min:g} %"
        print(f"{unit:<18} {line_pct:5.1f} % {line_hit:4d}/{line_total:<5d} "
              f"{branch_pct:5.1f} % {branch_hit:4d}/{branch_total:<5d}{note}")
    print(f"\n{'file':<34} {'lines':<9} {'branches':<9}")
    for source in sorted(files):
        line_pct = percent(*files[source]["line"])
        branch_pct = percent(*files[source]["branch"])
        print(f"{source:<34} {line_pct:5.1f} %   {branch_pct:5.1f} %")
    print(f"uncovered points: {out_dir / 'uncovered.txt'}\n")

    whole = totals["rsl_top (whole)"]
    line_pct = percent(*whole["line"])
    branch_pct = percent(*whole["branch"])
    check(whole["line"][1] > 0 and line_pct >= args.line_min,
          f"line coverage {line_pct:.1f} % ({whole['line'][0]}/{whole['line'][1]}), "
          f"threshold {args.line_min:g} %")
    check(whole["branch"][1] > 0 and branch_pct >= args.branch_min,
          f"branch coverage {branch_pct:.1f} % ({whole['branch'][0]}/{whole['branch'][1]}), "
          f"threshold {args.branch_min:g} %")

    # Named cover points, with the passing tests that hit each
    hits = defaultdict(set)
    for name, test_points in per_test.items():
        for fields, count in test_points:
            if fields["t"] == "user" and count > 0:
                hits[fields["o"]].add(name)
    listing = []
    for point, checker in cover_points().items():
        tests_hit = sorted(hits.get(point, ()))
        listing.append(f"{point}: {' '.join(tests_hit)}")
        shown = " ".join(tests_hit[:4]) + (f" and {len(tests_hit) - 4} more" if len(tests_hit) > 4 else "")
        check(bool(tests_hit), f"cover {point}: " + (f"hit by {shown}" if tests_hit else
                                                    f"not hit ({checker})"))
    (out_dir / "cover_points.txt").write_text("\n".join(listing) + "\n")
    return summary(checks)


def summary(checks):
    passed = sum(1 for ok, _ in checks if ok)
    failed = len(checks) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    files = commands.add_parser("cover-files", help="checker files to compile with a file list")
    files.add_argument("file_list")
    merge = commands.add_parser("report", help="merge, report and check thresholds and cover points")
    merge.add_argument("--out", required=True, help="test runner output folder")
    merge.add_argument("--log", required=True, help="test runner output")
    merge.add_argument("--list", default="dv/tests.list")
    merge.add_argument("--known", default="dv/known_issues.list")
    merge.add_argument("--only", default="")
    merge.add_argument("--rtl", default="rtl/rsl_top.f")
    merge.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    merge.add_argument("--line-min", type=float, default=90.0)
    merge.add_argument("--branch-min", type=float, default=90.0)
    args = parser.parse_args()

    if args.command == "cover-files":
        print(" ".join(cover_files(args.file_list)))
        return 0
    try:
        return report(args)
    except (CoverageError, OSError) as error:
        print(f"FAIL coverage: {error}")
        print("0 passed, 1 failed")
        return 1


if __name__ == "__main__":
    sys.exit(main())
