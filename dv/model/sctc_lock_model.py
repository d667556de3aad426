#!/usr/bin/env python3
"""Coherence test of the suppressed-carrier symbol lock on noise alone and at 6.8 dB Eb/N0."""

import argparse

import numpy as np


def ratio(i, q, qpsk):
    """Left side over right side of the coherence test, one value a window."""
    if not qpsk:
        return (i * i - q * q).sum(-1) / (i * i + q * q).sum(-1)
    s = i * i + q * q
    u = i * i - q * q
    return (s * s - 2 * u * u).sum(-1) / (s * s).sum(-1)


def windows(rng, count, length, qpsk, amplitude):
    """Symbol-instant I and Q of unit noise per rail, with data of the given amplitude."""
    i = rng.standard_normal((count, length))
    q = rng.standard_normal((count, length))
    if amplitude > 0:
        i += amplitude * rng.choice([-1.0, 1.0], (count, length))
        if qpsk:
            q += amplitude * rng.choice([-1.0, 1.0], (count, length))
    return i, q


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    # per rail Eb/N0 = a^2 / (2 sigma^2), the same for BPSK and QPSK
    amplitude = np.sqrt(2 * 10 ** (6.8 / 10))
    print("modulation  window  THR     noise alone  false lock (4 in a row)  miss at 6.8 dB")
    for qpsk, length in ((0, 16), (0, 32), (1, 64), (1, 128)):
        count = max(args.windows * 16 // length, 20000)
        noise = ratio(*windows(rng, count, length, qpsk, 0.0), qpsk)
        signal = ratio(*windows(rng, count, length, qpsk, amplitude), qpsk)
        for thr in (0.375, 0.5, 0.625):
            p_noise = np.mean(noise >= thr)
            p_miss = np.mean(signal < thr)
            print(f"{'QPSK' if qpsk else 'BPSK':10s}  {length:6d}  {thr:5.3f}  {p_noise:11.2e}  "
                  f"{p_noise ** 4:23.1e}  {p_miss:14.2e}   ({count} windows)")


if __name__ == "__main__":
    main()
