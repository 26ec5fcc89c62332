#!/usr/bin/env python3
# =============================================================================
# gen_stim.py
# Seeded OFDM-like reference stream for the plant
# =============================================================================
"""OFDM-like reference stream as little-endian float32 I/Q in full-scale units."""

import argparse
import os
import sys

import numpy as np


def ofdm_stream(rng, pairs, fft_size, used, prefix, order):
    # QAM constellation
    side = int(round(np.sqrt(order)))
    levels = 2.0 * np.arange(side) - (side - 1)
    scale = np.sqrt(2.0 * np.mean(levels**2))

    symbol_len = fft_size + prefix
    symbols = -(-pairs // symbol_len)
    bins = np.concatenate((np.arange(1, used // 2 + 1),
                           np.arange(fft_size - used // 2, fft_size)))

    # Subcarrier loading and inverse transform
    grid = np.zeros((symbols, fft_size), dtype=np.complex128)
    points = (rng.choice(levels, (symbols, bins.size))
              + 1j * rng.choice(levels, (symbols, bins.size))) / scale
    grid[:, bins] = points
    body = np.fft.ifft(grid, axis=1) * np.sqrt(fft_size**2 / bins.size)

    # Cyclic prefix and concatenation
    frames = np.concatenate((body[:, fft_size - prefix:], body), axis=1)
    return frames.reshape(-1)[:pairs]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--pairs", type=int, default=1 << 18)
    parser.add_argument("--rms-dbfs", type=float, default=-12.0,
                        help="rms level relative to full scale")
    parser.add_argument("--fft", type=int, default=256)
    parser.add_argument("--used", type=int, default=200,
                        help="occupied subcarriers, split around DC")
    parser.add_argument("--prefix", type=int, default=16)
    parser.add_argument("--qam", type=int, default=16)
    parser.add_argument("--out", required=True,
                        help="output file, or a folder to hold stim_x.bin")
    args = parser.parse_args()

    if args.used >= args.fft or args.used < 2:
        sys.exit("gen_stim: --used must lie in [2, fft)")

    rng = np.random.default_rng(args.seed)
    stream = ofdm_stream(rng, args.pairs, args.fft, args.used, args.prefix,
                         args.qam)

    # Level
    rms = np.sqrt(np.mean(np.abs(stream)**2))
    stream *= 10.0**(args.rms_dbfs / 20.0) / rms

    interleaved = np.empty(2 * stream.size, dtype="<f4")
    interleaved[0::2] = stream.real
    interleaved[1::2] = stream.imag
    out = args.out
    if os.path.isdir(out):
        out = os.path.join(out, "stim_x.bin")
    interleaved.tofile(out)

    papr = 10.0 * np.log10(np.max(np.abs(stream)**2) / np.mean(np.abs(stream)**2))
    print(f"gen_stim: {stream.size} pairs, seed {args.seed}, "
          f"rms {args.rms_dbfs:.1f} dBFS, PAPR {papr:.1f} dB -> {out}")


if __name__ == "__main__":
    main()
