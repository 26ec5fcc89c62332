#!/usr/bin/env python3
# =============================================================================
# ls_ref.py
# Double-precision least-squares reference for r3 and rho squared
# =============================================================================

import argparse
import sys

import numpy as np

FULL_SCALE = 512.0
R3_LSB     = 2.0 ** -20
RHO2_LSB   = 2.0 ** -16


# -----------------------------------------------------------------------------
# Fit of one window
# -----------------------------------------------------------------------------
def fit_window(x, y):
    """Return r3, rho2 and the residual fraction for one window.

    x and y are complex arrays in full-scale units, clipped pairs removed.
    phi is formed here from x without rounding or phi scale, so the fit is
    the exact least-squares solution that the fixed-point r3 approximates.
    """
    if len(x) < 2:
        return None
    phi = x * np.abs(x) ** 2
    basis = np.stack([x, phi], axis=1)
    coef, _, rank, _ = np.linalg.lstsq(basis, y, rcond=None)
    if rank < 2 or coef[0] == 0:
        return None

    power_x = np.vdot(x, x).real
    power_y = np.vdot(y, y).real
    cross = np.vdot(x, y)
    residual = y - basis @ coef

    return {
        "r3": coef[1] / coef[0],
        "rho2": abs(cross) ** 2 / (power_x * power_y),
        "resid": np.vdot(residual, residual).real / power_y,
    }


# -----------------------------------------------------------------------------
# File access
# -----------------------------------------------------------------------------
def read_pairs(path):
    """Pairs file: one line per pair, 'window x_i x_q y_i y_q clip'.

    The pairs of one window are contiguous. A sequence number that appears in
    two runs (the 8-bit number wrapped, or an aborted window shares it) is
    returned in the second set, because its pairs cannot be told apart.
    """
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.size == 0:
        return {}, set()
    if table.shape[1] != 6:
        raise ValueError(f"{path}: expected 6 columns, found {table.shape[1]}")
    starts = np.flatnonzero(np.diff(table[:, 0], prepend=table[0, 0] - 1))
    ends = np.append(starts[1:], len(table))
    windows = {}
    reused = set()
    for start, end in zip(starts, ends):
        window = int(table[start, 0])
        rows = table[start:end]
        rows = rows[rows[:, 5] == 0]
        x = (rows[:, 1] + 1j * rows[:, 2]) / FULL_SCALE
        y = (rows[:, 3] + 1j * rows[:, 4]) / FULL_SCALE
        if window in windows:
            reused.add(window)
        windows[window] = (x, y, end - start)
    return windows, reused


def read_results(path):
    """Results file: one line per window, 'window r3_re r3_im rho2' as integers."""
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.size == 0:
        return {}
    if table.shape[1] < 4:
        raise ValueError(f"{path}: expected 4 columns, found {table.shape[1]}")
    windows = [int(row[0]) for row in table]
    if len(set(windows)) != len(windows):
        raise ValueError(f"{path}: a window number appears twice")
    return {int(row[0]): row[1:4] for row in table}


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="least-squares r3 per window")
    parser.add_argument("pairs", help="pairs of every solved window")
    parser.add_argument("--results", help="fixed-point results to compare")
    parser.add_argument("--lsb", type=float, default=2.0 ** -11,
                        help="r3 per DAC code (LSB-equivalent)")
    parser.add_argument("--tolerance", type=float, default=0.125,
                        help="allowed magnitude of the complex r3 error in LSB-equivalents")
    parser.add_argument("--min-pairs", type=int, default=4096,
                        help="smallest window size N that the accuracy requirement covers")
    parser.add_argument("--name", default="accuracy")
    args = parser.parse_args()

    windows, reused = read_pairs(args.pairs)
    if not windows:
        print(f"TEST FAILED {args.name} no windows in {args.pairs}")
        return 1

    fits = {window: fit_window(x, y) for window, (x, y, _) in windows.items()}
    if args.results is None:
        for window, fit in sorted(fits.items()):
            if fit is None:
                print(f"{window} singular")
                continue
            print(f"{window} {fit['r3'].real:.9e} {fit['r3'].imag:.9e} "
                  f"{fit['rho2']:.9e} {fit['resid']:.9e}")
        return 0

    results = read_results(args.results)
    compared = 0
    worst = 0.0
    failures = []
    for window, fit in sorted(fits.items()):
        if window not in results:
            continue
        if window in reused:
            failures.append(f"window {window} sequence number used twice in the pairs")
            continue
        if windows[window][2] < args.min_pairs:
            failures.append(f"window {window} has {windows[window][2]} pairs, fewer than {args.min_pairs}")
            continue
        if fit is None:
            failures.append(f"window {window} singular in reference")
            continue
        r3_re, r3_im, _ = results[window]
        error = abs(complex(r3_re, r3_im) * R3_LSB - fit["r3"]) / args.lsb
        worst = max(worst, error)
        compared += 1
        if error > args.tolerance:
            failures.append(f"window {window} error {error:.4f} LSB")

    missing = sorted(set(results) - set(fits))
    if missing:
        failures.append(f"no pairs for windows {missing[:8]}")
    print(f"{args.name}: {compared} windows, worst r3 error {worst:.4f} LSB-equivalent")
    if compared == 0:
        failures.append("no window compared")
    if failures:
        print(f"TEST FAILED {args.name} {'; '.join(failures[:4])}")
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
