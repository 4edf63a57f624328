#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

GROUP = re.compile(r'^\s*(\w+)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
FLOP_KEYS = ('clocked_on', 'next_state', 'clear', 'preset', 'clear_preset_var1')
INSTANCE = re.compile(r'^\s*([A-Za-z_]\w*)\s+(\S+)\s*\($')
PIN = re.compile(r'^\s*\.(\w+)\((.*)\),?\s*$')
LONG_LINE = 4000


# LIBERTY
def open_liberty(path):
    if path.endswith('.gz'):
        return gzip.open(path, 'rt')
    return open(path)


def read_cells(path):
    cells = {}
    stack = []
    cell = pin = flop = None
    with open_liberty(path) as text:
        for line in text:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append(kind)
                if kind == 'cell' and len(stack) == 2:
                    cell = {'name': name, 'pins': {}, 'flop': None, 'unsupported': False}
                    cells[name] = cell
                elif cell and len(stack) == 3:
                    if kind == 'pin':
                        pin = {'direction': None, 'function': None}
                        cell['pins'][name] = pin
                    elif kind == 'ff':
                        flop = {'state': [part.strip() for part in name.split(',')]}
                        cell['flop'] = flop
                    elif kind in ('latch', 'statetable', 'bus', 'bundle'):
                        cell['unsupported'] = True
                line = line[group.end():]
            attribute = ATTRIBUTE.match(line)
            if attribute and len(stack) == 3:
                key, value = attribute.groups()
                if stack[-1] == 'pin' and key in ('direction', 'function'):
                    pin[key] = value.strip()
                elif stack[-1] == 'ff' and key in FLOP_KEYS:
                    flop[key] = value.strip()
            for _ in range(line.count('}')):
                kind = stack.pop()
                if kind == 'cell' and len(stack) == 1:
                    cell = None
                elif kind == 'pin':
                    pin = None
                elif kind == 'ff':
                    flop = None
    return cells


def template(function, names):
    """Turn a Liberty function into a Verilog expression with {pin} fields."""
    if function in ('0', '1'):
        return f"1'b{function}"
    text = function.replace('!', '~').replace('*', '&').replace('+', '|')

    def field(match):
        name = match.group(1)
        if name not in names:
            raise ValueError(f'unknown name {name} in function {function}')
        return names[name]

    text = re.sub(r'\b([A-Za-z_]\w*)\b', field, text)
    if re.search(r'[^\w\s~&|^(){}]', text):
        raise ValueError(f'function not understood: {function}')
    return text


def edge(signal, names):
    match = re.fullmatch(r'(!?)\s*(\w+)', signal.strip())
    if not match:
        raise ValueError(f'edge not understood: {signal}')
    pin = names[match.group(2)]
    if match.group(1):
        return f'negedge {pin}', f'!{pin}'
    return f'posedge {pin}', pin


def compile_cell(cell):
    """Give the Verilog lines of one cell as templates over its pin connections."""
    inputs = {name: '{' + name + '}' for name, pin in cell['pins'].items() if pin['direction'] == 'input'}
    outputs = [name for name, pin in cell['pins'].items() if pin['direction'] == 'output']
    if cell['unsupported'] or not outputs or any(cell['pins'][name]['function'] is None for name in outputs):
        return None
    compiled = {'inputs': sorted(inputs), 'outputs': {}, 'flop': None, 'controls': None}
    names = dict(inputs)

    # STATE
    flop = cell['flop']
    if flop:
        state, inverse = flop['state']
        names[state] = '{state}'
        names[inverse] = '~{state}'
        events = [edge(flop['clocked_on'], inputs)[0]]
        branches = []
        clear = edge(flop['clear'], inputs) if 'clear' in flop else None
        preset = edge(flop['preset'], inputs) if 'preset' in flop else None
        if clear and preset:
            both = "1'b1" if flop.get('clear_preset_var1') == 'H' else "1'b0"
            branches.append((f'{clear[1]} && {preset[1]}', both))
            compiled['controls'] = [(re.sub(r'\W', '', flop[key]), '1' if '!' in flop[key] else '0')
                                    for key in ('clear', 'preset')]
        if clear:
            events.append(clear[0])
            branches.append((clear[1], "1'b0"))
        if preset:
            events.append(preset[0])
            branches.append((preset[1], "1'b1"))
        lines = ['  reg {state};', f'  always @({" or ".join(events)})']
        keyword = 'if'
        for condition, value in branches:
            lines.append(f'    {keyword} ({condition}) {{state}} <= {value};')
            keyword = 'else if'
        indent = '    else ' if branches else '    '
        lines.append(f'{indent}{{state}} <= {template(flop["next_state"], inputs)};')
        compiled['flop'] = lines

    # OUTPUTS
    for name in outputs:
        compiled['outputs'][name] = template(cell['pins'][name]['function'], names)
    return compiled


# NETLIST
def wrap(line):
    if len(line) <= LONG_LINE:
        return line
    return line.replace(', ', ',\n      ')


class Rewriter:
    def __init__(self, cells, out):
        self.cells = cells
        self.out = out
        self.states = 0
        self.counts = {}
        self.tied = set()
        self.controls = []

    def instance(self, kind, name, pins, number):
        cell = self.cells[kind]
        if cell is None:
            raise ValueError(f'line {number}: no functional model of {kind}')
        connections = {}
        for pin, net in pins:
            connections[pin] = f'({net.strip()} )' if net.strip() else ''
        for pin in cell['inputs']:
            if not connections.get(pin):
                raise ValueError(f'line {number}: input {pin} of {kind} {name} is not connected')

        if cell['controls']:
            nets = [(connections[pin][1:-2], inactive) for pin, inactive in cell['controls']]
            self.controls.append((number, kind, name, nets))

        # Flops get a register of their own, because the netlist declares
        # every cell output as a wire.
        if cell['flop']:
            self.states += 1
            connections['state'] = f'gate_state_{self.states}'
            for line in cell['flop']:
                self.out.write(line.format(**connections) + '\n')
        for pin, expression in cell['outputs'].items():
            net = connections.get(pin, '')
            if net:
                self.out.write(f'  assign {net[1:-2]} = {expression.format(**connections)};\n')
                if expression in ("1'b0", "1'b1"):
                    self.tied.add((net[1:-2], expression[-1]))
        self.counts[kind] = self.counts.get(kind, 0) + 1

    # The flop model reacts to the edges of clear and preset, so it is exact
    # only while one of them is held inactive by a tie cell.
    def end_module(self):
        for number, kind, name, nets in self.controls:
            if not any(net in self.tied for net in nets):
                raise ValueError(f'line {number}: clear and preset of {kind} {name} are both driven')
        self.tied.clear()
        self.controls.clear()

    def run(self, netlist):
        pending = None
        with open(netlist) as text:
            for number, line in enumerate(text, 1):
                line = line.rstrip('\n')
                if pending is not None:
                    if re.match(r'^\s*\);\s*$', line):
                        self.instance(*pending, number)
                        pending = None
                        continue
                    pin = PIN.match(line)
                    if not pin:
                        raise ValueError(f'line {number}: pin not understood: {line[:200]}')
                    pending[2].append(pin.groups())
                    continue
                if line.lstrip().startswith('(*'):
                    continue
                if line.startswith('endmodule'):
                    self.end_module()
                start = INSTANCE.match(line)
                if start and start.group(1) in self.cells:
                    pending = (start.group(1), start.group(2), [])
                    continue
                if start and '_ASAP7_' in start.group(1):
                    raise ValueError(f'line {number}: cell {start.group(1)} is not in the Liberty files')
                self.out.write(wrap(line) + '\n')
        if pending is not None:
            raise ValueError('netlist ends inside a cell instance')


def main():
    parser = argparse.ArgumentParser(
        description='Rewrite a synthesized netlist for Verilator, with each standard cell replaced by its Liberty function.')
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--output', required=True)
    parser.add_argument('liberty', nargs='+')
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        cells.update(read_cells(path))
    compiled = {}
    for name, cell in cells.items():
        try:
            compiled[name] = compile_cell(cell)
        except ValueError:
            compiled[name] = None

    # Latches, clock gates and cells without a function have no model, so a
    # netlist that uses one stops here instead of running a wrong one.
    with open(args.output, 'w') as out:
        out.write('// Generated by syn/gate_netlist.py from the synthesized netlist and the Liberty cell functions.\n')
        rewriter = Rewriter(compiled, out)
        try:
            rewriter.run(args.netlist)
        except ValueError as error:
            print(f'{args.netlist}: {error}', file=sys.stderr)
            return 1
    total = sum(rewriter.counts.values())
    print(f'{total} cells of {len(rewriter.counts)} kinds replaced, {rewriter.states} of them flops, in {args.output}')
    return 0 if total else 1


if __name__ == '__main__':
    sys.exit(main())
