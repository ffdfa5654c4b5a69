#!/usr/bin/env python3
"""Prints the layout figures of each unit from the flow's reports and checks them."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path, keys):
    if not path.exists():
        raise Missing(f"{path} not found")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in metrics:
            raise Missing(f"{path} has no {key}")
        values[key] = metrics[key]
    return values


def read_final_checks(path):
    if not path.exists():
        raise Missing(f"{path} not found")
    text = path.read_text()
    nets = re.search(r"^nets routed (\d+) unrouted (\d+)$", text, re.MULTILINE)
    if not nets:
        raise Missing(f"{path} has no net counts")
    slack = {}
    for corner in CORNERS:
        match = re.search(
            rf"^corner {corner} setup (\S+) hold (\S+)$", text, re.MULTILINE
        )
        if not match:
            raise Missing(f"{path} has no slack for corner {corner}")
        slack[corner] = (float(match.group(1)), float(match.group(2)))
    delays = re.search(
        r"^port delays expected (\d+) referenced (\d+) unreferenced (\d+)$",
        text,
        re.MULTILINE,
    )
    if not delays:
        raise Missing(f"{path} has no port delay count")
    port_delays = tuple(int(count) for count in delays.groups())
    return int(nets.group(1)), int(nets.group(2)), slack, port_delays


def unit_figures(work, name, variant):
    logs = work / "logs" / PLATFORM / name / variant
    reports = work / "reports" / PLATFORM / name / variant
    route = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = read_json(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__area__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
        ],
    )
    routed, unrouted, slack, port_delays = read_final_checks(
        reports / "6_final_checks.rpt"
    )
    return {
        "routed": routed,
        "unrouted": unrouted,
        "drc": int(route["detailedroute__route__drc_errors"]),
        "slack": slack,
        "port_delays": port_delays,
        "cells": int(final["finish__design__instance__count__stdcell"]),
        "macros": int(final["finish__design__instance__count__macros"]),
        "area": float(final["finish__design__instance__area"]),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="the flow's work folder")
    parser.add_argument("--variant", default="base")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    work = Path(args.work)

    header = (
        f"{'unit':22} {'routed':>7} {'unrouted':>8} {'drc':>4} "
        + " ".join(f"{c + ' setup':>9} {c + ' hold':>8}" for c in CORNERS)
        + f" {'cells':>8} {'macros':>6} {'area um2':>10} {'port delays':>11}"
    )
    print(header)
    failures = []
    for unit in args.units:
        try:
            figures = unit_figures(work, unit, args.variant)
        except Missing as error:
            print(f"{unit:22} missing: {error}")
            failures.append(f"{unit}: {error}")
            continue
        slack_columns = " ".join(
            f"{figures['slack'][c][0]:9.1f} {figures['slack'][c][1]:8.1f}"
            for c in CORNERS
        )
        print(
            f"{unit:22} {figures['routed']:7d} {figures['unrouted']:8d} "
            f"{figures['drc']:4d} {slack_columns} {figures['cells']:8d} "
            f"{figures['macros']:6d} {figures['area']:10.1f} "
            f"{figures['port_delays'][1]:11d}"
        )
        expected, referenced, unreferenced = figures["port_delays"]
        if referenced != expected or unreferenced:
            failures.append(
                f"{unit}: {referenced} of {expected} port delays refer to a clock "
                f"sink, {unreferenced} to none"
            )
        if figures["unrouted"]:
            failures.append(f"{unit}: {figures['unrouted']} nets unrouted")
        if figures["drc"]:
            failures.append(f"{unit}: {figures['drc']} router DRC violations")
        for corner in CORNERS:
            setup, hold = figures["slack"][corner]
            if setup < 0:
                failures.append(f"{unit}: setup slack {setup} ps at {corner}")
            if hold < 0:
                failures.append(f"{unit}: hold slack {hold} ps at {corner}")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"{len(args.units) - len({f.split(':')[0] for f in failures})} units met, "
          f"{len({f.split(':')[0] for f in failures})} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
