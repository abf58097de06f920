#!/usr/bin/env python3
"""Mutant table helper for run_mutants.sh: list rows, plant one row in a copy, fold outcomes into results.csv."""
import argparse
import csv
import os
import sys

LINE_GONE = 3


def read_table(path):
    with open(path, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(handle))


def list_rows(args):
    rows = read_table(args.table)
    wanted = set(args.ids)
    unknown = wanted - {row["id"] for row in rows}
    if unknown:
        print(f"ERROR: no row {', '.join(sorted(unknown))} in {args.table}", file=sys.stderr)
        return 1
    for row in rows:
        if not wanted or row["id"] in wanted:
            print(f"{row['id']}\t{row['test']}")
    return 0


def apply(args):
    row = next((r for r in read_table(args.table) if r["id"] == args.id), None)
    if row is None:
        print(f"ERROR: no row {args.id} in {args.table}", file=sys.stderr)
        return 1
    path = os.path.join(args.copy, row["file"])
    number = int(row["line"])
    old, new = row["old"].strip(), row["new"].strip()
    if old == new:
        print(f"ERROR: {args.id} changes nothing", file=sys.stderr)
        return 1
    if not os.path.isfile(path):
        print(f"{args.id}: {row['file']} is gone")
        return LINE_GONE
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()

    # Same comparison as the draw, on the code part of the line
    found = lines[number - 1] if number <= len(lines) else ""
    if found.split("//")[0].strip() != old:
        print(f"{args.id}: line {number} of {row['file']} is now: {found.strip()}")
        return LINE_GONE

    lines[number - 1] = found.replace(old, new, 1)
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    print(f"{args.id}: {row['file']}:{number}")
    print(f"- {old}")
    print(f"+ {new}")
    return 0


def read_waivers(path):
    if not os.path.exists(path):
        return {}, []
    problems = []
    waivers = {}
    for row in read_table(path):
        reason = (row.get("reason") or "").strip()
        if not reason:
            problems.append(f"waiver of {row.get('id')} has no reason")
        waivers[row.get("id")] = reason
    if len(waivers) > 2:
        problems.append(f"{len(waivers)} waivers, at most two are allowed")
    return waivers, problems


def read_known(path):
    known = {}
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("mutant_"):
                    key, _, reason = line.rstrip("\n").partition(" ")
                    known[key[len("mutant_"):]] = reason
    return known


def read_proved(path):
    """Rows proved equivalent, one a line as ID TOOL, where TOOL names the proof (eqy or sby)"""
    if not path or not os.path.isfile(path):
        return {}
    proved = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if words:
                proved[words[0]] = words[1] if len(words) > 1 else "eqy"
    return proved


def report(args):
    rows = read_table(args.table)
    outcomes = {}
    for name in os.listdir(args.out):
        path = os.path.join(args.out, name, "outcome")
        if os.path.isfile(path):
            with open(path, encoding="utf-8") as handle:
                key, result, seconds = handle.read().rstrip("\n").split("\t")
                outcomes[key] = (result, seconds)
    waivers, problems = read_waivers(args.waivers)
    known = read_known(args.known)
    proved = read_proved(args.proved)

    # A kill only counts where the unmutated design passes the same test
    baseline = {}
    for key, (result, seconds) in outcomes.items():
        if key.startswith("base:"):
            baseline[key[len("base:"):]] = result
            print(f"baseline {key[len('base:'):]}: {result} ({seconds} s)")

    counts = {}
    failed = list(problems)
    fields = list(rows[0].keys()) + ["seconds"]
    for row in rows:
        result, seconds = outcomes.get(row["id"], ("not run", ""))
        if args.baseline and result in ("killed", "survived") and baseline.get(row["test"]) != "passed":
            result = "no baseline" if row["test"] not in baseline else "base fails"
        row["result"] = result
        row["seconds"] = seconds
        counts[result] = counts.get(result, 0) + 1
        if result == "survived" and row["id"] in proved:
            print(f"{row['id']} survived, proved equivalent by {proved[row['id']]}")
        elif result == "survived" and row["id"] in waivers:
            print(f"{row['id']} survived, waived: {waivers[row['id']]}")
        elif result == "survived" and row["id"] in known:
            print(f"{row['id']} survived, known issue: {known[row['id']]}")
        elif result == "survived":
            failed.append(f"{row['id']} survived ({row['test']})")
        elif result not in ("killed", "no build"):
            failed.append(f"{row['id']} {result}, log {os.path.join(args.out, row['id'], 'test.log')}")
        if result in ("no build", "line gone"):
            print(f"{row['id']} {result}, remove the row from the table")
    for key in waivers:
        if key not in {row["id"] for row in rows}:
            failed.append(f"waiver of {key} names no row")

    with open(os.path.join(args.out, "results.csv"), "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(rows)

    for problem in failed:
        print(f"FAILED: {problem}")
    summary = f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, " \
              f"{counts.get('no build', 0)} no build"
    others = [f"{count} {result}" for result, count in sorted(counts.items())
              if result not in ("killed", "survived", "no build")]
    print(", ".join([summary] + others))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("list")
    command.add_argument("table")
    command.add_argument("ids", nargs="*")
    command = commands.add_parser("apply")
    command.add_argument("table")
    command.add_argument("id")
    command.add_argument("copy")
    command = commands.add_parser("report")
    command.add_argument("table")
    command.add_argument("out")
    command.add_argument("--waivers", default="mutants/waivers.csv")
    command.add_argument("--known", default="dv/known_issues.txt")
    command.add_argument("--proved", default="")
    command.add_argument("--no-baseline", dest="baseline", action="store_false")
    args = parser.parse_args()
    return {"list": list_rows, "apply": apply, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
