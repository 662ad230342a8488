#!/usr/bin/env python3
# usage: boundary.py MODULES_DIR TOP, with MODULES_DIR/<module>/netlist.json from make synth,
#        or boundary.py --unit NETLIST.json UNIT for the outputs of one unit's own netlist
import json
import os
import sys
import threading

# Liberty cells of the ASAP7 netlists, then the gate cells of a generic Yosys netlist
REGISTER = ('DFF', 'ASYNC_DFF', 'fakeregfile', '$_DFF', '$_SDFF', '$_ALDFF')
CONSTANT = ('TIEHI', 'TIELO')
REPEATER = ('BUF', 'INV', 'HB', '$_BUF_', '$_NOT_')

# The APB response leaves the block and, as the protocol expects of a slave, is decoded from
# the access in the same cycle. It reaches no other unit, so it is counted apart.
EXTERNAL = {'gct_ctrl': ('prdata_o', 'pready_o', 'pslverr_o')}


class Modules(dict):
    # Each module's file is read when first needed, with the Liberty cells it names. Only
    # the ports and the cell connections are kept, because the net names of gct_seed alone
    # take over a gigabyte.
    def __init__(self, folder):
        super().__init__()
        self.folder = folder

    def __missing__(self, name):
        path = os.path.join(self.folder, name, 'netlist.json')
        if not os.path.exists(path):
            raise KeyError(name)
        with open(path) as netlist:
            modules = json.load(netlist)['modules']
        for module in list(modules):
            body = modules.pop(module)
            if module == name or module not in self:
                self[module] = {
                    'attributes': body.get('attributes', {}),
                    'ports': body['ports'],
                    'cells': {cell_name: {key: cell[key] for key in
                                          ('type', 'connections', 'port_directions') if key in cell}
                              for cell_name, cell in body.get('cells', {}).items()},
                }
        return dict.__getitem__(self, name)

    def __contains__(self, name):
        try:
            self[name]
        except KeyError:
            return False
        return True


class Netlist(dict):
    # every module of one netlist file
    def __init__(self, path):
        super().__init__(json.load(open(path))['modules'])


def main(result):
    unit_mode = sys.argv[1] == '--unit'
    if unit_mode:
        if not os.path.exists(sys.argv[2]):
            print(f'FAIL no netlist {sys.argv[2]}')
            result.append(1)
            return
        design = Netlist(sys.argv[2])
        top = sys.argv[3]
        if top not in design:
            print(f'FAIL no module {top} in {sys.argv[2]}')
            result.append(1)
            return
    else:
        design = Modules(sys.argv[1])
        top = sys.argv[2]
    drivers = {}
    cache = {}

    def direction(cell, pin):
        if pin in cell.get('port_directions', {}):
            return cell['port_directions'][pin]
        return design[cell['type']]['ports'][pin]['direction']

    def driver_map(name):
        if name not in drivers:
            table = {}
            for cell_name, cell in design[name]['cells'].items():
                for port, bits in cell['connections'].items():
                    if direction(cell, port) == 'output':
                        for index, bit in enumerate(bits):
                            table[bit] = (cell_name, cell['type'], port, index)
            drivers[name] = table
        return drivers[name]

    def inputs(name):
        found = {}
        for port, info in design[name]['ports'].items():
            if info['direction'] == 'input':
                for index, bit in enumerate(info['bits']):
                    found[bit] = (port, index)
        return found

    # kind of a net bit in a module: const, register, input port and bit, or logic. Buffers,
    # inverters and submodule ports are followed, so a flop with an inverted output counts.
    def is_module(cell_type):
        return cell_type in design and not design[cell_type]['attributes'].get('blackbox')

    def classify(name, bit):
        if isinstance(bit, str):
            return ('const',)
        key = (name, bit)
        if key in cache:
            return cache[key]
        port_bits = inputs(name)
        if bit in port_bits:
            result = ('input',) + port_bits[bit]
        elif bit not in driver_map(name):
            result = ('logic', 'undriven')
        else:
            cell_name, cell_type, port, index = driver_map(name)[bit]
            if cell_type.startswith(REGISTER):
                result = ('register',)
            elif cell_type.startswith(CONSTANT):
                result = ('const',)
            elif cell_type.startswith(REPEATER):
                cell = design[name]['cells'][cell_name]
                (source,) = [bits[0] for pin, bits in cell['connections'].items()
                             if direction(cell, pin) == 'input']
                result = classify(name, source)
            elif is_module(cell_type):
                inner = classify(cell_type, design[cell_type]['ports'][port]['bits'][index])
                if inner[0] == 'input':
                    outer = design[name]['cells'][cell_name]['connections'][inner[1]][inner[2]]
                    result = classify(name, outer)
                else:
                    result = inner
            else:
                result = ('logic', cell_type)
        cache[key] = result
        return result

    # input ports of a module that reach a net bit through logic only
    reach = {}

    def comb_inputs(name, bit):
        if isinstance(bit, str):
            return frozenset()
        key = (name, bit)
        if key in reach:
            return reach[key]
        reach[key] = frozenset()
        port_bits = inputs(name)
        if bit in port_bits:
            result = frozenset([port_bits[bit][0]])
        elif bit not in driver_map(name):
            result = frozenset()
        else:
            cell_name, cell_type, port, index = driver_map(name)[bit]
            cell = design[name]['cells'][cell_name]
            if cell_type.startswith(REGISTER) or cell_type.startswith(CONSTANT):
                result = frozenset()
            elif is_module(cell_type):
                found = set()
                inner = design[cell_type]['ports'][port]['bits'][index]
                for inner_port in comb_inputs(cell_type, inner):
                    for outer in cell['connections'][inner_port]:
                        found |= comb_inputs(name, outer)
                result = frozenset(found)
            else:
                found = set()
                for pin, bits in cell['connections'].items():
                    if direction(cell, pin) == 'input':
                        for source in bits:
                            found |= comb_inputs(name, source)
                result = frozenset(found)
        reach[key] = result
        return result

    failed = 0
    if unit_mode:
        units = [(top, top)]
    else:
        others = [cell['type'] for cell in design[top]['cells'].values()
                  if not is_module(cell['type']) and not cell['type'].startswith(CONSTANT)]
        if others:
            print(f'FAIL {top} holds cells outside the units: {sorted(set(others))}')
            failed += 1
        units = []
        for cell_name, cell in sorted(design[top]['cells'].items()):
            if is_module(cell['type']) and cell['type'] not in [unit for unit, _ in units]:
                units.append((cell['type'], cell_name))

    # one unit at a time, with the netlists of the one before dropped
    for unit, cell_name in units:
        for table in (drivers, cache, reach):
            table.clear()
        if not unit_mode:
            for name in [name for name in design if name != top]:
                del design[name]
        counts = {'register': 0, 'const': 0, 'input': 0, 'logic': 0}
        bad = {}
        external = {}
        for port, info in design[unit]['ports'].items():
            if info['direction'] != 'output':
                continue
            for index, bit in enumerate(info['bits']):
                kind = classify(unit, bit)
                if kind[0] in ('logic', 'input') and port in EXTERNAL.get(unit, ()):
                    external[port] = external.get(port, 0) + 1
                    continue
                counts[kind[0]] += 1
                if kind[0] in ('logic', 'input'):
                    bad.setdefault(port, []).append((index, kind))
        print(f'{unit}\t{cell_name}\tregister {counts["register"]}\tconstant {counts["const"]}'
              f'\tfrom input {counts["input"]}\tlogic {counts["logic"]}'
              f'\tblock outputs through logic {sum(external.values())}')
        for port, count in external.items():
            print(f'  {port}: {count} bits through logic, leaving the block')
        for port, bits in bad.items():
            index, kind = bits[0]
            sources = set()
            for bit_index, _ in bits:
                sources |= comb_inputs(unit, design[unit]['ports'][port]['bits'][bit_index])
            through = ', '.join(sorted(sources)) if sources else 'no input'
            print(f'  {port}: {len(bits)} bits, first [{index}] from {" ".join(map(str, kind))}, '
                  f'logic reached from {through}')
            failed += len(bits)

    print('PASS every unit output is registered' if failed == 0
          else f'FAIL {failed} unit output bits are not registered')
    result.append(1 if failed else 0)


if __name__ == '__main__':
    # the cones of wide logic are followed by recursion
    sys.setrecursionlimit(1000000)
    threading.stack_size(1 << 30)
    result = []
    worker = threading.Thread(target=main, args=(result,))
    worker.start()
    worker.join()
    sys.exit(result[0] if result else 1)
