#!/usr/bin/env python3
"""Layout results per unit from the flow's reports, checked against the pass criteria."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def read_check(path):
    """Worst slack per corner and unrouted nets, written by syn/pnr_check.tcl."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    own = {}
    own_checked = False
    latency = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if line.startswith("latency "):
            if line == "latency none":
                continue
            found = re.fullmatch(r"latency (\w+) (-?\d+\.\d+) (-?\d+\.\d+)", line)
            if not found:
                raise ReportError(f"cannot parse '{line}' in {path}")
            latency[found[1]] = (float(found[2]), float(found[3]))
        elif line.startswith("own tree "):
            own_checked = True
            if line == "own tree none":
                continue
            found = re.fullmatch(r"own tree (\w+) setup (-?\d+\.\d+) hold (-?\d+\.\d+)", line)
            if not found:
                raise ReportError(f"cannot parse '{line}' in {path}")
            # A unit passes only with its inputs launched from its own tree as well
            own[(found[1], "setup")] = float(found[2])
            own[(found[1], "hold")] = float(found[3])
        elif line.startswith("slack "):
            found = re.fullmatch(r"slack (\w+) (setup|hold) (-?\d+\.\d+)", line)
            if not found:
                raise ReportError(f"cannot parse '{line}' in {path}")
            slack[(found[1], found[2])] = float(found[3])
        elif line.startswith("unrouted nets"):
            found = re.fullmatch(r"unrouted nets (\d+)", line)
            if not found:
                raise ReportError(f"cannot parse '{line}' in {path}")
            unrouted = int(found[1])
        elif line.startswith("parasitics") and line != "parasitics spef":
            raise ReportError(f"timing in {path} was not from extracted parasitics: '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"no {check} slack for corner {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    if not own_checked:
        raise ReportError(f"no timing with the inputs launched from the unit's own tree in {path}")
    for corner in CORNERS:
        if own and (corner, "hold") not in own:
            raise ReportError(f"no own-tree timing for corner {corner} in {path}")
    for key, value in own.items():
        slack[key] = min(slack[key], value)
    return slack, unrouted, latency


def read_time(path):
    """Wall time and peak memory from GNU time -v."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    found = re.search(r"Command exited with non-zero status (\d+)", text)
    if found:
        raise ReportError(f"the flow exited with status {found[1]}, see {path.parent}/flow.log")
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not memory:
        raise ReportError(f"cannot parse {path}")
    seconds = int(wall[1] or 0) * 3600 + int(wall[2]) * 60 + float(wall[3])
    return seconds, int(memory[1]) / 1024 / 1024


def read_synth_cells(path):
    """Cell count of the whole unit, the last count in Yosys' statistics (the design hierarchy total)."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    counts = re.findall(r"^\s+(\d+)\s+\S+ cells$", path.read_text(), re.MULTILINE)
    if not counts:
        raise ReportError(f"no cell count in {path}")
    return int(counts[-1])


def unit_results(work, unit):
    base = Path("asap7") / unit / "base"
    logs = work / unit / "logs" / base
    finish = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    slack, unrouted, latency = read_check(logs / "pnr_check.log")
    seconds, memory = read_time(work / unit / "time.txt")
    return {
        "synth cells": read_synth_cells(work / unit / "reports" / base / "synth_stat.txt"),
        "cells": metric(finish, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "area": metric(finish, "finish__design__instance__area__stdcell", logs / "6_report.json"),
        "slack": slack,
        "latency": latency,
        "drc": metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json"),
        "unrouted": unrouted,
        "minutes": seconds / 60,
        "memory": memory,
    }


def failures(result):
    missed = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if result["slack"][(corner, check)] < 0:
                missed.append(f"{corner} {check} slack {result['slack'][(corner, check)]:.1f} ps")
    if result["drc"] != 0:
        missed.append(f"{result['drc']} DRC violations")
    if result["unrouted"] != 0:
        missed.append(f"{result['unrouted']} unrouted nets")
    return missed


def tree_text(latency, corner):
    if corner not in latency:
        return "-"
    low, high = latency[corner]
    return f"{low:.1f}-{high:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="folder holding one flow work folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # The clock tree latency is shown beside the result and is not a pass criterion. Layouts checked before it was
    # reported show a dash.
    header = ("unit", "synth cells", "cells", "area um2", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "unrouted",
              "minutes", "peak GB", "BC tree", "result")
    rows = []
    failed = 0
    for unit in args.units:
        try:
            result = unit_results(args.work, unit)
        except ReportError as error:
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("ERROR",))
            print(f"{unit}: ERROR {error}", file=sys.stderr)
            failed += 1
            continue
        missed = failures(result)
        slack = result["slack"]
        rows.append((unit, str(result["synth cells"]), str(result["cells"]), f"{result['area']:.1f}",
                     f"{slack[('WC', 'setup')]:.1f}", f"{slack[('WC', 'hold')]:.1f}",
                     f"{slack[('BC', 'setup')]:.1f}", f"{slack[('BC', 'hold')]:.1f}",
                     str(result["drc"]), str(result["unrouted"]), f"{result['minutes']:.1f}",
                     f"{result['memory']:.2f}", tree_text(result["latency"], "BC"), "FAIL" if missed else "pass"))
        if missed:
            print(f"{unit}: FAIL {', '.join(missed)}", file=sys.stderr)
            failed += 1

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    print(f"{len(rows) - failed} of {len(rows)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
