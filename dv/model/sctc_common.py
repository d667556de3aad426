"""Shared pieces of the suppressed-carrier telecommand model."""

import math

import numpy as np
from scipy import special, stats

DDC_RATE = 8.0e6
TARGET_BER = 1.0e-3
TARGET_LOSS_DB = 0.5
EBN0_DB = 6.8
ROLLOFFS = (0.35, 0.5)

# bits per symbol and the power that removes the modulation
MODULATIONS = {"bpsk": (1, 2), "qpsk": (2, 4)}


def srrc(rolloff, samples_per_symbol, span):
    """Square-root raised cosine over +-span symbols, scaled so that the sum of squares is
    samples_per_symbol (unit power for a unit symbol stream)."""
    t = np.arange(-span * samples_per_symbol, span * samples_per_symbol + 1) / samples_per_symbol
    return srrc_at(rolloff, t) * math.sqrt(samples_per_symbol / np.sum(srrc_at(rolloff, t) ** 2))


def srrc_at(rolloff, t):
    """Unit-energy SRRC pulse of a one-symbol period at times t in symbols."""
    t = np.asarray(t, dtype=float)
    a = rolloff
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * a)) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1.0 - a + 4.0 * a / math.pi
    out[edge] = a / math.sqrt(2.0) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * a))
                                      + (1 - 2 / math.pi) * math.cos(math.pi / (4 * a)))
    x = t[rest]
    out[rest] = ((np.sin(math.pi * x * (1 - a)) + 4 * a * x * np.cos(math.pi * x * (1 + a)))
                 / (math.pi * x * (1 - (4 * a * x) ** 2)))
    return out


def rc_at(rolloff, t):
    """Raised-cosine pulse, one at t = 0, times in symbols."""
    t = np.asarray(t, dtype=float)
    a = rolloff
    denom = 1.0 - (2.0 * a * t) ** 2
    near = np.abs(denom) < 1e-9
    out = np.sinc(t) * np.cos(math.pi * a * t) / np.where(near, 1.0, denom)
    out[near] = math.pi / 4.0 * np.sinc(1.0 / (2.0 * a))
    return out


def bpsk_ber(ebn0_db):
    return 0.5 * special.erfc(np.sqrt(10.0 ** (np.asarray(ebn0_db) / 10.0)))


def ebn0_for_ber(ber):
    return 10.0 * math.log10(special.erfcinv(2.0 * ber) ** 2)


def clopper_pearson(successes, trials, level=0.95):
    """One-sided lower and upper bounds on a probability at `level`."""
    alpha = 1.0 - level
    low = 0.0 if successes == 0 else stats.beta.ppf(alpha, successes, trials - successes + 1)
    high = 1.0 if successes == trials else stats.beta.ppf(1 - alpha, successes + 1, trials - successes)
    return float(low), float(high)


def symbols(rng, modulation, shape):
    if modulation == "bpsk":
        return np.where(rng.random(shape) < 0.5, -1.0, 1.0).astype(complex)
    i = np.where(rng.random(shape) < 0.5, -1.0, 1.0)
    q = np.where(rng.random(shape) < 0.5, -1.0, 1.0)
    return (i + 1j * q) / math.sqrt(2.0)


def table(headers, rows):
    """Plain text table with right-aligned columns."""
    cells = [[str(h) for h in headers]] + [[str(c) for c in row] for row in rows]
    widths = [max(len(r[k]) for r in cells) for k in range(len(headers))]
    lines = ["  ".join(c.rjust(w) for c, w in zip(r, widths)) for r in cells]
    lines.insert(1, "  ".join("-" * w for w in widths))
    return "\n".join(lines)
