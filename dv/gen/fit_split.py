#!/usr/bin/env python3
"""Fit accuracy of generated tracks split into the algorithm and each arithmetic step."""
import argparse
import json
import math
import sys

import numpy as np

from gen_consts import PHI_UNIT, RADIUS_MM, STRIP_PITCH_MM, build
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


def seed_helix(stype, inner, outer):
    """Tracklet arithmetic of the seeding section, stubs as (r, phi, z)."""
    dr = outer[0] - inner[0]
    index = max(0, min(31, dr - CONSTS["gap_base"][stype]))
    inv = CONSTS["gap_recip"][stype][index]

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


def physical(x, region):
    values = {name: x[k] * PAR_UNIT[k] for k, name in enumerate(PARAMS)}
    values["phi0"] += region * REGION_WIDTH
    return values


def residual_table(items, fits):
    """RMS against the truth of every fit, per parameter and pT bin (last bin is all)."""
    pt = np.array([item["track"]["pt"] for item in items])
    bins = [(low, high) for low, high in zip(PT_BINS, PT_BINS[1:])] + [(PT_BINS[0], PT_BINS[-1])]
    table = {}
    for label, results in fits.items():
        table[label] = {}
        for name in PARAMS:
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("truth", help="truth file written by gen_events.py --truth")
    parser.add_argument("--chip", help="logged track words of the same events, to check the "
                                       "bit-true fit against")
    args = parser.parse_args()

    with open(args.truth) as text:
        truth = json.load(text)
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
