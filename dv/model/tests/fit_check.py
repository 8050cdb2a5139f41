#!/usr/bin/env python3
"""Compare the bit-exact fit with the double-precision fit on toy-detector combinations."""

import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "toy"))
import toy_detector as toy  # noqa: E402

PARAM_MAX = (1 << 17) - 1
CHI2_MAX = (1 << 24) - 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--driver", required=True)
    parser.add_argument("--constants", required=True)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--full-scale", type=float, default=0.02)
    args = parser.parse_args()

    sets = toy.load_constants(args.constants)
    regenerated = toy.all_constants()
    stale = sum(1 for a, b in zip(sets, regenerated) if a != b) + abs(len(sets) - len(regenerated))

    # combinations
    per_sector = (args.count + len(sets) - 1) // len(sets)
    combos = []
    for sector in range(len(sets)):
        for x, layers, majority, missing in toy.gen_combinations(
                sector, per_sector, args.seed * 1000 + sector, args.full_scale):
            combos.append((sector, x, layers, majority, missing))

    text = "".join("%d %s %d %d %d\n" % (s, " ".join(str(v) for v in x), l, maj, mis)
                   for s, x, l, maj, mis in combos)
    run = subprocess.run([args.driver, args.constants], input=text, capture_output=True,
                         text=True, check=True)
    results = [[int(v) for v in line.split()] for line in run.stdout.splitlines()]
    if len(results) != len(combos):
        print("driver returned %d results for %d combinations" % (len(results), len(combos)))
        return 1

    counts = dict(full=0, majority=0, params=0, params_sat=0, flag_errors=0, silent=0,
                  rest=0, rest_ok=0, chi2_bad=0)
    param_diff = []
    rest_diff = []
    chi2_full = []
    worst = []

    for (sector, x, layers, majority, missing), res in zip(combos, results):
        p_fix = np.array(res[0:5], dtype=np.float64)
        chi2_fix, restored, x_rest_fix, psat, chi2_sat, rest_sat = res[5:11]
        p_dbl, chi2_dbl, x_rest_dbl = toy.double_fit(sets[sector], x, layers, majority, missing)
        counts["majority" if majority else "full"] += 1

        # A step-2 residual beyond 18 bits is clamped without a flag, so recovery
        # starts from a wrong residual. Such fits are counted apart.
        silent = False
        if majority:
            k = toy.unpack(sets[sector])
            h = np.maximum(k["e"][:3] - toy.RES_FRAC, 0)
            xs = np.array([0 if (l == missing or not (layers >> l) & 1) else x[l]
                           for l in range(8)], dtype=np.float64)
            step2 = (k["C"][:3].astype(np.float64) @ xs) * 2.0 ** -h + k["O"][:3]
            silent = bool(np.any(np.abs(step2) > PARAM_MAX))
        if silent:
            counts["silent"] += 1
            continue

        # flags agree with the double-precision result
        expect_rest_sat = majority and (abs(16 * x_rest_dbl) > (1 << 21) - 1
                                        or abs(x_rest_dbl) > 32767.5)
        if bool(rest_sat) != bool(expect_rest_sat) and abs(abs(x_rest_dbl) - 32767.5) > 0.1:
            counts["flag_errors"] += 1
        if bool(chi2_sat) != (chi2_dbl > CHI2_MAX) and abs(chi2_dbl - CHI2_MAX) > 1e4:
            counts["flag_errors"] += 1
        if rest_sat:
            counts["params_sat"] += 5
            continue

        for k in range(5):
            if (psat >> k) & 1:
                counts["params_sat"] += 1
                if abs(p_dbl[k]) < PARAM_MAX - 2:
                    counts["flag_errors"] += 1
                continue
            if abs(p_dbl[k]) > PARAM_MAX + 1:
                counts["flag_errors"] += 1
                continue
            diff = abs(p_fix[k] - p_dbl[k])
            param_diff.append(diff)
            if diff > 1.0:
                worst.append((diff, sector, k, x, majority, missing))

        if majority:
            counts["rest"] += 1
            d = abs(restored - x_rest_dbl)
            rest_diff.append(d)
            if d <= 1.0:
                counts["rest_ok"] += 1
        if not chi2_sat:
            if abs(np.sqrt(chi2_fix) - np.sqrt(chi2_dbl)) > 3.0:
                counts["chi2_bad"] += 1
            if not majority and max(abs(v) for v in x) < 32767:
                chi2_full.append(chi2_fix / 4096.0)

    param_diff = np.array(param_diff)
    rest_diff = np.array(rest_diff)
    n_params = len(param_diff)
    within1 = int(np.sum(param_diff <= 1.0))
    beyond4 = int(np.sum(param_diff > 4.0))
    frac1 = within1 / n_params if n_params else 0.0
    rest_frac = counts["rest_ok"] / counts["rest"] if counts["rest"] else 0.0

    print("combinations: %d (%d full, %d majority), constants of %d sectors"
          % (len(combos), counts["full"], counts["majority"], len(sets)))
    print("unsaturated parameters: %d, within 1 LSB: %d (%.4f%%), beyond 4 LSB: %d, "
          "largest difference %.3f LSB" % (n_params, within1, 100.0 * frac1, beyond4,
                                           param_diff.max() if n_params else 0.0))
    print("saturated parameters: %d, majority fits with a step-2 residual clamp: %d"
          % (counts["params_sat"], counts["silent"]))
    print("restored coordinates within 1 LSB: %d of %d (%.3f%%), largest difference %.3f LSB"
          % (counts["rest_ok"], counts["rest"], 100.0 * rest_frac,
             rest_diff.max() if len(rest_diff) else 0.0))
    print("chi-square: %d beyond 3 residual LSB in root; mean of measured full fits %.2f"
          % (counts["chi2_bad"], np.mean(chi2_full) if chi2_full else 0.0))
    # A different LAPACK may rotate the residual basis, so a regenerated file can differ
    # from the committed one without any loss of accuracy.
    print("flag disagreements: %d, constant sets differing from a fresh generation: %d"
          % (counts["flag_errors"], stale))
    for diff, sector, k, x, majority, missing in sorted(worst, reverse=True)[:5]:
        print("  p%d off by %.3f LSB: sector %d, majority %d, missing %d, x %s"
              % (k, diff, sector, majority, missing, x))

    checks = [
        ("parameters within 1 LSB >= 99.9%", frac1 >= 0.999),
        ("no parameter beyond 4 LSB", beyond4 == 0),
        ("restored within 1 LSB >= 99%", rest_frac >= 0.99),
        ("chi-square agrees", counts["chi2_bad"] == 0),
        ("saturation flags agree", counts["flag_errors"] == 0),
        ("enough combinations", len(combos) >= 20000),
    ]
    passed = sum(1 for _, ok in checks if ok)
    for name, ok in checks:
        if not ok:
            print("FAIL", name)
    print("fit accuracy: %d passed, %d failed" % (passed, len(checks) - passed))
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
