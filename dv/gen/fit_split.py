#!/usr/bin/env python3
"""Fit accuracy of generated tracks split into the algorithm and each arithmetic step."""
import argparse
import json
import math
import sys

import numpy as np

from fit5 import helix_fit5
from gen_consts import PHI_UNIT, RADIUS_MM, SEED_LAYERS, STRIP_PITCH_MM, build, build_displaced
from gen_events import REGION_WIDTH, helix_fit
from measure import PARAMS, RESOLUTION_MARGIN, SCALE, UNITS, accepted, decode, difference, \
    field, match, own_stubs, paired

CONSTS = build()

PAR_W = 18
COV_W = 24
CHI2_LAYER_MAX = 4095
LOCAL_SPAN = 1 << 14
PHI_SPAN = 1 << 17
ASIN_A2, ASIN_A4, ASIN_A6 = 107802, 119696, 175797
PT_BINS = (2.0, 3.0, 5.0, 10.0, 50.0)

# step groups of the fit arithmetic: step 2, steps 3, 4 and 12, step 6, steps 7 to 10, step 11
STEPS = ("prediction", "covariance", "reciprocal", "gain", "state")

# one LSB of each state entry in radians, millimetres and their ratios
PAR_UNIT = (PHI_UNIT / 2**12, PHI_UNIT / 4, 2.0**-14, 1.0 / 64)


def sat(value, width, exact):
    if exact:
        return value
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def shift(value, count, exact):
    """value * 2^-count, floored unless exact."""
    if exact:
        return value * 2.0**-count
    if isinstance(value, int):
        return value >> count if count >= 0 else value << -count
    return math.floor(value * 2.0**-count)


def rounded(value, count, exact):
    return value * 2.0**-count if exact else shift(value + (1 << (count - 1)), count, False)


class Kalman:
    """The fit arithmetic, with the step groups in `exact` in double precision.

    The groups in `truncate` leave out their rounding terms, as the arithmetic did before
    they were added (prediction: a and b, state: the correction)."""

    def __init__(self, consts, exact=(), truncate=()):
        self.consts = consts
        self.exact = {name: name in exact for name in STEPS}
        self.step = {name: shift if name in truncate else rounded for name in STEPS}

    def start(self, stype, seed):
        x = list(seed)
        p = [[0] * 4 for _ in range(4)]
        for k in range(4):
            p[k][k] = min(self.consts["cov_init"][stype][k], (1 << (COV_W - 1)) - 1)
        if self.exact["covariance"]:
            p = [[float(v) for v in row] for row in p]
        return x, p

    def predict(self, x, r):
        exact = self.exact["prediction"]
        a = self.step["prediction"](x[0] * r, 12, exact)
        b = self.step["prediction"](x[2] * r, 9, exact)
        q = rounded(a * a, 18, exact)
        h2 = rounded(ASIN_A6 * q, 16, exact)
        h1 = rounded((ASIN_A4 + h2) * q, 16, exact)
        w = rounded((ASIN_A2 + h1) * q, 16, exact)
        p1 = sat(x[1] - a - rounded(a * w, 18, exact), PAR_W, exact)
        p2 = sat(x[3] + b + rounded(b * w, 18, exact), PAR_W, exact)
        return p1, p2

    def update(self, x, p, layer, stub):
        exact = self.exact
        r, m1, m2 = stub[0], stub[1] << 2, stub[2] << 3

        p1, p2 = self.predict(x, r)
        e1 = sat(m1 - p1, PAR_W, exact["prediction"])
        e2 = sat(m2 - p2, PAR_W, exact["prediction"])

        cov = exact["covariance"]
        c1 = [sat(p[i][1] - shift(p[i][0] * r, 12, cov), COV_W, cov) for i in range(4)]
        c2 = [sat(p[i][3] + shift(p[i][2] * r, 9, cov), COV_W, cov) for i in range(4)]
        s11 = sat(c1[1] - shift(c1[0] * r, 12, cov) + self.consts["var_phi"][layer], COV_W, cov)
        s12 = sat(c2[1] - shift(c2[0] * r, 12, cov), COV_W, cov)
        s22 = sat(c2[3] + shift(c2[2] * r, 9, cov) + self.consts["var_z"][layer], COV_W, cov)

        det = s11 * s22 - s12 * s12
        if det <= 0:
            return CHI2_LAYER_MAX
        n, y1 = self.reciprocal(det)

        adj = {11: s22, 12: -s12, 22: s11}
        if exact["gain"]:
            # S^-1 = adj(S) * y1 * 2^-(n + 16), gain with 13 and w with 20 fractional bits
            scale = y1 * 2.0**-(n + 16)
            k1 = [(c1[j] * adj[11] + c2[j] * adj[12]) * scale * 2**13 for j in range(4)]
            k2 = [(c1[j] * adj[12] + c2[j] * adj[22]) * scale * 2**13 for j in range(4)]
            w1 = (e1 * adj[11] + e2 * adj[12]) * scale * 2**20
            w2 = (e1 * adj[12] + e2 * adj[22]) * scale * 2**20
            chi2 = (e1 * w1 + e2 * w2) * 2.0**-14
        else:
            g, f = {}, {}
            for key, value in adj.items():
                value = int(math.floor(value)) if isinstance(value, float) else value
                if value == 0:
                    g[key], f[key] = 0, 0
                else:
                    f[key] = abs(value).bit_length() - 17
                    g[key] = sat(shift(shift(value, f[key], False) * y1, 17, False), 18, False)

            def comb(v1, v2, first, second, offset, term_width, width):
                t1 = sat(shift(v1 * g[first], n - f[first] - offset, False), term_width, False)
                t2 = sat(shift(v2 * g[second], n - f[second] - offset, False), term_width, False)
                return sat(t1 + t2, width, False)

            k1 = [comb(c1[j], c2[j], 11, 12, 14, 20, 18) for j in range(4)]
            k2 = [comb(c1[j], c2[j], 12, 22, 14, 20, 18) for j in range(4)]
            w1 = comb(e1, e2, 11, 12, 21, 26, 24)
            w2 = comb(e1, e2, 12, 22, 21, 26, 24)
            chi2 = shift(e1 * w1 + e2 * w2, 14, False)
        chi2 = max(0, min(CHI2_LAYER_MAX, chi2))

        for j in range(4):
            x[j] = sat(x[j] + self.step["state"](k1[j] * e1 + k2[j] * e2, 13, exact["state"]),
                       PAR_W, exact["state"])

        old = [row[:] for row in p]
        for i in range(4):
            for j in range(i, 4):
                p[i][j] = sat(old[i][j] - shift(c1[i] * k1[j] + c2[i] * k2[j], 13, cov), COV_W, cov)
                p[j][i] = p[i][j]
        return chi2

    def reciprocal(self, det):
        """Bit length n of det and y1 with 1/det = y1 * 2^-(n + 16)."""
        if isinstance(det, float):
            n = math.floor(math.log2(det)) + 1
        else:
            n = det.bit_length()
        if self.exact["reciprocal"]:
            return n, 2.0**(n + 16) / det
        d = int(shift(det, n - 18, False))
        y0 = self.consts["fit_recip"][(d >> 9) & 0xFF]
        t = (d * y0) >> 17
        u = max(0, min((1 << 18) - 1, (1 << 18) - t))
        return n, min((y0 * u + (1 << 16)) >> 17, (1 << 18) - 1)

    def fit(self, stype, seed, stubs):
        x, p = self.start(stype, seed)
        for layer, stub in sorted(stubs.items()):
            self.update(x, p, layer, stub)
        return x


def dense_fit(consts, stype, seed, stubs, prior_scale=1.0, exact_slopes=False, variances=None):
    """The Kalman fit of the specification in double precision, in matrix form."""
    x = np.array(seed, dtype=float)
    cov = np.diag([min(v, (1 << (COV_W - 1)) - 1) * prior_scale
                   for v in consts["cov_init"][stype]]).astype(float)
    for layer, (r, phi, z) in sorted(stubs.items()):
        a, b = x[0] * r / 2**12, x[2] * r / 2**9
        q = a * a / 2**18
        w = (ASIN_A2 + (ASIN_A4 + ASIN_A6 * q / 2**16) * q / 2**16) * q / 2**16
        prediction = np.array([x[1] - a * (1 + w / 2**18), x[3] + b * (1 + w / 2**18)])
        slopes = np.array([[-r / 2**12, 1.0, 0.0, 0.0], [0.0, 0.0, r / 2**9, 1.0]])
        if exact_slopes:
            # derivatives of the exact circle, with a in radians
            angle = a * 2 * math.pi / 2**19
            ratio = math.asin(angle) / angle if angle else 1.0
            step = 1.0 / math.sqrt(1.0 - angle * angle)
            slopes[0, 0] *= step
            slopes[1, 2] *= ratio
            slopes[1, 0] = b * (step - ratio) / a * r / 2**12 if a else 0.0
        var_phi, var_z = (variances or (consts["var_phi"], consts["var_z"]))
        measured = np.array([phi * 4.0, z * 8.0])
        gain_cov = cov @ slopes.T
        inverse = np.linalg.inv(slopes @ gain_cov + np.diag([var_phi[layer], var_z[layer]]))
        gain = gain_cov @ inverse
        x = x + gain @ (measured - prediction)
        cov = cov - gain @ gain_cov.T
    return list(x)


def seed_helix(stype, inner, outer, consts=CONSTS):
    """Tracklet arithmetic of the seeding section, stubs as (r, phi, z)."""
    dr = outer[0] - inner[0]
    index = max(0, min(31, dr - consts["gap_base"][stype]))
    inv = consts["gap_recip"][stype][index]

    def sat18(value):
        return sat(value, PAR_W, False)

    rinv = sat18((-((outer[1] - inner[1]) * inv)) >> 10)
    tanl = sat18(((outer[2] - inner[2]) * inv) >> 12)
    phi0 = sat18((inner[1] << 2) + ((rinv * inner[0]) >> 12))
    z0 = sat18((inner[2] << 3) - ((tanl * inner[0]) >> 9))
    return [rinv, phi0, tanl, z0]


def stub_of(word, region):
    """Stored stub (r, local phi, z) of a stub word in a region, or None when not stored there."""
    local = (field(word, 24, 17) - region * LOCAL_SPAN + PHI_SPAN // 2) % PHI_SPAN - PHI_SPAN // 2
    if not -CONSTS["edge_band"] <= local < LOCAL_SPAN + CONSTS["edge_band"]:
        return None
    return field(word, 41, 12), local, field(word, 9, 15, True)


def tracks(truth):
    """Seed type, seed helix, stored stubs by layer, truth and reference fit of every track."""
    for event in truth:
        for index, track in enumerate(event["tracks"]):
            own = own_stubs(event, index)
            if not accepted(track, own, types=(0, 1)):
                continue
            words = {stub["layer"]: stub["word"] for stub in event["stubs"]
                     if stub["track"] == index}
            region = field(words[0], 24, 17) >> 14
            stubs = {layer: stub_of(word, region) for layer, word in words.items()}
            stubs = {layer: stub for layer, stub in stubs.items() if stub is not None}
            if 0 not in stubs or 1 not in stubs:
                continue
            stype = 0 if stubs[0][2] < 0 else 1
            seed = seed_helix(stype, stubs[0], stubs[1])
            if abs(seed[0]) > CONSTS["rinv_max"][stype] or abs(seed[3]) > CONSTS["z0_max"][stype]:
                continue
            reference = helix_fit([(layer, own[layer][0], own[layer][1]) for layer in stubs])
            yield {"event": event["tag"], "index": index, "track": track, "region": region,
                   "stype": stype, "seed": seed, "stubs": stubs, "reference": reference}


# five-parameter fit of the displaced build, constants of the triplet types
D0_SLOPE_COEF = 83443
CURV_D0_COEF = 20213
D0_LSB_MM = 2.0**-7
PAR_UNIT5 = PAR_UNIT + (D0_LSB_MM,)
PARAMS5 = PARAMS + ("d0",)
TRIPLET_THIRD = {8: 4, 9: 5, 10: 5}


class Kalman5(Kalman):
    """The five-parameter fit arithmetic, with the step groups in `exact` in double precision."""

    def __init__(self, consts, disp, exact=()):
        super().__init__(consts, exact)
        self.disp = disp

    def start(self, stype, seed):
        x = list(seed)
        cov_max = (1 << (COV_W - 1)) - 1
        diagonal = list(self.consts["cov_init"][stype]) + [self.disp["cov_init_d0"][stype]]
        p = [[0] * 5 for _ in range(5)]
        for k in range(5):
            p[k][k] = min(diagonal[k], cov_max)
        if self.exact["covariance"]:
            p = [[float(v) for v in row] for row in p]
        return x, p

    def slope(self, r):
        """g of step 1b, the slope of the azimuth in d0 in units of 2^-16."""
        if r == 0:
            return 0
        if self.exact["reciprocal"]:
            return 2**29 / (2.0 * math.pi * r)
        nr, y1r = self.reciprocal(r)
        return min((y1r * D0_SLOPE_COEF + (1 << (nr + 5))) >> (nr + 6), (1 << 18) - 1)

    def predict5(self, x, r, g):
        exact = self.exact["prediction"]
        if exact:
            # the exact circle with impact parameter in seed units, in place of the series of
            # step 2b, so the group also holds the terms that the series leaves out
            curv = x[0] * 2.0 * math.pi / 2**29
            r_mm, d0_mm = r / 2.0, x[4] * D0_LSB_MM
            eps = curv * d0_mm
            arg = (r_mm * curv / 2.0 * (1.0 + (d0_mm / r_mm)**2) + d0_mm / r_mm) / (1.0 + eps)
            p1 = x[1] - math.asin(max(-1.0, min(1.0, arg))) * 2**19 / (2.0 * math.pi)
            chord = math.sqrt(max(r_mm**2 - d0_mm**2, 0.0) / (1.0 + eps))
            half = max(-1.0, min(1.0, curv * chord / 2.0))
            path = chord if curv == 0.0 else 2.0 * math.asin(half) / curv
            return p1, x[3] + x[2] / 2**14 * path * 64.0
        a = rounded(x[0] * r, 12, False)
        b = rounded(x[2] * r, 9, False)
        w = self.series(a)
        af = rounded(x[0] * r, 8, False)
        dl = rounded(x[4] * g, 12, False)
        v = rounded(dl * dl * CURV_D0_COEF, 37, False)
        ep = rounded(af * dl * CURV_D0_COEF, 36, False)
        ep2 = rounded(ep * ep, 18, False)
        a0 = sat(af + dl + rounded(af * v, 18, False), 22, False)
        a1 = sat(a0 - rounded(a0 * ep, 18, False) + rounded(a0 * ep2, 18, False), 22, False)
        big_a = sat(rounded(a1, 4, False), PAR_W, False)
        w_a = self.series(big_a)
        lam = (1 << 18) - ((v + ep + 1) >> 1)
        b_lam = rounded(b * lam, 18, False)
        p1 = sat(x[1] - rounded(a1 + rounded(a1 * w_a, 18, False), 4, False), PAR_W, False)
        p2 = sat(x[3] + b_lam + rounded(b_lam * w, 18, False), PAR_W, False)
        return p1, p2

    @staticmethod
    def series(a):
        q = rounded(a * a, 18, False)
        h2 = rounded(ASIN_A6 * q, 16, False)
        h1 = rounded((ASIN_A4 + h2) * q, 16, False)
        return rounded((ASIN_A2 + h1) * q, 16, False)

    def update(self, x, p, layer, stub):
        exact = self.exact
        r, m1, m2 = stub[0], stub[1] << 2, stub[2] << 3
        g = self.slope(r)

        p1, p2 = self.predict5(x, r, g)
        e1 = sat(m1 - p1, PAR_W, exact["prediction"])
        e2 = sat(m2 - p2, PAR_W, exact["prediction"])

        cov = exact["covariance"]
        c1 = [sat(p[i][1] - shift(p[i][0] * r, 12, cov) - shift(p[i][4] * g, 16, cov), COV_W, cov)
              for i in range(5)]
        c2 = [sat(p[i][3] + shift(p[i][2] * r, 9, cov), COV_W, cov) for i in range(5)]
        s11 = sat(c1[1] - shift(c1[0] * r, 12, cov) - shift(c1[4] * g, 16, cov)
                  + self.consts["var_phi"][layer], COV_W, cov)
        s12 = sat(c2[1] - shift(c2[0] * r, 12, cov) - shift(c2[4] * g, 16, cov), COV_W, cov)
        s22 = sat(c2[3] + shift(c2[2] * r, 9, cov) + self.consts["var_z"][layer], COV_W, cov)

        det = s11 * s22 - s12 * s12
        if det <= 0:
            return CHI2_LAYER_MAX
        n, y1 = self.reciprocal(det)

        adj = {11: s22, 12: -s12, 22: s11}
        if exact["gain"]:
            scale = y1 * 2.0**-(n + 16)
            k1 = [(c1[j] * adj[11] + c2[j] * adj[12]) * scale * 2**17 for j in range(5)]
            k2 = [(c1[j] * adj[12] + c2[j] * adj[22]) * scale * 2**17 for j in range(5)]
            w1 = (e1 * adj[11] + e2 * adj[12]) * scale * 2**20
            w2 = (e1 * adj[12] + e2 * adj[22]) * scale * 2**20
            chi2 = (e1 * w1 + e2 * w2) * 2.0**-14
        else:
            g_inv, f = {}, {}
            for key, value in adj.items():
                value = int(math.floor(value)) if isinstance(value, float) else value
                if value == 0:
                    g_inv[key], f[key] = 0, 0
                else:
                    f[key] = abs(value).bit_length() - 17
                    g_inv[key] = sat(shift(shift(value, f[key], False) * y1, 17, False), 18, False)

            def comb(v1, v2, first, second, offset, term_width, width):
                t1 = sat(shift(v1 * g_inv[first], n - f[first] - offset, False), term_width, False)
                t2 = sat(shift(v2 * g_inv[second], n - f[second] - offset, False), term_width,
                         False)
                return sat(t1 + t2, width, False)

            k1 = [comb(c1[j], c2[j], 11, 12, 18, 25, 23) for j in range(5)]
            k2 = [comb(c1[j], c2[j], 12, 22, 18, 25, 23) for j in range(5)]
            w1 = comb(e1, e2, 11, 12, 21, 26, 24)
            w2 = comb(e1, e2, 12, 22, 21, 26, 24)
            chi2 = shift(e1 * w1 + e2 * w2, 14, False)
        chi2 = max(0, min(CHI2_LAYER_MAX, chi2))

        for j in range(5):
            x[j] = sat(x[j] + self.step["state"](k1[j] * e1 + k2[j] * e2, 17, exact["state"]),
                       PAR_W, exact["state"])

        old = [row[:] for row in p]
        for i in range(5):
            for j in range(i, 5):
                p[i][j] = sat(old[i][j] - shift(c1[i] * k1[j] + c2[i] * k2[j], 17, cov), COV_W,
                              cov)
                p[j][i] = p[i][j]
        return chi2

    def fit(self, stype, seed, stubs, full=False):
        x, p = self.start(stype, seed)
        chi2 = {}
        for layer, stub in sorted(stubs.items()):
            chi2[layer] = self.update(x, p, layer, stub)
        return (x, p, chi2) if full else x


def dense_fit5(consts, disp, stype, seed, stubs):
    """The five-parameter fit in double precision, in matrix form, with the exact prediction."""
    kalman = Kalman5(consts, disp, STEPS)
    x = np.array(seed, dtype=float)
    diagonal = list(consts["cov_init"][stype]) + [disp["cov_init_d0"][stype]]
    cov = np.diag([min(v, (1 << (COV_W - 1)) - 1) for v in diagonal]).astype(float)
    for layer, (r, phi, z) in sorted(stubs.items()):
        g = kalman.slope(r)
        prediction = np.array(kalman.predict5(list(x), r, g))
        slopes = np.array([[-r / 2**12, 1.0, 0.0, 0.0, -g / 2**16], [0.0, 0.0, r / 2**9, 1.0, 0.0]])
        measured = np.array([phi * 4.0, z * 8.0])
        gain_cov = cov @ slopes.T
        inverse = np.linalg.inv(slopes @ gain_cov
                                + np.diag([consts["var_phi"][layer], consts["var_z"][layer]]))
        gain = gain_cov @ inverse
        x = x + gain @ (measured - prediction)
        cov = cov - gain @ gain_cov.T
    return list(x)


def triplet_helix(consts, disp, stype, inner, outer, third):
    """Pair helix of the tracklet arithmetic corrected by the third stub, stubs as (r, phi, z)."""
    rinv_p, phi0_p, tanl, z0 = seed_helix(stype, inner, outer, consts)

    def sat18(value):
        return sat(value, PAR_W, False)

    e3 = sat18((third[1] << 2) - sat18(phi0_p - ((rinv_p * third[0]) >> 12)))
    d0 = sat18((-(e3 * disp["d0_gain"][stype])) >> 10)
    rinv = sat18(rinv_p + ((d0 * disp["rinv_corr"][stype]) >> 12))
    phi0 = sat18(phi0_p + ((d0 * disp["phi0_corr"][stype]) >> 12))
    return [rinv, phi0, tanl, z0, d0]


def tracks5(truth, consts, disp, seed_type):
    """Displaced tracks in acceptance seeded from their own stubs by one triplet type, or by the
    pair type of the given layers whose z half holds the inner stub."""
    inner, outer = SEED_LAYERS[seed_type]
    third = TRIPLET_THIRD.get(seed_type, inner)
    for event in truth:
        for index, track in enumerate(event["tracks"]):
            own = own_stubs(event, index)
            if "d0" not in track:
                continue
            stype = seed_type
            if seed_type < 4 and inner in own:
                stype = seed_type - seed_type % 2 + (own[inner][1] >= 0)
            if not accepted(track, own, types=(stype,)):
                continue
            words = {stub["layer"]: stub["word"] for stub in event["stubs"]
                     if stub["track"] == index}
            region = field(words[min(words)], 24, 17) >> 14
            stubs = {layer: stub_of(word, region) for layer, word in words.items()}
            stubs = {layer: stub for layer, stub in stubs.items() if stub is not None}
            if any(layer not in stubs for layer in (inner, outer, third)) or len(stubs) < 4:
                continue
            if stype in TRIPLET_THIRD:
                seed = triplet_helix(consts, disp, stype, stubs[inner], stubs[outer], stubs[third])
            else:
                seed = seed_helix(stype, stubs[inner], stubs[outer], consts) + [0]
            if abs(seed[0]) > consts["rinv_max"][stype] or abs(seed[3]) > consts["z0_max"][stype] \
                    or abs(seed[4]) > disp["d0_max"].get(stype, 0):
                continue
            result = helix_fit5([(layer, own[layer][0], own[layer][1]) for layer in stubs])
            reference = dict(zip(PARAMS5, map(float, result[0])))
            yield {"event": event["tag"], "index": index, "track": track, "region": region,
                   "stype": stype, "seed": seed, "stubs": stubs, "reference": reference}


def physical(x, region):
    values = {name: x[k] * PAR_UNIT[k] for k, name in enumerate(PARAMS)}
    values["phi0"] += region * REGION_WIDTH
    return values


def physical5(x, region):
    values = {name: x[k] * PAR_UNIT5[k] for k, name in enumerate(PARAMS5)}
    values["phi0"] += region * REGION_WIDTH
    return values


def residual_table(items, fits, names=PARAMS):
    """RMS against the truth of every fit, per parameter and pT bin (last bin is all)."""
    pt = np.array([item["track"]["pt"] for item in items])
    bins = [(low, high) for low, high in zip(PT_BINS, PT_BINS[1:])] + [(PT_BINS[0], PT_BINS[-1])]
    table = {}
    for label, results in fits.items():
        table[label] = {}
        for name in names:
            delta = np.array([difference(name, result[name], item["track"][name])
                              for item, result in zip(items, results)])
            table[label][name] = [SCALE[name] * math.sqrt(np.mean(np.square(
                delta[(pt >= low) & (pt < high + (high == PT_BINS[-1]))])))
                for low, high in bins]
    return bins, table


def check_chip(items, truth_path, log_path, kalman):
    """Count the chip's tracks that the bit-true fit here reproduces exactly."""
    by_track = {(item["event"], item["index"]): item for item in items}
    compared = equal = 0
    for truth_event, log_event in paired(truth_path, log_path):
        pairs, _ = match(truth_event, log_event)
        fitted = {index: fit for index, fit in pairs}
        for word in log_event["words"]:
            chip = decode(word)
            index = next((index for index, fit in fitted.items() if fit == chip), None)
            item = by_track.get((truth_event["tag"], index))
            if item is None or chip["mask"] != sum(1 << layer for layer in item["stubs"]):
                continue
            if chip["region"] != item["region"]:
                continue
            compared += 1
            x = kalman.fit(item["stype"], item["seed"], item["stubs"])
            equal += [field(word, low, PAR_W, True) for low in (110, 92, 74, 56)] == x
    return compared, equal


def print_table(items, fits, names, first_label):
    bins, table = residual_table(items, fits, names)
    counts = [sum(low <= item["track"]["pt"] < high + (high == PT_BINS[-1]) for item in items)
              for low, high in bins]
    heads = [f"{low:g}-{high:g}" for low, high in bins[:-1]] + ["all"]
    print(f"# {len(items)} tracks, per pT bin (GeV) {dict(zip(heads, counts))}")
    print(f"# RMS against truth over that of least squares, target <= {RESOLUTION_MARGIN:.2f}")
    for name in names:
        base = table[first_label][name]
        print(f"\n{name} (least squares RMS "
              + ", ".join(f"{value:.4g}" for value in base) + f" {UNITS[name]})")
        print(f"  {'fit':<32}" + "".join(f"{head:>9}" for head in heads))
        for label in fits:
            if label == first_label:
                continue
            ratios = [value / reference for value, reference in zip(table[label][name], base)]
            print(f"  {label:<32}" + "".join(f"{ratio:9.3f}" for ratio in ratios))
    return table


def check_chip5(items, truth_path, log_path, kalman):
    """Count the track words of the split's seed type that the bit-true fit here reproduces."""
    by_track = {(item["event"], item["index"]): item for item in items}
    compared = equal = 0
    for truth_event, log_event in paired(truth_path, log_path):
        pairs, _ = match(truth_event, log_event)
        for word in log_event["words"]:
            chip = decode(word)
            index = next((index for index, fit in pairs if fit == chip), None)
            item = by_track.get((truth_event["tag"], index))
            if item is None or field(word, 24, 4) != item["stype"] \
                    or chip["region"] != item["region"] \
                    or chip["mask"] != sum(1 << layer for layer in item["stubs"]):
                continue
            compared += 1
            x = kalman.fit(item["stype"], item["seed"], item["stubs"])
            equal += [field(word, low, PAR_W, True) for low in (110, 92, 74, 56, 2)] == x
    return compared, equal


def main5(args, truth):
    """The split of the five-parameter fit of the displaced build, seeded by one triplet type."""
    consts, disp = build_displaced()
    items = list(tracks5(truth, consts, disp, args.type))
    if not items:
        sys.exit("FAIL no displaced track to fit")
    variants = {"least squares": None, "Kalman, double": Kalman5(consts, disp, STEPS),
                "Kalman, bit-true": Kalman5(consts, disp)}
    for step in STEPS:
        variants[f"bit-true, {step} double"] = Kalman5(consts, disp, [step])
    fits = {}
    for label, kalman in variants.items():
        fits[label] = [item["reference"] if kalman is None else
                       physical5(kalman.fit(item["stype"], item["seed"], item["stubs"]),
                                 item["region"]) for item in items]
    dense = [physical5(dense_fit5(consts, disp, item["stype"], item["seed"], item["stubs"]),
                       item["region"]) for item in items]
    worst = max(abs(difference(name, a[name], b[name])) / PAR_UNIT5[k]
                for a, b in zip(fits["Kalman, double"], dense) for k, name in enumerate(PARAMS5))
    if worst > 1e-6:
        sys.exit(f"FAIL stepwise and matrix double-precision fits differ by {worst:.3g} LSB")
    print(f"# displaced build, seed type {args.type}, |d0| up to "
          f"{max(abs(item['track']['d0']) for item in items):.1f} mm, the prediction group in "
          f"double precision is the exact circle")
    table = print_table(items, fits, PARAMS5, "least squares")

    # mean offset from least squares, in LSBs of the state
    print("\n# in LSBs of the state: least-squares RMS, then the mean offset of the bit-true fit")
    status = 0
    for k, name in enumerate(PARAMS5):
        spread = [difference(name, fit[name], item["track"][name]) / PAR_UNIT5[k]
                  for item, fit in zip(items, fits["least squares"])]
        offset = np.mean([difference(name, fit[name], reference[name]) / PAR_UNIT5[k]
                          for fit, reference in zip(fits["Kalman, bit-true"],
                                                    fits["least squares"])])
        print(f"  {name:<6} RMS {math.sqrt(np.mean(np.square(spread))):7.2f}, "
              f"bit-true {offset:+.2f}")
        ratio = table["Kalman, bit-true"][name][-1] / table["least squares"][name][-1]
        status |= ratio > RESOLUTION_MARGIN

    if args.chip:
        compared, equal = check_chip5(items, args.truth, args.chip, variants["Kalman, bit-true"])
        print(f"\n# bit-true fit equal to the logged track words for {equal} of {compared} tracks")
        if compared == 0 or equal != compared:
            print("FAIL bit-true fit differs from the logged track words")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("truth", help="truth file written by gen_events.py --truth")
    parser.add_argument("--chip", help="logged track words of the same events, to check the "
                                       "bit-true fit against")
    parser.add_argument("--build", choices=("prompt", "displaced"), default="prompt")
    parser.add_argument("--type", type=int, choices=(0, 2, 8, 9, 10), default=8,
                        help="seed type of the displaced tracks, a triplet type or the pair "
                             "types 0 and 1 (given as 0) or 2 and 3 (given as 2)")
    args = parser.parse_args()

    with open(args.truth) as text:
        truth = json.load(text)
    if args.build == "displaced":
        sys.exit(main5(args, truth))
    items = list(tracks(truth))
    if not items:
        sys.exit("FAIL no track to fit")

    earlier = ("prediction", "state")
    variants = {"least squares": None, "Kalman, double": Kalman(CONSTS, STEPS),
                "Kalman, bit-true": Kalman(CONSTS)}
    for step in STEPS:
        variants[f"bit-true, {step} double"] = Kalman(CONSTS, [step])
    variants["truncating, bit-true"] = Kalman(CONSTS, truncate=earlier)
    for step in earlier:
        variants[f"truncating, {step} double"] = Kalman(CONSTS, [step], earlier)
    variants["truncating in step 11 only"] = Kalman(CONSTS, truncate=["state"])

    # the algorithm against least squares: a weak prior, the exact slopes, and the strip
    # variances of the least-squares fit in place of the default ones
    strip_var = [4.0 * (STRIP_PITCH_MM / radius)**2 / 12.0 / (PHI_UNIT / 4.0)**2
                 for radius in RADIUS_MM]
    dense = {
        "matrix form": {},
        "double, prior x 1024": {"prior_scale": 1024.0},
        "double, exact slopes": {"exact_slopes": True},
        "double, strip variances": {"variances": (strip_var, CONSTS["var_z"])},
    }

    fits = {}
    for label, kalman in variants.items():
        fits[label] = [item["reference"] if kalman is None else
                       physical(kalman.fit(item["stype"], item["seed"], item["stubs"]),
                                item["region"]) for item in items]
    for label, options in dense.items():
        fits[label] = [physical(dense_fit(CONSTS, item["stype"], item["seed"], item["stubs"],
                                          **options), item["region"]) for item in items]

    # the two double-precision forms of the specification must agree
    worst = max(abs(difference(name, a[name], b[name])) / PAR_UNIT[k]
                for a, b in zip(fits["Kalman, double"], fits.pop("matrix form"))
                for k, name in enumerate(PARAMS))
    if worst > 1e-6:
        sys.exit(f"FAIL stepwise and matrix double-precision fits differ by {worst:.3g} LSB")

    bins, table = residual_table(items, fits)
    counts = [sum(low <= item["track"]["pt"] < high + (high == PT_BINS[-1]) for item in items)
              for low, high in bins]
    heads = [f"{low:g}-{high:g}" for low, high in bins[:-1]] + ["all"]
    print(f"# {len(items)} tracks, per pT bin (GeV) {dict(zip(heads, counts))}")
    print(f"# RMS against truth over that of least squares, target <= {RESOLUTION_MARGIN:.2f}")
    for name in PARAMS:
        base = table["least squares"][name]
        print(f"\n{name} (least squares RMS "
              + ", ".join(f"{value:.4g}" for value in base) + f" {UNITS[name]})")
        print(f"  {'fit':<32}" + "".join(f"{head:>9}" for head in heads))
        for label in fits:
            if label == "least squares":
                continue
            ratios = [value / reference for value, reference in zip(table[label][name], base)]
            print(f"  {label:<32}" + "".join(f"{ratio:9.3f}" for ratio in ratios))

    # mean offset from least squares and the least-squares resolution, in state LSBs
    print("\n# in LSBs of the state: least-squares RMS, then the mean offset from least squares")
    for name in PARAMS:
        unit = PAR_UNIT[PARAMS.index(name)]
        spread = [difference(name, fit[name], item["track"][name]) / unit
                  for item, fit in zip(items, fits["least squares"])]
        offsets = {label: np.mean([difference(name, fit[name], reference[name]) / unit
                                   for fit, reference in zip(fits[label], fits["least squares"])])
                   for label in ("Kalman, bit-true", "truncating, bit-true")}
        print(f"  {name:<6} RMS {math.sqrt(np.mean(np.square(spread))):6.2f}, "
              + ", ".join(f"{label} {value:+.2f}" for label, value in offsets.items()))

    if args.chip:
        compared, equal = check_chip(items, args.truth, args.chip, variants["Kalman, bit-true"])
        print(f"\n# bit-true fit equal to the chip for {equal} of {compared} tracks")
        if compared == 0 or equal != compared:
            sys.exit("FAIL bit-true fit differs from the chip")


if __name__ == "__main__":
    main()
