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
            ports.append((match.group(1), match.group(2)))
        if line.strip() == ');':
            break
    if not ports:
        sys.exit(f'gate_wrap.py: no ports read for {unit}')

    lines = ['`include "gct_assert.svh"', ''] + header + ['']
    for _, name in ports:
        lines.append(f'  logic [$bits({name})-1:0] {name}_flat;')
    lines.append('')
    # The netlist carries every port as one vector with element 0 of an unpacked array in
    # the most significant bits, which is the order of a left-to-right stream.
    for direction, name in ports:
        if direction == 'input':
            lines.append(f'  assign {name}_flat = {{>>{{{name}}}}};')
        else:
            lines.append(f'  assign {{>>{{{name}}}}} = {name}_flat;')
    lines += ['', f'  {gate} u_gate (']
    lines.append(',\n'.join(f'      .{name}({name}_flat)' for _, name in ports))
    lines += ['  );', '', 'endmodule']
    print('\n'.join(lines))


if __name__ == '__main__':
    main()
