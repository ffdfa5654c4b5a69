#!/usr/bin/env python3
"""Check every Murphi model in model/, and the variants each one names, with rumur."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

# A line "-- variant NAME: CONST value, CONST value" asks for one more run with those constants.
# A line "-- counterexample NAME: CONST value, ... => message" asks for a run that must fail
# with that message.
VARIANT = re.compile(r"^--\s*variant\s+(\w+)\s*:\s*(.+)$")
COUNTEREXAMPLE = re.compile(r"^--\s*counterexample\s+(\w+)\s*:\s*(.+?)\s*=>\s*(.+)$")


def changed_text(model, name, text, settings):
    for setting in settings.split(","):
        constant, value = setting.split()
        text, count = re.subn(rf"(?m)^(\s*{constant}\s*:\s*)[^;]+;", rf"\g<1>{value};",
                              text, count=1)
        if count != 1:
            raise SystemExit(f"{model}: {name} names no constant {constant}")
    return text


def variants(model):
    """The model's own run first, then its variants, as (name, text, expected failure)."""
    text = model.read_text()
    runs = [(model.stem, text, None)]
    for line in text.splitlines():
        match = VARIANT.match(line.strip())
        if match:
            runs.append((match.group(1), changed_text(model, match.group(1), text, match.group(2)),
                         None))
            continue
        match = COUNTEREXAMPLE.match(line.strip())
        if match:
            runs.append((match.group(1), changed_text(model, match.group(1), text, match.group(2)),
                         match.group(3)))
    return runs


def check(name, text, out_dir, timeout, expected=None):
    """Generate, compile and run one verifier. Returns (passed, seconds, summary).

    With expected set, the run passes only if the verifier reports an error whose line
    holds that message.
    """
    source = out_dir / f"{name}.m"
    source.write_text(text)
    verifier = out_dir / name
    log = out_dir / f"{name}.log"
    steps = [["rumur", "--output", f"{verifier}.c", str(source)],
             ["cc", "-std=c11", "-O2", "-mcx16", "-o", str(verifier), f"{verifier}.c", "-lpthread"]]
    for step in steps:
        result = subprocess.run(step, capture_output=True, text=True)
        if result.returncode != 0:
            log.write_text(result.stdout + result.stderr)
            return False, 0.0, f"{step[0]} failed"
    start = time.monotonic()
    try:
        with open(log, "w") as output:
            result = subprocess.run([str(verifier)], stdout=output, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, time.monotonic() - start, f"over {timeout} s"
    seconds = time.monotonic() - start
    report = log.read_text()
    states = re.search(r"(\d+) states, \d+ rules fired", report)
    summary = f"{states.group(1)} states" if states else "no state count"
    if expected is None:
        passed = result.returncode == 0 and "No error found." in report
        return passed, seconds, summary
    failure = re.search(r"^\s*(assertion failed|invariant .* failed|deadlock).*$", report,
                        re.M | re.I)
    found = failure.group(0).strip() if failure else "no error"
    passed = result.returncode != 0 and failure is not None and expected in found
    return passed, seconds, f"{summary}, expected counterexample" if passed else f"{summary}, {found}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="build folder for the verifiers")
    parser.add_argument("--timeout", type=int, default=300, help="seconds a model may run")
    parser.add_argument("--model", action="append", help="run only this model (file stem)")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    models = sorted(Path(__file__).resolve().parent.glob("*.m"))
    if args.model:
        models = [model for model in models if model.stem in args.model]
    passed = 0
    failed = 0
    if not models:
        print("FAIL model: no model/*.m")
        failed += 1
    for model in models:
        for name, text, expected in variants(model):
            ok, seconds, summary = check(name, text, args.out, args.timeout, expected)
            line = f"{name} ({summary}, {seconds:.0f} s)"
            if ok:
                print(f"PASS {line}")
                passed += 1
            else:
                print(f"FAIL {line}, log {args.out / (name + '.log')}")
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
