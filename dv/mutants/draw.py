#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Lines are drawn with shuf from a fixed random source. Each drawn line gets the
first operator of the fixed list that applies to it, starting at an operator
chosen by the line number, so a draw is repeatable.
"""
import argparse
import pathlib
import re
import subprocess

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
HEADER = "# id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " <= "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0;", "'1;"),
    (r">>> ", ">> "),
    (r"\(!", "("),
    (r" ~", " "),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|start|en|enable|last|count|state|ptr|credit|page|"
                     r"pending|busy|done|full|empty|grant|req|issue|keep|drop)\w*")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|import|input|output|logic|typedef|module|"
                  r"end|begin|assign\s+\w+\s*=\s*'0;)|GCT_|\$(error|fatal|display)")


def changed_lines(name, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", name], text=True,
                          capture_output=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


def candidates(files, since=None):
    lines = []
    for name in files:
        changed = changed_lines(name, since) if since else None
        in_module = False
        depth = 0
        for number, text in enumerate(pathlib.Path(name).read_text().splitlines(), 1):
            if re.match(r"^\s*\);", text):
                in_module = True
            # assertion macros, reset branches and generate loops are not drawn
            if "`GCT_" in text or depth > 0:
                depth += text.count("(") - text.count(")")
                continue
            if not in_module or SKIP.search(text) or "rst_ni" in text or "genvar" in text:
                continue
            if changed is not None and number not in changed:
                continue
            if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((name, number, text, kind))
    return lines


def mutate(text, number):
    start = number % len(OPERATORS)
    for offset in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def shuffled(items, seed):
    source = pathlib.Path(f"/tmp/gct_mutant_seed_{seed}")
    source.write_bytes(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    text = "\n".join(f"{i}" for i in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                            capture_output=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("test")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--since", help="draw only lines changed since this commit")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    existing = TABLE.read_text() if TABLE.exists() else HEADER
    rows = [line for line in existing.splitlines() if line and not line.startswith("#")]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in rows}
    next_id = 1 + max((int(row.split("\t")[0][1:]) for row in rows), default=0)

    wanted = {"control": args.control, "data": args.data}
    added = []
    for name, number, text, kind in shuffled(candidates(args.files, args.since), args.seed):
        if wanted[kind] == 0 or (name, str(number)) in taken:
            continue
        new = mutate(text, number)
        if new is None or new == text:
            continue
        wanted[kind] -= 1
        added.append(f"M{next_id:02d}\t{args.unit}\t{kind}\t{name}\t{number}\t{text}\t{new}\t"
                     f"{args.test}")
        next_id += 1
    TABLE.write_text(existing.rstrip("\n") + "\n" + "\n".join(added) + "\n")
    for row in added:
        print(row)
    if any(wanted.values()):
        print(f"short of lines: {wanted}")


if __name__ == "__main__":
    main()
