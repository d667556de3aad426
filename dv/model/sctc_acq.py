#!/usr/bin/env python3
"""M-th power acquisition of suppressed-carrier SRRC BPSK and QPSK, in floating point."""

import argparse
import math
import time

import numpy as np
from scipy import fft, optimize, signal, stats

import sctc_common as common

FFT_N = 1024
BLOCKS = 16
BLOCK_CHOICES = (4, 8, 16)
BIN_HZ = 500.0e3 / FFT_N
SEARCH_BINS = 410
SUM_BINS = 412
NEIGHBOURS = 2
DOPPLER_HZ = 200.0e3
PREFILTER_STEPS = (250.0e3, 500.0e3, 1.0e6)
STOP_RATIO = 1.4
STOPBAND_DB = 60.0
PULSE_SPAN = 8
FALSE_ALARM = 0.01
TARGET_PD = 0.99
HANDOVER_BINS = 1.0
THRESH_STEP = 1.0 / 256.0
SEARCH_CLOCKS = 22241
CLOCK_HZ = 64.0e6


def prefilter_step(rate):
    """Narrowest step that passes the whole signal at any Doppler, for either roll-off."""
    need = DOPPLER_HZ + (1.0 + max(common.ROLLOFFS)) * rate / 2.0
    for step in PREFILTER_STEPS:
        if step >= need:
            return step
    raise ValueError(f"no prefilter step passes {rate} sym/s")


def step_limits():
    """Highest symbol rate of each step, the constants that the symbol word is compared with."""
    return [(step, 2.0 * (step - DOPPLER_HZ) / (1.0 + max(common.ROLLOFFS))) for step in PREFILTER_STEPS]


def lowpass(rate, passband, stopband):
    taps, beta = signal.kaiserord(STOPBAND_DB, (stopband - passband) / (rate / 2.0))
    taps |= 1
    return signal.firwin(taps, (passband + stopband) / 2.0, window=("kaiser", beta), fs=rate)


class Chain:
    """Prefilter at 8 Msps, power at a rate where it cannot fold onto the search band, low-pass
    and decimation to M x 500 ksps."""

    def __init__(self, power, step):
        self.power = power
        self.step = step
        self.fft_rate = power * 500.0e3
        need = power * (STOP_RATIO * step + 250.0e3)
        rate = common.DDC_RATE
        while rate / 2.0 >= need and rate / 2.0 >= self.fft_rate:
            rate /= 2.0
        self.power_rate = rate
        self.first_decimation = int(common.DDC_RATE / rate)
        self.second_decimation = int(rate / self.fft_rate)
        self.prefilter = lowpass(common.DDC_RATE, step, STOP_RATIO * step)
        search_edge = (SUM_BINS + 1) * BIN_HZ * power
        self.post = (lowpass(rate, search_edge, self.fft_rate - search_edge)
                     if self.second_decimation > 1 else np.ones(1))
        self.input_length = (self.first_decimation
                             * (self.second_decimation * (BLOCKS * FFT_N + len(self.post)))
                             + len(self.prefilter))

    def ratios(self, x):
        """Peak bin and peak-to-floor ratio for each row of 8 Msps samples, after 4, 8 and 16
        blocks."""
        y = signal.oaconvolve(x, self.prefilter[None, :], mode="valid", axes=1)
        y = y[:, ::self.first_decimation] ** self.power
        y = signal.oaconvolve(y, self.post[None, :], mode="valid", axes=1)
        y = y[:, ::self.second_decimation][:, :BLOCKS * FFT_N]
        spectra = np.fft.fftshift(np.fft.fft(y.reshape(len(x), BLOCKS, FFT_N), axis=2), axes=2)
        power = np.abs(spectra[:, :, FFT_N // 2 - SUM_BINS:FFT_N // 2 + SUM_BINS + 1]) ** 2
        power = np.cumsum(power, axis=1)
        peaks, ratios = [], []
        for blocks in BLOCK_CHOICES:
            peak, ratio = detect(power[:, blocks - 1, :])
            peaks.append(peak)
            ratios.append(ratio)
        return np.array(peaks).T, np.array(ratios).T, power[:, -1, :]


def detect(power):
    """rbx_acq's rule: the strongest of bins -410 to 410 against the 820 bins outside it +-2."""
    window = power[:, SUM_BINS - SEARCH_BINS:SUM_BINS + SEARCH_BINS + 1]
    index = np.argmax(window, axis=1)
    peak = window[np.arange(len(power)), index]
    centre = index + SUM_BINS - SEARCH_BINS
    near = np.zeros(len(power))
    for offset in range(-NEIGHBOURS, NEIGHBOURS + 1):
        near += power[np.arange(len(power)), centre + offset]
    floor_bins = 2 * SUM_BINS + 1 - (2 * NEIGHBOURS + 1)
    ratio = peak * floor_bins / (power.sum(axis=1) - near)
    return index - SEARCH_BINS, ratio


def seed(*values):
    return np.random.default_rng([int(round(v)) & 0xFFFFFFFF for v in values])


def shaping(rolloff, rate, length):
    """SRRC response on the FFT grid of `length` samples at 8 Msps, unit power for a stream of
    unit symbols."""
    f = np.abs(np.fft.fftfreq(length, 1.0 / common.DDC_RATE)) / rate
    low, high = (1.0 - rolloff) / 2.0, (1.0 + rolloff) / 2.0
    shape = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f < high)
    shape[edge] = 0.5 * (1.0 + np.cos(math.pi / rolloff * (f[edge] - low)))
    return np.sqrt(shape * length / np.sum(shape) * common.DDC_RATE / rate)


def received(rng, chain, modulation, rate, rolloff, carrier, ebn0_db, count):
    """count rows of SRRC symbols on the carrier plus complex noise at 8 Msps, signal power one.
    The symbol rate must divide 8 Msps."""
    length = chain.input_length
    noise = (rng.standard_normal((count, length), np.float32)
             + 1j * rng.standard_normal((count, length), np.float32))
    if modulation is None:
        return noise / np.float32(math.sqrt(2.0))
    bits, _ = common.MODULATIONS[modulation]
    per_symbol = int(round(common.DDC_RATE / rate))
    guard = PULSE_SPAN * per_symbol
    total = fft.next_fast_len(length + 2 * guard + per_symbol)
    stream = np.zeros((count, total), np.complex64)
    stream[:, ::per_symbol] = common.symbols(rng, modulation, (count, -(-total // per_symbol)))
    spectrum = np.fft.fft(stream, axis=1) * shaping(rolloff, rate, total)[None, :]
    delay = rng.uniform(0.0, per_symbol, (count, 1))
    spectrum *= np.exp(-2j * math.pi * np.fft.fftfreq(total)[None, :] * delay)
    shaped = np.fft.ifft(spectrum, axis=1)[:, guard:guard + length]
    n = np.arange(length)
    phase = 2.0 * math.pi * carrier / common.DDC_RATE * n[None, :] + rng.uniform(0, 2 * math.pi, (count, 1))
    esn0 = bits * 10.0 ** (ebn0_db / 10.0)
    sigma = math.sqrt(common.DDC_RATE / (rate * esn0) / 2.0)
    return (shaped * np.exp(1j * phase)).astype(np.complex64) + np.float32(sigma) * noise


def run(chain, modulation, rate, rolloff, carrier, ebn0_db, trials, tag, batch=16):
    peaks, ratios = [], []
    total = None
    for first in range(0, trials, batch):
        count = min(batch, trials - first)
        rng = seed(tag, chain.power, chain.step / 1e3, rate or 0, rolloff * 100,
                   carrier / 1e3 + 1000, first)
        x = received(rng, chain, modulation, rate, rolloff, carrier, ebn0_db, count)
        peak, ratio, power = chain.ratios(x)
        peaks.append(peak)
        ratios.append(ratio)
        total = power.sum(axis=0) if total is None else total + power.sum(axis=0)
    return np.concatenate(peaks), np.concatenate(ratios), total / trials


def false_alarm(shape, blocks, threshold):
    """Probability that some bin passes on noise alone, bins gamma distributed with means `shape`
    (noise floor one) and independent."""
    window = shape[SUM_BINS - SEARCH_BINS:SUM_BINS + SEARCH_BINS + 1]
    passing = stats.gamma.logsf(blocks * threshold / window, blocks)
    return -np.expm1(np.sum(np.log1p(-np.exp(passing))))


def threshold_for(shape, blocks, probability):
    value = optimize.brentq(lambda t: false_alarm(shape, blocks, t) - probability, 1.0, 100.0)
    return math.ceil(value / THRESH_STEP) * THRESH_STEP


def noise_alone(chains, trials):
    """Threshold from the mean noise spectrum (one seed set), checked on another seed set."""
    rows, thresholds = [], {}
    for key, chain in chains.items():
        _, _, mean = run(chain, None, None, 0.0, 0.0, 0.0, trials // 4, tag=11)
        shape = mean / np.mean(mean)
        _, ratios, _ = run(chain, None, None, 0.0, 0.0, 0.0, trials, tag=12)
        for column, blocks in enumerate(BLOCK_CHOICES):
            flat = threshold_for(np.ones_like(shape), blocks, FALSE_ALARM)
            value = threshold_for(shape, blocks, FALSE_ALARM)
            thresholds[key + (blocks,)] = value
            hits = int(np.sum(ratios[:, column] > value))
            low, high = common.clopper_pearson(hits, trials)
            flat_hits = int(np.sum(ratios[:, column] > flat))
            rows.append((f"M={chain.power}", f"+-{chain.step / 1e3:g}k",
                         f"{chain.power_rate / 1e6:g}", blocks,
                         f"{shape.max():.2f}", f"{flat:.3f}", f"{flat_hits / trials:.3f}",
                         f"{value:.3f}", f"0x{int(round(value / THRESH_STEP)):04X}",
                         f"{hits}/{trials}", f"{high:.4f}"))
    headers = ("power", "prefilter", "power Msps", "blocks", "peak shape", "T flat", "Pfa flat",
               "T", "THRESH", "noise hits", "Pfa <= (95%)")
    return thresholds, common.table(headers, rows)


def detection_rows(chains, thresholds, points, trials):
    rows, worst = [], {}
    for modulation, rate, rolloff, carrier, step in points:
        power = common.MODULATIONS[modulation][1]
        chain = chains[(power, step)]
        peaks, ratios, _ = run(chain, modulation, rate, rolloff, carrier, common.EBN0_DB, trials, tag=21)
        target = carrier / BIN_HZ
        right = np.abs(peaks - target) <= HANDOVER_BINS
        cells = []
        for column, blocks in enumerate(BLOCK_CHOICES):
            passed = ratios[:, column] > thresholds[(power, step, blocks)]
            hits = int(np.sum(passed & right[:, column]))
            low, _ = common.clopper_pearson(hits, trials)
            cells.append((hits, low, int(np.sum(passed & ~right[:, column]))))
            worst_key = (modulation, rate, step, blocks)
            worst[worst_key] = min(worst.get(worst_key, 1.0), low)
        line = float(np.median(ratios[:, -1]))
        rows.append((modulation, f"{rate / 1e3:g}k", rolloff, f"{carrier / 1e3:+g}k",
                     f"+-{step / 1e3:g}k", f"{line:.2f}",
                     *[f"{h / trials:.3f} ({lo:.3f})" for h, lo, _ in cells],
                     cells[-1][2]))
    headers = ("mod", "rate", "roll-off", "carrier", "prefilter", "line/floor",
               *[f"Pd {b} blocks (95% low)" for b in BLOCK_CHOICES], "wrong bin")
    return rows, headers, worst


def search_time(power, blocks):
    block = FFT_N / (power * 500.0e3)
    return blocks * block + SEARCH_CLOCKS / CLOCK_HZ


HALF_BIN_HZ = 307.5 * BIN_HZ
CARRIERS = (-DOPPLER_HZ, 0.0, HALF_BIN_HZ, DOPPLER_HZ)
LOWEST = {"bpsk": 16.0e3, "qpsk": 64.0e3}

# rates that divide 8 Msps from the lowest planned rate up, and the first rate on the
# next wider prefilter step
LIMIT_RATES = {"bpsk": (16.0e3, 8.0e6 / 400, 8.0e6 / 320, 8.0e6 / 250, 8.0e6 / 119),
               "qpsk": (8.0e6 / 60, 8.0e6 / 50, 8.0e6 / 45, 8.0e6 / 40, 8.0e6 / 36, 250.0e3,
                        8.0e6 / 19)}
LIMIT_CARRIERS = (HALF_BIN_HZ, DOPPLER_HZ)


def step_table():
    rows = []
    for power in (2, 4):
        for step, top in step_limits():
            chain = Chain(power, step)
            rows.append((f"M={power}", f"+-{step / 1e3:g}k", f"{top / 1e3:.1f}k",
                         f"{chain.power_rate / 1e6:g}", len(chain.prefilter), len(chain.post),
                         f"{chain.fft_rate / 1e6:g}"))
    return common.table(("power", "prefilter", "up to sym/s", "power Msps", "prefilter taps",
                         "low-pass taps", "FFT Msps"), rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=300, help="trials a point")
    parser.add_argument("--noise-trials", type=int, default=1000, help="noise-alone trials a chain")
    parser.add_argument("--modulation", choices=("bpsk", "qpsk"), default="qpsk")
    parser.add_argument("--limit", action="store_true",
                        help="scan the rates above the lowest planned one instead")
    args = parser.parse_args()
    started = time.time()
    modulation = args.modulation
    power = common.MODULATIONS[modulation][1]

    if args.limit:
        points = [(modulation, rate, rolloff, carrier, prefilter_step(rate))
                  for rate in LIMIT_RATES[modulation] for rolloff in common.ROLLOFFS
                  for carrier in LIMIT_CARRIERS]
    else:
        print("Prefilter steps, chosen from the symbol rate for roll-off up to 0.5")
        print(step_table())
        points = [(modulation, rate, rolloff, carrier, prefilter_step(rate))
                  for rate in (LOWEST[modulation], 250.0e3, 1.0e6)
                  for rolloff in common.ROLLOFFS for carrier in CARRIERS]
        if modulation == "qpsk":
            points += [("qpsk", 1.0e6, 0.35, carrier, PREFILTER_STEPS[0])
                       for carrier in (-DOPPLER_HZ, 0.0, DOPPLER_HZ)]
    chains = {(power, step): Chain(power, step) for step in sorted({p[4] for p in points})}

    print(f"\nNoise alone, {modulation}, threshold for a false detection in {FALSE_ALARM:.0%} of "
          f"searches (T flat: bins of equal mean, as for the carrier search)")
    thresholds, text = noise_alone(chains, args.noise_trials)
    print(text)

    print(f"\nDetection at {common.EBN0_DB} dB Eb/N0, {args.trials} trials a point, right bin within "
          f"{HANDOVER_BINS:g} bin of the carrier ({HALF_BIN_HZ / 1e3:.1f}k is half a bin off), "
          f"one-sided 95% lower bound in brackets")
    rows, headers, worst = detection_rows(chains, thresholds, points, args.trials)
    print(common.table(headers, rows))

    print(f"\nWorst one-sided 95% lower bound over roll-offs and carriers, and whether it states "
          f"{TARGET_PD} per search")
    rows = []
    for (mod, rate, step, blocks), low in sorted(worst.items(), key=lambda item: item[0][1:]):
        if step == prefilter_step(rate):
            rows.append((mod, f"{rate / 1e3:.1f}k", f"+-{step / 1e3:g}k", blocks, f"{low:.3f}",
                         "yes" if low >= TARGET_PD else "no"))
    print(common.table(("mod", "rate", "prefilter", "blocks", "worst low", f"states {TARGET_PD}"), rows))

    if not args.limit:
        print("\nSearch time, blocks x block time plus the transform and decision of the last block")
        rows = [(f"M={power}", f"{power * 0.5:g}", b, f"{FFT_N / (power * 500.0e3) * 1e3:.3f}",
                 f"{search_time(power, b) * 1e3:.2f}") for b in BLOCK_CHOICES]
        print(common.table(("power", "FFT Msps", "blocks", "block ms", "search ms"), rows))
    print(f"\nrun time {time.time() - started:.0f} s")


if __name__ == "__main__":
    main()
