#!/usr/bin/env python3
"""Check every Murphi model in model/, and the variants each one names, with rumur."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

# A line "-- variant NAME: CONST value, CONST value" asks for one more run with those constants
VARIANT = re.compile(r"^--\s*variant\s+(\w+)\s*:\s*(.+)$")


def variants(model):
    """The model's own run first, then its variants, as (name, text)."""
    text = model.read_text()
    runs = [(model.stem, text)]
    for line in text.splitlines():
        match = VARIANT.match(line.strip())
        if not match:
            continue
        changed = text
        for setting in match.group(2).split(","):
            constant, value = setting.split()
            changed, count = re.subn(rf"(?m)^(\s*{constant}\s*:\s*)[^;]+;", rf"\g<1>{value};",
                                     changed, count=1)
            if count != 1:
                raise SystemExit(f"{model}: variant {match.group(1)} names no constant {constant}")
        runs.append((match.group(1), changed))
    return runs


def check(name, text, out_dir, timeout):
    """Generate, compile and run one verifier. Returns (passed, seconds, summary)."""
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
    passed = result.returncode == 0 and "No error found." in report
    return passed, seconds, summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="build folder for the verifiers")
    parser.add_argument("--timeout", type=int, default=300, help="seconds a model may run")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    models = sorted(Path(__file__).resolve().parent.glob("*.m"))
    passed = 0
    failed = 0
    if not models:
        print("FAIL model: no model/*.m")
        failed += 1
    for model in models:
        for name, text in variants(model):
            ok, seconds, summary = check(name, text, args.out, args.timeout)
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
