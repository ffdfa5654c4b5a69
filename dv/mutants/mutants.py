#!/usr/bin/env python3
"""Draws one-line RTL mutants into mutants.tsv and runs each against its catching test."""

import argparse
import csv
import importlib.util
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
UNITS = HERE / "units.list"
EQUIVALENT = HERE / "equivalent.list"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
TABLE_NOTE = ("# Deliberate test bugs, drawn by mutants.py or written by hand. Each is applied\n"
              "# to a copy of rtl/ and never to the product.\n")

spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
run_tests = importlib.util.module_from_spec(spec)
spec.loader.exec_module(run_tests)

# Fault operators, each (name, pattern, replacement), tried in this order of preference
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<\s])\s<\s(?!=)", " <= "),
    ("gt_to_ge", r"(?<![-=>])\s>\s(?!=)", " >= "),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|])", "&"),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("bit_flip", r"1'b[01]", None),
    ("constant_plus_one", r"(?<![\w'.])\d+(?![\w'.])", None),
    ("invert_condition", r"\bif \((.*)\) begin", None),
    ("swap_state", None, None),
    ("invert_value", r"(<?=)\s*([^;]+);", None),
]
CONTROL_WORDS = re.compile(r"valid|ready|_en\b|_en_|state|count|ptr|full|empty|last|load|push|pop|"
                           r"write|read|sel|start|done|busy|pending|owned|take|drop|abort|clear|"
                           r"stall|grant|req|irq")
CONDITION = re.compile(r"\b(if|case|while)\b")
SKIP_LINE = re.compile(r"^\s*(//|`|logic\b|wire\b|bit\b|int\b|integer\b|genvar\b|automatic\b|"
                       r"localparam\b|parameter\b|input\b|output\b|typedef\b|function\b|task\b|"
                       r"module\b|import\b|always_ff\b|always_comb\b|generate\b|begin\b|\)|\w+\s*:\s*$|"
                       r"(end\w*\s*(:\s*\w+\s*)?)?(else\s*)?(begin\s*)?(:\s*\w+\s*)?(//.*)?$)|"
                       r"\[\s*\w+\s*-\s*1\s*:\s*0\s*\]")
# A declaration of a user type, such as "rsl_pkg::job_t job_r, job_nxt;"
DECLARATION = re.compile(r"^\s*(?!return\b)[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*"
                         r"(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;")
CHECKS_START = re.compile(r"^\s*(// Assertions\s*$|`ifndef SYNTHESIS\b|property\b|sequence\b|"
                          r"(\w+\s*:\s*)?(assert|assume|cover)\s+property\b)")

# RTL files of each unit, where they are not just <unit>.sv and <unit>_*.sv
UNIT_FILES = {
    "rsl_slot_seq": ["rsl_slot_seq.sv", "rsl_seq_*.sv"],
    "rsl_llr_gather": ["rsl_llr_gather.sv", "rsl_gather_*.sv"],
    "rsl_rate_recover": ["rsl_rate_recover.sv", "rsl_code_scatter.sv"],
    "rsl_code_construct": ["rsl_code_construct.sv", "rsl_code_frozen.sv"],
    "rsl_sc_engine": ["rsl_sc_*.sv"],
    "rsl_uci_enc": ["rsl_uci_enc.sv", "rsl_uci_front.sv", "rsl_uci_fetch.sv", "rsl_uci_crc.sv", "rsl_uci_place.sv",
                    "rsl_uci_transform.sv", "rsl_uci_back.sv", "rsl_uci_walk.sv", "rsl_uci_stream.sv"],
}


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if list(row) != COLUMNS:
            raise SystemExit(f"{TABLE}: columns must be {' '.join(COLUMNS)}")
    return rows


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_units():
    """Enabled units with their catching test, one 'unit test' a line."""
    units = {}
    for raw in UNITS.read_text().splitlines():
        text = raw.split("#", 1)[0].split()
        if text:
            units[text[0]] = text[1]
    return units


def enum_members(text):
    members = []
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        names = [re.sub(r"=.*", "", name).strip() for name in body.split(",")]
        members.append([name for name in names if name])
    return members


def assertion_start(lines):
    """First line of the checks at the end of a module, which are never mutated."""
    for number, line in enumerate(lines):
        if CHECKS_START.search(line):
            return number
    return len(lines)


def unit_files(unit):
    patterns = UNIT_FILES.get(unit, [f"{unit}.sv", f"{unit}_*.sv"])
    return sorted({path for pattern in patterns for path in (ROOT / "rtl").glob(pattern)})


def candidate_line(line):
    return bool(line.strip()) and not SKIP_LINE.search(line) and not DECLARATION.search(line)


def line_class(line):
    """Control for conditions and for assignments to control signals, data otherwise."""
    if CONDITION.search(line):
        return "control"
    target = re.match(r"\s*(assign\s+)?([\w.]+)", line)
    return "control" if target and CONTROL_WORDS.search(target.group(2).split(".")[-1]) else "data"


def mutate(line, text, rng):
    """Returns (operator, new line) for one fault that changes this line, or None."""
    code = line.split("//", 1)[0]
    choices = []
    for name, pattern, replacement in OPERATORS:
        if name == "swap_state":
            for members in enum_members(text):
                for index, member in enumerate(members):
                    if re.search(rf"(=|<=)\s*{member}\b", code) and len(members) > 1:
                        other = members[(index + 1) % len(members)]
                        choices.append((name, re.sub(rf"\b{member}\b", other, code, count=1)))
            continue
        match = re.search(pattern, code)
        if not match:
            continue
        if name == "bit_flip":
            flipped = "1'b0" if match.group(0) == "1'b1" else "1'b1"
            new = code[:match.start()] + flipped + code[match.end():]
        elif name == "constant_plus_one":
            new = code[:match.start()] + str(int(match.group(0)) + 1) + code[match.end():]
        elif name == "invert_value":
            new = code[:match.start(2)] + "~(" + match.group(2).strip() + ")" + code[match.end(2):]
        elif name == "invert_condition":
            new = code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):]
        else:
            new = code[:match.start()] + replacement + code[match.end():]
        choices.append((name, new))
    choices = [(name, new.rstrip()) for name, new in choices if new.rstrip() != code.rstrip()]
    return rng.choice(choices) if choices else None


def draw(args):
    rows = read_table()
    units = read_units() if UNITS.exists() else {}
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}
    candidates = []
    names = args.units.split()
    for unit in names:
        files = unit_files(unit)
        if not files:
            raise SystemExit(f"no RTL for unit {unit}")
        for path in files:
            lines = path.read_text().splitlines()
            for number in range(assertion_start(lines)):
                if candidate_line(lines[number]):
                    candidates.append(f"{unit} {path.relative_to(ROOT)} {number + 1}")

    # Reproducible order from shuf with a fixed random source
    source = f"<(yes realgar-scl-mutants-{args.seed})"
    shuffled = subprocess.run(["bash", "-c", f"shuf --random-source={source}"],
                              input="\n".join(candidates) + "\n", capture_output=True, text=True,
                              check=True).stdout.split("\n")
    rng = random.Random(args.seed)
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}

    # At most an even share of the draw per unit, rounded up
    share = {unit: -(-args.count // len(names)) for unit in names}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for entry in filter(None, shuffled):
        unit, file_name, number = entry.split()
        text = (ROOT / file_name).read_text()
        line = text.splitlines()[int(number) - 1]
        if (file_name, number) in taken or (file_name, line.strip()) in taken:
            continue
        kind = line_class(line)
        if wanted[kind] == 0 or share[unit] == 0:
            continue
        fault = mutate(line, text, rng)
        if not fault:
            continue
        test = args.test or units.get(unit)
        if not test:
            raise SystemExit(f"no catching test for {unit}: give --test or list it in {UNITS}")
        added.append({"id": f"m{next_id:03d}", "unit": unit, "file": file_name, "line": number,
                      "class": kind, "old": line.strip(), "new": fault[1].strip(), "test": test})
        next_id += 1
        wanted[kind] -= 1
        share[unit] -= 1
        taken.add((file_name, number))
        taken.add((file_name, line.strip()))
        if not any(wanted.values()):
            break
    write_table(rows + added)
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['class']}: {row['old']} -> {row['new']}")
    if any(wanted.values()):
        print(f"only {len(added)} of {args.count} drawn: too few lines")
        return 1
    return 0


def same_text(line, old):
    return line.split() == old.split()


def apply_mutant(row, copy_root):
    """Applies the row to the copy, at its line or else at the nearest line of the same text.

    Text is compared with spacing ignored, because the formatter realigns lines when
    their neighbours change.
    """
    path = copy_root / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or not same_text(lines[number], row["old"]):
        matches = sorted((abs(i - number), i) for i, line in enumerate(lines)
                         if same_text(line, row["old"]))
        if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
            return f"line gone from {row['file']}"
        number = matches[0][1]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def remap_file_list(source, target, copy_root, done):
    """Writes a copy of a file list whose rtl/ paths point into the mutant's copy."""
    output = []
    for raw in (ROOT / source).read_text().splitlines():
        fields = raw.split()
        if len(fields) == 2 and fields[0] in ("-f", "-F"):
            nested = target.parent / f"{len(done)}_{Path(fields[1]).name}"
            done.append(nested)
            remap_file_list(fields[1], nested, copy_root, done)
            output.append(f"-f {nested}")
        elif raw.strip().startswith("rtl/"):
            output.append(str(copy_root / raw.strip()))
        else:
            output.append(raw)
    target.write_text("\n".join(output) + "\n")


def run(args):
    rows = read_table()
    units = read_units()
    tests = {test.name: test for test in run_tests.read_tests(ROOT / "dv" / "tests.list")}
    known = run_tests.read_known_issues(ROOT / "dv" / "known_issues.list")
    equivalent = run_tests.read_known_issues(EQUIVALENT)
    out = (ROOT / args.out).resolve()
    times_path = out / run_tests.TIMES_FILE
    own_times = run_tests.read_times(times_path)
    times = run_tests.read_times(times_path, args.times_from)
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    runner = run_tests.Runner(args)
    selected = [row for row in rows if row["unit"] in units]
    skipped = len(rows) - len(selected)
    if args.only:
        wanted = set(args.only.split())
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            raise SystemExit(f"no rows {' '.join(sorted(unknown))} in {TABLE.name}")
        selected = [row for row in selected if row["id"] in wanted]
        skipped = 0

    # Every catching test must pass on the unchanged RTL. A baseline that
    # passed in the test run, with the same commands and inputs, is taken from
    # its results. The others run beside the mutants, and a mutant counts only
    # when its baseline passed.
    earlier, earlier_digest = run_tests.read_results(args.baselines_from)
    digest = run_tests.input_digest() if earlier else None
    reused = {name for name, test in tests.items()
              if earlier_digest == digest and
              earlier.get(name) == ("PASS", run_tests.test_signature(args, test))}

    def check(name):
        if name not in tests:
            return f"test {name} is not in dv/tests.list", 0.0
        ok, reason, seconds, log_path = runner.run(tests[name], out_dir=out / "baseline")
        return (None if ok else f"baseline {name} fails: {reason}, log {log_path}"), seconds

    def one(row):
        """Returns (outcome, detail, seconds) of the mutant's run."""
        if row["test"] not in tests:
            return "error", f"test {row['test']} is not in dv/tests.list", 0.0
        work = out / row["id"]
        shutil.copytree(ROOT / "rtl", work / "rtl")
        problem = apply_mutant(row, work)
        if problem:
            return "error", problem, 0.0
        test = tests[row["test"]]
        files = work / "files.f"
        remap_file_list(test.files, files, work, [])
        if args.compile:
            command = run_tests.expand(args.compile, files=files, top=test.top)
            code, _, _ = run_tests.run_command(command, work / "compile.log", args.build_timeout,
                                               args.cwd)
            if code != 0:
                return "error", f"does not build, log {work / 'compile.log'}", 0.0
        mutant_runner = run_tests.Runner(args)
        ok, reason, seconds, log_path = mutant_runner.run(test, files=str(files), out_dir=work)
        if ok:
            return "survived", f"log {log_path}", seconds
        if reason.startswith("timed out"):
            return "error", f"{reason}, log {log_path}", seconds
        if reason.startswith("build"):
            return "error", f"does not build, log {log_path}", seconds
        return "killed", reason, seconds

    # Longest first, by the times of the last run or of the test stage
    def weight(kind, name, test):
        return times.get((kind, name), times.get(("test", test), run_tests.DEFAULT_SECONDS))

    catching = sorted({row["test"] for row in selected})
    baseline = {name: None for name in catching if name in reused}
    tasks = [run_tests.Task(("baseline", name), weight("test", name, name),
                            lambda name=name: check(name))
             for name in catching if name not in reused]
    tasks += [run_tests.Task(("mutant", row["id"]), weight("mutant", row["id"], row["test"]),
                             lambda row=row: one(row))
              for row in selected]
    results = {}
    for task, result in run_tests.run_longest_first(tasks, args.jobs):
        kind, name = task.name
        if kind == "baseline":
            baseline[name], own_times[("test", name)] = result
        else:
            results[name] = result[:2]
            own_times[("mutant", name)] = result[2]
    run_tests.write_times(times_path, own_times)

    killed = failed = waived = proved = 0
    for row in selected:
        outcome, detail = results[row["id"]]
        if baseline[row["test"]]:
            outcome, detail = "error", baseline[row["test"]]
        where = f"{row['file']}:{row['line']} ({row['class']}) {row['test']}"
        waiver = known.get(f"mutant_{row['id']}")
        if outcome == "killed":
            killed += 1
            print(f"PASS {row['id']} killed: {where}: {detail}")
        elif outcome == "survived" and row["id"] in equivalent:
            proved += 1
            print(f"PASS {row['id']} survived and is equivalent: {where} ({equivalent[row['id']]})")
        elif waiver:
            waived += 1
            print(f"KNOWN {row['id']} {outcome}: {where} ({waiver})")
        else:
            failed += 1
            print(f"FAIL {row['id']} {outcome}: {where}: {detail}")
    if baseline:
        taken = sorted(set(baseline) & reused)
        print(f"{len(taken)} of {len(baseline)} baselines passed in the test run and were not rerun")
    if skipped:
        print(f"{skipped} rows belong to units not yet enabled in {UNITS.name}")
    if waived:
        print(f"{waived} waived mutants are not counted")
    if proved:
        print(f"{proved} surviving mutants are proved equivalent")
    print(f"{killed + proved} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--units", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--test", default="")
    running = commands.add_parser("run")
    running.add_argument("--out", default="build/mutants")
    running.add_argument("--build", default="")
    running.add_argument("--run", required=True)
    running.add_argument("--compile", default="", help="compile-only command template")
    running.add_argument("--fail-pattern", default="")
    running.add_argument("--random-init", default="")
    running.add_argument("--jobs", type=int, default=4)
    running.add_argument("--timeout", type=int, default=300)
    running.add_argument("--build-timeout", type=int, default=600)
    running.add_argument("--cwd", default=str(ROOT))
    running.add_argument("--only", default="", help="mutant ids to run, all rows if empty")
    running.add_argument("--times-from", default="",
                         help="test times of another run, for what the last run's times lack")
    running.add_argument("--baselines-from", default="",
                         help="results.tsv of a test run whose passing baselines need no rerun")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
