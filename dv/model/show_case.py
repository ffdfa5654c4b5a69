"""Print the decode trace of one case of a core case file, or the expected records of a top-level case."""

import argparse

import numpy as np

from .decoder import decode
from .gen_core_cases import OUT_DIR, read_set


STATUS = ("ok", "nodci", "late", "error")


def show_records(name):
    """One line per expected record: index, kind, slot, status, modes and list size, per alternative."""
    from .gen_top_cases import OUT_DIR as TOP_DIR
    lines = (TOP_DIR / f"{name}.txt").read_text().splitlines()
    for position, line in enumerate(lines):
        fields = line.split()
        if not fields or fields[0] != "expect":
            continue
        shown = []
        for alternative in lines[position + 1:position + 1 + int(fields[4])]:
            value = int(alternative.split()[0], 16)
            kind, slot = value & 0xF, (value >> 16) & 0xFFFF
            if kind == 1:
                shown.append(f"result slot {slot:04x} {STATUS[(value >> 4) & 3]} fast {(value >> 82) & 1} "
                             f"adaptive {(value >> 83) & 1} list {(value >> 84) & 0xF} "
                             f"metric {(value >> 72) & 0x3FF}")
            elif kind == 2:
                counts = [(value >> (64 + 8 * k)) & 0xFF for k in range(4)]
                shown.append(f"slot_done slot {slot:04x} fast {(value >> 48) & 1} adaptive {(value >> 49) & 1} "
                             f"counts {counts}")
            else:
                shown.append(f"kind {kind} {STATUS[(value >> 4) & 3]}")
        print(f"{fields[1]:>5} " + " | ".join(shown))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("set", help="case set name, for example corner, or a top-level case with --records")
    parser.add_argument("index", type=int, nargs="?", default=0, help="case number, from 0")
    parser.add_argument("--frozen", action="store_true", help="also list frozen leaves")
    parser.add_argument("--records", action="store_true", help="list the expected records of a top-level case")
    args = parser.parse_args()
    if args.records:
        show_records(args.set)
        return

    case, record = read_set(OUT_DIR / f"{args.set}.txt")[args.index]
    outcome = decode(case["llrs"], case["A"], case["E"], case["kind"], case["rntis"],
                     et=bool(case["et"]), trace=True, fast=bool(case["fast"]))
    print(f"A {case['A']} E {case['E']} N {outcome.N} kind {case['kind']} "
          f"rntis {[hex(r) for r in case['rntis']]} et {case['et']} fast {case['fast']}")
    np.set_printoptions(linewidth=200)
    for event in outcome.trace:
        if event["event"] == "info":
            alive = "".join("".join(str(int(b)) for b in row) + " " for row in event["alive"])
            print(f"leaf {event['leaf']:3d} bit {event['bit']:3d} parents {event['parents']} "
                  f"bits {event['bits']} metrics {event['metrics']} alive {alive}")
        elif event["event"] == "rate0":
            print(f"leaf {event['leaf']:3d} rate-0 stage {event['stage']} cost {event['cost'][:len(event['metrics'])]} "
                  f"metrics {event['metrics']}")
        elif event["event"] in ("rep", "rate1", "spc"):
            print(f"leaf {event['leaf']:3d} {event['event']} stage {event['stage']} "
                  f"{len(event['splits'])} sorts metrics {event['metrics']}")
            for split in event["splits"]:
                print(f"    parents {split['parents']} bits {split['bits']} metrics {split['metrics']}")
        elif event["event"] == "entry":
            continue
        elif args.frozen:
            print(f"leaf {event['leaf']:3d} frozen metrics {event['metrics']}")
    print(f"ok_mask {outcome.ok_mask} metric {outcome.metric} winner {outcome.winner} et_leaf {outcome.et_leaf}")
    print(f"file    {record['ok_mask']} {record['metric']} {record['winner']} {record['et_leaf']}")


if __name__ == "__main__":
    main()
