#!/usr/bin/env python3
# usage: distinct.py DESIGN.il TOP OUT.il OUT.tsv
import argparse
import collections
import hashlib
import re
import sys

CELL = re.compile(r'^(\s*cell )(\\\S+)( .*)$')
AUTO_ID = re.compile(r'(?<!cell )(\$\S*\d\S*)')


def parse(path):
    modules = collections.OrderedDict()
    header = []
    pending = []
    current = None
    for line in open(path):
        if current is None:
            if line.startswith('module '):
                current = line.split()[1]
                modules[current] = {'attributes': pending, 'body': []}
                pending = []
            elif line.startswith('attribute '):
                pending.append(line)
            elif line.strip():
                header.append(line)
        elif line == 'end\n':
            current = None
        else:
            modules[current]['body'].append(line)
    return header, modules


def children(body, modules):
    found = []
    for index, line in enumerate(body):
        match = CELL.match(line)
        if match and match.group(2) in modules:
            found.append((index, match.group(2)))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('design')
    parser.add_argument('top')
    parser.add_argument('out_rtlil')
    parser.add_argument('out_table')
    args = parser.parse_args()

    header, modules = parse(args.design)
    if args.top not in modules:
        sys.exit(f'distinct.py: no module {args.top} in {args.design}')

    # children before parents
    order = []
    state = {}

    def visit(name):
        if state.get(name) == 'done':
            return
        if state.get(name) == 'open':
            sys.exit(f'distinct.py: recursive instance of {name}')
        state[name] = 'open'
        for _, child in children(modules[name]['body'], modules):
            visit(child)
        state[name] = 'done'
        order.append(name)

    visit(args.top)

    # Two modules are one class when their texts match once the automatic identifiers are
    # numbered in order of first use and every submodule is named by its own class.
    key_of = {}
    classes = collections.OrderedDict()
    for name in order:
        body = list(modules[name]['body'])
        for index, child in children(body, modules):
            match = CELL.match(body[index])
            body[index] = match.group(1) + '@' + key_of[child] + match.group(3) + '\n'
        ids = {}
        text = AUTO_ID.sub(lambda m: '$n%d' % ids.setdefault(m.group(1), len(ids)), ''.join(body))
        base = name.split('$')[0].lstrip('\\')
        key = base + ':' + hashlib.sha1(text.encode()).hexdigest()
        key_of[name] = key
        classes.setdefault(key, {'base': base, 'members': []})['members'].append(name)

    # names: the module name when it has one class, else numbered in order of first use
    variants = collections.Counter(entry['base'] for entry in classes.values())
    seen = collections.Counter()
    for entry in classes.values():
        base = entry['base']
        seen[base] += 1
        entry['name'] = base if variants[base] == 1 else f'{base}_{seen[base]}'
    name_of = {member: entry['name'] for entry in classes.values() for member in entry['members']}

    # instances of each class in the whole design
    count = collections.Counter({args.top: 1})
    for name in reversed(order):
        for _, child in children(modules[name]['body'], modules):
            count[child] += count[name]
    instances = collections.Counter()
    for name in order:
        instances[name_of[name]] += count[name]

    with open(args.out_rtlil, 'w') as out:
        out.writelines(header)
        for entry in classes.values():
            first = entry['members'][0]
            module = modules[first]
            body = list(module['body'])
            for index, child in children(body, modules):
                match = CELL.match(body[index])
                body[index] = match.group(1) + '\\' + name_of[child] + match.group(3) + '\n'
            out.writelines(module['attributes'])
            out.write(f'module \\{entry["name"]}\n')
            out.writelines(body)
            out.write('end\n')

    # one row a class, children before parents
    with open(args.out_table, 'w') as out:
        for entry in classes.values():
            first = entry['members'][0]
            kids = collections.Counter(name_of[child]
                                       for _, child in children(modules[first]['body'], modules))
            kid_list = ','.join(f'{kid}*{number}' for kid, number in kids.items()) or '-'
            path = first.split('$', 1)[1] if '$' in first else first.lstrip('\\')
            out.write(f'{entry["name"]}\t{entry["base"]}\t{instances[entry["name"]]}\t'
                      f'{kid_list}\t{path}\n')

    print(f'{len(modules)} modules read, {len(classes)} distinct')


if __name__ == '__main__':
    main()
