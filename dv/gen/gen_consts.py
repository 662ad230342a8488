#!/usr/bin/env python3
"""Write the default constant set (rtl/gct_const_pkg.sv) from the detector geometry."""
import argparse
import math
import pathlib
import sys

import numpy as np

NUM_TYPES = 11
NUM_LAYERS = 6
NUM_REGIONS = 8

# detector geometry and cuts
RADIUS_MM = [230.0, 355.0, 500.0, 680.0, 860.0, 1080.0]
R_LSB_MM = 0.5
Z_LSB_MM = 0.125
PHI_UNIT = 2.0 * math.pi / 2**17
B_TESLA = 3.8
PT_MIN_GEV = 2.0
TANL_MAX = 2.2
Z0_MAX_MM = 150.0
Z_HALF_STRIP_MM = [1.0, 1.0, 1.0, 25.0, 25.0, 25.0]
PHI_RES_UNITS = 0.6
STRIP_PITCH_MM = 0.09
Z_PITCH_MM = [1.5, 1.5, 1.5, 50.0, 50.0, 50.0]
COV_MAX = 2**23 - 1

SEED_LAYERS = [(0, 1), (0, 1), (1, 2), (1, 2), (2, 3), (3, 4), (4, 5), (3, 5),
               (2, 3), (3, 4), (2, 4)]
# z half of the L1 and L2 memories of a seed type, 0 minus and 1 plus
SEED_HALF = [0, 1, 0, 1, None, None, None, None, None, None, None]
SEED_PROJ = [(2, 3, 4, 5), (2, 3, 4, 5), (0, 3, 4, 5), (0, 3, 4, 5), (0, 1, 4, 5),
             (0, 1, 2, 5), (0, 1, 2, 3), (0, 1, 2, 4), (0, 1, 5), (0, 1, 2), (0, 1, 3)]
PROMPT_TYPES = 8
MATCH_PASSES = 112
SEEDS_PER_PASS = 4
THREADS_PER_LANE = 12
MAX_TRACKS = 64

# arbiter and admission shares of the prompt types, the same in every region
# types 4 to 7 get no quota by default, because in pile-up they add more fake candidates
# than tracks, and the passes and threads they would take keep types 0 to 3 below 98 %
WEIGHT = [2, 2, 3, 3, 1, 1, 1, 1]
MATCH_QUOTA = [12, 12, 16, 16, 0, 0, 0, 0]
FIT_QUOTA = [2, 2, 4, 4, 0, 0, 0, 0]
REGION_CAP = 8

# displaced build: third layer of each triplet type, d0 range and LSB, default shares
THIRD_LAYER = {8: 4, 9: 5, 10: 5}
D0_MAX_MM = 20.0
D0_LSB_MM = 2.0**-7
D0_PRIOR_PROMPT_MM = 1.0
DISPLACED_WEIGHT = [1] * NUM_TYPES
DISPLACED_MATCH_QUOTA = [8, 8, 12, 12, 0, 0, 0, 0, 8, 4, 4]
DISPLACED_FIT_QUOTA = [1, 1, 3, 3, 0, 0, 0, 0, 2, 1, 1]


def radius_units():
    return [round(r / R_LSB_MM) for r in RADIUS_MM]


def rinv_max_phys():
    return 0.3 * B_TESLA / (PT_MIN_GEV * 1000.0)


def meas_var(layer):
    """Variance of a stub in rad^2 and mm^2, strip or pixel plus the stub word LSB."""
    var_phi = ((STRIP_PITCH_MM / RADIUS_MM[layer])**2 + PHI_UNIT**2) / 12.0
    var_z = (Z_PITCH_MM[layer]**2 + Z_LSB_MM**2) / 12.0
    return var_phi, var_z


def cov_init(seed_type):
    inner, outer = SEED_LAYERS[seed_type]
    dr_mm = RADIUS_MM[outer] - RADIUS_MM[inner]
    lever = RADIUS_MM[inner] / dr_mm
    phi_in, z_in = meas_var(inner)
    phi_out, z_out = meas_var(outer)

    # seed resolution in state LSBs
    sigma = [
        math.sqrt(4.0 * (phi_in + phi_out)) / dr_mm / (PHI_UNIT / 2**12),
        math.sqrt((1.0 + lever)**2 * phi_in + lever**2 * phi_out) / (PHI_UNIT / 4.0),
        math.sqrt(z_in + z_out) / dr_mm * 2**14,
        math.sqrt((1.0 + lever)**2 * z_in + lever**2 * z_out) * 64.0,
    ]

    # eight times the seed resolution, so the prior carries about 1/64 of the seed weight
    cov = [min(COV_MAX, 4.0 * (8.0 * s)**2) for s in sigma]

    # shrink the (tanl, z0) block so that S22 of the first update stays within half
    # its 24-bit range, because a saturated S22 gives a wrong gain
    first = min(SEED_LAYERS[seed_type] + SEED_PROJ[seed_type])
    r_units = round(RADIUS_MM[first] / R_LSB_MM)
    s22 = cov[3] + (r_units / 2**9)**2 * cov[2]
    scale = min(1.0, (COV_MAX + 1) / 2 / s22)
    cov[2] *= scale
    cov[3] *= scale
    return [round(v) for v in cov]


def build(weight=WEIGHT, match_quota=MATCH_QUOTA, fit_quota=FIT_QUOTA, region_cap=REGION_CAP):
    rad = radius_units()
    rinv_phys = rinv_max_phys()
    c = {}
    c["radius"] = rad
    c["edge_band"] = 1024
    c["z_band"] = 80
    c["min_layers"] = 2
    c["q_chi2_tight"] = 20 * 16
    c["q_chi2_loose"] = 100 * 16
    c["q_hits"] = 5
    c["weight"] = list(weight) + [1] * (NUM_TYPES - PROMPT_TYPES)
    c["pair_dphi"], c["pair_dz"], c["gap_base"] = [], [], []
    c["rinv_max"], c["z0_max"], c["gap_recip"] = [], [], []
    c["win_phi"], c["win_z"] = [], []
    for s in range(NUM_TYPES):
        inner, outer = SEED_LAYERS[s]
        dr_mm = RADIUS_MM[outer] - RADIUS_MM[inner]
        dphi = rinv_phys * dr_mm / 2.0 / PHI_UNIT
        c["pair_dphi"].append(min(65535, math.ceil(1.2 * dphi) + 8))
        dz = TANL_MAX * dr_mm + 2.0 * Z0_MAX_MM * dr_mm / RADIUS_MM[inner]
        c["pair_dz"].append(min(65535, math.ceil(dz / Z_LSB_MM)))
        dr_units = rad[outer] - rad[inner]
        base = dr_units - 16
        c["gap_base"].append(base)
        c["gap_recip"].append([min(2**18 - 1, round(2**24 / (base + i))) for i in range(32)])
        c["rinv_max"].append(min(2**17 - 1, round(rinv_phys / PHI_UNIT * 2**12)))
        c["z0_max"].append(min(2**17 - 1, round(Z0_MAX_MM * 64)))
        wphi, wz = [], []
        for layer in range(NUM_LAYERS):
            a = rinv_phys * RADIUS_MM[layer] / 2.0
            cubic = (a**3 / 6.0) / (PHI_UNIT / 4.0)
            lever = abs(RADIUS_MM[layer] - RADIUS_MM[outer])
            res = 4.0 * (PHI_RES_UNITS * (1.0 + 2.0 * lever / dr_mm)) * 3.0
            wphi.append(min(65535, math.ceil(1.3 * cubic + res + 16)))
            arc = TANL_MAX * RADIUS_MM[layer] * a**2 / 6.0
            zlev = 3.0 * 0.5 * (1.0 + 2.0 * lever / dr_mm)
            wz.append(min(65535, math.ceil(64 * (Z_HALF_STRIP_MM[layer] + arc + zlev))))
        c["win_phi"].append(wphi)
        c["win_z"].append(wz)
    unused = [0] * (NUM_TYPES - PROMPT_TYPES)
    c["match_quota"] = [list(match_quota) + unused for _ in range(NUM_REGIONS)]
    c["fit_quota"] = [list(fit_quota) + unused for _ in range(NUM_REGIONS)]
    c["var_phi"] = [round(4.0 * meas_var(layer)[0] / (PHI_UNIT / 4.0)**2)
                    for layer in range(NUM_LAYERS)]
    c["var_z"] = [round(4.0 * meas_var(layer)[1] * 64.0**2) for layer in range(NUM_LAYERS)]
    c["cov_init"] = [cov_init(s) for s in range(NUM_TYPES)]
    c["region_cap"] = [region_cap] * NUM_REGIONS
    c["fit_recip"] = [min(2**18 - 1, round(2**25 / (256 + i))) for i in range(256)]
    return c


def d0_slope(radius_units):
    """Change of the predicted azimuth, in quarter phi units, per d0 LSB at this radius."""
    return D0_LSB_MM / (radius_units * R_LSB_MM) / (PHI_UNIT / 4.0)


def triplet_windows(seed_type):
    """Match windows of a triplet type in every layer, from the bounds of the stub errors.

    The phi projection is the circle through the three stubs and the z projection the
    line through the inner and outer stubs, so each window is the sum of the stub
    error half-widths, weighted by their share of the projection, plus the neglected
    terms of the arcsine and of d0. The z0 cut is widened by the same bound at r = 0."""
    inner, outer = SEED_LAYERS[seed_type]
    seeds = (inner, outer, THIRD_LAYER[seed_type])
    radii = [RADIUS_MM[layer] for layer in seeds]
    basis = np.linalg.inv(np.array([[1.0, r, 1.0 / r] for r in radii]))
    phi_half = [STRIP_PITCH_MM / 2.0 / r + PHI_UNIT / 2.0 for r in radii]
    z_half = [Z_HALF_STRIP_MM[layer] + Z_LSB_MM / 2.0 for layer in seeds]
    r1, r2 = radii[0], radii[1]
    z0_bound = r2 / (r2 - r1) * z_half[0] + r1 / (r2 - r1) * z_half[1]
    z0_max = min(2**17 - 1, math.ceil(64 * (Z0_MAX_MM + 1.05 * z0_bound)))
    wphi, wz = [], []
    for layer in range(NUM_LAYERS):
        r = RADIUS_MM[layer]
        weight = np.array([1.0, r, 1.0 / r]) @ basis
        a = rinv_max_phys() * r / 2.0
        bound = float(np.abs(weight) @ phi_half) + a**3 / 6.0 + (D0_MAX_MM / r)**3 / 6.0
        wphi.append(min(65535, math.ceil(1.2 * bound / (PHI_UNIT / 4.0)) + 16))
        line = [abs(r2 - r) / (r2 - r1), abs(r - r1) / (r2 - r1)]
        own = Z_HALF_STRIP_MM[layer] + Z_LSB_MM / 2.0
        arc = TANL_MAX * r * a**2 / 6.0 + TANL_MAX * D0_MAX_MM**2 / (2.0 * r)
        zbound = own + line[0] * z_half[0] + line[1] * z_half[1] + arc
        wz.append(min(65535, math.ceil(64 * 1.05 * zbound)))
    return wphi, wz, z0_max


def displaced(c):
    """Tables that the triplet types add, and the defaults the displaced build changes."""
    rad = c["radius"]
    d = {"trip_dphi": {}, "trip_dz": {}, "d0_max": {}, "d0_gain": {}, "rinv_corr": {},
         "phi0_corr": {}, "cov_init_d0": [], "win_phi": {}, "win_z": {}, "z0_max": {}}
    limit = (COV_MAX + 1) / 4
    for s in range(NUM_TYPES):
        first = min(SEED_LAYERS[s] + SEED_PROJ[s])
        if s in THIRD_LAYER:
            inner, outer = SEED_LAYERS[s]
            third = THIRD_LAYER[s]
            r1, r2, r3 = (rad[layer] * R_LSB_MM for layer in (inner, outer, third))
            lever = r1 * r2 * r3 / ((r3 - r1) * (r3 - r2))
            d["d0_gain"][s] = round(math.pi / 2.0 * lever)
            d["rinv_corr"][s] = round(2**35 / (2.0 * math.pi * r1 * r2))
            d["phi0_corr"][s] = round(2**24 * (r1 + r2) / (2.0 * math.pi * r1 * r2))
            shift = D0_MAX_MM / lever / (PHI_UNIT / 4.0)
            d["trip_dphi"][s] = min(65535, c["win_phi"][s][third] + math.ceil(1.2 * shift))
            d["win_phi"][s], d["win_z"][s], d["z0_max"][s] = triplet_windows(s)
            d["trip_dz"][s] = d["win_z"][s][third]
            d["d0_max"][s] = round(D0_MAX_MM / D0_LSB_MM)
            var = [meas_var(layer)[0] for layer in (inner, outer, third)]
            residual = math.sqrt(var[2] + var[0] * ((r3 - r2) / (r2 - r1))**2
                                 + var[1] * ((r3 - r1) / (r2 - r1))**2)
            sigma = lever * residual / D0_LSB_MM
        else:
            sigma = D0_PRIOR_PROMPT_MM / 8.0 / D0_LSB_MM
        cov = min(COV_MAX, 4.0 * (8.0 * sigma)**2)
        # keep the d0 share of S11 in the first update within a quarter of its range
        cov = min(cov, limit / d0_slope(rad[first])**2)
        d["cov_init_d0"].append(round(cov))
    return d


def build_displaced():
    """Default constant set of the displaced build, the shared tables and the displaced ones."""
    c = build(DISPLACED_WEIGHT[:PROMPT_TYPES], DISPLACED_MATCH_QUOTA[:PROMPT_TYPES],
              DISPLACED_FIT_QUOTA[:PROMPT_TYPES])
    d = displaced(c)
    c["weight"] = list(DISPLACED_WEIGHT)
    c["match_quota"] = [list(DISPLACED_MATCH_QUOTA) for _ in range(NUM_REGIONS)]
    c["fit_quota"] = [list(DISPLACED_FIT_QUOTA) for _ in range(NUM_REGIONS)]
    for s in THIRD_LAYER:
        c["win_phi"][s], c["win_z"][s] = d["win_phi"][s], d["win_z"][s]
        c["z0_max"][s] = d["z0_max"][s]
    d["d0_proj"] = [round(2**29 / (2.0 * math.pi * r)) for r in c["radius"]]
    return c, d


def check(c, types=PROMPT_TYPES):
    """Lowest failing code of the constants check, 0 when the set passes."""
    if any(sum(quotas[:types]) > THREADS_PER_LANE for quotas in c["fit_quota"]):
        return 1
    weight = c["weight"][:types]
    rounds = NUM_REGIONS * sum(weight)
    if min(weight) < 1 or rounds > MATCH_PASSES:
        return 2
    if sum(c["region_cap"]) > MAX_TRACKS:
        return 3
    if NUM_REGIONS * types * SEEDS_PER_PASS > MATCH_PASSES:
        whole = MATCH_PASSES // rounds
        if any(whole * w + min(w, MATCH_PASSES - whole * rounds) > SEEDS_PER_PASS for w in weight):
            return 4
    return 0


def match_passes(c, types=PROMPT_TYPES):
    """Passes that the match quotas of every requester need together."""
    return sum(-(-quota // SEEDS_PER_PASS)
               for quotas in c["match_quota"] for quota in quotas[:types])


def sv_array(values, width):
    """Packed array literal, highest index first."""
    if isinstance(values[0], list):
        return "{" + ", ".join(sv_array(v, width) for v in reversed(values)) + "}"
    return "{" + ", ".join(f"{width}'d{v}" for v in reversed(values)) + "}"


FIELDS = [
    ("radius", 12), ("edge_band", 13), ("z_band", 14), ("min_layers", 3),
    ("q_chi2_tight", 16), ("q_chi2_loose", 16), ("q_hits", 3), ("weight", 4),
    ("pair_dphi", 16), ("pair_dz", 16), ("gap_base", 13), ("rinv_max", 17), ("z0_max", 17),
    ("gap_recip", 18), ("win_phi", 16), ("win_z", 16), ("match_quota", 5), ("fit_quota", 4),
    ("var_phi", 24), ("var_z", 24), ("cov_init", 24), ("region_cap", 7), ("fit_recip", 18),
]


TRIP_FIELDS = [
    ("trip_dphi", 16), ("trip_dz", 16), ("d0_max", 17), ("d0_gain", 16), ("rinv_corr", 16),
    ("phi0_corr", 16), ("z0_max", 17),
]


def trip_rows(d, name):
    """Column of the triplet tables with a row for every seed type, 0 for the pair types."""
    return [d[name].get(s, 0) for s in range(NUM_TYPES)]


def type_list(text):
    values = [int(item) for item in text.split(",")]
    if len(values) != PROMPT_TYPES:
        raise argparse.ArgumentTypeError(f"{PROMPT_TYPES} values needed")
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", nargs="?", type=pathlib.Path, default="rtl/gct_const_pkg.sv")
    parser.add_argument("--weight", type=type_list, default=WEIGHT)
    parser.add_argument("--match-quota", type=type_list, default=MATCH_QUOTA)
    parser.add_argument("--fit-quota", type=type_list, default=FIT_QUOTA)
    parser.add_argument("--region-cap", type=int, default=REGION_CAP)
    args = parser.parse_args()
    c = build(args.weight, args.match_quota, args.fit_quota, args.region_cap)
    code = check(c)
    if code:
        sys.exit(f"FAIL constants check code {code}")
    passes = match_passes(c)
    print(f"match quotas need {passes} of {MATCH_PASSES} passes, "
          f"{'every requester isolated' if passes <= MATCH_PASSES else 'requesters not isolated'}")
    out = args.output
    lines = [
        "// generated by dv/gen/gen_consts.py, do not edit",
        "package gct_const_pkg;",
        "",
        "  import gct_pkg::*;",
        "",
        "  localparam const_bank_t DefaultConsts = '{",
    ]
    body = []
    for name, width in FIELDS:
        value = c[name]
        text = sv_array(value, width) if isinstance(value, list) else f"{width}'d{value}"
        body.append(f"    {name}: {text}")
    lines.append(",\n".join(body))
    lines += ["  };", ""]
    trip = displaced(c)
    lines.append("  localparam trip_bank_t DefaultTripConsts = '{")
    lines.append(",\n".join(f"    {name}: {sv_array(trip_rows(trip, name), width)}"
                           for name, width in TRIP_FIELDS))
    lines += ["  };", ""]
    wide, disp = build_displaced()
    lines.append("  localparam const_bank_t DisplacedConsts = '{")
    lines.append(",\n".join(
        f"    {name}: " + (sv_array(wide[name], width) if isinstance(wide[name], list)
                          else f"{width}'d{wide[name]}") for name, width in FIELDS))
    lines += ["  };", ""]
    lines.append("  localparam logic [NumSeedTypesMax-1:0][CovW-1:0] DisplacedCovInitD0 = "
                 f"{sv_array(disp['cov_init_d0'], 24)};")
    lines.append("  localparam logic [NumLayers-1:0][D0ProjW-1:0] DisplacedD0Proj = "
                 f"{sv_array(disp['d0_proj'], 18)};")
    lines += [
        "",
        "  function automatic const_bank_t default_consts(input int unsigned num_types);",
        "    return (num_types > FirstTripletType) ? DisplacedConsts : DefaultConsts;",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
