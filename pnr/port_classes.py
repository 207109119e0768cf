#!/usr/bin/env python3
"""Prints the near and far port lists of pnr/aln_unit.sdc: pnr/port_classes.py [PART...]"""
import collections
import json
import re
import subprocess
import sys
import textwrap
from pathlib import Path

WORK = Path('build/port_classes')
REGISTERS = ('$dff', '$adff', '$dffe', '$adffe', '$sdff', '$sdffe', '$sdffce', '$aldff',
             '$aldffe', '$dffsr', '$dffsre', '$dlatch', '$adlatch', '$dlatchsr')
IGNORED = ('$check', '$print')


def number(value):
    return int(value, 2) if isinstance(value, str) else value


def port_directions(text, module):
    header = text[text.index(f'module {module}'):]
    header = header[:header.index(');')]
    found = {}
    for match in re.finditer(r'\b(input|output)\b[^,;)]*?(\w+)\s*(?:,|$)', header, re.M):
        found[match.group(2)] = match.group(1)
    return found


def source(module):
    for folder in ('rtl', 'rtl/common'):
        path = Path(folder) / f'{module}.sv'
        if path.exists():
            return path.read_text()
    raise SystemExit(f'error: no source for {module}')


def nets(expression):
    """Signals that a port connection names, without indices, constants and casts."""
    expression = re.sub(r'\[[^\]]*\]', '', expression)
    expression = re.sub(r"\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|'[01xz]|\w+'\(", ' ', expression)
    return [name for name in re.findall(r'\b[a-z_]\w*\b', expression)]


def instances(parent):
    """The aln_ instances of a module, each with its ports and the nets they connect to."""
    pattern = r'^  (aln_\w+)\s*(?:#\((?:.|\n)*?\)\s*)?(u_\w+)\s*\(\n((?:.|\n)*?)^  \);'
    found = []
    for module, _, body in re.findall(pattern, source(parent), re.M):
        if module == 'aln_rst_sync':
            continue
        links = [(port, net) for port, expression in re.findall(r'\.(\w+)\s*\(([^)]*)\)', body)
                 for net in nets(expression)]
        found.append((module, links))
    return found


def parent_of(module):
    pattern = re.compile(rf'^\s*{module}\s*(#|u_)', re.M)
    parents = [path.stem for path in Path('rtl').glob('aln_*.sv') if pattern.search(path.read_text())]
    if len(parents) != 1:
        raise SystemExit(f'error: {module} is instantiated in {parents or "no module"}')
    return parents[0]


def elaborate(unit):
    netlist = WORK / f'{unit}.json'
    script = (f'read_slang --unroll-limit=1000000 -DSYNTHESIS -f rtl/aln_large.f --top {unit}; '
              f'proc; opt_clean; write_json {netlist}')
    subprocess.run(['yosys', '-q', '-l', str(WORK / f'{unit}.log'), '-p', script], check=True,
                   stdout=subprocess.DEVNULL)
    return json.loads(netlist.read_text())['modules'][unit]


def through_ports(module):
    """Inputs and outputs joined by combinational cells, clock and reset left out."""
    driver = {}
    for cell in module['cells'].values():
        kind, links = cell['type'], cell['connections']
        if kind.startswith(REGISTERS) or kind in IGNORED:
            continue
        if kind == '$mem_v2':
            params = cell['parameters']
            clocked = str(params['RD_CLK_ENABLE'])[::-1]
            abits, width = number(params['ABITS']), number(params['WIDTH'])
            for port in range(number(params['RD_PORTS'])):
                if port < len(clocked) and clocked[port] == '1':
                    continue
                address = links['RD_ADDR'][port * abits:(port + 1) * abits]
                for bit in links['RD_DATA'][port * width:(port + 1) * width]:
                    driver[bit] = address
            continue
        directions = cell.get('port_directions', {})
        inputs = [b for p, bits in links.items() if directions.get(p) != 'output' for b in bits]
        for port, bits in links.items():
            if directions.get(port) == 'output':
                for bit in bits:
                    driver[bit] = inputs
    input_of = {bit: name for name, port in module['ports'].items()
                if port['direction'] == 'input' and name not in ('clk_i', 'rst_ni')
                for bit in port['bits'] if isinstance(bit, int)}
    near = set()
    for name, port in module['ports'].items():
        if port['direction'] != 'output':
            continue
        seen, stack, sources = set(), [b for b in port['bits'] if isinstance(b, int)], set()
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in input_of:
                sources.add(input_of[bit])
                continue
            stack.extend(b for b in driver.get(bit, ()) if isinstance(b, int) and b not in seen)
        if sources:
            near |= sources | {name}
    return near


def tcl_table(name, table):
    lines = [f'set {name} {{']
    for unit in sorted(table):
        if not table[unit]:
            continue
        lines.append(f'  {unit} {{')
        lines += [f'    {line}' for line in textwrap.wrap(' '.join(sorted(table[unit])), 92)]
        lines.append('  }')
    return '\n'.join(lines + ['}'])


class Classes:
    """Near and far ports of the top-level units and of the parts named on the command line."""

    def __init__(self):
        self.near = {}
        self.classes = {}
        self.chains = set()

    def near_of(self, module):
        if module not in self.near:
            self.near[module] = through_ports(elaborate(module))
        return self.near[module]

    def children(self, parent):
        """Classes of the ports of every instance in parent, from the links between them."""
        members = instances(parent)
        outer = port_directions(source(parent), parent)
        ends = collections.defaultdict(list)
        for module, links in members:
            directions = port_directions(source(module), module)
            for port, net in links:
                ends[net].append((module, port, directions[port]))
        found = collections.defaultdict(dict)
        for net, links in ends.items():
            for module, port, direction in links:
                facing = [(m, p) for m, p, d in links if d != direction]
                if net in outer and parent == 'aln_nma':
                    kind = 'default'
                elif port in self.near_of(module):
                    kind = 'near'
                    if direction == 'output':
                        self.chains |= {f'{module}.{port} to {m}.{p}' for m, p in facing
                                        if p in self.near_of(m)}
                elif net in outer:
                    kind = self.of(parent).get(net, 'default')
                elif any(p in self.near_of(m) for m, p in facing):
                    kind = 'far'
                else:
                    kind = 'default'
                found[module][port] = kind
        return found

    def of(self, module):
        if module not in self.classes:
            parent = 'aln_nma' if module in self.children_of_top() else parent_of(module)
            self.classes.update({m: c for m, c in self.children(parent).items()
                                 if m not in self.classes})
        return self.classes[module]

    def children_of_top(self):
        return [module for module, _ in instances('aln_nma')]


def main():
    WORK.mkdir(parents=True, exist_ok=True)
    classes = Classes()
    modules = classes.children_of_top() + sys.argv[1:]
    near_ports, far_ports = {}, {}
    for module in modules:
        kinds = classes.of(module)
        near_ports[module] = {p for p, k in kinds.items() if k == 'near'}
        far_ports[module] = {p for p, k in kinds.items() if k == 'far'}
    print(tcl_table('near_ports', near_ports))
    print(tcl_table('far_ports', far_ports))
    print('\n# Links between two near ports, which do not compose')
    for chain in sorted(classes.chains):
        print(f'#   {chain}')


if __name__ == '__main__':
    sys.exit(main())
