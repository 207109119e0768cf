#!/usr/bin/env python3
"""Per-unit line and branch coverage and the cover points of rtl/ from a merged Verilator file."""
import argparse
import glob
import os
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

SOURCE_DIRS = ("rtl", "dv", "formal", "syn")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"`ALN_COVER\(\s*(\w+)|\b(\w+)\s*:\s*cover\s+property\b")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
IDENT = re.compile(r"[A-Za-z_]\w*")
LISTED_ROW = re.compile(r"^``([\w.]+)``\s+(\S.*)$")


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return None


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def skip_parens(text, pos):
    """Returns the position after the parenthesis group that starts at pos."""
    depth = 0
    for index in range(pos, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return len(text)


class Sources:
    """Modules, their instances and the cover points named in the sources."""

    def __init__(self, root):
        self.file_of = {}
        self.body = {}
        for top in SOURCE_DIRS:
            for path in sorted(glob.glob(os.path.join(root, top, "**", "*.sv"), recursive=True)):
                rel = os.path.relpath(path, root)
                with open(path, encoding="latin-1") as source:
                    text = strip_comments(source.read())
                starts = list(MODULE.finditer(text))
                for number, match in enumerate(starts):
                    end = starts[number + 1].start() if number + 1 < len(starts) else len(text)
                    self.file_of[match.group(1)] = rel
                    self.body[match.group(1)] = text[match.end():end]
        self.instances = {name: self.find_instances(body) for name, body in self.body.items()}
        self.covers = {}
        for name, body in self.body.items():
            found = [a or b for a, b in COVER.findall(body)]
            if found:
                self.covers[name] = found

    def find_instances(self, body):
        """Returns {instance: module} for every instance of a known module in a module body."""
        found = {}
        for match in IDENT.finditer(body):
            module = match.group(0)
            if module not in self.body:
                continue
            pos = match.end()
            while pos < len(body) and body[pos].isspace():
                pos += 1
            if body.startswith("#", pos):
                pos += 1
                while pos < len(body) and body[pos].isspace():
                    pos += 1
                if not body.startswith("(", pos):
                    continue
                pos = skip_parens(body, pos)
            while pos < len(body) and body[pos].isspace():
                pos += 1
            name = IDENT.match(body, pos)
            if not name:
                continue
            rest = body[name.end():].lstrip()
            rest = re.sub(r"^(\[[^\]]*\]\s*)*", "", rest)
            if rest.startswith("("):
                found[name.group(0)] = module
        return found

    def is_rtl(self, module):
        return self.file_of.get(module, "").startswith("rtl/")

    def is_cell(self, module):
        return self.file_of.get(module, "").startswith("rtl/common/")

    def rtl_points(self):
        """Every cover point of the RTL, named by its place: module.cover for a cover of a design
        module and parent.instance.cover for a cover of a common cell placed in a design module."""
        points = set()
        for module, names in self.covers.items():
            if not self.is_rtl(module):
                continue
            if not self.is_cell(module):
                points.update(f"{module}.{name}" for name in names)
        for parent, instances in self.instances.items():
            if not self.is_rtl(parent) or self.is_cell(parent):
                continue
            for instance, module in instances.items():
                if self.is_cell(module):
                    names = self.covers.get(module, [])
                    points.update(f"{parent}.{instance}.{name}" for name in names)
        return points

    def place(self, hier):
        """Walks an instance path from its bench down and returns the module that places the last
        instance, the instance and its module, or None. A step that names no instance of the
        current module is taken as a generate block, and generate indices are left out."""
        parts = re.sub(r"\[[^\]]*\]", "", hier).split(".")
        module = parts[0]
        if module not in self.body:
            return None
        parent, instance = None, None
        for part in parts[1:-1]:
            child = self.instances.get(module, {}).get(part)
            if child is not None:
                parent, instance, module = module, part, child
        return (parent, instance, module) if parent else None


def demangle(hier):
    return hier.replace("__DOT__", ".").replace("__BRA__", "[").replace("__KET__", "]")


def read_data(path):
    """Returns the line and branch points {(file, line, column, type, kind): hit} and the user
    records [(file, name, hier, count)]."""
    points = {}
    user = []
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
            count = int(match.group(2))
            kind = fields.get("t", "")
            file = re.sub(r"^.*?(?=(rtl|dv|formal)/)", "", fields.get("f", ""))
            if kind == "user":
                if not fields.get("o") or not fields.get("h"):
                    sys.exit(f"error: {path}:{number}: cover point without a name or hierarchy")
                user.append((file, fields["o"], demangle(fields["h"]), count))
                continue
            if not file.startswith("rtl/") or kind not in ("line", "branch"):
                continue
            if not fields.get("l", "").isdigit():
                sys.exit(f"error: {path}:{number}: point without a line number")
            key = (file, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] = points.get(key, False) or count > 0
    return points, user


def read_point_tables(path):
    """Returns {name: text} from the simple tables of a document whose header starts with "Cover
    point", for the rows whose first cell is a literal (``name``). A row's text continues on the
    lines below whose first column is empty."""
    rows = {}
    rule = re.compile(r"^=+(\s+=+)+\s*$")
    state = None
    last = None
    with open(path, encoding="utf-8") as doc:
        for line in doc.read().splitlines():
            if rule.match(line):
                state = {"header": "body", "body": None}.get(state, "top")
                last = None
                continue
            if state == "top":
                state = "header" if re.match(r"^Cover point\s{2,}\S", line) else "other"
                continue
            if state != "body":
                continue
            match = LISTED_ROW.match(line)
            if match:
                last = match.group(1)
                rows[last] = match.group(2).strip()
            elif last and line.startswith(" ") and line.strip():
                rows[last] += " " + line.strip()
            else:
                last = None
    return rows


def read_listed(path):
    """Returns {point: reason} of the points that the document lists as unreachable."""
    return {name: text for name, text in read_point_tables(path).items() if text}


def read_plan(path):
    """Returns the RTL places that the cover point tables of the test plan name."""
    return {name for name in read_point_tables(path) if name.startswith("aln_")}


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_report(points, threshold):
    counts = defaultdict(lambda: [0, 0])
    for (file, _, _, kind, _), hit in points.items():
        unit = unit_of(file)
        if unit is None:
            sys.exit(f"error: {file} belongs to no unit")
        counts[(unit, kind)][0] += hit
        counts[(unit, kind)][1] += 1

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

    failed = False
    for kind in ("line", "branch"):
        value = percent(*total[kind])
        if value < threshold:
            print(f"FAIL {kind} coverage {value:.1f}% is below {threshold:g}%")
            failed = True
    if not failed:
        print(f"PASS line and branch coverage reach {threshold:g}%")
    return failed


def cover_report(sources, user, listed, plan, gate, detail_path):
    """Counts each RTL cover point once by its place and prints the ones not hit."""
    points = sources.rtl_points()
    hit = dict.fromkeys(points, False)
    simulated = set()
    unattributed = []
    per_bench = defaultdict(lambda: [0, 0, []])
    errors = []

    for file, name, hier, count in user:
        bench = hier.split(".")[0]
        per_bench[bench][0] += count > 0
        per_bench[bench][1] += 1
        if count == 0:
            per_bench[bench][2].append(hier)
        if not file.startswith("rtl/"):
            continue
        module = os.path.splitext(os.path.basename(file))[0]
        if module not in sources.covers or name not in sources.covers[module]:
            errors.append(f"{file} holds no cover point {name} ({hier})")
            continue
        if not sources.is_cell(module):
            key = f"{module}.{name}"
            simulated.add(key)
            hit[key] = hit[key] or count > 0
            continue

        # A common cell's point belongs to the design module that places the cell. Verilator
        # merges the instances of one module variant into one record unless the model is built
        # per instance. A merged path whose only wildcards are generate indices is walked as it
        # stands, and any other merged path is not credited.
        merged = "*" in hier
        place = None if "*" in hier.replace("[*]", "") else sources.place(hier)
        if place is None or place[2] != module:
            if merged:
                if count > 0:
                    unattributed.append(hier)
            else:
                errors.append(f"no place found in the sources for {hier}")
            continue
        parent, instance, _ = place
        if not sources.is_rtl(parent):
            continue
        key = f"{parent}.{instance}.{name}"
        if key not in hit:
            errors.append(f"{hier} resolves to {key}, which the sources do not hold")
            continue
        simulated.add(key)
        hit[key] = hit[key] or count > 0

    with open(detail_path, "w") as detail:
        detail.write("Cover points per testbench, each instance and build counted\n")
        for bench in sorted(per_bench):
            got, total, missed = per_bench[bench]
            detail.write(f"{bench}: {got}/{total}\n")
            for hier in sorted(missed):
                detail.write(f"  not hit: {hier}\n")
        for hier in sorted(unattributed):
            detail.write(f"merged over instances, not credited: {hier}\n")

    missed = sorted(p for p in points if not hit[p])
    unlisted = [p for p in missed if p not in listed]
    print(f"cover points of the RTL: {len(points)}, hit {len(points) - len(missed)}, "
          f"not hit {len(missed)} ({len(missed) - len(unlisted)} listed with a reason)")
    # A subset run names only the points of the models it built
    absent = [p for p in missed if p not in simulated]
    for point in missed:
        if not gate and point not in simulated:
            continue
        state = "listed" if point in listed else "NOT LISTED"
        where = "" if point in simulated else ", in no model of this run"
        print(f"  not hit: {point} ({state}{where})")
    if not gate and absent:
        print(f"  {len(absent)} points lie in no model of this run")
    for point in sorted(p for p in listed if p in hit and hit[p]):
        print(f"  listed but hit: {point}")
    if unattributed:
        print(f"  {len(unattributed)} hit records merged over instances were not credited "
              f"(see {detail_path})")

    failed = False
    for error in errors:
        print(f"FAIL {error}")
        failed = True
    for point in sorted(p for p in listed if p not in points):
        print(f"FAIL {point} is listed but is no cover point of the RTL")
        failed = True
    if plan is not None:
        for point in sorted(points - plan):
            print(f"FAIL {point} is missing from the test plan")
            failed = True
        for point in sorted(plan - points):
            print(f"FAIL the test plan names {point}, which is no cover point of the RTL")
            failed = True
    if gate:
        if unlisted:
            print(f"FAIL {len(unlisted)} cover points are neither hit nor listed with a reason")
            failed = True
        else:
            print("PASS every cover point of the RTL is hit or listed with a reason")
    else:
        print("cover points not gated: this run is a subset of the tests")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--missed", help="write every missed line and branch point here")
    parser.add_argument("--root", default=".", help="the repository")
    parser.add_argument("--listed", help="document that lists unreachable cover points")
    parser.add_argument("--plan", help="test plan whose cover point names are checked")
    parser.add_argument("--detail", default=os.devnull, help="per-testbench cover points")
    parser.add_argument("--gate", action="store_true",
                        help="fail on a cover point neither hit nor listed")
    parser.add_argument("merged")
    args = parser.parse_args()

    points, user = read_data(args.merged)
    if not points:
        sys.exit("error: no rtl/ line or branch points found")
    if args.missed:
        with open(args.missed, "w") as missed:
            for file, line, column, kind, what in sorted(k for k, hit in points.items() if not hit):
                missed.write(f"{file}:{line}:{column} {kind} {what}\n")

    failed = line_report(points, args.threshold)
    if not user:
        print("FAIL no cover points found in the merged coverage")
        return 1
    sources = Sources(args.root)
    listed = read_listed(args.listed) if args.listed else {}
    plan = read_plan(args.plan) if args.plan else None
    failed |= cover_report(sources, user, listed, plan, args.gate, args.detail)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
