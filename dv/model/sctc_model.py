#!/usr/bin/env python3
"""Theory curves and loop jitter of the suppressed-carrier telecommand demodulator."""

import argparse
import math

import numpy as np
from scipy import optimize, signal, special

import sctc_common as common
from tcd_bench_cases import max_errors, poisson_interval

RATES = {"bpsk": (16.0e3, 20.0e3, 250.0e3, 1.0e6), "qpsk": (180.0e3, 250.0e3, 1.0e6)}
COSTAS_FRACTION = 0.005
GARDNER_FRACTIONS = (0.001, 0.002, 0.005)
DAMPING = 0.7071
RAMP_HZ_PER_S = 10.0e3
SYMBOL_OFFSET_PPM = 200.0
HANDOVER_HZ = 500.0e3 / 1024
DETECTOR_SYMBOLS = 400000
GARDNER_SYMBOLS = 200000
OVERSAMPLE = 16
PULSE_SPAN = 8
QUADRATURE = 16
ISI_PATTERNS = 1024


def q(x):
    return 0.5 * special.erfc(x / math.sqrt(2.0))


def gray_qpsk_ber(ebn0_db):
    """Bit error rate of Gray QPSK, one rail of BPSK at the same Eb/N0."""
    return common.bpsk_ber(ebn0_db)


def paired_estimate(bits, dut_only, ideal_only, ebn0_db):
    """The bench's paired estimate: theory plus the difference of the bits that only one of the
    demodulator and the ideal detector got wrong, and its one-sided 95% upper bound."""
    theory = float(common.bpsk_ber(ebn0_db))
    ber = theory + (dut_only - ideal_only) / bits
    upper = theory + poisson_interval(dut_only)[2] / bits
    return ber, upper, ebn0_db - common.ebn0_for_ber(ber), ebn0_db - common.ebn0_for_ber(upper)


def theory_report():
    print("Coherent BPSK and Gray QPSK, bit error rate against Eb/N0 (the two are equal per bit)")
    rows = [(f"{e:.1f}", f"{float(common.bpsk_ber(e)):.3e}", f"{float(gray_qpsk_ber(e)):.3e}")
            for e in np.arange(0.0, 10.5, 1.0)]
    print(common.table(("Eb/N0 dB", "BPSK", "Gray QPSK"), rows))
    point = common.ebn0_for_ber(common.TARGET_BER)
    test = point + common.TARGET_LOSS_DB
    print(f"Eb/N0 at BER {common.TARGET_BER:.0e}: {point:.4f} dB for both; "
          f"test point at the loss target {test:.4f} dB, ideal BER there "
          f"{float(common.bpsk_ber(test)):.4e}")

    theory = float(common.bpsk_ber(test))
    rows = []
    for dut_only in (0, 2, 5, 10):
        need = (poisson_interval(dut_only)[2]) / (common.TARGET_BER - theory)
        plain = max_errors(math.ceil(need))
        rows.append((dut_only, f"{math.ceil(need):,}", plain))
    print(f"\nBits for a one-sided 95% bound under {common.TARGET_BER:.0e} at {test:.2f} dB with the "
          f"paired estimate, against the bits that only the demodulator got wrong (a plain count "
          f"of as many bits passes with at most the errors shown)")
    print(common.table(("demodulator-only errors", "paired bits", "plain-count errors"), rows))
    ber, upper, loss, loss_upper = paired_estimate(20000, 3, 2, test)
    print(f"example: 20,000 bits at {test:.2f} dB, 3 demodulator-only and 2 ideal-only errors give "
          f"BER {ber:.3e} (loss {loss:.3f} dB), upper bound {upper:.3e} ({loss_upper:.3f} dB)")


def costas_detector(modulation, ebn0_db, rng):
    """Slope at zero phase error and error variance of the decision-directed detector, per unit
    symbol amplitude, from symbol-instant samples with exact timing."""
    bits, _ = common.MODULATIONS[modulation]
    esn0 = bits * 10.0 ** (ebn0_db / 10.0)
    sigma = math.sqrt(1.0 / (2.0 * esn0))
    a = common.symbols(rng, modulation, DETECTOR_SYMBOLS)
    noise = sigma * (rng.standard_normal(DETECTOR_SYMBOLS) + 1j * rng.standard_normal(DETECTOR_SYMBOLS))

    def error(phase):
        z = a * np.exp(1j * phase) + noise
        if modulation == "bpsk":
            return np.sign(z.real) * z.imag
        return (np.sign(z.real) * z.imag - np.sign(z.imag) * z.real) / math.sqrt(2.0)

    step = 0.02
    slope = (np.mean(error(step)) - np.mean(error(-step))) / (2.0 * step)
    return slope, float(np.var(error(0.0))), esn0


def phase_variance(slope, variance, fraction):
    """Loop phase variance for a detector updated once a symbol, B_L T = fraction."""
    return 2.0 * fraction * variance / slope**2


def gardner_detector(modulation, rolloff, ebn0_db, rng):
    """Slope (per symbol of timing error) and variance of the Gardner detector at zero error, on
    the matched-filter output of SRRC symbols in white noise, one-sample offsets of 1/16 symbol.
    BPSK uses the in-phase rail alone, since the quadrature rail holds only noise in lock."""
    bits, _ = common.MODULATIONS[modulation]
    esn0 = bits * 10.0 ** (ebn0_db / 10.0)
    pulse = common.srrc(rolloff, OVERSAMPLE, PULSE_SPAN)
    a = common.symbols(rng, modulation, GARDNER_SYMBOLS)
    stream = np.zeros(GARDNER_SYMBOLS * OVERSAMPLE, complex)
    stream[::OVERSAMPLE] = a
    sigma = math.sqrt(OVERSAMPLE / esn0 / 2.0)
    received = signal.fftconvolve(stream, pulse)
    received = received + sigma * (rng.standard_normal(len(received))
                                   + 1j * rng.standard_normal(len(received)))
    y = signal.fftconvolve(received, pulse) / OVERSAMPLE
    delay = len(pulse) - 1
    first = 2 * PULSE_SPAN + 2
    count = GARDNER_SYMBOLS - 2 * first

    def error(offset):
        k = np.arange(first, first + count)
        now = y[delay + k * OVERSAMPLE + offset]
        before = y[delay + (k - 1) * OVERSAMPLE + offset]
        middle = y[delay + k * OVERSAMPLE - OVERSAMPLE // 2 + offset]
        if modulation == "bpsk":
            return middle.real * (before.real - now.real)
        return np.real(np.conj(middle) * (before - now))

    slope = (np.mean(error(1)) - np.mean(error(-1))) / (2.0 / OVERSAMPLE)
    return slope, float(np.var(error(0)))


def average_ber(modulation, rolloff, ebn0_db, phase_rms, timing_rms, rng_seed=5):
    """BER with a Gaussian phase error and a Gaussian timing error (symbols) at the matched-filter
    output, averaged over both and over the intersymbol interference of random neighbours."""
    bits, _ = common.MODULATIONS[modulation]
    esn0 = bits * 10.0 ** (ebn0_db / 10.0)
    sigma = math.sqrt(1.0 / (2.0 * esn0))
    nodes, weights = np.polynomial.hermite_e.hermegauss(QUADRATURE)
    weights = weights / weights.sum()
    rng = np.random.default_rng(rng_seed)
    neighbours = np.array([k for k in range(-PULSE_SPAN, PULSE_SPAN + 1) if k])
    data = common.symbols(rng, modulation, (ISI_PATTERNS, len(neighbours)))
    centre = common.symbols(rng, modulation, ISI_PATTERNS)
    total = 0.0
    timing_nodes = zip(nodes, weights) if timing_rms else [(0.0, 1.0)]
    for tn, tw in timing_nodes:
        eps = tn * timing_rms
        z0 = centre * common.rc_at(rolloff, np.array([eps]))[0] + data @ common.rc_at(rolloff, eps - neighbours)
        for pn, pw in (zip(nodes, weights) if phase_rms else [(0.0, 1.0)]):
            z = z0 * np.exp(1j * pn * phase_rms)
            errors = q(z.real * np.sign(centre.real) / sigma)
            if modulation == "qpsk":
                errors = 0.5 * (errors + q(z.imag * np.sign(centre.imag) / sigma))
            total += tw * pw * float(np.mean(errors))
    return total


def loss_db(modulation, rolloff, phase_rms, timing_rms):
    point = common.ebn0_for_ber(common.TARGET_BER)
    if phase_rms == 0.0 and timing_rms == 0.0:
        return 0.0
    target = math.log(common.TARGET_BER)
    needed = optimize.brentq(
        lambda e: math.log(average_ber(modulation, rolloff, e, phase_rms, timing_rms)) - target,
        point - 0.5, point + 3.0, xtol=1e-4)
    return needed - point


def loop_report():
    print(f"\nDecision-directed Costas detector at {common.EBN0_DB} dB Eb/N0, exact timing, "
          f"{DETECTOR_SYMBOLS:,} symbols; squaring loss S_L from sigma^2 = B_L T / (S_L Es/N0)")
    rng = np.random.default_rng(31)
    rows, costas = [], {}
    for modulation in ("bpsk", "qpsk"):
        slope, variance, esn0 = costas_detector(modulation, common.EBN0_DB, rng)
        var = phase_variance(slope, variance, COSTAS_FRACTION)
        squaring = COSTAS_FRACTION / (var * esn0)
        costas[modulation] = math.sqrt(var)
        pe = q(math.sqrt(2.0 * esn0))
        rows.append((modulation, f"{10 * math.log10(esn0):.2f}", f"{slope:.4f}", f"{variance:.4f}",
                     f"{10 * math.log10(squaring):.3f}",
                     f"{10 * math.log10((1 - 2 * pe) ** 2):.3f}" if modulation == "bpsk" else "",
                     f"{math.sqrt(var) * 1e3:.1f}", f"{math.degrees(math.sqrt(var)):.2f}"))
    print(common.table(("mod", "Es/N0 dB", "slope", "error var", "S_L dB", "(1-2Pe)^2 dB",
                        f"mrad at B_L T {COSTAS_FRACTION}", "deg"), rows))

    print(f"\nGardner detector at {common.EBN0_DB} dB Eb/N0 on the matched-filter output, "
          f"{GARDNER_SYMBOLS:,} symbols; timing jitter in symbols at B_L T of "
          + ", ".join(f"{f}" for f in GARDNER_FRACTIONS))
    rows, gardner = [], {}
    for modulation in ("bpsk", "qpsk"):
        for rolloff in common.ROLLOFFS:
            slope, variance = gardner_detector(modulation, rolloff, common.EBN0_DB, rng)
            jitter = [math.sqrt(2.0 * f * variance / slope**2) for f in GARDNER_FRACTIONS]
            gardner[(modulation, rolloff)] = jitter
            rows.append((modulation, rolloff, f"{slope:.4f}", f"{variance:.4f}",
                         *[f"{j:.4f}" for j in jitter]))
    print(common.table(("mod", "roll-off", "slope", "error var",
                        *[f"rms at {f}" for f in GARDNER_FRACTIONS]), rows))

    print(f"\nLoss at BER {common.TARGET_BER:.0e} from the jitter, Costas at B_L T {COSTAS_FRACTION}, "
          f"Gardner at each B_L T, both Gaussian and independent")
    rows = []
    for modulation in ("bpsk", "qpsk"):
        for rolloff in common.ROLLOFFS:
            phase = costas[modulation]
            jitter = gardner[(modulation, rolloff)]
            rows.append((modulation, rolloff, f"{loss_db(modulation, rolloff, phase, 0.0):.3f}",
                         *[f"{loss_db(modulation, rolloff, 0.0, j):.3f}" for j in jitter],
                         *[f"{loss_db(modulation, rolloff, phase, j):.3f}" for j in jitter]))
    print(common.table(("mod", "roll-off", "Costas alone",
                        *[f"timing {f}" for f in GARDNER_FRACTIONS],
                        *[f"both {f}" for f in GARDNER_FRACTIONS]), rows))


def range_report():
    wn_per_bl = 8.0 * DAMPING / (1.0 + 4.0 * DAMPING**2)
    print(f"\nLoop ranges in Hz. Costas B_L at {COSTAS_FRACTION:.1%} of the symbol rate; lock-in and "
          f"ramp error of a second-order loop of damping {DAMPING} for comparison (the planned "
          f"third-order loop has no steady ramp error); FLL range +-Rs / (2M); acquisition hand-over "
          f"error at most {HANDOVER_HZ:.1f} Hz; timing pull-in +-{SYMBOL_OFFSET_PPM:g} ppm")
    rows = []
    for modulation, rates in RATES.items():
        power = common.MODULATIONS[modulation][1]
        for rate in rates:
            bl = COSTAS_FRACTION * rate
            wn = wn_per_bl * bl
            rows.append((modulation, f"{rate / 1e3:g}k", f"{bl:g}", f"{wn / (2 * math.pi):.1f}",
                         f"{2 * DAMPING * wn / (2 * math.pi):.1f}",
                         f"{2 * math.pi * RAMP_HZ_PER_S / wn**2:.3f}",
                         f"{rate / (2 * power):g}", f"{SYMBOL_OFFSET_PPM * 1e-6 * rate:g}",
                         f"{0.001 * rate:g}"))
    print(common.table(("mod", "rate", "Costas B_L Hz", "f_n Hz", "lock-in Hz", "ramp rad (2nd)",
                        "FLL +-Hz", "timing +-Hz", "Gardner B_L Hz at 0.1%"), rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", choices=("theory", "loops", "all"), default="all")
    args = parser.parse_args()
    if args.part in ("theory", "all"):
        theory_report()
    if args.part in ("loops", "all"):
        loop_report()
        range_report()


if __name__ == "__main__":
    main()
