#!/usr/bin/env python3
"""Regenerative turnaround delay against the sub-clock phase of the regenerated chip edge."""

import argparse
import sys

import numpy as np

CLOCK_NS = 1e3 / 64.0
ALPHA_BITS = 12
RNG_FULL = 2047
DAC_AMPLITUDE = 7372
MONITOR_AVG = 8
UPLINK_OFFSET = 144.5
IDEAL_OVERSAMPLE = 4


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


# composite code of the top-level tests: range clock of weight 2 and five components
COMPONENTS = [(np.array([1, 0]), 2), (legendre(7), 1), (legendre(11), 1), (mseq15(), 1),
              (legendre(19), 1), (legendre(23), 1)]


def chip(index):
    total = np.zeros(np.shape(index), int)
    for seq, weight in COMPONENTS:
        total = total + np.where(seq[np.mod(index, len(seq))] == 1, weight, -weight)
    return np.where(total >= 0, 1.0, -1.0)


class Code:
    """Chips from first to first + count - 1, looked up instead of recomputed."""

    def __init__(self, first, count):
        self.first = first
        self.values = chip(np.arange(first, first + count))

    def __call__(self, index):
        return self.values[index - self.first]


# step shapes, x in clocks from the edge

def cosine_step(length):
    def shape(x):
        x = np.clip(x, -length / 2, length / 2)
        return 0.5 - 0.5 * np.cos(np.pi * (x + length / 2) / length)
    return shape


def raised_cosine_step(length):
    """Integral of a raised-cosine pulse, which has nulls at every multiple of 64 MHz / length from
    twice that on."""
    def shape(x):
        x = np.clip(x, -length / 2, length / 2)
        return 0.5 + x / length + np.sin(2 * np.pi * x / length) / (2 * np.pi)
    return shape


class Shape:
    """A step spread over length clocks, or the one-sample edge of rbx_rgen when length is 0. With
    phases set, the step comes from a table of that many phases a clock, words of width bits with
    linear interpolation between phases."""

    def __init__(self, name, length, step=None, phases=None, width=None):
        self.name = name
        self.length = length
        self.step = step
        self.phases = phases
        self.width = width
        if phases:
            grid = np.arange(-length // 2 * phases, length // 2 * phases + 1) / phases
            self.table = np.round(step(grid) * 2**width) / 2**width

    def value(self, x):
        if not self.phases:
            return self.step(x)
        pos = (np.clip(x, -self.length / 2, self.length / 2) + self.length / 2) * self.phases
        index = np.minimum(np.floor(pos).astype(int), len(self.table) - 2)
        frac = pos - index
        return self.table[index] + frac * (self.table[index + 1] - self.table[index])

    @property
    def delay(self):
        return 0.5 if self.length == 0 else 0.0


def edge_times(count, clocks_per_chip, arrival):
    return 64.0 + clocks_per_chip * np.arange(count) + arrival


def regenerate(shape, edges, values, length):
    """rng_data at 64 MHz: values[k] is the chip that starts at edges[k]."""
    n = np.arange(length)
    start = np.searchsorted(edges, n, side="right") - 1
    rng = np.where(start >= 0, values[np.maximum(start, 0)], values[0]).astype(float)
    if shape.length == 0:
        # The mean over the clock that ends at n, alpha = n - edge truncated to 2^-12.
        clock = np.ceil(edges).astype(int)
        alpha = np.floor((clock - edges) * 2**ALPHA_BITS) / 2**ALPHA_BITS
        old = np.concatenate([[values[0]], values[:-1]])
        inside = (clock < length) & (values != old)
        rng[clock[inside]] = values[inside] * (2 * alpha[inside] - 1)
    else:
        # The table sees the edge position to 2^-12 clock, as alpha gives it.
        half = shape.length // 2
        old = np.concatenate([[values[0]], values[:-1]])
        alpha = np.floor((np.ceil(edges) - edges) * 2**ALPHA_BITS) / 2**ALPHA_BITS
        for offset in range(-half, half + 1):
            clock = np.ceil(edges).astype(int) + offset
            inside = (clock >= 0) & (clock < length)
            step = shape.value(offset + alpha)
            rng[clock[inside]] = (old + (values - old) * step)[inside]
    return np.round(rng * RNG_FULL)


def dac_word(rng, index_rad, carrier, image=True):
    """DAC word of rbx_dlmod for carrier phase (cycles) at clock zero, or its analytic form."""
    k_r = np.round(index_rad * 512)
    phase = 2 * np.pi * (carrier + np.arange(len(rng)) / 4) + k_r / 512 * rng / RNG_FULL
    if not image:
        return DAC_AMPLITUDE * np.exp(1j * phase)
    return np.round(DAC_AMPLITUDE * np.cos(phase))


def monitor(dac):
    """Phase in cycles of rbx_dac_monitor, centred 7 samples back."""
    n = np.arange(len(dac))
    mixed = dac * np.exp(-0.5j * np.pi * n)
    for _ in range(2):
        total = np.cumsum(mixed)
        mixed = total - np.concatenate([np.zeros(MONITOR_AVG), total[:-MONITOR_AVG]])
    return np.unwrap(np.angle(mixed)) / (2 * np.pi), MONITOR_AVG - 1


def ideal_phase(dac):
    """Phase of the fs/4 zone, 16 MHz either side of the carrier, at IDEAL_OVERSAMPLE x 64 Msps."""
    n = np.arange(len(dac))
    size = 1 << int(np.ceil(np.log2(len(dac))))
    spectrum = np.fft.fft(dac * np.exp(-0.5j * np.pi * n), size)
    freq = np.fft.fftfreq(size)
    spectrum[np.abs(freq) >= 0.25] = 0.0
    pad = np.zeros(size * IDEAL_OVERSAMPLE, complex)
    pad[: size // 2] = spectrum[: size // 2]
    pad[-size // 2:] = spectrum[-size // 2:]
    vector = np.fft.ifft(pad)[: len(dac) * IDEAL_OVERSAMPLE]
    return np.unwrap(np.angle(vector)) / (2 * np.pi)


class TestbenchDelay:
    """rng_measure_delay_now on a recording: up is the uplink code phase at each clock and down the
    demodulated downlink phase in cycles."""

    def __init__(self, up, down, clocks_per_chip, first, last):
        self.code = Code(int(np.floor(up.min())) - 2, int(np.ceil(np.ptp(up))) + 4)
        self.up = up
        self.down = down - down.mean()
        self.chip_clocks = clocks_per_chip
        self.n = np.arange(first, last)

    def up_phase(self, t):
        whole = np.floor(t).astype(int)
        return self.up[whole] + (t - whole) * (self.up[whole + 1] - self.up[whole])

    def up_value(self, lag):
        early = self.up_phase(self.n - lag - 0.5)
        late = self.up_phase(self.n - lag + 0.5)
        edge = np.floor(late).astype(np.int64)
        same = np.floor(early).astype(np.int64) == edge
        frac = (late - edge) / (late - early)
        now, before = self.code(edge), self.code(edge - 1)
        return np.where(same, now, frac * now + (1 - frac) * before)

    def correlate(self, lag):
        return np.sum(self.down[self.n] * self.up_value(lag))

    def remove_offset(self, lag):
        u = self.up_value(lag)
        m = self.down[self.n]
        count, sum_u, sum_m = len(u), u.sum(), m.sum()
        sum_uu, sum_um = (u * u).sum(), (u * m).sum()
        self.down = self.down - (sum_m * sum_uu - sum_u * sum_um) / (count * sum_uu - sum_u * sum_u)

    def zero(self, lag0, lag1):
        half = self.chip_clocks / 4

        def early_late(lag):
            return self.correlate(lag + half) - self.correlate(lag - half)

        d0, d1 = early_late(lag0), early_late(lag1)
        return lag0 if d1 == d0 else lag0 - d0 * (lag1 - lag0) / (d1 - d0)

    def measure(self, expect):
        # The coarse search keeps the grid and stride of the testbench, over a few steps only.
        step = max(int(self.chip_clocks / 8), 1)
        stride = max(int(self.chip_clocks / 2) + 1, step)
        full = self.n
        self.n = full[::stride]
        lags = step * np.arange(max(int(expect) // step - 3, 0), int(expect) // step + 4)
        best = lags[np.argmax([self.correlate(lag) for lag in lags])]
        self.n = full
        self.remove_offset(best)
        total = self.zero(best - 0.5 * step, best + 0.5 * step)
        self.remove_offset(total)
        return self.zero(total - 0.5, total + 0.5)


def ideal_delay(phase, edges, values, expect, clocks_per_chip):
    """Zero of the early-minus-late of the phase against the code in continuous time."""
    rate = IDEAL_OVERSAMPLE
    t = np.arange(len(phase)) / rate
    start = np.searchsorted(edges, t - expect, side="right") - 1
    code = np.where(start >= 0, values[np.maximum(start, 0)], values[0])
    inner = (t > edges[4]) & (t < edges[-4])
    u, m = code[inner], phase[inner]
    count, sum_u, sum_m, sum_uu = len(u), u.sum(), m.sum(), (u * u).sum()
    phase = phase - (sum_m * sum_uu - sum_u * (u * m).sum()) / (count * sum_uu - sum_u**2)
    integral = np.concatenate([[0.0], np.cumsum(0.5 * (phase[1:] + phase[:-1]))]) / rate

    def area(t):
        pos = t * rate
        whole = np.floor(pos).astype(int)
        frac = pos - whole
        slope = phase[whole + 1] - phase[whole]
        return integral[whole] + (phase[whole] * frac + 0.5 * slope * frac * frac) / rate

    # Only the transitions count, so the ends of the record add no edge of their own.
    change = np.nonzero(values[1:] != values[:-1])[0] + 1
    change = change[(change > 4) & (change < len(edges) - 4)]
    weight = values[change - 1] - values[change]
    half = clocks_per_chip / 4

    def early_late(lag):
        window = area(edges[change] + lag + half) - area(edges[change] + lag - half)
        return np.sum(weight * window)

    low, high = expect - 2.0, expect + 2.0
    f_low, f_high = early_late(low), early_late(high)
    for _ in range(40):
        mid = 0.5 * (low + high)
        f_mid = early_late(mid)
        if (f_mid > 0) == (f_low > 0):
            low, f_low = mid, f_mid
        else:
            high, f_high = mid, f_mid
    if f_high == f_low:
        return 0.5 * (low + high)
    return low - (high - low) * f_low / (f_high - f_low)


def delay_errors(shape, index_rad, clocks_per_chip, chips, arrival, carrier, image=True):
    """Delay error in clocks at the DAC monitor and in the ideal receiver."""
    length = int(64 + clocks_per_chip * (chips + 1))
    edges = edge_times(chips + 1, clocks_per_chip, arrival)
    values = chip(np.arange(chips + 1))
    rng = regenerate(shape, edges, values, length)
    dac = dac_word(rng, index_rad, carrier, image)

    down, monitor_lag = monitor(dac)
    up = (np.arange(length) - (edges[0] - UPLINK_OFFSET)) / clocks_per_chip
    expect = UPLINK_OFFSET + monitor_lag + shape.delay
    # The sums start and end in mid-chip and on equal chips, so that the ends of the short record
    # add no bias of their own.
    middle = monitor_lag + clocks_per_chip / 2
    first = np.argmax(edges + middle > expect + clocks_per_chip / 4 + 4)
    last = max(k for k in range(len(edges) - 8, len(edges) - 2) if values[k] == values[first])
    bench = TestbenchDelay(up, down, clocks_per_chip, int(edges[first] + middle),
                           int(edges[last] + middle))
    tb_error = bench.measure(expect) - expect

    phase = ideal_phase(dac)
    ideal_error = ideal_delay(phase, edges, values, shape.delay, clocks_per_chip) - shape.delay
    return tb_error, ideal_error


def shapes(phases, width):
    return [
        Shape("one sample (present)", 0),
        Shape("cosine, L = 8", 8, cosine_step(8)),
        Shape("raised cosine, L = 8", 8, raised_cosine_step(8)),
        Shape("raised cosine, L = 12", 12, raised_cosine_step(12)),
        Shape(f"raised cosine, L = 12, table {phases} x {width}", 12, raised_cosine_step(12),
              phases, width),
    ]


def table_error(shape, phases, width):
    """Largest shift of an edge in ns over every alpha, from the table alone and with rng_data
    rounded as well. A correlating receiver sees the sum of the sample errors as a shift."""
    alpha = np.arange(2**ALPHA_BITS) / 2**ALPHA_BITS
    half = shape.length // 2
    x = np.arange(-half, half + 1)[None, :] + alpha[:, None]
    exact = shape.step(x)
    table = Shape("", shape.length, shape.step, phases, width)
    value = np.round(table.value(x) * 2**width) / 2**width
    output = (np.round(RNG_FULL * (2 * value - 1)) / RNG_FULL + 1) / 2
    alone = np.abs((value - exact).sum(axis=1)).max()
    rounded = np.abs((output - exact).sum(axis=1)).max()
    return alone * CLOCK_NS, rounded * CLOCK_NS


def print_grid(candidates, args, chips):
    arrivals = np.arange(args.arrivals) / args.arrivals
    carriers = 0.5 * np.arange(args.carriers) / args.carriers
    signal = "analytic signal" if args.no_image else "real DAC word"
    print(f"{64e3 / args.chip_clocks:.0f} kchip/s, {chips} chips, {args.arrivals} arrival phases x "
          f"{args.carriers} carrier phases, {signal}; delay error in ns (min, max, range)")
    print(f"{'edge':40s} {'index':>5s}   {'DAC monitor and testbench':>25s}   "
          f"{'ideal receiver':>23s}")
    for shape in candidates:
        for index_rad in args.indices:
            tb = np.zeros((len(arrivals), len(carriers)))
            ideal = np.zeros_like(tb)
            for a, arrival in enumerate(arrivals):
                for c, carrier in enumerate(carriers):
                    tb[a, c], ideal[a, c] = delay_errors(shape, index_rad, args.chip_clocks, chips,
                                                         arrival, carrier, not args.no_image)
            # A phase that slipped a cycle at an edge puts the correlation peak chips away.
            cells = []
            for errors in (tb, ideal):
                slipped = np.abs(errors) > 1.0
                good = errors[~slipped] * CLOCK_NS
                cell = f"{good.min():+7.3f} {good.max():+7.3f} {np.ptp(good):7.3f}"
                cells.append(cell + (f" ({slipped.sum()} slipped)" if slipped.any() else ""))
            print(f"{shape.name:40s} {index_rad:5.1f}   {cells[0]:>25s}     {cells[1]}")
            sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--chip-clocks", type=int, default=32,
                        help="clocks a chip, 32 for 2 Mchip/s")
    parser.add_argument("--chips", type=int, default=0,
                        help="chips in a record (default 4096 clocks, at least 64 chips)")
    parser.add_argument("--arrivals", type=int, default=16, help="arrival phases over one clock")
    parser.add_argument("--carriers", type=int, default=16, help="carrier phases over half a cycle")
    parser.add_argument("--phases", type=int, default=16, help="table phases a clock")
    parser.add_argument("--width", type=int, default=14, help="table fraction bits")
    parser.add_argument("--indices", type=float, nargs="+", default=[0.1, 0.7, 1.5],
                        help="ranging indices in rad")
    parser.add_argument("--no-image", action="store_true", help="analytic DAC signal, no image")
    parser.add_argument("--shapes", default="", help="shape numbers, comma-separated (default all)")
    parser.add_argument("--table", action="store_true", help="table and rounding errors only")
    args = parser.parse_args()
    candidates = shapes(args.phases, args.width)
    if args.shapes:
        candidates = [candidates[int(k)] for k in args.shapes.split(",")]

    if args.table:
        print("edge shift from the table and the rounding of rng_data, largest over alpha, ns")
        print(f"{'edge':24s} {'phases':>6s} {'bits':>4s} {'table':>7s} {'with rng_data':>14s}")
        for shape in [s for s in candidates if s.length and not s.phases]:
            for phases in (4, 16, 64):
                for width in (12, 14, 16):
                    alone, rounded = table_error(shape, phases, width)
                    print(f"{shape.name:24s} {phases:6d} {width:4d} {alone:7.4f} {rounded:14.4f}")
        return

    chips = args.chips or max(4096 // args.chip_clocks, 64)
    print_grid(candidates, args, chips)


if __name__ == "__main__":
    main()
