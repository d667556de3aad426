#!/usr/bin/env python3
"""Transparent turnaround delay against the arrival phase of the chip edges, in floating point.

A composite code at 0.7 rad, shaped at 5 MHz, goes through the down-converter's CIC and
halfbands, the angle at 32 Msps between rbx_rgen's halfbands (or at 8 Msps as before, or the
linear Q), the turnaround FIR and the CIC interpolator. The delay is measured as the top-level
tests do (early-minus-late at a quarter chip against the code averaged over one clock) for the
code moved by 0 to 7 clocks, and the swing over one sample is printed. Zero Doppler, no noise and
no carrier loop.
"""

import argparse

import numpy as np

import gen_ddc_agc_tables as ddc
import gen_rgen_transp as rgen

CLOCKS_PER_CHIP = 32
INDEX = 0.7
LENGTH = 140000
MARGIN = 5120


def legendre(length):
    seq = np.zeros(length, int)
    seq[0] = 1
    for k in range(1, length):
        seq[(k * k) % length] = 1
    return seq


def mseq15():
    state, out = 1, []
    for _ in range(15):
        out.append(state & 1)
        state = (state >> 1) | ((((state >> 0) ^ (state >> 1)) & 1) << 3)
    return np.array(out)


COMPONENTS = [legendre(7), legendre(11), mseq15(), legendre(19), legendre(23)]


def chip(index):
    total = np.zeros_like(index)
    for seq in COMPONENTS:
        total = total + np.where(seq[index % len(seq)] == 1, 1, -1)
    return np.where(total >= 0, 1.0, -1.0)


def reference(n, lag):
    """Chip at n - lag averaged over one clock, as rng_up_value gives it."""
    t = n - lag
    early, late = (t - 0.5) / CLOCKS_PER_CHIP, (t + 0.5) / CLOCKS_PER_CHIP
    edge = np.floor(late).astype(int)
    same = np.floor(early).astype(int) == edge
    frac = (late - edge) / (late - early)
    return np.where(same, chip(edge), frac * chip(edge) + (1 - frac) * chip(edge - 1))


def measure(y, low, high):
    n = np.arange(MARGIN, len(y) - 1)
    y = y[n] - y.mean()

    def early_late(lag):
        half = CLOCKS_PER_CHIP / 4
        return np.sum(y * reference(n, lag + half)) - np.sum(y * reference(n, lag - half))

    best = max(range(low, high, 4), key=lambda lag: np.sum(y * reference(n, lag)))
    lag0, lag1 = best - 2.0, best + 2.0
    for _ in range(2):
        e0, e1 = early_late(lag0), early_late(lag1)
        total = lag0 - e0 * (lag1 - lag0) / (e1 - e0)
        lag0, lag1 = total - 0.5, total + 0.5
    return total


def halfband(name):
    return ddc.taps(rgen.halfbands()[name]) / 2.0**ddc.COEF_FRAC


def angle_32m(sig):
    """Interpolate by 4, take the angle, decimate by 4; returns the phase and its group delay in
    clocks."""
    group = 0.0
    for name, step in (("UP1", 4), ("UP2", 2)):
        h = halfband(name)
        up = np.zeros(len(sig) * 2, complex)
        up[::2] = sig
        sig = np.convolve(up, 2 * h)[: len(up)]
        group += (len(h) - 1) / 2 * step
    value = np.angle(sig)
    for name, step in (("DOWN1", 2), ("DOWN2", 4)):
        h = halfband(name)
        value = np.convolve(value, h)[: len(value)][1::2]
        group += (len(h) - 1) / 2 * step - step / 2
    return value, group


def run(phase, hb2, demod):
    t = np.arange(LENGTH + 3000)
    taps = np.arange(-52, 53)
    cutoff = 5e6 / 64e6
    shape = 2 * cutoff * np.sinc(2 * cutoff * taps) * np.blackman(len(taps))
    code = np.convolve(chip(t // CLOCKS_PER_CHIP), shape / shape.sum(), mode="same")
    base = np.exp(1j * INDEX * code)

    h1 = ddc.taps(ddc.halfband(*ddc.HALFBANDS[1])) / 2.0**ddc.COEF_FRAC
    h2 = ddc.taps(ddc.halfband(*hb2)) / 2.0**ddc.COEF_FRAC
    sig = np.convolve(base, np.array([1, 5, 10, 10, 5, 1]) / 32.0)[: len(base)][phase % 2 :: 2]
    sig = np.convolve(sig, h1)[: len(sig)][(phase // 2) % 2 :: 2]
    sig = np.convolve(sig, h2)[: len(sig)][(phase // 4) % 2 :: 2]
    group = 2.5 + (len(h1) - 1) + (len(h2) - 1) * 2

    if demod == "angle32":
        value, extra = angle_32m(sig)
        group += extra
    else:
        value = np.angle(sig) if demod == "angle" else sig.imag
    fir = np.convolve(value, rgen.design() / 2.0**rgen.COEF_FRAC)[: len(value)]
    up = np.zeros(len(fir) * 8)
    up[::8] = fir
    for _ in range(6):
        up = np.convolve(up, np.ones(8))[: len(up)]
    out = np.zeros(len(t))
    out[phase : phase + len(up)] = up[: len(t) - phase]
    expect = group + 23 * 8 + 21 - 0.5
    return measure(out[:LENGTH], int(expect) - 40, int(expect) + 40) - expect


def main():
    global CLOCKS_PER_CHIP
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--hb2-count", type=int, default=ddc.HALFBANDS[2][0])
    parser.add_argument("--hb2-edge-mhz", type=float, default=ddc.HALFBANDS[2][1] * 16.0)
    parser.add_argument("--demod", choices=["angle32", "angle", "q"], default="angle32")
    parser.add_argument("--chip-clocks", type=int, default=CLOCKS_PER_CHIP,
                        help="clocks a chip, 32 for 2 Mchip/s")
    args = parser.parse_args()
    CLOCKS_PER_CHIP = args.chip_clocks
    hb2 = (args.hb2_count, args.hb2_edge_mhz / 16.0)
    delays = np.array([run(phase, hb2, args.demod) for phase in range(8)])
    print(f"HB2 {4 * hb2[0] - 1} taps, passband edge {args.hb2_edge_mhz} MHz, {args.demod}: "
          f"delay off the group delays by {delays.min():+.3f} to {delays.max():+.3f} clock "
          f"(swing {delays.max() - delays.min():.3f}, mean {delays.mean():+.4f}), "
          f"{CLOCKS_PER_CHIP} clocks a chip")


if __name__ == "__main__":
    main()
