#!/usr/bin/env python3

import argparse
import re
import sys

from gate_model import INSTANCE, CONNECTION

MODULE = re.compile(r'^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule', re.M | re.S)
PRIMITIVE = re.compile(r'^\s*(\w+)\s*\((.*)\);\s*$')
DECLARATION = re.compile(r'^\s*(input|output|wire|reg)\b(.*);\s*$')
GATES = {'and', 'or', 'not', 'buf', 'nand', 'nor', 'xor', 'xnor'}


def read_models(paths):
    """Function part of each platform cell: its ports, internal nets and primitive lines."""
    models = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in MODULE.finditer(text):
            ports = [port.strip() for port in match.group(2).split(',') if port.strip()]
            nets, gates, readable = [], [], True
            for line in match.group(3).split('\n'):
                if not line.strip() or line.strip().startswith('//'):
                    continue
                declaration = DECLARATION.match(line)
                if declaration:
                    if declaration.group(1) in ('wire', 'reg'):
                        nets += [net.strip() for net in declaration.group(2).split(',')]
                    continue
                primitive = PRIMITIVE.match(line)
                if primitive:
                    gates.append((primitive.group(1), [arg.strip() for arg in primitive.group(2).split(',')]))
                else:
                    readable = False
            if readable and all(kind in GATES for kind, args in gates):
                models[match.group(1)] = (ports, nets, gates)
    return models


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--cells', action='append', required=True)
    parser.add_argument('--output', required=True)
    options = parser.parse_args()

    models = read_models(options.cells)
    with open(options.netlist) as handle:
        text = handle.read()

    # Each combinational cell instance becomes its model's gates, with the ports put in place of the
    # pin names and the internal nets renamed per instance. Storage cells stay instances, because
    # Icarus joins every gate pin to its net by a walk along the net, which on the clock of 110,000
    # flops never finished, while a module port joins once.
    output, position, count = [], 0, 0
    for match in INSTANCE.finditer(text):
        cell = match.group(1).split()[0]
        if not re.fullmatch(r'[A-Za-z0-9_]+_ASAP7_75t_[RLS]+', cell):
            continue
        if cell not in models:
            continue
        ports, nets, gates = models[cell]
        mapping = {}
        for line in match.group(2).split('\n'):
            pin = CONNECTION.match(line)
            if not pin:
                sys.exit(f'gate_flatten: cannot read connection "{line.strip()}" of a {cell}')
            net = pin.group(2).strip()
            if not net:
                continue
            mapping[pin.group(1)] = net + ' ' if net.startswith('\\') and not net.endswith(']') else net
        for port in ports:
            mapping.setdefault(port, None)
        prefix = f'cell_{count}_'
        lines = [f'  wire {prefix}{net};' for net in nets]
        for index, (kind, args) in enumerate(gates):
            connected = []
            for arg in args:
                if arg in mapping:
                    if mapping[arg] is None:
                        mapping[arg] = f'{prefix}open_{arg}'
                        lines.append(f'  wire {mapping[arg]};')
                    connected.append(mapping[arg])
                elif arg in nets:
                    connected.append(prefix + arg)
                else:
                    connected.append(arg)
            lines.append(f'  {kind} {prefix}{index} ({", ".join(connected)});')
        output.append(text[position:match.start()])
        output.append('\n'.join(lines) + '\n')
        position = match.end()
        count += 1
    output.append(text[position:])
    with open(options.output, 'w') as handle:
        handle.write(''.join(output))
    print(f'gate_flatten: {count} cell instances flattened into {options.output}')


if __name__ == '__main__':
    main()
