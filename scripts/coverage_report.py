#!/usr/bin/env python3
"""Per-unit line and branch coverage of rtl/ from a merged Verilator coverage file."""
import argparse
import re
import sys
from collections import defaultdict

# Units by file name, first match wins
UNITS = [
    ("common", r"^rtl/common/"),
    ("mesh_adapter", r"^rtl/aln_mesh_"),
    ("core_fe", r"^rtl/aln_core_fe"),
    ("admission", r"^rtl/aln_admission"),
    ("order_table", r"^rtl/aln_order_"),
    ("desc_cache", r"^rtl/aln_desc_"),
    ("atomic_seq", r"^rtl/aln_atomic_"),
    ("queue_mgr", r"^rtl/aln_queue_"),
    ("payload_mover", r"^rtl/aln_(payload_mover|mover_)"),
    ("graph_copy", r"^rtl/aln_graph_"),
    ("cache_maint", r"^rtl/aln_cache_maint"),
    ("mem_port", r"^rtl/aln_mem_"),
    ("notify", r"^rtl/aln_notify"),
    ("regs", r"^rtl/aln_regs"),
    ("top", r"^rtl/aln_(nma|pkg)"),
]

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return None


def read_points(path):
    """Returns {(file, line, column, type, kind): hit}, one point per source position.

    The same position in several instances or testbenches is one point, hit if any of them hit it.
    """
    points = {}
    user = {}
    with open(path, encoding="latin-1") as data:
        for number, raw in enumerate(data, 1):
            line = raw.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = RECORD.match(line)
            if not match:
                sys.exit(f"error: {path}:{number}: record not understood")
            items = [item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]]
            if any(len(item) != 2 for item in items):
                sys.exit(f"error: {path}:{number}: field not understood")
            fields = dict(items)
            hit = int(match.group(2)) > 0
            kind = fields.get("t", "")
            file = re.sub(r"^.*?(?=(rtl|dv)/)", "", fields.get("f", ""))
            if kind == "user":
                name = fields.get("h", "")
                user[name] = user.get(name, False) or hit
                continue
            if not file.startswith("rtl/") or kind not in ("line", "branch"):
                continue
            if not fields.get("l", "").isdigit():
                sys.exit(f"error: {path}:{number}: point without a line number")
            key = (file, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] = points.get(key, False) or hit
    return points, user


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--missed", help="write every missed point here")
    parser.add_argument("merged")
    args = parser.parse_args()

    points, user = read_points(args.merged)
    if not points:
        sys.exit("error: no rtl/ line or branch points found")

    counts = defaultdict(lambda: [0, 0])
    for (file, _, _, kind, _), hit in points.items():
        unit = unit_of(file)
        if unit is None:
            sys.exit(f"error: {file} belongs to no unit")
        counts[(unit, kind)][0] += hit
        counts[(unit, kind)][1] += 1

    if args.missed:
        with open(args.missed, "w") as missed:
            for file, line, column, kind, what in sorted(k for k, hit in points.items() if not hit):
                missed.write(f"{file}:{line}:{column} {kind} {what}\n")

    print(f"{'unit':<16}{'lines':>14}{'%':>8}{'branches':>14}{'%':>8}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit, _ in UNITS:
        if (unit, "line") not in counts and (unit, "branch") not in counts:
            continue
        row = f"{unit:<16}"
        for kind in ("line", "branch"):
            hit, count = counts[(unit, kind)]
            total[kind][0] += hit
            total[kind][1] += count
            row += f"{f'{hit}/{count}':>14}{percent(hit, count):>8.1f}"
        print(row)
    row = f"{'total':<16}"
    for kind in ("line", "branch"):
        row += f"{f'{total[kind][0]}/{total[kind][1]}':>14}{percent(*total[kind]):>8.1f}"
    print(row)

    if not user:
        print("FAIL no cover points found in the merged coverage")
        return 1
    print(f"cover points hit: {sum(user.values())}/{len(user)}")
    for name in sorted(n for n, hit in user.items() if not hit):
        print(f"  not hit: {name}")

    failed = False
    for kind in ("line", "branch"):
        value = percent(*total[kind])
        if value < args.threshold:
            print(f"FAIL {kind} coverage {value:.1f}% is below {args.threshold:g}%")
            failed = True
    if not failed:
        print(f"PASS line and branch coverage reach {args.threshold:g}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
