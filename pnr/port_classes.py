#!/usr/bin/env python3
"""Prints the near and far port lists of pnr/aln_unit.sdc; run from the top of the repository."""
import collections
import json
import re
import subprocess
import sys
import textwrap
from pathlib import Path

TOP = Path('rtl/aln_nma.sv')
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


def instances():
    text = TOP.read_text()
    pattern = r'^  (aln_\w+)\s*(?:#\((?:.|\n)*?\)\s*)?(u_\w+)\s*\(\n((?:.|\n)*?)^  \);'
    found = []
    for module, _, body in re.findall(pattern, text, re.M):
        if module == 'aln_rst_sync':
            continue
        links = [(port, re.match(r'\s*(\w+)', net).group(1))
                 for port, net in re.findall(r'\.(\w+)\s*\(([^)]*)\)', body) if net.strip()]
        found.append((module, links))
    return found, set(port_directions(text, 'aln_nma'))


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
        lines.append(f'  {unit} {{')
        lines += [f'    {line}' for line in textwrap.wrap(' '.join(sorted(table[unit])), 92)]
        lines.append('  }')
    return '\n'.join(lines + ['}'])


def main():
    WORK.mkdir(parents=True, exist_ok=True)
    units, pins = instances()
    near = {module: through_ports(elaborate(module)) for module, _ in units}
    ends = collections.defaultdict(list)
    for module, links in units:
        directions = port_directions(Path(f'rtl/{module}.sv').read_text(), module)
        for port, net in links:
            ends[net].append((module, port, directions[port]))
    near_ports, far_ports = collections.defaultdict(set), collections.defaultdict(set)
    for net, members in ends.items():
        if net in pins:
            continue
        for module, port, direction in members:
            facing = [(m, p) for m, p, d in members if d != direction]
            if port in near[module]:
                near_ports[module].add(port)
            elif any(p in near[m] for m, p in facing):
                far_ports[module].add(port)
    print(tcl_table('near_ports', near_ports))
    print(tcl_table('far_ports', far_ports))


if __name__ == '__main__':
    sys.exit(main())
