"""Picks one fault for each drawn line and appends the rows to the mutant table."""
import random
import re
import sys

table, units, count = sys.argv[1], sys.argv[2].split(), int(sys.argv[3])
control_lines, other_lines = open(sys.argv[4]).readlines(), open(sys.argv[5]).readlines()
random.seed(1)

with open(table) as handle:
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in handle.read().splitlines()[1:]}
tests = [line.split()[0] for line in open("dv/tests.list") if line.strip() and not line.startswith("#")]


# Files of one unit share a prefix
UNIT_OF_PREFIX = [
    ("mesh_", "mesh_adapter"),
    ("core_fe", "core_fe"),
    ("admission", "admission"),
    ("order_", "order_table"),
    ("desc_", "desc_cache"),
    ("atomic_", "atomic_seq"),
    ("queue_", "queue_mgr"),
    ("mover_", "payload_mover"),
    ("payload_", "payload_mover"),
    ("graph_", "graph_copy"),
    ("cache_maint", "cache_maint"),
    ("mem_", "mem_port"),
    ("notify", "notify"),
    ("regs", "regs"),
]


def enum_states(path):
    """Members of each enum declared in the file, by member name."""
    text = open(path).read()
    groups = {}
    for body in re.findall(r"enum\b[^{]*\{([^}]*)\}", text):
        names = [re.split(r"[\s=]", item.strip())[0] for item in body.split(",") if item.strip()]
        for name in names:
            groups[name] = names
    return groups


def faults(line, states):
    """Every change that the fixed operator list allows on this line."""
    found = []
    if "==" in line or "!=" in line:
        swapped = re.sub(r"==|!=", lambda m: "!=" if m.group(0) == "==" else "==", line, count=1)
        found.append(swapped)
    if "&&" in line:
        found.append(line.replace("&&", "||", 1))
    match = re.search(r"\bif \((.*)\)\s*begin", line)
    if match:
        found.append(line[: match.start(1)] + "!(" + match.group(1) + ")" + line[match.end(1):])
    match = re.search(r"(?<![\w'.])(\d+)(?![\w'.])", line)
    if match:
        value = int(match.group(1))
        found.append(line[: match.start(1)] + str(value + 1) + line[match.end(1):])
    declaration = re.match(r"\s*\w+\s*=[^=]", line)
    for token in [] if declaration else re.findall(r"\b[A-Za-z]\w*\b", line):
        others = [name for name in states.get(token, []) if name != token]
        if others:
            found.append(re.sub(r"\b%s\b" % token, random.choice(others), line, count=1))
            break
    match = re.search(r"\s*(&&|\|\|)\s*(!?[\w.\[\]:']+)", line)
    if match:
        found.append(line[: match.start()] + line[match.end():])
    return [change for change in found if change != line]


def draw(lines, quota):
    """Appends rows for the first lines that take a fault, up to the quota."""
    added = 0
    for entry in lines:
        if added == quota:
            break
        path, number, text = entry.rstrip("\n").split(":", 2)
        if (path, number) in taken or "\t" in text:
            continue
        options = faults(text, enum_states(path))
        if not options:
            continue
        name = path.split("/")[-1][len("aln_"):-len(".sv")]
        unit = next((u for prefix, u in UNIT_OF_PREFIX if name.startswith(prefix)), name)
        test = next((t for t in tests if t == unit), None) \
            or next((t for t in tests if t.startswith(unit)), "top_random")
        with open(table, "a") as handle:
            handle.write("\t".join([unit, path, number, text, random.choice(options), test]) + "\n")
        taken.add((path, number))
        added += 1
    return added


control = draw(control_lines, count // 2)
other = draw(other_lines, count - control)
print(f"{control} control and {other} other rows added")
