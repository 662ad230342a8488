#!/usr/bin/env python3
"""Efficiency, fit accuracy and isolation of the block from its logged track words."""
import argparse
import json
import math
import sys

import numpy as np

from gen_consts import B_TESLA, PHI_UNIT, PROMPT_TYPES, PT_MIN_GEV, RADIUS_MM, SEED_HALF, \
    SEED_LAYERS, SEED_PROJ, Z0_MAX_MM, Z_LSB_MM, build_displaced
from fit5 import helix_fit5
from gen_events import CONSTS, FLOOD_FACTOR, MEM_DEPTH, MEMS_PER_REGION, NUM_REGIONS, \
    BAND_LIMIT, PORT_LIMIT, REGION_WIDTH, SEEDS_PER_ENGINE, helix_fit, memories, \
    memory_index, seed_memories

EFFICIENCY_TARGET = {"prompt": 0.98, "displaced": 0.90}
LOW_PT_GEV = 5.0
RESOLUTION_MARGIN = 1.05
ETA_MAX = 1.2
PARAMS = ("rinv", "phi0", "tanl", "z0")
UNITS = {"rinv": "1/m", "phi0": "mrad", "tanl": "1e-3", "z0": "mm", "d0": "um"}
SCALE = {"rinv": 1e3, "phi0": 1e3, "tanl": 1e3, "z0": 1.0, "d0": 1e3}
# truth and fitted track are the same track when every parameter is this close
MATCH_WINDOW = {"rinv": 4e-5, "phi0": 5e-3, "tanl": 2e-2, "z0": 5.0, "d0": 2.0}

# displaced build: triplet types and their third layer, the configured d0 range in mm
TRIPLET_THIRD = {8: 4, 9: 5, 10: 5}
DISPLACED_TYPES = 11
D0_RANGE_MM = 20.0
D0_LSB_MM = 2.0**-7


def field(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def read_log(path):
    events = []
    with open(path) as log:
        for number, line in enumerate(log, 1):
            parts = line.split()
            kind = parts[0] if len(parts) == 2 else None
            word = int(parts[1], 16) if kind else 0
            if kind == "header":
                events.append({"tag": field(word, 116, 12), "count": field(word, 101, 7),
                               "flags": field(word, 71, 6), "words": []})
            elif kind == "track" and events:
                events[-1]["words"].append(word)
            else:
                sys.exit(f"FAIL {path}:{number}: unparsed line")
    for event in events:
        if event["count"] != len(event["words"]):
            sys.exit(f"FAIL {path}: event {event['tag']:03x} header counts {event['count']} "
                     f"tracks, {len(event['words'])} sent")
    return events


def paired(truth_path, log_path):
    with open(truth_path) as text:
        truth = json.load(text)
    events = read_log(log_path)
    if [event["tag"] for event in truth] != [event["tag"] for event in events]:
        sys.exit(f"FAIL {log_path}: event tags differ from {truth_path}")
    return zip(truth, events)


def decode(word):
    region = field(word, 28, 3)
    return {"rinv": field(word, 110, 18, True) * PHI_UNIT / 2**12,
            "phi0": region * REGION_WIDTH + field(word, 92, 18, True) * PHI_UNIT / 4,
            "tanl": field(word, 74, 18, True) / 2**14,
            "z0": field(word, 56, 18, True) / 64,
            "d0": field(word, 2, 18, True) * D0_LSB_MM,
            "mask": field(word, 34, 6), "region": region, "type": field(word, 24, 4)}


def difference(name, a, b):
    delta = a - b
    return (delta + math.pi) % (2 * math.pi) - math.pi if name == "phi0" else delta


def own_stubs(event, index):
    """Azimuth, z, memories and home region of each stub of one track, by layer."""
    stubs = {}
    for stub in event["stubs"]:
        if stub["track"] == index:
            word = stub["word"]
            stubs[stub["layer"]] = (field(word, 24, 17) * PHI_UNIT,
                                    field(word, 9, 15, True) * Z_LSB_MM, memories(word),
                                    field(word, 38, 3))
    return stubs


def stored_in(stubs, layer, region, halves=(0, 1)):
    first = MEMS_PER_REGION * region
    return layer in stubs and any(first + memory_index(layer, half) in stubs[layer][2]
                                  for half in (halves if layer < 2 else (0,)))


def l1_region(stubs, layers):
    """Region of the L1 stub, or else of the projection into L1 from the seed stubs."""
    if 0 in stubs:
        return stubs[0][3]
    if not all(layer in stubs for layer in layers):
        return None
    # a pair projects along a line in (r, phi), and a triplet adds the d0 term in 1/r
    def terms(radius):
        return [1.0, radius, 1.0 / radius][:len(layers)]

    phi = np.unwrap([stubs[layer][0] for layer in layers])
    coeff = np.linalg.solve([terms(RADIUS_MM[layer]) for layer in layers], phi)
    projected = float(np.dot(terms(RADIUS_MM[0]), coeff)) % (2.0 * math.pi)
    return int(projected // REGION_WIDTH) % NUM_REGIONS


def accepted(track, stubs, types=range(PROMPT_TYPES)):
    pt = 0.3 * B_TESLA / (abs(track["rinv"]) * 1000.0)
    if pt < PT_MIN_GEV or abs(math.asinh(track["tanl"])) > ETA_MAX:
        return False
    if abs(track["z0"]) > Z0_MAX_MM or not stubs:
        return False
    if abs(track.get("d0", 0.0)) > D0_RANGE_MM:
        return False
    # some seed type finds its stubs stored in the region that holds its position in L1
    for stype in types:
        halves = (0, 1) if SEED_HALF[stype] is None else (SEED_HALF[stype],)
        own = SEED_LAYERS[stype] + ((TRIPLET_THIRD[stype],) if stype in TRIPLET_THIRD else ())
        region = l1_region(stubs, own)
        if region is None or not all(stored_in(stubs, layer, region, halves) for layer in own):
            continue
        projected = sum(stored_in(stubs, layer, region) for layer in SEED_PROJ[stype])
        if projected >= CONSTS["min_layers"]:
            return True
    return False


def match(truth_event, log_event):
    """Pairs of (truth index, fitted track), nearest first, each used once."""
    fitted = [decode(word) for word in log_event["words"]]
    candidates = []
    for index, track in enumerate(truth_event["tracks"]):
        names = PARAMS + (("d0",) if "d0" in track else ())
        for number, fit in enumerate(fitted):
            scaled = [abs(difference(name, fit[name], track[name])) / MATCH_WINDOW[name]
                      for name in names]
            if max(scaled) < 1.0:
                candidates.append((sum(value**2 for value in scaled), index, number))
    taken_truth, taken_fit, pairs = set(), set(), []
    for _, index, number in sorted(candidates):
        if index not in taken_truth and number not in taken_fit:
            taken_truth.add(index)
            taken_fit.add(number)
            pairs.append((index, fitted[number]))
    return pairs, len(fitted)


def regions_matched(truth_event, log_event):
    """Regions of the fitted tracks close to each generated track, none used exclusively."""
    fitted = [decode(word) for word in log_event["words"]]
    regions = []
    for track in truth_event["tracks"]:
        regions.append({fit["region"] for fit in fitted
                        if all(abs(difference(name, fit[name], track[name])) < MATCH_WINDOW[name]
                               for name in PARAMS)})
    return regions


def row(item, value, target, met):
    print(f"{item:<34} {value:<30} {target:<22} {'met' if met else 'MISSED'}")
    return met


def build_types(build):
    return range(DISPLACED_TYPES if build == "displaced" else PROMPT_TYPES)


def tally(truth_path, log_path, build="prompt"):
    """Events, tracks, tracks sent, per track in acceptance whether it was found, and per track
    sent whether two regions sent it."""
    events = tracks = sent = 0
    found, twice = [], []
    d0, triplet = [], []
    for truth_event, log_event in paired(truth_path, log_path):
        events += 1
        pairs, count = match(truth_event, log_event)
        sent += count
        matched = {index for index, _ in pairs}
        regions = regions_matched(truth_event, log_event)
        for index, track in enumerate(truth_event["tracks"]):
            tracks += 1
            own = own_stubs(truth_event, index)
            # either region of an edge may send a boundary track, so every track sent counts here
            if regions[index]:
                twice.append(len(regions[index]) >= 2)
            if accepted(track, own, build_types(build)):
                found.append(index in matched)
                d0.append(abs(track.get("d0", 0.0)))
                triplet.append(accepted(track, own, sorted(TRIPLET_THIRD)))
    if not found:
        sys.exit("FAIL no track in acceptance")
    return events, tracks, sent, found, twice, d0, triplet


def duplicate_row(twice, item="boundary tracks sent by two regions"):
    total = max(1, len(twice))
    print(f"{item:<34} "
          f"{f'{sum(twice)}/{len(twice)} = {100 * sum(twice) / total:.2f} %':<30} {'none':<22} "
          f"reported")


def efficiency(args):
    events, tracks, sent, found, twice, d0, triplet = tally(args.truth, args.log, args.build)
    total = len(found)
    value = sum(found) / total
    error = math.sqrt(value * (1 - value) / total)
    target = EFFICIENCY_TARGET[args.build]
    print(f"# {args.build} build, {events} events, {tracks} tracks generated, {total} in "
          f"acceptance, {sent} tracks sent, {len(twice)} generated tracks sent")
    if args.build == "displaced":
        # efficiency in bins of |d0|, to show where along the range tracks are lost
        edges = np.linspace(0.0, D0_RANGE_MM, 5)
        for low, high in zip(edges, edges[1:]):
            inside = [hit for hit, value_d0 in zip(found, d0) if low <= value_d0 < high
                      or (high == edges[-1] and value_d0 == high)]
            if inside:
                print(f"#   |d0| {low:4.1f} to {high:4.1f} mm: {sum(inside)}/{len(inside)} = "
                      f"{100 * sum(inside) / len(inside):.2f} %")
        # the tracks whose stubs also give some triplet type its three layers and projections
        inside = [hit for hit, reach in zip(found, triplet) if reach]
        print(f"#   in reach of a triplet type: {sum(inside)}/{len(inside)} = "
              f"{100 * sum(inside) / max(1, len(inside)):.2f} %")
    duplicate_row(twice)
    return row("efficiency" + (", displaced" if args.build == "displaced" else ""),
               f"{sum(found)}/{total} = {100 * value:.2f} +- {100 * error:.2f} %",
               f">= {100 * target:.0f} %", value >= target)


def duplicates(args):
    """Boundary tracks sent by two regions, in events with a track at every region edge."""
    events, tracks, sent, found, twice, _, _ = tally(args.truth, args.log, args.build)
    print(f"# {events} events with edge tracks, {len(found)} tracks in acceptance, {len(twice)} "
          f"generated tracks sent")
    duplicate_row(twice, "sent by two regions, edge events")
    return True


def fit_accuracy(args):
    if args.build == "displaced":
        return fit_accuracy5(args)
    residuals = {key: {name: [] for name in PARAMS} for key in ("chip", "fit", "chip_fit")}
    low_pt = []
    skipped = 0
    for truth_event, log_event in paired(args.truth, args.log):
        pairs, _ = match(truth_event, log_event)
        for index, fitted in pairs:
            track = truth_event["tracks"][index]
            stubs = own_stubs(truth_event, index)
            layers = [layer for layer in range(6) if fitted["mask"] >> layer & 1]
            # a hit layer without a stub of this track means another stub was matched
            if not all(layer in stubs for layer in layers):
                skipped += 1
                continue
            reference = helix_fit([(layer, stubs[layer][0], stubs[layer][1]) for layer in layers])
            low_pt.append(track["pt"] < LOW_PT_GEV)
            for name in PARAMS:
                residuals["chip"][name].append(difference(name, fitted[name], track[name]))
                residuals["fit"][name].append(difference(name, reference[name], track[name]))
                residuals["chip_fit"][name].append(difference(name, fitted[name], reference[name]))
    tracks = len(residuals["chip"]["rinv"])
    if tracks == 0:
        sys.exit("FAIL no matched track to compare")
    print(f"# {tracks} matched tracks, {skipped} left out for a stub of another track")
    low_pt = np.array(low_pt)
    print(f"# {np.count_nonzero(low_pt)} of them below {LOW_PT_GEV:g} GeV")

    def rms(values, name, subset=slice(None)):
        return SCALE[name] * math.sqrt(np.mean(np.square(np.array(values)[subset])))

    met = True
    for name in PARAMS:
        chip, fit = rms(residuals["chip"][name], name), rms(residuals["fit"][name], name)
        ratio = chip / fit
        met &= row(f"{name} RMS ({UNITS[name]}), chip : fit",
                   f"{chip:.4g} : {fit:.4g} = {ratio:.3f}", f"<= {RESOLUTION_MARGIN:.2f}",
                   ratio <= RESOLUTION_MARGIN)
        ratios = [rms(residuals["chip"][name], name, subset)
                  / rms(residuals["fit"][name], name, subset) if np.any(subset) else math.nan
                  for subset in (low_pt, ~low_pt)]
        print(f"#   chip against the fit {rms(residuals['chip_fit'][name], name):.4g}, "
              f"chip : fit below and above {LOW_PT_GEV:g} GeV {ratios[0]:.3f} and {ratios[1]:.3f}")
    return met


def fit_accuracy5(args):
    """Five-parameter fit accuracy of the displaced build against helix_fit5 on the same stubs."""
    names = PARAMS + ("d0",)
    residuals = {key: {name: [] for name in names} for key in ("chip", "fit", "chip_fit")}
    seeds = []
    skipped = short = 0
    for truth_event, log_event in paired(args.truth, args.log):
        pairs, _ = match(truth_event, log_event)
        for index, fitted in pairs:
            track = truth_event["tracks"][index]
            stubs = own_stubs(truth_event, index)
            layers = [layer for layer in range(6) if fitted["mask"] >> layer & 1]
            if "d0" not in track or not all(layer in stubs for layer in layers):
                skipped += 1
                continue
            result = helix_fit5([(layer, stubs[layer][0], stubs[layer][1]) for layer in layers])
            if result is None:
                short += 1
                continue
            reference = dict(zip(names, result[0]))
            seeds.append(fitted["type"])
            for name in names:
                residuals["chip"][name].append(difference(name, fitted[name], track[name]))
                residuals["fit"][name].append(difference(name, reference[name], track[name]))
                residuals["chip_fit"][name].append(difference(name, fitted[name],
                                                              reference[name]))
    tracks = len(residuals["chip"]["rinv"])
    if tracks == 0:
        sys.exit("FAIL no matched track to compare")
    seeds = np.array(seeds)
    triplet = seeds >= min(TRIPLET_THIRD)
    print(f"# displaced build, {tracks} matched tracks, {np.count_nonzero(triplet)} of them from "
          f"triplet seeds, {skipped} left out for a stub of another track, {short} with fewer "
          f"than four hit layers")

    def rms(values, name, subset=slice(None)):
        return SCALE[name] * math.sqrt(np.mean(np.square(np.array(values)[subset])))

    met = True
    for name in names:
        chip, fit = rms(residuals["chip"][name], name), rms(residuals["fit"][name], name)
        ratio = chip / fit
        met &= row(f"{name} RMS ({UNITS[name]}), chip : fit",
                   f"{chip:.4g} : {fit:.4g} = {ratio:.3f}", f"<= {RESOLUTION_MARGIN:.2f}",
                   ratio <= RESOLUTION_MARGIN)
        ratios = []
        for subset in (~triplet, triplet):
            ratio = rms(residuals["chip"][name], name, subset) / rms(residuals["fit"][name], name,
                                                                     subset) if np.any(subset) else 0
            ratios.append(f"{ratio:.3f}" if np.any(subset) else "none")
        print(f"#   chip against the fit {rms(residuals['chip_fit'][name], name):.4g}, "
              f"chip : fit of pair and triplet seeds {ratios[0]} and {ratios[1]}")
    return met


def read_trace(path):
    """Seeds, truncation, candidates and admitted candidates of each event of a model trace."""
    events, event = [], None
    with open(path) as trace:
        for line in trace:
            parts = line.split()
            if parts[0] == "event":
                event = {"seeds": [], "trunc": {}, "cands": set(), "lane": {}}
                events.append(event)
            elif parts[0] == "seed":
                event["seeds"].append((tuple(map(int, parts[1:4])), set(parts[4:]) - {"-"}))
            elif parts[0] == "trunc":
                event["trunc"][(int(parts[1]), int(parts[2]))] = int(parts[4])
            elif parts[0] == "cand":
                event["cands"].add(tuple(map(int, parts[1:4])))
            elif parts[0] == "lane":
                event["lane"][tuple(map(int, parts[1:4]))] = parts[4] == "1"
    return events


LOSS_STAGES = ("no seed of its own stubs", "match truncation", "no candidate",
               "guest, merge or fit truncation", "duplicate removal",
               "region cap or fit outside the match windows")


def losses(args):
    """The furthest step that a lost track reached, from a model run with +TRACE."""
    trace = read_trace(args.trace)
    counts = {stage: 0 for stage in LOSS_STAGES}
    by_type = {}
    for (truth_event, log_event), event in zip(paired(args.truth, args.log), trace):
        pairs, _ = match(truth_event, log_event)
        matched = {index for index, _ in pairs}
        seeds_of = {}
        for cid, _ in event["seeds"]:
            seeds_of[cid[:2]] = seeds_of.get(cid[:2], 0) + 1
        for index, track in enumerate(truth_event["tracks"]):
            if index in matched or not accepted(track, own_stubs(truth_event, index),
                                                build_types(args.build)):
                continue
            own = {f"{stub['link']}:{stub['cycle']}" for stub in truth_event["stubs"]
                   if stub["track"] == index}
            stage = 0
            for cid, origins in event["seeds"]:
                if not origins <= own:
                    continue
                granted = seeds_of[cid[:2]] - event["trunc"].get(cid[:2], 0)
                reached = 1
                if cid[2] < granted:
                    reached = 2
                    if cid in event["cands"]:
                        reached = 3
                        if cid in event["lane"]:
                            reached = 4 if event["lane"][cid] else 5
                stage = max(stage, reached)
                by_type.setdefault(cid[1], [0] * len(LOSS_STAGES))[reached] += 1
            counts[LOSS_STAGES[stage]] += 1
    lost = sum(counts.values())
    print(f"# {lost} tracks in acceptance lost, by the furthest step that a seed of their own "
          f"stubs reached")
    for stage, count in counts.items():
        print(f"#   {stage:<44} {count:6d}")
    for stype in sorted(by_type):
        print(f"#   seeds of type {stype:<2} of lost tracks by step reached: {by_type[stype][1:]}")
    return True


def copy_class(stub, memory):
    """0 for a primary copy, 1 for a lower-band copy and 2 for an upper-band copy."""
    home = field(stub["word"], 38, 3)
    region = memory // MEMS_PER_REGION
    if region == home:
        return 0
    return 1 if region == (home + 1) % NUM_REGIONS else 2


def stored(event):
    """(stub, memory) pairs that the router stores, by its rule in closed form."""
    stubs = event["stubs"]
    copies = sorted((stub["cycle"], copy_class(stub, memory), stub["link"], index, memory)
                    for index, stub in enumerate(stubs) for memory in memories(stub["word"]))
    primaries = {}
    for cycle, kind, _, _, memory in copies:
        if kind == 0:
            primaries[(memory, cycle)] = primaries.get((memory, cycle), 0) + 1
    offered, per_memory, per_band, kept = {}, {}, {}, set()
    for cycle, kind, _, index, memory in copies:
        free = PORT_LIMIT - min(primaries.get((memory, cycle), 0), PORT_LIMIT)
        ports = (PORT_LIMIT, (free + 1) // 2, free // 2)[kind]
        key = (memory, cycle, kind)
        offered[key] = offered.get(key, 0) + 1
        if offered[key] > ports or per_memory.get(memory, 0) >= MEM_DEPTH:
            continue
        if kind and per_band.get((memory, kind), 0) >= BAND_LIMIT:
            continue
        per_memory[memory] = per_memory.get(memory, 0) + 1
        per_band[(memory, kind)] = per_band.get((memory, kind), 0) + 1
        kept.add((index, memory))
    return kept


def flood_pairs(event, region, stype):
    """Flood tracks with every seeding stub of the flooded type stored."""
    kept = stored(event)
    parts = [{event["stubs"][index]["part"] for index, where in kept
              if where == memory and event["stubs"][index]["track"] == -2}
             for memory in seed_memories(region, stype)]
    return len(set.intersection(*parts))


def edges_carried(event, region):
    """Sides of the region on which a generated track has a stub with copies in both regions."""
    sides = set()
    for stub in event["stubs"]:
        if stub["track"] < 0:
            continue
        owners = {memory // MEMS_PER_REGION for memory in memories(stub["word"])}
        if region in owners:
            sides |= {side for side in (-1, 1) if (region + side) % NUM_REGIONS in owners}
    return len(sides)


def isolation(args):
    with open(args.truth) as text:
        truth = json.load(text)
    base, flooded = read_log(args.base), read_log(args.flooded)
    if [event["tag"] for event in base] != [event["tag"] for event in flooded]:
        sys.exit("FAIL the two runs carry different events")
    first = MEMS_PER_REGION * args.region
    if args.type is None:
        targets = range(first, first + MEMS_PER_REGION)
    else:
        targets = seed_memories(args.region, args.type)
    least = min(sum(memories(stub["word"]).count(memory) for stub in event["stubs"]
                    if stub["track"] == -2) for event in truth for memory in targets)
    compared = changed = own_changed = flags = 0
    for plain, busy in zip(base, flooded):
        others = [[word for word in event["words"] if field(word, 28, 3) != args.region]
                  for event in (plain, busy)]
        own = [[word for word in event["words"] if field(word, 28, 3) == args.region]
               for event in (plain, busy)]
        compared += len(others[0])
        changed += others[0] != others[1]
        own_changed += own[0] != own[1]
        flags |= busy["flags"]
    what = f"region {args.region}" + ("" if args.type is None else f" type {args.type}")
    print(f"# {len(base)} events, flood of {what} with at least {least} copies per memory, "
          f"{compared} tracks of other regions, events with changed tracks of region "
          f"{args.region}: {own_changed}, truncation flags {flags:06b}")
    if least < FLOOD_FACTOR * MEM_DEPTH:
        sys.exit(f"FAIL flood reached only {least} copies of a memory")
    if any(edges_carried(event, args.region) < 2 for event in truth):
        sys.exit(f"FAIL an event without generated tracks on both edges of region {args.region}")
    if args.type is not None:
        # the seed buffer holds 16 seeds, so a quota above 4 cannot be asked for four times
        consts = build_displaced()[0] if args.build == "displaced" else CONSTS
        quota = consts["match_quota"][args.region][args.type]
        need = min(FLOOD_FACTOR * quota, SEEDS_PER_ENGINE)
        pairs = min(flood_pairs(event, args.region, args.type) for event in truth)
        print(f"# at least {pairs} stored flood pairs of type {args.type} in every event, "
              f"{need} needed for a quota of {quota}")
        if pairs < need:
            sys.exit(f"FAIL flood gives only {pairs} stored pairs")
    if compared == 0:
        sys.exit("FAIL no track of another region to compare")
    return row(f"isolation, flood of {what}", f"{changed} events changed",
               "0 events changed", changed == 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    for name in ("efficiency", "fit", "duplicates"):
        command = commands.add_parser(name)
        command.add_argument("truth")
        command.add_argument("log")
        command.add_argument("--build", choices=("prompt", "displaced"), default="prompt")
    command = commands.add_parser("losses")
    command.add_argument("truth")
    command.add_argument("log")
    command.add_argument("trace", help="trace of the same run, model_run.sv +TRACE")
    command.add_argument("--build", choices=("prompt", "displaced"), default="prompt")
    command = commands.add_parser("isolation")
    command.add_argument("truth", help="truth of the flooded run")
    command.add_argument("base")
    command.add_argument("flooded")
    command.add_argument("--region", type=int, required=True)
    command.add_argument("--type", type=int)
    command.add_argument("--build", choices=("prompt", "displaced"), default="prompt")
    args = parser.parse_args()
    check = {"efficiency": efficiency, "fit": fit_accuracy, "duplicates": duplicates,
             "isolation": isolation, "losses": losses}[args.command]
    sys.exit(0 if check(args) else 1)


if __name__ == "__main__":
    main()
