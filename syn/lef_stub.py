#!/usr/bin/env python3
# usage: lef_stub.py NETLIST MODULE
# The macro lets OpenROAD link an instance of the module's timing model. Its size and pin
# shapes are placeholders that only the timing runs read.
import re
import sys


def main():
    netlist, module = sys.argv[1:3]
    text = open(netlist).read()
    match = re.search(r'^module\s+' + re.escape(module) + r'\s*\((.*?)^endmodule', text, re.S | re.M)
    if not match:
        sys.exit(f'lef_stub.py: no module {module} in {netlist}')
    pins = []
    for direction, msb, lsb, names in re.findall(
            r'^\s*(input|output)\s+(?:\[(\d+):(\d+)\])?\s*([^;]+);', match.group(1), re.M):
        for name in names.split(','):
            name = name.strip()
            if msb:
                step = 1 if int(lsb) <= int(msb) else -1
                for bit in range(int(lsb), int(msb) + step, step):
                    pins.append((f'{name}[{bit}]', direction.upper()))
            else:
                pins.append((name, direction.upper()))
    if not pins:
        sys.exit(f'lef_stub.py: no ports read for {module}')

    lines = ['VERSION 5.7 ;', 'BUSBITCHARS "[]" ;', f'MACRO {module}', '  CLASS BLOCK ;',
             f'  FOREIGN {module} 0 0 ;', '  SIZE 10.000 BY 10.000 ;']
    for name, direction in pins:
        lines += [f'  PIN {name}', f'    DIRECTION {direction} ;', '    USE SIGNAL ;', '    PORT',
                  '      LAYER M4 ;', '      RECT 0.000 0.000 0.024 0.024 ;', '    END',
                  f'  END {name}']
    lines += [f'END {module}', 'END LIBRARY']
    print('\n'.join(lines))


if __name__ == '__main__':
    main()
