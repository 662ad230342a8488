#!/usr/bin/env python3
"""Helix events in the Glencoe-TF barrel, written as stub files for the testbench."""
import argparse
import json
import math
import pathlib

import numpy as np

from fit5 import PARAMS as PARAMS5, helix_fit5
from gen_consts import B_TESLA, NUM_TYPES, PHI_UNIT, R_LSB_MM, RADIUS_MM, SEED_HALF, \
    SEED_LAYERS, THIRD_LAYER, Z_LSB_MM, build

CONSTS = build()

NUM_LINKS = 24
NUM_REGIONS = 8
MEMS_PER_REGION = 8
MEM_DEPTH = 32
LOCAL_SPAN = 1 << 14
FLOOD_FACTOR = 4
PORT_LIMIT = 4
BAND_LIMIT = 4
SEEDS_PER_ENGINE = 16
SLOT_CYCLES = 72
HALF_LENGTH_MM = 1200.0
STRIP_PITCH_MM = 0.09
Z_PIXEL_MM = [1.5, 1.5, 1.5, 50.0, 50.0, 50.0]
REGION_WIDTH = 2.0 * math.pi / NUM_REGIONS

# three links per region, balanced by memory count: L1 and L3, L2 and L4, L5 and L6
LINK_OF_LAYER = [0, 1, 0, 1, 2, 2]


def curvature_per_mm(pt_gev, charge):
    return 0.3 * B_TESLA * charge / (pt_gev * 1000.0)


def helix_point(phi0, rinv, tanl, z0, radius):
    """Azimuth and z of a helix from the beam line at a cylinder, or None if it curls."""
    arg = radius * rinv / 2.0
    if abs(arg) >= 1.0:
        return None
    phi = phi0 - math.asin(arg)
    path = radius if rinv == 0.0 else 2.0 * math.asin(arg) / rinv
    return phi, z0 + tanl * path


def displaced_point(phi0, rinv, tanl, z0, d0, radius):
    """Azimuth and z of a helix with impact parameter d0 at a cylinder, or None.

    The point of closest approach is d0 to the right of the direction of flight, which
    turns clockwise for rinv > 0. The path is measured from that point."""
    eps = rinv * d0
    if abs(d0) >= radius or eps <= -1.0:
        return None
    chord = math.sqrt((radius**2 - d0**2) / (1.0 + eps))
    if abs(rinv * chord / 2.0) >= 1.0:
        return None
    path = chord if rinv == 0.0 else 2.0 * math.asin(rinv * chord / 2.0) / rinv
    turn = rinv * path
    if rinv == 0.0:
        x, y = path * math.cos(phi0), path * math.sin(phi0)
    else:
        x = (math.sin(phi0) - math.sin(phi0 - turn)) / rinv
        y = (math.cos(phi0 - turn) - math.cos(phi0)) / rinv
    x += d0 * math.sin(phi0)
    y -= d0 * math.cos(phi0)
    turned = (math.atan2(y, x) - phi0 + math.pi) % (2.0 * math.pi) - math.pi
    return phi0 + turned, z0 + tanl * path


def stub_word(layer, radius_mm, phi, z_mm, rinv, module_id):
    r_units = round(radius_mm / R_LSB_MM)
    phi_units = round((phi % (2.0 * math.pi)) / PHI_UNIT) % (1 << 17)
    z_units = max(-(1 << 14), min((1 << 14) - 1, round(z_mm / Z_LSB_MM)))
    bend = max(-16, min(15, round(rinv * 20000.0)))
    word = (module_id & 0xFF) << 56
    word |= (layer & 0x7) << 53
    word |= (r_units & 0xFFF) << 41
    word |= phi_units << 24
    word |= (z_units & 0x7FFF) << 9
    word |= (bend & 0x1F) << 4
    return word


def memories(word):
    """Memories (8 * region + index) that the router gives a copy of this stub word."""
    layer = (word >> 53) & 0x7
    if layer >= len(RADIUS_MM):
        return []
    phi = (word >> 24) & 0x1FFFF
    z_units = (word >> 9) & 0x7FFF
    z_units -= (z_units & 0x4000) << 1
    home, local = phi >> 14, phi & (LOCAL_SPAN - 1)
    regions = [home]
    if local < CONSTS["edge_band"]:
        regions.append((home - 1) % NUM_REGIONS)
    if local >= LOCAL_SPAN - CONSTS["edge_band"]:
        regions.append((home + 1) % NUM_REGIONS)
    if layer < 2:
        halves = [half for half, taken in ((0, z_units < CONSTS["z_band"]),
                                           (1, z_units >= -CONSTS["z_band"])) if taken]
        indices = [2 * layer + half for half in halves]
    else:
        indices = [layer + 2]
    return [MEMS_PER_REGION * region + index for region in regions for index in indices]


def memory_index(layer, half):
    return 2 * layer + half if layer < 2 else layer + 2


def seed_memories(region, stype):
    """Inner and outer memory of a seed type in one region, and the third of a triplet type."""
    half = SEED_HALF[stype] or 0
    layers = list(SEED_LAYERS[stype]) + ([THIRD_LAYER[stype]] if stype in THIRD_LAYER else [])
    return [MEMS_PER_REGION * region + memory_index(layer, half) for layer in layers]


def stub_memories(stub):
    return memories(stub_word(stub["layer"], RADIUS_MM[stub["layer"]], stub["phi"], stub["z"],
                              stub["rinv"], 0))


def fill_memories(rng, stubs, target, track_source, allowed=None, label=-1, whole=False):
    """Add stubs of generated tracks until every allowed memory holds target copies.

    A stub is left out when any memory it is copied to is full or not allowed, so the
    memories fill evenly whatever the layer and half. With whole, a track is left out
    unless it gives a stub to every allowed memory."""
    count = np.zeros(NUM_REGIONS * MEMS_PER_REGION, dtype=int)
    for stub in stubs:
        count[stub_memories(stub)] += 1
    allowed = set(range(len(count))) if allowed is None else set(allowed)
    added = []
    fruitless = drawn = 0
    while fruitless < 500 and min(count[sorted(allowed)]) < target:
        track = track_source()
        drawn += 1
        kept = []
        for layer, phi, z_mm in track_stubs(rng, track, 0.95):
            stub = {"layer": layer, "phi": phi, "z": z_mm, "rinv": track["rinv"], "track": label,
                    "part": drawn}
            mems = stub_memories(stub)
            if mems and allowed.issuperset(mems) and all(count[m] < target for m in mems):
                kept.append((stub, mems))
        if whole and sorted(m for _, mems in kept for m in mems) != sorted(allowed):
            kept = []
        for stub, mems in kept:
            count[mems] += 1
            added.append(stub)
        fruitless = 0 if kept else fruitless + 1
    return added


def place_in_free(placed, stubs):
    """The earliest link cycles the event leaves free, in the order of the extra stubs.

    Early stubs are stored first, so the memories keep whole tracks of the first stubs."""
    used = {(link, cycle) for link, cycle, _ in placed}
    free = [(link, cycle) for cycle in range(SLOT_CYCLES) for link in range(NUM_LINKS)
            if (link, cycle) not in used]
    return [(link, cycle, stub) for (link, cycle), stub in zip(free, stubs)]


def measure(rng, layer, phi, z_mm):
    radius = RADIUS_MM[layer]
    strip = math.floor(phi * radius / STRIP_PITCH_MM) + 0.5
    phi_meas = strip * STRIP_PITCH_MM / radius
    pitch = Z_PIXEL_MM[layer]
    z_meas = (math.floor(z_mm / pitch) + 0.5) * pitch
    return phi_meas, z_meas


def track_stubs(rng, track, efficiency):
    stubs = []
    for layer, radius in enumerate(RADIUS_MM):
        if "d0" in track:
            point = displaced_point(track["phi0"], track["rinv"], track["tanl"], track["z0"],
                                    track["d0"], radius)
        else:
            point = helix_point(track["phi0"], track["rinv"], track["tanl"], track["z0"], radius)
        if point is None:
            break
        phi, z_mm = point
        if abs(z_mm) > HALF_LENGTH_MM or rng.random() > efficiency:
            continue
        phi_meas, z_meas = measure(rng, layer, phi, z_mm)
        stubs.append((layer, phi_meas, z_meas))
    return stubs


def random_track(rng, pt_range, eta_max, z0_sigma, phi_range=(0.0, 2.0 * math.pi)):
    pt = rng.uniform(*pt_range)
    charge = rng.choice([-1, 1])
    eta = rng.uniform(-eta_max, eta_max)
    return {
        "pt": pt,
        "charge": int(charge),
        "rinv": curvature_per_mm(pt, charge),
        "phi0": rng.uniform(*phi_range),
        "tanl": math.sinh(eta),
        "z0": rng.normal(0.0, z0_sigma),
    }


def place_on_links(rng, stubs, idle_fraction):
    """Assign arrival cycles: at most one stub per link and cycle, 72 cycles."""
    per_link = [[] for _ in range(NUM_LINKS)]
    for stub in stubs:
        layer, phi = stub["layer"], stub["phi"]
        region = int((phi % (2.0 * math.pi)) / REGION_WIDTH) % NUM_REGIONS
        per_link[3 * region + LINK_OF_LAYER[layer]].append(stub)
    placed = []
    dropped = 0
    for link, items in enumerate(per_link):
        rng.shuffle(items)
        free = SLOT_CYCLES - min(len(items), SLOT_CYCLES)
        idles = int(free * idle_fraction)
        cycles = sorted(rng.choice(SLOT_CYCLES, size=min(len(items), SLOT_CYCLES - idles)
                                   if len(items) <= SLOT_CYCLES - idles else SLOT_CYCLES,
                                   replace=False))
        for cycle, stub in zip(cycles, items):
            placed.append((link, int(cycle), stub))
        dropped += max(0, len(items) - len(cycles))
    return placed, dropped


def make_event(rng, args, tag, number):
    tracks = [random_track(rng, (args.pt_min, args.pt_max), args.eta_max, args.z0_sigma)
              for _ in range(args.tracks)]
    if args.edge:
        # a track starting just beside a region edge, so its stubs fall in the edge band
        for track in tracks:
            edge = int(rng.integers(NUM_REGIONS)) * REGION_WIDTH
            track["phi0"] = (edge + rng.uniform(-0.01, 0.01)) % (2.0 * math.pi)
    # a track crossing each region edge between L1 and L4, so its stubs there are in both edge bands
    for edge in range(NUM_REGIONS * (args.edge_tracks or 0)):
        track = random_track(rng, (args.pt_min, args.pt_max), args.eta_max, args.z0_sigma)
        crossing = rng.uniform(RADIUS_MM[0], RADIUS_MM[3])
        phi0 = edge % NUM_REGIONS * REGION_WIDTH + math.asin(crossing * track["rinv"] / 2.0)
        track["phi0"] = phi0 % (2.0 * math.pi)
        tracks.append(track)
    if args.d0_max is not None:
        for track in tracks:
            track["d0"] = float(rng.uniform(-args.d0_max, args.d0_max))
    stubs = []
    for index, track in enumerate(tracks):
        for layer, phi, z_mm in track_stubs(rng, track, args.stub_efficiency):
            stubs.append({"layer": layer, "phi": phi, "z": z_mm, "rinv": track["rinv"],
                          "track": index})
    # pile-up: soft tracks from displaced vertices until each memory holds its share
    budget = int(args.occupancy * 32 * 64)
    while len(stubs) < budget and args.occupancy > 0:
        track = random_track(rng, (0.5, 3.0), 1.6, 60.0)
        for layer, phi, z_mm in track_stubs(rng, track, 0.95):
            stubs.append({"layer": layer, "phi": phi, "z": z_mm, "rinv": track["rinv"],
                          "track": -1})
    if args.fill:
        stubs += fill_memories(rng, stubs, math.ceil(args.fill * MEM_DEPTH),
                               lambda: random_track(rng, (0.5, 3.0), 1.6, 60.0))
    placed, dropped = place_on_links(rng, stubs, args.idle)
    if args.flood is not None:
        # own random stream, so the event without the flood is the same event
        flood_rng = np.random.default_rng([args.seed, number])
        first = MEMS_PER_REGION * args.flood
        if args.flood_type is None:
            targets = range(first, first + MEMS_PER_REGION)
        else:
            targets = seed_memories(args.flood, args.flood_type)
        # tracks start an edge band inside the region, and a stub with a copy outside it is left out
        margin = (CONSTS["edge_band"] + 256) * PHI_UNIT
        phi_range = (args.flood * REGION_WIDTH + margin, (args.flood + 1) * REGION_WIDTH - margin)
        flood = fill_memories(flood_rng, [], FLOOD_FACTOR * MEM_DEPTH,
                              lambda: random_track(flood_rng, (20.0, 50.0), 1.2, 50.0, phi_range),
                              targets, label=-2, whole=args.flood_type is not None)
        extra = place_in_free(placed, flood)
        dropped += len(flood) - len(extra)
        placed += extra
    lines = [f"event {tag:03x}"]
    for link, cycle, stub in sorted(placed, key=lambda item: (item[1], item[0])):
        stub["word"] = stub_word(stub["layer"], RADIUS_MM[stub["layer"]], stub["phi"], stub["z"],
                                 stub["rinv"], link)
        lines.append(f"stub {link} {cycle} {stub['word']:016x}")
    lines.append("end")
    truth = {"tag": tag, "tracks": tracks, "dropped_on_links": dropped,
             "stubs": [{"link": link, "cycle": cycle, "track": stub["track"],
                        "layer": stub["layer"], "word": stub["word"],
                        **({"part": stub["part"]} if stub["track"] == -2 else {})}
                       for link, cycle, stub in placed]}
    return lines, truth


def helix_fit(stubs):
    """Double-precision least-squares fit of (rinv, phi0, tanl, z0) with the exact helix."""
    radius = np.array([RADIUS_MM[layer] for layer, _, _ in stubs])
    phi = np.unwrap(np.array([p for _, p, _ in stubs]))
    z_mm = np.array([z for _, _, z in stubs])
    sigma_phi = STRIP_PITCH_MM / math.sqrt(12.0) / radius
    sigma_z = np.array([Z_PIXEL_MM[layer] for layer, _, _ in stubs]) / math.sqrt(12.0)
    coeff = np.polyfit(radius, phi, 1)
    params = np.array([-2.0 * coeff[0], coeff[1]])
    for _ in range(10):
        arg = np.clip(radius * params[0] / 2.0, -0.999, 0.999)
        model = params[1] - np.arcsin(arg)
        jac = np.stack([-radius / 2.0 / np.sqrt(1.0 - arg**2), np.ones_like(radius)], axis=1)
        weights = 1.0 / sigma_phi**2
        normal = jac.T @ (jac * weights[:, None])
        params = params + np.linalg.solve(normal, jac.T @ (weights * (phi - model)))
    arg = np.clip(radius * params[0] / 2.0, -0.999, 0.999)
    path = np.where(params[0] != 0.0, 2.0 * np.arcsin(arg) / params[0], radius)
    design = np.stack([path, np.ones_like(path)], axis=1)
    weights = 1.0 / sigma_z**2
    tanl, z0 = np.linalg.solve(design.T @ (design * weights[:, None]),
                               design.T @ (weights * z_mm))
    return {"rinv": float(params[0]), "phi0": float(params[1]), "tanl": float(tanl),
            "z0": float(z0)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=pathlib.Path, help="stub file to write")
    parser.add_argument("--events", type=int, default=10)
    parser.add_argument("--tracks", type=int, default=4)
    parser.add_argument("--pt-min", type=float, default=3.0)
    parser.add_argument("--pt-max", type=float, default=50.0)
    parser.add_argument("--eta-max", type=float, default=1.2)
    parser.add_argument("--z0-sigma", type=float, default=50.0)
    parser.add_argument("--occupancy", type=float, default=0.0,
                        help="pile-up as a fraction of the memory budgets")
    parser.add_argument("--fill", type=float,
                        help="pile-up until every memory holds this fraction of its budget")
    parser.add_argument("--flood", type=int, metavar="REGION",
                        help="add stubs of stiff tracks inside one region, four times the "
                             "budget of each of its memories")
    parser.add_argument("--flood-type", type=int, choices=range(NUM_TYPES),
                        help="flood only the seeding memories of this seed type")
    parser.add_argument("--stub-efficiency", type=float, default=1.0)
    parser.add_argument("--idle", type=float, default=0.3,
                        help="fraction of free cycles left idle before the stubs")
    parser.add_argument("--empty-every", type=int, default=0,
                        help="write an event without stubs every N events")
    parser.add_argument("--edge", action="store_true", help="start every track at a region edge")
    parser.add_argument("--edge-tracks", type=int,
                        help="add this many tracks at every region edge")
    parser.add_argument("--d0-max", type=float, metavar="MM",
                        help="displaced signal tracks, d0 drawn evenly from -MM to MM, "
                             "pile-up stays prompt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--truth", type=pathlib.Path, help="truth and double-precision fits")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    options = {key: value for key, value in vars(args).items()
               if key not in ("output", "truth") and value is not None}
    lines = [f"# generated by dv/gen/gen_events.py {json.dumps(options, sort_keys=True)}"]
    truths = []
    for number in range(args.events):
        tag = (0x100 + number) & 0xFFF
        if args.empty_every and number % args.empty_every == args.empty_every - 1:
            lines += [f"event {tag:03x}", "end"]
            truths.append({"tag": tag, "tracks": [], "stubs": []})
            continue
        event_lines, truth = make_event(rng, args, tag, number)
        lines += event_lines
        if args.truth:
            for index, track in enumerate(truth["tracks"]):
                own = [(stub["layer"],) for stub in truth["stubs"] if stub["track"] == index]
                measured = track_stubs(np.random.default_rng(args.seed * 1000 + number), track, 1.0)
                if "d0" in track:
                    result = helix_fit5(measured)
                    track["fit"] = None if result is None else dict(zip(PARAMS5, map(float,
                                                                                   result[0])))
                else:
                    track["fit"] = helix_fit(measured) if len(measured) >= 3 else None
                track["stubs_on_links"] = len(own)
        truths.append(truth)
    args.output.write_text("\n".join(lines) + "\n")
    if args.truth:
        args.truth.write_text(json.dumps(truths, indent=1))


if __name__ == "__main__":
    main()
