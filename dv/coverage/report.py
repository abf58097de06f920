#!/usr/bin/env python3
"""Summarize merged Verilator coverage of the RTL and the test plan cover points."""
import argparse
import collections
import fnmatch
import re
import sys


def parse_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit("%s:%d: an exclusion needs a reason" % (path, number))
            target, reason = parts
            match = re.fullmatch(r"([^:]+):(\d+)(?:-(\d+))?", target)
            if match:
                first = int(match.group(2))
                last = int(match.group(3) or first)
                rules.append((match.group(1), first, last, reason, text))
            elif ":" not in target:
                rules.append((target, 0, 10 ** 9, reason, text))
            else:
                sys.exit("%s:%d: cannot parse '%s'" % (path, number, target))
    return rules


def parse_points(path):
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.startswith("C "):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit("%s:%d: unparsed coverage line" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("page", "").split("/")[0]
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""), kind,
                   fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--cover-file", default="dv/coverage/dpf_cover.sv")
    parser.add_argument("--title", default="Coverage of the default build (6 regions, 24 tracks, ORBIT_BX 72)")
    parser.add_argument("--shared-filelist", help="file list of the other block, whose units are counted apart")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tests", type=int, default=0)
    parser.add_argument("--failed-tests", type=int, default=0)
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    with open(args.filelist) as handle:
        rtl = [line.strip() for line in handle if line.strip().endswith(".sv")]
    shared = set()
    if args.shared_filelist:
        with open(args.shared_filelist) as handle:
            shared = {line.strip() for line in handle if line.strip().endswith(".sv")} & set(rtl)
    rules = parse_exclusions(args.exclusions)
    points = parse_points(args.data)
    if not points:
        sys.exit("no coverage points in %s" % args.data)

    def normal(name):
        for file in rtl + [args.cover_file]:
            if name == file or name.endswith("/" + file):
                return file
        return None

    # Code points per file
    stats = {file: {"v_line": [0, 0], "v_branch": [0, 0]} for file in rtl}
    missed = collections.defaultdict(list)
    used_rules = set()
    covers = []
    for (name, line, column, kind, comment), count in sorted(points.items()):
        file = normal(name)
        if file is None:
            continue
        if kind == "v_user":
            if file == args.cover_file:
                covers.append((comment, line, count))
            continue
        if file == args.cover_file or kind not in ("v_line", "v_branch"):
            continue
        rule = next((r for r in rules if fnmatch.fnmatch(file, r[0]) and r[1] <= line <= r[2]), None)
        if rule:
            used_rules.add(rule[4])
            continue
        stats[file][kind][1] += 1
        if count > 0:
            stats[file][kind][0] += 1
        else:
            missed[file].append("%d %s" % (line, comment))

    unused = [r[4] for r in rules if r[4] not in used_rules]

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    lines = []
    lines.append("%s, %d scenarios" % (args.title, args.tests))
    lines.append("")
    lines.append("%-28s %15s %15s" % ("file", "lines", "branches"))
    totals = {"v_line": [0, 0], "v_branch": [0, 0]}
    for file in rtl:
        entry = stats[file]
        if entry["v_line"][1] + entry["v_branch"][1] == 0:
            continue
        cells = []
        for kind in ("v_line", "v_branch"):
            hit, total = entry[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append("%4d/%-4d %5.1f%%" % (hit, total, percent(hit, total)) if total else "%15s" % "-")
        lines.append("%-28s %15s %15s" % (file.split("/")[-1], cells[0], cells[1]))
    cells = ["%4d/%-4d %5.1f%%" % (hit, total, percent(hit, total)) for hit, total in totals.values()]
    lines.append("%-28s %15s %15s" % ("total", cells[0], cells[1]))
    hit = totals["v_line"][0] + totals["v_branch"][0]
    total = totals["v_line"][1] + totals["v_branch"][1]
    overall = percent(hit, total)
    lines.append("%-28s %15s" % ("lines and branches", "%4d/%-4d %5.1f%%" % (hit, total, overall)))
    if shared:
        # Units of both blocks count in each block's total, from that block's own runs only
        for label, group in (("own units", [f for f in rtl if f not in shared]), ("shared units", sorted(shared))):
            part_hit = sum(stats[f][kind][0] for f in group for kind in ("v_line", "v_branch"))
            part_total = sum(stats[f][kind][1] for f in group for kind in ("v_line", "v_branch"))
            lines.append("%-28s %15s" % (label, "%4d/%-4d %5.1f%%" % (part_hit, part_total,
                                                                     percent(part_hit, part_total))))

    lines.append("")
    lines.append("Cover points")
    unhit = 0
    for comment, line, count in covers:
        label = comment if comment else "line %d" % line
        lines.append("  %-40s %8d%s" % (label, count, "" if count else "  FAIL"))
        unhit += count == 0

    lines.append("")
    lines.append("Exclusions applied: %d of %d" % (len(used_rules), len(rules)))
    for text in unused:
        lines.append("  unused exclusion: %s" % text)

    if missed:
        lines.append("")
        lines.append("Uncovered points (line, kind)")
        for file in rtl:
            if missed[file]:
                lines.append("  %s: %s" % (file, ", ".join(missed[file])))

    failures = []
    if overall < args.target:
        failures.append("lines and branches %.1f%% under %g%%" % (overall, args.target))
    if not covers:
        failures.append("no cover points found for %s" % args.cover_file)
    if unhit:
        failures.append("%d cover points not hit" % unhit)
    if unused:
        failures.append("%d exclusions match no point" % len(unused))
    if args.failed_tests:
        failures.append("a scenario failed")
    lines.append("")
    lines.append("Result: " + ("FAIL, " + "; ".join(failures) if failures else "PASS"))

    with open(args.summary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
