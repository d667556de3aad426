#!/usr/bin/env python3
"""Ranging DLL tracking point against the arrival phase of the code within one 8 Msps sample."""

import argparse

import numpy as np
from scipy import signal

import gen_ddc_agc_tables as ddc
import rgen_edge

CLOCK_NS = 1e3 / 64.0
DECIMATION = 8
STEP_ZEROS = 4.0


def chip_filter(cutoff_hz):
    """Blackman-windowed sinc of the uplink generator, sampled at 64 MHz."""
    if cutoff_hz <= 0:
        return np.array([1.0])
    span = int(STEP_ZEROS / cutoff_hz * 64e6)
    taps = np.arange(-span, span + 1)
    cutoff = cutoff_hz / 64e6
    shape = 2 * cutoff * np.sinc(2 * cutoff * taps) * np.blackman(len(taps))
    return shape / shape.sum()


def wipe_off(code, index_rad):
    """Q at 8 Msps of the down-converter for a code at 64 MHz, and the times of its samples."""
    h1 = ddc.taps(ddc.halfband(*ddc.HALFBANDS[1])) / 2.0**ddc.COEF_FRAC
    h2 = ddc.taps(ddc.halfband(*ddc.HALFBANDS[2])) / 2.0**ddc.COEF_FRAC
    sig = np.exp(1j * index_rad * code)
    sig = np.convolve(sig, np.array([1, 5, 10, 10, 5, 1]) / 32.0)[: len(sig)][::2]
    sig = np.convolve(sig, h1)[: len(sig)][::2]
    sig = np.convolve(sig, h2)[: len(sig)][::2]
    times = DECIMATION * np.arange(len(sig)) - (2.5 + (len(h1) - 1) + 2 * (len(h2) - 1))
    return times, sig.imag


def replica_table(x):
    """Band-limited step of rbx_rdll, x in chips from the nearest edge."""
    x = np.clip(x, -0.5, 0.5)
    return 2.0 * (x + np.sin(2.0 * np.pi * x) / (2.0 * np.pi))


def replica(phase, width):
    """Replica at code phases (chips): a step of width chips at every edge, the table of rbx_rdll
    for a width of one."""
    whole = np.floor(phase).astype(np.int64)
    value = rgen_edge.chip(whole).astype(float)
    reach = int(np.ceil(width / 2))
    for edge in range(-reach + 1, reach + 1):
        k = whole + edge
        jump = rgen_edge.chip(k) - rgen_edge.chip(k - 1)
        x = (phase - k) / width
        # step(x) - 1 after the edge, step(x) + 1 before it, halved per unit of jump
        value += 0.5 * jump * (replica_table(x) - np.where(x >= 0, 1.0, -1.0))
    return value


def tracking_point(times, q, clocks_per_chip, spacing, width, first, last, guess):
    """Delay in clocks at which the sampled early-minus-late is zero."""
    keep = (times > first) & (times < last)
    times, q = times[keep], q[keep]

    def early_late(delay):
        phase = (times - delay) / clocks_per_chip
        early = replica(phase + spacing / 2, width)
        late = replica(phase - spacing / 2, width)
        return np.sum(q * (early - late))

    low, high = guess - 4.0, guess + 4.0
    f_low = early_late(low)
    for _ in range(40):
        mid = 0.5 * (low + high)
        f_mid = early_late(mid)
        if (f_mid > 0) == (f_low > 0):
            low, f_low = mid, f_mid
        else:
            high = mid
    delay = 0.5 * (low + high)
    prompt = np.sum(q * replica((times - delay) / clocks_per_chip, width))
    slope = (early_late(delay - 0.5) - early_late(delay + 0.5)) * clocks_per_chip
    return delay, abs(slope / prompt)


def sweep(cutoff_hz, index_rad, clocks_per_chip, spacing, width, chips, lowpass):
    length = clocks_per_chip * chips
    n = np.arange(length + 2 * DECIMATION)
    points, gains = [], []
    for offset in range(DECIMATION):
        code = rgen_edge.chip((n - offset) // clocks_per_chip).astype(float)
        code = np.convolve(code, chip_filter(cutoff_hz), mode="same")
        times, q = wipe_off(code, index_rad)
        if lowpass is not None:
            q = np.convolve(q, lowpass, mode="same")
        delay, gain = tracking_point(times, q, clocks_per_chip, spacing, width, 400, length - 400,
                                     offset)
        points.append(delay - offset)
        gains.append(gain)
    points = np.array(points) * CLOCK_NS
    return points - points.mean(), np.mean(gains)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--chip-clocks", type=int, default=32)
    parser.add_argument("--chips", type=int, default=1024)
    parser.add_argument("--index", type=float, default=0.7)
    parser.add_argument("--spacing", type=float, default=0.25, help="early-late spacing in chips")
    args = parser.parse_args()
    lowpass = signal.remez(15, [0, 2.4e6, 3.4e6, 4e6], [1, 0], fs=8e6)
    print(f"tracking point against the arrival phase, {64e3 / args.chip_clocks:.0f} kchip/s, "
          f"{args.index} rad, spacing {args.spacing} chip; ns at arrival 0 to 7/8 sample, range, "
          f"discriminator slope over the prompt (chip^-1)")
    cases = [("uplink 5 MHz, present replica", 5e6, 1.0, None),
             ("uplink 2 MHz, present replica", 2e6, 1.0, None),
             ("uplink unfiltered, present replica", 0.0, 1.0, None),
             ("uplink 5 MHz, replica step over 1.5 chips", 5e6, 1.5, None),
             ("uplink 5 MHz, replica step over 2 chips", 5e6, 2.0, None),
             ("uplink unfiltered, replica step over 2 chips", 0.0, 2.0, None),
             ("uplink 5 MHz, Q low-passed to 2.4 MHz", 5e6, 1.0, lowpass)]
    for name, cutoff, width, taps in cases:
        points, gain = sweep(cutoff, args.index, args.chip_clocks, args.spacing, width, args.chips,
                             taps)
        row = " ".join(f"{p:+6.3f}" for p in points)
        print(f"{name:46s} {row}   {np.ptp(points):6.3f}  {gain:5.2f}")


if __name__ == "__main__":
    main()
