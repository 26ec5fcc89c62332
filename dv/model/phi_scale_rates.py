#!/usr/bin/env python3
# =============================================================================
# phi_scale_rates.py
# Clean-window refusal rates of the phi scale tests
# =============================================================================
"""Rates at which clean windows at a steady level are refused by the phi
scale tests, for Gaussian x quantized to 10 bits.

Each trial draws one window, and p and m come from its own scale block, the
first 2^s pairs. s is 6 in the product builds (L of 10 and above) and 1 in
the reduced build (L below 10). A trial counts the windows whose own mean
level sets a scale two or more steps above p (the qualifier's test), whose
peak |phi| lies below 2^(9 + m) (the correlation engine's phi_low), and whose
phi saturates. Levels are swept over a geometric grid, so every position of
the level against the steps of p is sampled.
"""

import argparse

import numpy as np

FULL_SCALE = 512
PHI_MAX = 32767
PEAK_TO_MEAN = {4: 28, 5: 33, 6: 36, 7: 40, 8: 42, 9: 45, 10: 47, 11: 49, 12: 51, 13: 53,
                14: 54, 15: 56, 16: 57}


def lg16(value):
    value = int(value)
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    mantissa = value << (4 - exponent) if exponent <= 4 else value >> (exponent - 4)
    return 16 * exponent + mantissa - 16


def scale_steps(level_sum, log2n, block_log2):
    z = lg16(level_sum) - 16 * block_log2 + PEAK_TO_MEAN[log2n]
    return (832 - 3 * z) // 32


def draw(rng, sigma, pairs):
    samples = np.round(rng.normal(0.0, sigma, (pairs, 2))).astype(np.int64)
    return np.clip(samples, -FULL_SCALE, FULL_SCALE - 1)


def scale_block_log2(log2n):
    log2n_low = 10 if log2n >= 10 else 4
    return min(log2n_low - 3, 6)


def trial(rng, rms, log2n):
    block_log2 = scale_block_log2(log2n)
    sigma = rms * FULL_SCALE / np.sqrt(2.0)

    window = draw(rng, sigma, 1 << log2n)
    power = (window ** 2).sum(axis=1)

    q = scale_steps(int(power[:1 << block_log2].sum()), log2n, block_log2)
    shift = min(max(q, 0), 15)
    margin = min(max(-q, 0), 2)
    cube = window * power[:, None]
    phi_full = (cube * (1 << shift) + 4096) >> 13
    phi = np.clip(phi_full, -PHI_MAX - 1, PHI_MAX)
    peak = int((phi ** 2).sum(axis=1).max())

    saturated = bool((phi_full != phi).any())
    own = min(max(scale_steps(int(power.sum()) >> log2n, log2n, 0), 0), 15)
    own_low = shift <= 13 and own >= shift + 2
    phi_low = shift < 15 and peak < (1 << (18 + 2 * margin))
    return own_low, phi_low, saturated


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--log2n", default="4,5,6,7,10,12,16", help="window lengths L, comma separated")
    parser.add_argument("--windows", type=int, default=2000, help="windows per level at L = 10")
    parser.add_argument("--levels", type=int, default=25, help="levels from 0.03 to 0.35 of full scale")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print("L  s  windows  own-level  phi_low  phi_sat")
    for log2n in (int(word) for word in args.log2n.split(",")):
        windows = max(args.windows >> max(log2n - 10, 0), 50)
        counts = np.zeros(3, dtype=np.int64)
        total = 0
        for rms in np.geomspace(0.03, 0.35, args.levels):
            for _ in range(windows):
                counts += np.array(trial(rng, rms, log2n), dtype=np.int64)
                total += 1
        rates = counts / total
        print(f"{log2n:<2} {scale_block_log2(log2n)}  {total:8d}  {rates[0]:9.2e}  {rates[1]:7.2e}  "
              f"{rates[2]:7.2e}")


if __name__ == "__main__":
    main()
