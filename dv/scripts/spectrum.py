#!/usr/bin/env python3
import argparse
import sys
from fractions import Fraction

import numpy as np


def tone_bins(tones, n):
    bins = []
    for f in tones:
        exact = Fraction(f).limit_denominator(1 << 20) * n
        if exact.denominator != 1:
            raise ValueError(f"tone {f} is not on a bin of a {n}-sample record")
        k = int(exact) % n
        bins.append(min(k, n - k))
    if any(k == 0 for k in bins):
        raise ValueError("a tone falls on bin 0")
    return sorted(set(bins))


def measure(x, tones):
    n = len(x)
    power = np.abs(np.fft.rfft(np.asarray(x, dtype=float))) ** 2
    signal = tone_bins(tones, n)
    other = np.ones(len(power), dtype=bool)
    other[0] = False
    other[signal] = False
    carrier = power[signal].max()
    spur = power[other].max()
    sfdr = 10.0 * np.log10(carrier / spur)
    sndr = 10.0 * np.log10(power[signal].sum() / power[other].sum())
    return sfdr, sndr, int(np.flatnonzero(other)[np.argmax(power[other])])


def main():
    ap = argparse.ArgumentParser(description="SFDR and SNDR of a coherent record")
    ap.add_argument("record", help="text file, one sample per line, or .npy")
    ap.add_argument("--tones", required=True, help="comma-separated tone frequencies in fs")
    args = ap.parse_args()

    if args.record.endswith(".npy"):
        x = np.load(args.record)
    else:
        x = np.loadtxt(args.record, dtype=np.int64, ndmin=1)
    tones = [float(Fraction(t)) for t in args.tones.split(",")]
    try:
        sfdr, sndr, spur = measure(x, tones)
    except ValueError as e:
        print(f"error: {e}", file=sys.stderr)
        return 1
    print(f"SFDR {sfdr:.2f} dB")
    print(f"SNDR {sndr:.2f} dB")
    print(f"SPUR_BIN {spur} of {len(x)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
