"""Carrier hand-over: lock-window statistics on noise alone and the stepped narrowing at dump rate."""

import argparse
import math

import numpy as np
from scipy import integrate, special

from rbx_pll import LOOP_A, LOOP_B, LOOP_BL_PER_W0, SAMPLE_HZ

# DDC noise shape: 8 Msps PSD at the carrier over the mean PSD (white noise at the ADC)
DDC_NOISE_SHAPE = 1.1185

# rate average over 2^16 samples, which is also the rate readout
RATE_AVG_LOG2 = 16


def window_pass_probability(floor, frac, shape=DDC_NOISE_SHAPE):
    """Probability that a window of noise alone passes both the floor and the coherence test.

    The floor passes when I^2 2^w 2^8 > FLOOR P. On noise I and Q of the window mean are
    independent, zero mean, with variance shape P / 2^(w+1) each, so the floor is X^2 > T with
    T = 2 FLOOR / (256 shape). The coherence test passes when Y^2 < k X^2, k = (1 - c) / (1 + c).
    """
    threshold = 2.0 * floor / (256.0 * shape)
    k = (1.0 - frac) / (1.0 + frac)
    x0 = math.sqrt(threshold)

    def integrand(x):
        return 2.0 * math.exp(-0.5 * x * x) / math.sqrt(2.0 * math.pi) * special.erf(
            math.sqrt(k) * x / math.sqrt(2.0))

    tail, _ = integrate.quad(integrand, x0, math.inf)
    return tail


def mean_time_between_false_locks(p, count, window_log2=14):
    """Expected time to a run of count passing windows, windows back to back."""
    window_s = 2**window_log2 / SAMPLE_HZ
    windows = (1.0 - p**count) / ((1.0 - p) * p**count)
    return windows * window_s


def step_sets(wide_bl, wide_d, track_bl, track_d):
    """Bandwidths and dump exponents from the pull-in set to the tracking set.

    Level k is the tracking set widened by 4^k, used while it is still narrower than the pull-in
    set. The dump doubles at each step from the pull-in dump up to the tracking dump.
    """
    levels = [k for k in range(1, 8) if track_bl * 4.0**k < wide_bl]
    sets = [(wide_bl, wide_d)]
    for steps, k in enumerate(sorted(levels, reverse=True), start=1):
        sets.append((track_bl * 4.0**k, min(track_d, wide_d + steps)))
    sets.append((track_bl, track_d))
    return sets


def handover(offset_hz, rate_hz_s, cn0_dbhz, sets, settle_tau, seconds, seed, lock_after_s):
    """Dump-rate loop from the preset through the steps; returns times, Doppler, rate and rate average errors.

    The lock flag is taken at lock_after_s after the preset. Steps follow the settling waits.
    """
    rng = np.random.default_rng(seed)
    cn0 = 10.0**(cn0_dbhz / 10.0)
    time_s = 0.0
    theta = 0.0
    truth_f = offset_hz
    f = 0.0
    r = 0.0
    ra = 0.0
    phase = 0.0
    index = 0
    waited = 0.0
    locked = False
    out = []
    while time_s < seconds:
        bl, d = sets[index]
        period = 2**d / SAMPLE_HZ
        w0 = bl / LOOP_BL_PER_W0
        k1 = LOOP_B * w0
        k2 = LOOP_A * w0 * w0 * period
        k3 = w0**3 * period * period
        # dump of the phase difference, detector noise of a sine detector on an amplitude of one
        true_mid = theta + math.pi * (2.0 * truth_f + rate_hz_s * period) * period / 2.0
        err = math.sin(true_mid - phase) + rng.normal() / math.sqrt(2.0 * cn0 * period)
        word = f + k1 * err
        f = f + k2 * err + r
        r = r + k3 * err
        ra = ra + (r - ra) / 2.0**(RATE_AVG_LOG2 - d)
        phase += word * period
        theta += 2.0 * math.pi * (truth_f + 0.5 * rate_hz_s * period) * period
        truth_f += rate_hz_s * period
        time_s += period
        if not locked and time_s >= lock_after_s:
            locked = True
        if locked and index < len(sets) - 1:
            waited += w0 * period
            if waited >= settle_tau:
                nbl, nd = sets[index + 1]
                if nd != d:
                    r *= 2.0**(nd - d)
                    ra *= 2.0**(nd - d)
                index += 1
                waited = 0.0
        out.append((time_s, f / (2.0 * math.pi) - truth_f, r / period / (2.0 * math.pi) - rate_hz_s,
                    index, ra / period / (2.0 * math.pi) - rate_hz_s))
    return np.array(out)


def readout_errors(runs, settle, cn0_dbhz, lock_s=0.004, after_s=0.100, seconds=0.14):
    """Doppler and rate readout errors from after_s past the lock flag, 1 kHz d = 3 to 300 Hz d = 6.

    The rate readout is the rate average.
    """
    sets = step_sets(1000.0, 3, 300.0, 6)
    good = []
    slipped = 0
    for seed in range(runs):
        out = handover(244.0, 10.0e3, cn0_dbhz, sets, settle, seconds, seed, lock_s)
        tail = out[out[:, 0] >= lock_s + after_s]
        if abs(tail[:, 1]).max() > 100.0:
            slipped += 1
        else:
            good.append(tail)
    freq = np.concatenate([t[:, 1] for t in good])
    rate = np.concatenate([t[:, 4] for t in good])
    return slipped, freq, rate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--floor", type=float, default=1024)
    parser.add_argument("--frac", type=float, default=0.5)
    parser.add_argument("--settle", type=float, default=16)
    parser.add_argument("--runs", type=int, default=200)
    parser.add_argument("--handover", action="store_true", help="run the hand-over model too")
    args = parser.parse_args()
    p = window_pass_probability(args.floor, args.frac)
    print(f"noise-alone window pass probability {p:.3e}")
    for count in (1, 2, 4, 8):
        print(f"  lock count {count}: mean time between false locks "
              f"{mean_time_between_false_locks(p, count):.3e} s")
    if not args.handover:
        return
    for cn0, name in ((44.77, "20 dB"), (200.0, "noiseless")):
        runs = args.runs if cn0 < 100.0 else 1
        slipped, freq, rate = readout_errors(runs, args.settle, cn0)
        print(f"{name}: {slipped} of {runs} runs slipped; Doppler 99 % {np.percentile(abs(freq), 99):.2f} Hz, "
              f"99.9 % {np.percentile(abs(freq), 99.9):.2f} Hz, RMS {freq.std():.2f} Hz, peak "
              f"{abs(freq).max():.2f} Hz; rate 99 % {np.percentile(abs(rate), 99):.0f} Hz/s, 99.9 % "
              f"{np.percentile(abs(rate), 99.9):.0f} Hz/s, RMS {rate.std():.0f} Hz/s, peak "
              f"{abs(rate).max():.0f} Hz/s")
    for name, sets in (("300 Hz", step_sets(1000.0, 3, 300.0, 6)), ("10 Hz", step_sets(1000.0, 3, 10.0, 10))):
        out = handover(244.0, 10.0e3, 200.0, sets, args.settle, 0.75, 1, 0.004)
        steps = [out[i, 0] - 0.004 for i in range(1, len(out)) if out[i, 3] != out[i - 1, 3]]
        print(f"{name}: sets {sets}, steps at {[round(t * 1e3, 1) for t in steps]} ms after lock")


if __name__ == "__main__":
    main()
