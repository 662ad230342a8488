#!/usr/bin/env python3
# usage: gate_wrap.py RTL_FILE UNIT NETLIST_MODULE
import re
import sys

PORT = re.compile(r'^\s*(input|output)\b.*?(\w+)\s*((?:\[[^\]]*\]\s*)*),?\s*(//.*)?$')


def main():
    source, unit, gate = sys.argv[1:4]
    text = open(source).read()
    start = re.search(r'^module\s+' + re.escape(unit) + r'\b', text, re.M)
    if not start:
        sys.exit(f'gate_wrap.py: no module {unit} in {source}')
    header = []
    ports = []
    for line in text[start.start():].splitlines():
        header.append(line)
        match = PORT.match(line)
        if match:
            dims = re.findall(r'\[([^\]]*)\]', match.group(3))
            ports.append((match.group(1), match.group(2), dims))
        if line.strip() == ');':
            break
    if not ports:
        sys.exit(f'gate_wrap.py: no ports read for {unit}')

    lines = ['`include "gct_assert.svh"', ''] + header + ['']
    for _, name, _ in ports:
        lines.append(f'  logic [$bits({name})-1:0] {name}_flat;')
    lines.append('')
    # The netlist carries every port as one vector with element 0 of an unpacked array in
    # the most significant bits, which is the order of a left-to-right stream. Verilator
    # streams one unpacked dimension only, so deeper arrays are assigned element by element.
    for direction, name, dims in ports:
        if len(dims) < 2:
            if direction == 'input':
                lines.append(f'  assign {name}_flat = {{>>{{{name}}}}};')
            else:
                lines.append(f'  assign {{>>{{{name}}}}} = {name}_flat;')
            continue
        indices = [f'{name}_{level}' for level in range(len(dims))]
        element = f'$bits({name}{"[0]" * len(dims)})'
        linear = indices[0]
        for level in range(1, len(dims)):
            linear = f'({linear}) * ({dims[level]}) + {indices[level]}'
        total = ' * '.join(f'({dim})' for dim in dims)
        indent = '  '
        for level, dim in enumerate(dims):
            lines.append(f'{indent}for (genvar {indices[level]} = 0; {indices[level]} < {dim}; '
                         f'{indices[level]}++) begin : g_{name}_{level}')
            indent += '  '
        slot = f'{name}_flat[({total} - 1 - ({linear})) * {element} +: {element}]'
        element_ref = name + ''.join(f'[{index}]' for index in indices)
        if direction == 'input':
            lines.append(f'{indent}assign {slot} = {element_ref};')
        else:
            lines.append(f'{indent}assign {element_ref} = {slot};')
        for level in range(len(dims)):
            indent = indent[:-2]
            lines.append(f'{indent}end')
    lines += ['', f'  {gate} u_gate (']
    lines.append(',\n'.join(f'      .{name}({name}_flat)' for _, name, _ in ports))
    lines += ['  );', '', 'endmodule']
    print('\n'.join(lines))


if __name__ == '__main__':
    main()
