#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table (deliberate test bugs, applied to copies only)."""
import argparse
import csv
import os
import re
import subprocess
import sys

# Fault operators, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!&|^~])~(?=[A-Za-z_(])", ""),
    (r"(?<![!=<>])!(?=[A-Za-z_(])", ""),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|state|phase|count|cnt|start|last|first|pending|lock|flag|ready|slot|open|learn|select|bank|"
    r"epoch|abort|flip|inflight|in_flight|done|busy|error|err\b|drop|stray|reject|accept|close")

# Units of each block by file name prefix. The shared units belong to Dahlia-PF's table.
BLOCKS = {
    "dpf": {
        "ingress": ["dpf_timing", "dpf_link_rx", "dpf_event_builder", "dpf_deskew_fifo"],
        "regionizer": ["dpf_regionizer", "dpf_region_sorter", "dpf_region_route", "dpf_vertex"],
        "linker": ["dpf_linker"],
        "puppi": ["dpf_puppi"],
        "sorter": ["dpf_sorter", "dpf_sort", "dpf_output"],
        "config": ["dpf_config", "dpf_apb_regs", "dpf_commit_engine", "dpf_crc32"],
    },
    "tf": {
        "hough": ["dpf_tf_stub_store", "dpf_tf_hough", "dpf_tf_front"],
        "readout": ["dpf_tf_readout"],
        "fitter": ["dpf_tf_fit"],
        "formatter": ["dpf_tf_format"],
        "output": ["dpf_tf_output", "dpf_tf_status", "dpf_ram_1r1w"],
        "config": ["dpf_tf_config"],
    },
    "calo": {
        "towers": ["dpf_calo_towers", "dpf_calo_window"],
        "clusters": ["dpf_calo_clusters", "dpf_calo_em_finder", "dpf_calo_had_finder", "dpf_calo_cluster_queue"],
        "jets": ["dpf_calo_jets", "dpf_calo_jet_finder", "dpf_calo_jet_sorter"],
        "sums": ["dpf_calo_sums"],
        "output": ["dpf_calo_out_lane", "dpf_calo_status"],
        "config": ["dpf_calo_config"],
    },
}
UNITS = BLOCKS["dpf"]


def unit_of(path):
    base = os.path.basename(path)
    for unit, prefixes in UNITS.items():
        if any(base.startswith(p) for p in prefixes):
            return unit
    return None


def fault(line):
    code = line.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match is None:
            continue
        return code.rstrip(), (code[:match.start()] + replacement + code[match.end():]).rstrip()
    return None


def candidates(files):
    rows = []
    for path in files:
        in_block_comment = False
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if "/*" in text:
                    in_block_comment = "*/" not in text
                    continue
                if in_block_comment:
                    in_block_comment = "*/" not in text
                    continue
                if not text or text.startswith("//") or text.startswith("import ") or text.startswith("localparam"):
                    continue
                if re.match(r"^(module|endmodule|input|output|parameter|assert|cover|assume|property|logic|wire|typedef|genvar|for \(|`)", text):
                    continue
                if fault(line) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                rows.append((path, number, kind))
    return rows


def shuf(lines, count, seed):
    """Shuffle with coreutils shuf, fed a fixed byte stream so that the draw can be repeated."""
    if not lines:
        return []
    os.makedirs("build/mutants", exist_ok=True)
    pool = "build/mutants/pool.txt"
    source = "build/mutants/random.bin"
    with open(pool, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(source, "wb") as handle:
        handle.write((seed + "\n").encode() * (1 << 16))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", pool],
                            capture_output=True, text=True, check=True)
    return [entry for entry in result.stdout.splitlines() if entry]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="mutants/table.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="dahlia-pf-mutants")
    parser.add_argument("--block", default="dpf", choices=sorted(BLOCKS))
    parser.add_argument("--units", default=None)
    args = parser.parse_args()
    global UNITS
    UNITS = BLOCKS[args.block]
    if args.units is None:
        args.units = ",".join(UNITS)

    files = sorted(os.path.join("rtl", f) for f in os.listdir("rtl") if f.endswith(".sv") and unit_of(f))
    wanted = args.units.split(",")
    rows = [r for r in candidates(files) if unit_of(r[0]) in wanted]

    existing = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            existing = list(csv.DictReader(handle))
    taken = {(r["file"], int(r["line"])) for r in existing}

    # Half control, half data, spread over the units
    need = args.count - len(existing)
    picked = []
    for kind, share in (("control", need // 2), ("data", need - need // 2)):
        pool = [f"{p}:{n}" for p, n, k in rows if k == kind and (p, n) not in taken]
        per_unit = {}
        for entry in shuf(pool, len(pool), f"{args.seed}-{kind}"):
            per_unit.setdefault(unit_of(entry.split(":")[0]), []).append(entry)
        order = [u for u in wanted if u in per_unit]
        while share > 0 and any(per_unit.get(u) for u in order):
            for unit in order:
                if share and per_unit.get(unit):
                    picked.append((per_unit[unit].pop(0), kind))
                    share -= 1

    next_id = max((int(r["id"][1:]) for r in existing), default=0) + 1
    for entry, kind in picked:
        path, number = entry.rsplit(":", 1)
        with open(path, encoding="utf-8") as handle:
            line = handle.readlines()[int(number) - 1]
        old, new = fault(line)
        existing.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "kind": kind, "file": path,
                         "line": number, "old": old.strip(), "new": new.strip(), "test": "", "result": "not run"})
        next_id += 1

    os.makedirs(os.path.dirname(args.table), exist_ok=True)
    with open(args.table, "w", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "unit", "kind", "file", "line", "old", "new", "test",
                                                    "result"])
        writer.writeheader()
        writer.writerows(existing)
    print(f"{len(existing)} rows in {args.table}")


if __name__ == "__main__":
    sys.exit(main())
