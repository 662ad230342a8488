#!/usr/bin/env python3
# usage: reset_x.py NETLIST TOP [--low INPUT ...] [--high INPUT ...] --check OUTPUT[BIT] ...
import argparse
import re
import sys


def ports(path, top):
    text = open(path).read()
    match = re.search(r'^module\s+\\?' + re.escape(top) + r'\s*\((.*?)^endmodule', text, re.S | re.M)
    if not match:
        sys.exit(f'reset_x.py: no module {top} in {path}')
    found = {}
    for direction, width, names in re.findall(
            r'^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);', match.group(1), re.M):
        for name in names.split(','):
            found[name.strip().lstrip('\\')] = (direction, width or '')
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('top')
    parser.add_argument('--low', nargs='*', default=[])
    parser.add_argument('--high', nargs='*', default=[])
    parser.add_argument('--check', nargs='+', required=True)
    parser.add_argument('--cycles', type=int, default=64)
    args = parser.parse_args()

    found = ports(args.netlist, args.top)
    for name in ['clk_i', 'rst_ni'] + args.low + args.high:
        if found.get(name, ('',))[0] != 'input':
            sys.exit(f'reset_x.py: {args.top} has no input {name}')
    checks = []
    for item in args.check:
        name, _, bit = item.partition('[')
        if found.get(name, ('',))[0] != 'output':
            sys.exit(f'reset_x.py: {args.top} has no output {name}')
        checks.append((item, name))

    # Inputs left out of both lists stay open and read as X. Reset is held for four cycles,
    # and every checked output must then be known in each cycle.
    lines = ['`timescale 1ps / 1ps', '', 'module reset_x_tb;', '  reg clk = 1\'b0;',
             '  reg rst_n = 1\'b0;', '  integer cycle;', '  integer errors = 0;']
    for name in dict.fromkeys(name for _, name in checks):
        lines.append(f'  wire {found[name][1]} {name};')
    lines += ['', '  always #1111 clk = ~clk;', '']
    connections = ['.clk_i(clk)', '.rst_ni(rst_n)']
    connections += [f'.{name}(\'0)' for name in args.low]
    connections += [f'.{name}(\'1)' for name in args.high]
    connections += [f'.{name}({name})' for name in dict.fromkeys(name for _, name in checks)]
    lines.append(f'  {args.top} dut (')
    lines.append(',\n'.join(f'      {item}' for item in connections))
    lines += ['  );', '', '  initial begin', '    repeat (4) @(negedge clk);', '    rst_n = 1\'b1;',
              f'    for (cycle = 0; cycle < {args.cycles}; cycle = cycle + 1) begin',
              '      @(negedge clk);']
    for item, _ in checks:
        lines += [f'      if (^{item} === 1\'bx) begin',
                  f'        $display("FAIL {item} is %b in cycle %0d after reset", {item}, cycle);',
                  '        errors = errors + 1;', '      end']
    lines += ['    end', '    if (errors == 0)',
              f'      $display("PASS {len(checks)} control outputs known for {args.cycles} '
              f'cycles after reset");', '    $finish;', '  end', 'endmodule']
    print('\n'.join(lines))


if __name__ == '__main__':
    main()
