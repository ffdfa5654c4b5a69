#!/usr/bin/env python3
"""Regenerates the committed case files and constant tables and compares them byte for byte."""

import argparse
import importlib
import importlib.util
import resource
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
CASES = "dv/tests/cases"


class Generator:
    """One generator, how to run it into a folder, and the committed files it owns.

    A generator with sets writes one <set>.txt per set into the folder it is
    given. A generator without files owns every file of its committed folder.
    """

    def __init__(self, command, folder, files=None, sets=None, slow=()):
        self.command = command
        self.folder = folder
        self.files = files
        self.sets = sets
        self.slow = slow

    def set_names(self):
        module_name, attributes = self.sets
        if module_name.endswith(".py"):
            spec = importlib.util.spec_from_file_location("generator", ROOT / module_name)
            module = importlib.util.module_from_spec(spec)
            spec.loader.exec_module(module)
        else:
            sys.path.insert(0, str(ROOT))
            module = importlib.import_module(module_name)
        names = []
        for attribute in attributes:
            names += list(getattr(module, attribute))
        return names


# The slowest sets and cases are left out unless --all is given. Alone, each
# engine and core set left out took 8 s to 31 s of processor time, and each top
# case 2.2 s to 26 s, together about two thirds of the whole comparison.
GENERATORS = {
    "top": Generator([sys.executable, "-m", "dv.model.gen_top_cases", "--out", "{out}"], f"{CASES}/top",
                     sets=("dv.model.gen_top_cases", ("CASES",)),
                     slow=("slot48_et_adaptive", "slot48_et", "fast_differ", "slot48_et_standard", "pbch_stale",
                           "pbch_keep_expiry", "fast_deadline", "deadline", "pbch_search", "adaptive_expiry_passes",
                           "fast_toggle", "slot48", "pbch_saturate", "fast_differ_standard")),
    "engine": Generator([sys.executable, "dv/unit/engine/gen_engine_cases.py", "--out", "{out}"],
                        f"{CASES}/engine", sets=("dv/unit/engine/gen_engine_cases.py", ("SETS",)),
                        slow=("chain", "fast_corner", "fast_two_frames")),
    "core": Generator([sys.executable, "-m", "dv.model.gen_core_cases", "--out", "{out}"], f"{CASES}/core",
                      sets=("dv.model.gen_core_cases", ("SETS", "ADAPTIVE_SETS", "SFN_SETS")),
                      slow=("fast", "sfn")),
    "construct": Generator([sys.executable, "dv/unit/construct/gen_cases.py", "--out", "{out}/tables.txt"],
                           f"{CASES}/construct", files=["tables.txt"]),
    "construct_uci": Generator([sys.executable, "dv/unit/construct/gen_uci_cases.py", "--out",
                                "{out}/uci_masks.txt"], f"{CASES}/construct", files=["uci_masks.txt"]),
    "history": Generator([sys.executable, "dv/unit/history/gen_cases.py", "--out", "{out}/passes.txt"],
                         f"{CASES}/history", files=["passes.txt"]),
    "rate": Generator([sys.executable, "dv/unit/rate/gen_cases.py", "--out", "{out}/buffers.txt"],
                      f"{CASES}/rate", files=["buffers.txt"]),
    "pbch": Generator([sys.executable, "-m", "dv.model.gen_pbch_cases", "--out", "{out}/code.txt"],
                      f"{CASES}/pbch", files=["code.txt"]),
    "uci": Generator([sys.executable, "dv/unit/uci/gen_cases.py", "--out", "{out}"], f"{CASES}/uci"),
    "polar_pkg": Generator([sys.executable, "dv/model/gen_polar_pkg.py", "{out}/rsl_polar_pkg.sv"],
                           "rtl", files=["rsl_polar_pkg.sv"]),
}


def first_difference(committed, generated):
    old = committed.read_bytes().splitlines()
    new = generated.read_bytes().splitlines()
    for number, (a, b) in enumerate(zip(old, new), 1):
        if a != b:
            return f"line {number}"
    return f"line {min(len(old), len(new)) + 1}"


def check(name, generator, everything):
    """Problems found for one generator, as lines of text."""
    folder = ROOT / generator.folder
    args = []
    skipped = set()
    if generator.sets:
        names = generator.set_names()
        unknown = sorted(set(generator.slow) - set(names))
        if unknown:
            return [f"{name}: slow sets {unknown} are not sets of the generator"]
        if not everything:
            skipped = set(generator.slow)
        args = [set_name for set_name in names if set_name not in skipped]

    with tempfile.TemporaryDirectory(prefix=f"cases_{name}_") as temp:
        out = Path(temp)
        command = [part.replace("{out}", temp) for part in generator.command] + args
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if run.returncode != 0:
            return [f"{name}: the generator exited with code {run.returncode}"] + run.stderr.splitlines()[-20:]

        if generator.files:
            expected = generator.files
        elif generator.sets:
            expected = [f"{set_name}.txt" for set_name in args]
        else:
            expected = sorted(path.name for path in out.iterdir())
        problems = []

        # Generated against committed
        for file_name in expected:
            generated = out / file_name
            committed = folder / file_name
            relative = f"{generator.folder}/{file_name}"
            if not generated.exists():
                problems.append(f"{relative}: not written by the generator")
            elif not committed.exists():
                problems.append(f"{relative}: written by the generator but not committed")
            elif committed.read_bytes() != generated.read_bytes():
                problems.append(f"{relative}: differs from the generator's output from "
                                f"{first_difference(committed, generated)}")

        # Committed files that the generator does not write
        if not generator.files:
            owned = set(expected) | {f"{set_name}.txt" for set_name in skipped}
            for path in sorted(folder.iterdir()):
                if path.name not in owned:
                    problems.append(f"{generator.folder}/{path.name}: committed but not written by the generator")
    return problems


# Folders of small case files that are written by hand
HAND_WRITTEN = {f"{CASES}/port_budgets"}


def unowned_files():
    """Case files that belong to no generator and lie in no folder of hand-written files."""
    owned = set()
    folders = set(HAND_WRITTEN)
    for generator in GENERATORS.values():
        if generator.files:
            owned |= {f"{generator.folder}/{file_name}" for file_name in generator.files}
        else:
            folders.add(generator.folder)
    problems = []
    for path in sorted((ROOT / CASES).rglob("*")):
        relative = path.relative_to(ROOT).as_posix()
        if path.is_file() and relative not in owned and path.parent.relative_to(ROOT).as_posix() not in folders:
            problems.append(f"{relative}: no generator writes it")
    return problems


def processor_time():
    """Seconds of this process and its finished children."""
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("generators", nargs="*", help=f"any of {', '.join(GENERATORS)} (default all)")
    parser.add_argument("--all", action="store_true", help="also the slow sets")
    parser.add_argument("--owners", action="store_true", help="only check that every case file has a generator")
    parser.add_argument("--list", action="store_true", help="print the generator names and stop")
    args = parser.parse_args()
    if args.list:
        print(" ".join(GENERATORS))
        return 0

    unknown = [name for name in args.generators if name not in GENERATORS]
    if unknown:
        print(f"FAIL unknown generators {unknown}")
        return 1
    names = [] if args.owners else args.generators or list(GENERATORS)

    problems = []
    if args.owners or not args.generators:
        problems = unowned_files()
        print(f"{'FAIL' if problems else 'PASS'} owners", flush=True)
    for name in names:
        start = processor_time()
        found = check(name, GENERATORS[name], args.all)
        print(f"{'FAIL' if found else 'PASS'} {name} ({processor_time() - start:.1f} s of processor time)",
              flush=True)
        problems += found
    for line in problems:
        print(f"    {line}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
