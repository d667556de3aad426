#!/usr/bin/env python3
"""Carrier loop coefficient words for a loop bandwidth and dump length."""
import argparse
import math

FS = 64.0e6
NCO_W = 40
SAMPLE_DIV = 8
ERR_FRAC = 16
MANT_MAX = 65535
SHIFT_MAX = 63

# third-order loop shape: open loop (B w0 s^2 + A w0^2 s + w0^3) / s^3
LOOP_A = 1.1
LOOP_B = 2.4
BW_PER_W0 = 0.7845


def loop_gains(bandwidth_hz, dump_log2):
    """Return K1, K2, K3 in frequency-word units per radian of phase error."""
    w0 = bandwidth_hz / BW_PER_W0
    period = (1 << dump_log2) * SAMPLE_DIV / FS
    rad_per_s_per_word = 2.0 * math.pi * FS / 2.0 ** NCO_W
    k1 = LOOP_B * w0 / rad_per_s_per_word
    k2 = LOOP_A * w0 ** 2 * period / rad_per_s_per_word
    k3 = w0 ** 3 * period ** 2 / rad_per_s_per_word
    return k1, k2, k3


def mant_shift(gain):
    """Split a gain (words per radian) into the register mantissa and shift."""
    per_lsb = gain * 2.0 ** -ERR_FRAC
    shift = math.floor(math.log2(MANT_MAX / per_lsb))
    shift = max(0, min(SHIFT_MAX, shift))
    mant = min(MANT_MAX, int(round(per_lsb * 2.0 ** shift)))
    return mant, shift


def coeff_word(gain):
    mant, shift = mant_shift(gain)
    return (shift << 16) | mant


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bandwidth", type=float, help="one-sided loop noise bandwidth in Hz")
    parser.add_argument("dump_log2", type=int, help="dump length exponent d, 3 to 13")
    args = parser.parse_args()
    for name, gain in zip(("K1", "K2", "K3"), loop_gains(args.bandwidth, args.dump_log2)):
        mant, shift = mant_shift(gain)
        print(f"{name} {gain:.6e} word/rad  mant {mant:5d} shift {shift:2d}  word 0x{coeff_word(gain):08x}")


if __name__ == "__main__":
    main()
