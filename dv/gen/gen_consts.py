#!/usr/bin/env python3
"""Write the default constant set (rtl/gct_const_pkg.sv) from the detector geometry."""
import math
import pathlib
import sys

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
SEED_PROJ = [(2, 3, 4, 5), (2, 3, 4, 5), (0, 3, 4, 5), (0, 3, 4, 5), (0, 1, 4, 5),
             (0, 1, 2, 5), (0, 1, 2, 3), (0, 1, 2, 4), (0, 1, 5), (0, 1, 2), (0, 1, 3)]
PROMPT_TYPES = 2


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


def build():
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
    c["weight"] = [1] * NUM_TYPES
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
    c["match_quota"] = [[16] * NUM_TYPES for _ in range(NUM_REGIONS)]
    c["fit_quota"] = [[(12 // PROMPT_TYPES if s < PROMPT_TYPES else 0) for s in range(NUM_TYPES)]
                      for _ in range(NUM_REGIONS)]
    c["var_phi"] = [round(4.0 * meas_var(layer)[0] / (PHI_UNIT / 4.0)**2)
                    for layer in range(NUM_LAYERS)]
    c["var_z"] = [round(4.0 * meas_var(layer)[1] * 64.0**2) for layer in range(NUM_LAYERS)]
    c["cov_init"] = [cov_init(s) for s in range(NUM_TYPES)]
    c["region_cap"] = [8] * NUM_REGIONS
    c["fit_recip"] = [min(2**18 - 1, round(2**25 / (256 + i))) for i in range(256)]
    return c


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


def main():
    c = build()
    out = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "rtl/gct_const_pkg.sv")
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
    lines += ["  };", "", "endpackage", ""]
    out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
