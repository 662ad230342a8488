#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def last_match(pattern, text, path):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"no line matching '{pattern}' in {path}")
    return found[-1]


def corner_slacks(path, corners):
    slacks = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(
            r"(\w+) (setup|hold) worst_slack (-?\d+\.\d) violations (\d+)", line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        corner, check, slack, count = match.groups()
        if abs(float(slack)) > 1e6:
            raise ReportError(f"{corner} {check} is unconstrained in {path}")
        slacks[corner, check] = (float(slack), int(count))
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"no {corner} {check} slack in {path}")
    return slacks


def cell_usage(path):
    text = read(path)
    start = text.rfind("Cell type report:")
    if start < 0:
        raise ReportError(f"no cell type report in {path}")
    counts = {}
    for line in text[start:].splitlines()[1:]:
        if not line.startswith(" "):
            break
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+(\d+\.\d+)", line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise ReportError(f"no total in the cell type report of {path}")
    return counts


def run_time(log_dir):
    seconds = 0.0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    for log in logs:
        for line in read(log).splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", line)
            if not match:
                raise ReportError(f"unparsed line in {log}: {line!r}")
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    minutes = round(seconds / 60)
    return f"{minutes // 60}:{minutes % 60:02d}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("flow_dir", type=pathlib.Path)
    parser.add_argument("unit")
    parser.add_argument("--params", default="")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    base = pathlib.Path("asap7", args.unit, "base")
    logs = args.flow_dir / "logs" / base
    reports = args.flow_dir / "reports" / base
    corners = args.corners.split()

    commit = read(args.flow_dir / "commit.txt").strip()
    slacks = corner_slacks(reports / "6_corners.rpt", corners)
    final_log = logs / "6_report.log"
    final = read(final_log)
    area, utilization = last_match(
        r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization", final, final_log)
    usage = cell_usage(final_log)
    cells = usage["Total"] - usage.get("Fill cell", 0) - usage.get("Tap cell", 0)
    macros = usage.get("Macro", 0)

    route_log = logs / "5_2_route.log"
    route = read(route_log)
    read(reports / "5_route_drc.rpt")
    drc = int(last_match(r"Number of violations = (\d+)", route, route_log))
    antenna = int(last_match(r"Found (\d+) net violations", route, route_log))
    if "Design has unrouted nets" in route:
        raise ReportError(f"unrouted nets in {route_log}")

    fields = [args.unit, args.params or "default", str(cells), str(macros),
              f"{float(area):.0f}", f"{float(utilization):.0f} %"]
    for corner in corners:
        for check in ("setup", "hold"):
            slack, count = slacks[corner, check]
            fields.append(f"{slack:.1f}" + (f" ({count} violations)" if count else ""))
    fields += [str(drc), str(antenna), run_time(logs), commit]
    print(" | ".join(fields))

    faults = [f"{corner} {check} slack" for (corner, check), (slack, _) in slacks.items()
              if slack < 0]
    if drc:
        faults.append("DRC")
    if antenna:
        faults.append("antenna")
    if faults:
        print(f"{args.unit} fails on {', '.join(faults)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"pnr_row: {error}", file=sys.stderr)
        sys.exit(2)
