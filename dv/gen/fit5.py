#!/usr/bin/env python3
"""Double-precision five-parameter helix fit (rinv, phi0, tanl, z0, d0) and its pull check."""
import argparse
import math
import sys

import numpy as np

from gen_consts import RADIUS_MM, STRIP_PITCH_MM, Z_PITCH_MM

PARAMS = ("rinv", "phi0", "tanl", "z0", "d0")
UNITS = {"rinv": "1/m", "phi0": "mrad", "tanl": "1e-3", "z0": "mm", "d0": "um"}
SCALE = {"rinv": 1e3, "phi0": 1e3, "tanl": 1e3, "z0": 1.0, "d0": 1e3}
ITERATIONS = 12
PULL_MEAN_MAX = 0.1
PULL_WIDTH = (0.9, 1.1)


def predict(params, radius):
    """Azimuth and z of the helix at each radius, the closed form of the exact circle.

    rinv is the signed curvature, positive when phi falls with the radius. d0 is the
    signed distance of closest approach, positive when the beam line lies to the left
    of the direction of flight at that point."""
    rinv, phi0, tanl, z0, d0 = params
    eps = rinv * d0
    arg = (radius * rinv / 2.0 * (1.0 + (d0 / radius)**2) + d0 / radius) / (1.0 + eps)
    phi = phi0 - np.arcsin(np.clip(arg, -0.999999, 0.999999))
    chord = np.sqrt(np.maximum(radius**2 - d0**2, 0.0) / (1.0 + eps))
    half = np.clip(rinv * chord / 2.0, -0.999999, 0.999999)
    path = chord if rinv == 0.0 else 2.0 * np.arcsin(half) / rinv
    return phi, z0 + tanl * path


def sigmas(layers):
    radius = np.array([RADIUS_MM[layer] for layer in layers])
    sigma_phi = STRIP_PITCH_MM / math.sqrt(12.0) / radius
    sigma_z = np.array([Z_PITCH_MM[layer] for layer in layers]) / math.sqrt(12.0)
    return radius, sigma_phi, sigma_z


def start(radius, phi):
    """Linear start, phi = phi0 - rinv r / 2 - d0 / r."""
    design = np.stack([np.ones_like(radius), -radius / 2.0, -1.0 / radius], axis=1)
    phi0, rinv, d0 = np.linalg.lstsq(design, phi, rcond=None)[0]
    return rinv, phi0, d0


def helix_fit5(stubs):
    """Weighted least-squares fit of the five parameters to (layer, phi, z) stubs.

    Returns the parameters and their covariance, or None with fewer than four stubs."""
    if len(stubs) < 4:
        return None
    layers = [layer for layer, _, _ in stubs]
    radius, sigma_phi, sigma_z = sigmas(layers)
    phi = np.unwrap(np.array([p for _, p, _ in stubs]))
    z_mm = np.array([z for _, _, z in stubs])
    rinv, phi0, d0 = start(radius, phi)
    tanl, z0 = np.polyfit(radius, z_mm, 1)
    params = np.array([rinv, phi0, tanl, z0, d0])
    weights = np.concatenate([1.0 / sigma_phi**2, 1.0 / sigma_z**2])
    steps = np.array([1e-9, 1e-7, 1e-7, 1e-4, 1e-4])
    for _ in range(ITERATIONS):
        phi_p, z_p = predict(params, radius)
        residual = np.concatenate([phi - phi_p, z_mm - z_p])
        jac = np.empty((len(residual), len(PARAMS)))
        for k, step in enumerate(steps):
            up, down = params.copy(), params.copy()
            up[k] += step
            down[k] -= step
            jac[:, k] = (np.concatenate(predict(up, radius))
                         - np.concatenate(predict(down, radius))) / (2.0 * step)
        normal = jac.T @ (jac * weights[:, None])
        params = params + np.linalg.solve(normal, jac.T @ (weights * residual))
    return params, np.linalg.inv(normal)


def check(args):
    from gen_events import random_track, track_stubs

    rng = np.random.default_rng(args.seed)
    pulls, errors = [], []
    skipped = 0
    for _ in range(args.tracks):
        track = random_track(rng, (args.pt_min, args.pt_max), args.eta_max, args.z0_sigma)
        track["d0"] = float(rng.uniform(-args.d0_max, args.d0_max))
        truth = np.array([track[name] for name in PARAMS])
        result = helix_fit5(track_stubs(rng, track, 1.0))
        if result is None:
            skipped += 1
            continue
        params, cov = result
        difference = params - truth
        difference[1] = (difference[1] + math.pi) % (2.0 * math.pi) - math.pi
        pulls.append(difference / np.sqrt(np.diag(cov)))
        errors.append(difference)
    pulls, errors = np.array(pulls), np.array(errors)
    if len(pulls) < args.tracks // 2:
        print(f"FAIL only {len(pulls)} of {args.tracks} tracks fitted")
        return 1
    print(f"{len(pulls)} tracks fitted, {skipped} with fewer than four stubs skipped, "
          f"|d0| <= {args.d0_max} mm, pT {args.pt_min} to {args.pt_max} GeV, seed {args.seed}")
    print(f"{'parameter':10} {'pull mean':>10} {'pull rms':>10} {'resolution':>12}")
    status = 0
    for k, name in enumerate(PARAMS):
        mean, width = pulls[:, k].mean(), pulls[:, k].std()
        rms = math.sqrt(np.mean(errors[:, k]**2)) * SCALE[name]
        ok = abs(mean) <= PULL_MEAN_MAX and PULL_WIDTH[0] <= width <= PULL_WIDTH[1]
        status |= not ok
        print(f"{name:10} {mean:10.3f} {width:10.3f} {rms:9.4g} {UNITS[name]:4} "
              f"{'ok' if ok else 'FAIL'}")
    print("FAIL pulls" if status else "PASS pulls of the five parameters")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tracks", type=int, default=2000)
    parser.add_argument("--d0-max", type=float, default=20.0, help="mm")
    parser.add_argument("--pt-min", type=float, default=2.0)
    parser.add_argument("--pt-max", type=float, default=50.0)
    parser.add_argument("--eta-max", type=float, default=1.2)
    parser.add_argument("--z0-sigma", type=float, default=50.0)
    parser.add_argument("--seed", type=int, default=1)
    sys.exit(check(parser.parse_args()))


if __name__ == "__main__":
    main()
