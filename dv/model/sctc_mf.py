#!/usr/bin/env python3
"""Matched-filter noise of the suppressed-carrier demodulator with and without the fixed FIR."""

import argparse
import math

import numpy as np
from scipy import signal

import gen_ddc_agc_tables as ddc
import sctc_common as common

LPF_TAPS = 19
LPF_PASS = 0.19
LPF_STOP = 0.40
LPF_FRACTION = 10
LPF_DIGITS = 3
MF_SPAN = 6
MF_PER_SYMBOL = 4
PHASES = 32
RATIOS = (4.0016, 5.0, 6.0, 7.0, 7.75, 8.0, 8.0032)

# The unit's own halfbands are not designed yet. We stand in the DDC's HB1, whose passband
# (3/32 of its input rate) is exactly the widest signal edge, 0.75 Rs, when its input carries
# 8 samples a symbol.
STAGE_HALFBAND = (4, 3.0 / 32.0)


def response(taps, nu):
    """Frequency response of real taps at normalized frequencies nu (cycles per sample)."""
    n = np.arange(len(taps))
    return np.exp(-2j * math.pi * np.outer(nu, n)) @ taps


def halfband_taps(count, edge):
    return ddc.taps(ddc.halfband(count, edge)) / 2.0**ddc.COEF_FRAC


def upsampled(taps, factor):
    out = np.zeros((len(taps) - 1) * factor + 1)
    out[::factor] = taps
    return out


def chain_taps(stages):
    """Impulse response at 64 Msps from the ADC to the output of `stages` halfbands after the DDC."""
    h = np.ones(1)
    for _ in range(5):
        h = np.convolve(h, np.ones(2))
    h = np.convolve(h, upsampled(halfband_taps(*ddc.HALFBANDS[1]), 2))
    h = np.convolve(h, upsampled(halfband_taps(*ddc.HALFBANDS[2]), 4))
    for k in range(stages):
        h = np.convolve(h, upsampled(halfband_taps(*STAGE_HALFBAND), 8 << k))
    return h


def noise_correlation(stages, width):
    """Autocorrelation at lags -width..width of the output noise for noise white at the ADC,
    scaled so that its spectrum is one at zero frequency."""
    h = chain_taps(stages)
    step = 8 << stages
    full = signal.fftconvolve(h, h[::-1])
    middle = len(h) - 1
    lags = middle + step * np.arange(-width, width + 1)
    inside = (lags >= 0) & (lags < len(full))
    r = np.zeros(2 * width + 1)
    r[inside] = full[lags[inside]]
    return r / (np.sum(h) ** 2 / step)


def noise_spectrum(stages, nu):
    width = 2000
    r = noise_correlation(stages, width)
    k = np.arange(-width, width + 1)
    return np.real(np.exp(-2j * math.pi * np.outer(nu, k)) @ r)


def design_lpf():
    return signal.remez(LPF_TAPS, [0.0, LPF_PASS, LPF_STOP, 0.5], [1.0, 0.0], fs=1.0)


def signed_digits(value, digits, fraction):
    """Value as at most `digits` signed powers of two down to 2^-fraction, greedy."""
    terms = []
    rest = value
    for _ in range(digits):
        if abs(rest) < 2.0 ** (-fraction - 1):
            break
        exponent = max(-fraction, round(math.log2(abs(rest))))
        term = math.copysign(2.0**exponent, rest)
        terms.append(term)
        rest -= term
    return terms


def quantized_lpf():
    """Taps as sums of signed powers of two, with the centre tap trimmed to a DC gain of one."""
    ideal = design_lpf()
    terms = [signed_digits(v, LPF_DIGITS, LPF_FRACTION) for v in ideal]
    centre = LPF_TAPS // 2
    side = sum(sum(t) for k, t in enumerate(terms) if k != centre)
    terms[centre] = signed_digits(1.0 - side, LPF_DIGITS, LPF_FRACTION)
    return ideal, terms, np.array([sum(t) for t in terms])


def farrow(kind, mu):
    """Weights of inputs base-1 .. base+2 for the point base + mu."""
    if kind == "cubic":
        return np.array([-mu * (mu - 1) * (mu - 2) / 6.0, (mu + 1) * (mu - 1) * (mu - 2) / 2.0,
                         -(mu + 1) * mu * (mu - 2) / 2.0, (mu + 1) * mu * (mu - 1) / 6.0])
    a = 0.5
    return np.array([a * mu * mu - a * mu, 1.0 + (a - 1.0) * mu - a * mu * mu,
                     (a + 1.0) * mu - a * mu * mu, a * mu * mu - a * mu])


def output_weights(ratio, phase, kind, lpf, rolloff):
    """Weights on the input samples of one symbol-instant matched-filter output, and the sample
    time of its symbol centre."""
    mf = common.srrc(rolloff, MF_PER_SYMBOL, MF_SPAN)
    span = MF_SPAN * MF_PER_SYMBOL
    origin = math.ceil(span * ratio / MF_PER_SYMBOL) + 4 + len(lpf)
    weights = np.zeros(2 * origin + len(lpf) + 8)
    centre = origin + phase
    for m in range(-span, span + 1):
        point = centre + m * ratio / MF_PER_SYMBOL
        base = math.floor(point)
        weights[base - 1:base + 3] += mf[m + span] * farrow(kind, point - base)
    if len(lpf) > 1:
        weights = np.correlate(weights, lpf, mode="full")[len(lpf) - 1:]
        centre -= (len(lpf) - 1) / 2.0
    return weights, centre


def loss_db(weights, centre, ratio, rolloff, lags_correlation):
    j = np.arange(len(weights))
    pulse = common.srrc_at(rolloff, (j - centre) / ratio)
    wanted = weights @ pulse
    nz = np.nonzero(weights)[0]
    w = weights[nz[0]:nz[-1] + 1]
    lag = np.subtract.outer(np.arange(len(w)), np.arange(len(w)))
    noise = w @ lags_correlation(lag) @ w
    isi = 0.0
    for k in range(-MF_SPAN - 3, MF_SPAN + 4):
        if k:
            isi += (weights @ common.srrc_at(rolloff, (j - centre) / ratio - k)) ** 2
    # an ideal matched filter gives a signal-to-noise ratio of `ratio` on unit white noise
    return 10.0 * math.log10(ratio * noise / wanted**2), 10.0 * math.log10(wanted**2 / isi)


def sweep(stages, kind, lpf, rolloff, ratios):
    width = 2 * (int(max(ratios)) * MF_SPAN + LPF_TAPS + 8)
    table = noise_correlation(stages, width)

    def lags_correlation(lag):
        return table[lag + width]

    rows = []
    for ratio in ratios:
        losses, isis = [], []
        for p in range(PHASES):
            weights, centre = output_weights(ratio, p / PHASES, kind, lpf, rolloff)
            loss, isi = loss_db(weights, centre, ratio, rolloff, lags_correlation)
            losses.append(loss)
            isis.append(isi)
        rows.append((ratio, max(losses), float(np.mean(losses)), min(isis)))
    return rows


def band_noise(stages, low, high):
    nu = np.linspace(low, high, 257)
    return 10.0 * math.log10(np.mean(noise_spectrum(stages, nu)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stages", type=int, nargs="*", default=[0, 1, 6])
    args = parser.parse_args()

    ideal, terms, taps = quantized_lpf()
    print(f"Fixed low-pass FIR, {LPF_TAPS} taps, passband to {LPF_PASS}, stopband from {LPF_STOP} "
          f"of its input rate, at most {LPF_DIGITS} signed powers of two down to 2^-{LPF_FRACTION}")
    rows = []
    for k, (v, t) in enumerate(zip(ideal, terms)):
        digits = " ".join(f"{'+' if x > 0 else '-'}2^{int(math.log2(abs(x)))}" for x in t)
        rows.append((k, f"{v:+.6f}", f"{int(round(sum(t) * 2**LPF_FRACTION)):+d}", digits))
    print(common.table(("tap", "remez", f"x 2^-{LPF_FRACTION}", "digits"), rows))
    nu = np.linspace(0.0, 0.5, 4001)
    for name, h in (("remez", ideal), ("quantized", taps)):
        gain = 20.0 * np.log10(np.abs(response(h, nu)) + 1e-30)
        passband = gain[nu <= LPF_PASS]
        print(f"{name}: DC gain {np.sum(h):.6f}, passband ripple {passband.max() - passband.min():.3f} dB "
              f"peak to peak, stopband {-gain[nu >= LPF_STOP].max():.1f} dB, "
              f"{20 * math.log10(abs(response(h, np.array([0.25]))[0])):.1f} dB at 0.25")
    print(f"adders: {sum(len(t) for t in terms) - 1} for the sums of the digits, or "
          f"{sum(len(t) for k, t in enumerate(terms) if k <= LPF_TAPS // 2) + LPF_TAPS // 2 - 1} "
          f"after pre-adding the symmetric pairs")

    print("\nInput noise in the band that the interpolator folds at 8 samples a symbol "
          "(0.406 to 0.5 of the input rate), against the noise at zero frequency")
    print(common.table(("halfbands", "dB"),
                       [(k, f"{band_noise(k, 0.40625, 0.5):.2f}") for k in range(7)]))

    print(f"\nMatched-filter output noise against an ideal matched filter in dB, worst of roll-offs "
          f"{' and '.join(str(r) for r in common.ROLLOFFS)}, largest and mean over {PHASES} timing "
          f"phases, with no FIR and with the FIR; ISI is the signal to intersymbol interference at "
          f"the worst phase, with the FIR")
    results = {}
    for stages in args.stages:
        for kind in ("cubic", "parabolic"):
            for rolloff in common.ROLLOFFS:
                for fir, lpf in (("no", np.ones(1)), ("fir", taps)):
                    results[(stages, kind, rolloff, fir)] = sweep(stages, kind, lpf, rolloff, RATIOS)
    rows = []
    for stages in args.stages:
        for index, ratio in enumerate(RATIOS):
            cells = [stages, f"{ratio:g}"]
            for kind in ("cubic", "parabolic"):
                for fir in ("no", "fir"):
                    pick = [results[(stages, kind, r, fir)][index] for r in common.ROLLOFFS]
                    cells.append(f"{max(p[1] for p in pick):.2f} / {max(p[2] for p in pick):.2f}")
                pick = [results[(stages, kind, r, "fir")][index] for r in common.ROLLOFFS]
                cells.append(f"{min(p[3] for p in pick):.1f}")
            rows.append(cells)
    print(common.table(("halfbands", "ratio", "cubic no FIR", "cubic FIR", "ISI",
                        "parabolic no FIR", "parabolic FIR", "ISI"), rows))


if __name__ == "__main__":
    main()
