"""Print the decode trace of one case of a core case file."""

import argparse

import numpy as np

from .decoder import decode
from .gen_core_cases import OUT_DIR, read_set


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("set", help="case set name, for example corner")
    parser.add_argument("index", type=int, help="case number, from 0")
    parser.add_argument("--frozen", action="store_true", help="also list frozen leaves")
    args = parser.parse_args()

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
