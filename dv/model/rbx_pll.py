"""Carrier loop theory: register words, discrete noise bandwidth and expected phase error."""

import math

import numpy as np
from scipy import signal

CLOCK_HZ = 64.0e6
STROBE_DIV = 8
SAMPLE_HZ = CLOCK_HZ / STROBE_DIV
NCO_BITS = 40
APPLY_LATENCY = 48
ERR_FRAC = 16
LOOP_A = 1.1
LOOP_B = 2.4
LOOP_BL_PER_W0 = 0.7845

# radians per second of NCO frequency for one frequency-word LSB
NCO_GAIN = 2.0 * math.pi * CLOCK_HZ / 2.0**NCO_BITS


def dump_period(d):
    return 2**d / SAMPLE_HZ


def loop_gains(bandwidth_hz, d):
    """Ideal K1, K2, K3 in frequency-word LSB per radian."""
    w0 = bandwidth_hz / LOOP_BL_PER_W0
    period = dump_period(d)
    k1 = LOOP_B * w0 / NCO_GAIN
    k2 = LOOP_A * w0**2 * period / NCO_GAIN
    k3 = w0**3 * period**2 / NCO_GAIN
    return k1, k2, k3


def round_half_even(x):
    return int(np.round(x))


def coefficient_word(gain):
    """Mantissa and shift word for a gain, K = m 2^(16 - s)."""
    k = gain * 2.0**-ERR_FRAC
    shift = int(math.floor(math.log2(65535.0 / k)))
    shift = min(max(shift, 0), 63)
    mantissa = round_half_even(k * 2.0**shift)
    mantissa = min(mantissa, 65535)
    return (shift << 16) | mantissa


def word_gain(word):
    mantissa = word & 0xFFFF
    shift = (word >> 16) & 0x3F
    return mantissa * 2.0 ** (ERR_FRAC - shift)


def coefficient_words(bandwidth_hz, d):
    return tuple(coefficient_word(k) for k in loop_gains(bandwidth_hz, d))


def freq_word(offset_hz):
    return round_half_even(offset_hz / CLOCK_HZ * 2.0**NCO_BITS)


def loop_response(gains, d, delay_clocks, dumps=None, gain_scale=1.0):
    """Phase at every 8 Msps sample after a unit phase-error impulse on dump 0.

    The loop is closed and linear. Dump k averages the error over its 2^d samples, the filter
    runs in the order word, f, r, and the word reaches the NCO delay_clocks after the last
    sample of the dump. Phase is in radians of NCO phase, sampled at each strobe.
    """
    k1, k2, k3 = (g * gain_scale for g in gains)
    length = 2**d
    if dumps is None:
        dumps = int(40.0 / (dump_period(d) * max(k1 * NCO_GAIN / LOOP_B, 1.0))) + 200
        dumps = max(dumps, 2000)
    samples = dumps * length
    # NCO phase increment per clock for one word LSB, in radians
    per_clock = 2.0 * math.pi / 2.0**NCO_BITS
    phase = np.zeros(samples + 1)
    freq = 0.0
    rate = 0.0
    word = 0.0
    # pending words: (sample interval it lands in, clocks of that interval under the old word, word)
    pending = []
    current_phase = 0.0
    sample = 0
    for dump in range(dumps):
        error_sum = 0.0
        for _ in range(length):
            phase[sample] = current_phase
            error_sum += -current_phase
            # advance one strobe interval (8 clocks), switching word where it applies
            clocks_left = STROBE_DIV
            step = 0.0
            while pending and pending[0][0] == sample:
                _, split, new_word = pending.pop(0)
                step += word * split * per_clock
                clocks_left -= split
                word = new_word
            step += word * clocks_left * per_clock
            current_phase += step
            sample += 1
        error = error_sum / length + (1.0 if dump == 0 else 0.0)
        new_word = freq + k1 * error
        freq = freq + k2 * error + rate
        rate = rate + k3 * error
        # last sample of the dump is sample - 1; its strobe clock plus the delay
        apply_clock = (sample - 1) * STROBE_DIV + delay_clocks
        apply_sample = apply_clock // STROBE_DIV
        split = apply_clock - apply_sample * STROBE_DIV
        pending.append((apply_sample, split, new_word))
    phase[samples] = current_phase
    return phase[:samples]


def noise_bandwidth(gains, d, delay_clocks, gain_scale=1.0):
    """One-sided loop noise bandwidth B_L (Hz) seen at the 8 Msps samples.

    A detector noise of variance s2 per dump gives a phase variance s2 sum(g^2) / 2^d averaged over
    the samples of a dump, and s2 = N0 / (2 C T), so B_L = sum(g^2) / (2 T 2^d).
    """
    response = loop_response(gains, d, delay_clocks, gain_scale=gain_scale)
    length = 2**d
    return float(np.sum(response**2) / (2.0 * dump_period(d) * length))


def cn0_for_loop_snr(bandwidth_hz, loop_snr_db):
    return loop_snr_db + 10.0 * math.log10(bandwidth_hz)


def estimator_spread(gains, d, delay_clocks, samples):
    """Relative standard deviation of an RMS estimate over `samples` strobes.

    The phase is Gaussian with the autocorrelation of the loop response, so the variance of the
    mean-square estimate is 2 sigma^4 / N sum_k rho(k)^2, and the RMS spread is half that relative.
    """
    response = loop_response(gains, d, delay_clocks)
    length = 2**d
    # autocorrelation averaged over the position within a dump
    corr = signal.correlate(response, response, mode="full", method="fft") / length
    corr = corr / corr[len(response) - 1]
    rho2 = float(np.sum(corr**2))
    rel_var_ms = 2.0 * rho2 / samples
    return 0.5 * math.sqrt(rel_var_ms)
