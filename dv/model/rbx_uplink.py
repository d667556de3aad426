"""NumPy model of the uplink generator, the bench sample path and the reference loop.

It follows the testbench models operation for operation in double precision, so a dump of a
testbench run can be compared sample by sample.
"""

import math

import numpy as np

CLOCK_HZ = 64.0e6
SAMPLE_TIME = 1.0 / CLOCK_HZ
TWO_PI = 6.283185307179586
NO_NOISE_CN0 = 999.0
STEP_POINTS = 4096
STEP_ZEROS = 4.0
MASK64 = (1 << 64) - 1

STREAM_NOISE = 0
STREAM_BITS = 1
STREAM_PHASE_NOISE = 2


def splitmix64(x):
    z = (x + 0x9E3779B97F4A7C15) & MASK64
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
    return z ^ (z >> 31)


class Random:
    """xorshift64* streams seeded by splitmix64, with Box-Muller pairs."""

    def __init__(self, seed):
        self.state = []
        for stream in range(3):
            value = splitmix64((seed * 3 + stream) & MASK64)
            self.state.append(value if value else 1)

    def uniform(self, stream):
        x = self.state[stream]
        x ^= x >> 12
        x ^= (x << 25) & MASK64
        x ^= x >> 27
        self.state[stream] = x
        x = (x * 0x2545F4914F6CDD1D) & MASK64
        return (float(x >> 11) + 1.0) * (1.0 / 9007199254740992.0)

    def gauss_pair(self, stream):
        u1 = self.uniform(stream)
        u2 = self.uniform(stream)
        radius = math.sqrt(-2.0 * math.log(u1))
        return radius * math.cos(TWO_PI * u2), radius * math.sin(TWO_PI * u2)


def step_table(cutoff):
    """Step response of the Blackman-windowed sinc over +-STEP_ZEROS / cutoff."""
    impulse = np.empty(STEP_POINTS + 1)
    for n in range(STEP_POINTS + 1):
        x = 2.0 * n / STEP_POINTS - 1.0
        tau = x * STEP_ZEROS / cutoff
        window = 0.42 + 0.5 * math.cos(3.141592653589793 * x) + 0.08 * math.cos(TWO_PI * x)
        if n == STEP_POINTS // 2:
            value = 2.0 * cutoff
        else:
            value = math.sin(TWO_PI * cutoff * tau) / (3.141592653589793 * tau)
        impulse[n] = value * window
    table = np.empty(STEP_POINTS + 1)
    area = 0.0
    table[0] = 0.0
    for n in range(1, STEP_POINTS + 1):
        area = area + 0.5 * (impulse[n - 1] + impulse[n])
        table[n] = area
    return table / area


class UplinkGenerator:
    """Outputs of every clock of the generator, settings fixed from clock 0."""

    def __init__(self, seed, amp, freq_hz, rate_hz_s, cn0_dbhz=NO_NOISE_CN0, tc=None,
                 ranging=None, code=None, phase_noise=None, rf_hz=0.0, chip_cutoff=5.0e6):
        self.rng = Random(seed)
        self.amp = amp
        self.freq = freq_hz
        self.rate = rate_hz_s
        self.cn0 = cn0_dbhz
        self.tc_index, self.sc_hz, self.bit_rate, self.pattern = tc or (0.0, 0.0, 0.0, 0)
        self.rng_index, self.chip_rate, self.clock_only = ranging or (0.0, 0.0, 1)
        self.code = code or []
        self.pn_rms, self.pn_corner = phase_noise or (0.0, 0.0)
        self.rf_hz = rf_hz
        self.chip_cutoff = chip_cutoff
        self.table = step_table(chip_cutoff) if chip_cutoff > 0.0 else None
        self.sc_phase = 0.0
        self.bit_phase = 0.0
        self.tc_bit = 1.0
        self.bit_count = 0
        self.chip_phase = 0.0
        self.pn_state = 0.0
        self.pn_spare = 0.0
        self.pn_has_spare = False
        self.clock = 0

    def chip_value(self, index):
        if self.clock_only:
            return 1.0 if index % 2 == 0 else -1.0
        total = 0
        for length, weight, bits in self.code:
            total += weight if (bits >> (index % length)) & 1 else -weight
        return 1.0 if total >= 0 else -1.0

    def edge_residue(self, tau):
        span = STEP_ZEROS / self.chip_cutoff
        if tau <= -span or tau >= span:
            return 0.0
        pos = (tau / span + 1.0) * 0.5 * STEP_POINTS
        n = int(math.floor(pos))
        if n >= STEP_POINTS:
            n = STEP_POINTS - 1
        frac = pos - n
        value = self.table[n] + frac * (self.table[n + 1] - self.table[n])
        return value - 1.0 if tau >= 0.0 else value

    def filtered_chip(self, phase, chip_time):
        current = int(math.floor(phase))
        value = self.chip_value(current)
        if self.chip_cutoff <= 0.0:
            return value
        span = STEP_ZEROS / self.chip_cutoff / chip_time
        first = int(math.floor(phase - span)) + 1
        last = int(math.floor(phase + span))
        for j in range(first, last + 1):
            value += (self.chip_value(j) - self.chip_value(j - 1)) * self.edge_residue(
                (phase - j) * chip_time)
        return value

    def step(self):
        """(if_sample, bb_i, bb_q, carrier_phase, code_phase) of the next clock."""
        step_time = SAMPLE_TIME
        elapsed = self.clock * SAMPLE_TIME
        phase_cycles = 0.0 + self.freq * elapsed + 0.5 * self.rate * elapsed * elapsed
        offset_hz = self.freq + self.rate * elapsed
        scale = 1.0 + offset_hz / self.rf_hz if self.rf_hz > 0.0 else 1.0

        if self.pn_rms > 0.0 and self.pn_corner > 0.0:
            if self.pn_has_spare:
                gauss = self.pn_spare
                self.pn_has_spare = False
            else:
                gauss, self.pn_spare = self.rng.gauss_pair(STREAM_PHASE_NOISE)
                self.pn_has_spare = True
            decay = math.exp(-TWO_PI * self.pn_corner * step_time)
            self.pn_state = decay * self.pn_state + math.sqrt(1.0 - decay * decay) * self.pn_rms * gauss
        else:
            self.pn_state = 0.0
        phase_cycles = phase_cycles + self.pn_state / TWO_PI

        total = TWO_PI * (phase_cycles - math.floor(phase_cycles))
        if self.tc_index != 0.0:
            total += self.tc_index * self.tc_bit * math.sin(TWO_PI * self.sc_phase)
        if self.rng_index != 0.0 and self.chip_rate > 0.0:
            chip_time = 1.0 / (self.chip_rate * scale)
            total += self.rng_index * self.filtered_chip(self.chip_phase, chip_time)

        signal_i = self.amp * math.cos(total)
        signal_q = self.amp * math.sin(total)
        noise_i = 0.0
        noise_q = 0.0
        if self.cn0 < NO_NOISE_CN0 and self.amp > 0.0:
            sigma = self.amp * math.sqrt(CLOCK_HZ / (2.0 * 10.0 ** (self.cn0 / 10.0)))
            noise_i, noise_q = self.rng.gauss_pair(STREAM_NOISE)
            noise_i *= sigma
            noise_q *= sigma
        root_half = 0.7071067811865476
        quarter = self.clock % 4
        if quarter == 0:
            if_sample = signal_i + noise_i * root_half
        elif quarter == 1:
            if_sample = -signal_q - noise_q * root_half
        elif quarter == 2:
            if_sample = -signal_i - noise_i * root_half
        else:
            if_sample = signal_q + noise_q * root_half
        out = (if_sample, signal_i + noise_i, signal_q + noise_q, phase_cycles, self.chip_phase)

        self.sc_phase = self.sc_phase + self.sc_hz * scale * step_time
        self.sc_phase = self.sc_phase - math.floor(self.sc_phase)
        self.bit_phase = self.bit_phase + self.bit_rate * scale * step_time
        if self.bit_phase >= 1.0:
            self.bit_phase = self.bit_phase - math.floor(self.bit_phase)
            self.bit_count += 1
            if self.pattern == 0:
                self.tc_bit = -1.0 if self.rng.uniform(STREAM_BITS) < 0.5 else 1.0
            elif self.pattern == 1:
                self.tc_bit = 1.0 if self.bit_count % 2 == 0 else -1.0
            else:
                self.tc_bit = 1.0
        self.chip_phase = self.chip_phase + self.chip_rate * scale * step_time
        self.clock += 1
        return out


def bench_taps(taps=31, cutoff_hz=3.4e6, sample_hz=8.0e6):
    """Taps of the bench's DDC stand-in, computed as the bench does."""
    half = (taps - 1) / 2.0
    h = np.empty(taps)
    for n in range(taps):
        x = (n - half) / sample_hz
        window = (0.42 - 0.5 * math.cos(TWO_PI * n / (taps - 1))
                  + 0.08 * math.cos(2.0 * TWO_PI * n / (taps - 1)))
        if n == taps // 2:
            value = 2.0 * cutoff_hz / sample_hz
        else:
            value = math.sin(TWO_PI * cutoff_hz * x) / (3.141592653589793 * x) / sample_hz
        h[n] = value * window
    return h / np.sum(h)


def quantize(x):
    r = float(np.round(x))
    return int(min(max(r, -32768.0), 32767.0))


class LoopModel:
    """Float third-order loop of the bench, one call per clock."""

    def __init__(self, preset_word, floor_lsb, shift, d, gains, delay_clocks=56):
        self.freq = preset_word
        self.rate = 0.0
        self.word = preset_word
        self.amplitude = 0.0
        self.floor = floor_lsb
        self.shift = shift
        self.d = d
        self.k1, self.k2, self.k3 = gains
        self.delay = delay_clocks
        self.phase = 0.0
        self.acc_i = 0.0
        self.acc_q = 0.0
        self.count = 0
        self.clock = 0
        self.queue = []

    def clock_edge(self, sample=None):
        """Advance one clock; returns the phase used when a sample (i, q) is given."""
        used = None
        if self.queue and self.queue[0][0] == self.clock:
            self.word = self.queue.pop(0)[1]
        if sample is not None:
            used = self.phase
            angle = TWO_PI * self.phase
            i, q = sample
            self.acc_i += i * math.cos(angle) + q * math.sin(angle)
            self.acc_q += q * math.cos(angle) - i * math.sin(angle)
            self.count += 1
            if self.count == (1 << self.d):
                dump_i = self.acc_i / self.count
                amp = self.amplitude if self.amplitude > self.floor else self.floor
                error = self.acc_q / self.count / amp
                self.amplitude = self.amplitude + (dump_i - self.amplitude) / float(1 << self.shift)
                if len(self.queue) < 4:
                    self.queue.append((self.clock + self.delay, self.freq + self.k1 * error))
                self.freq = self.freq + self.k2 * error + self.rate
                self.rate = self.rate + self.k3 * error
                self.acc_i = 0.0
                self.acc_q = 0.0
                self.count = 0
        self.phase = self.phase + self.word * (1.0 / 1099511627776.0)
        self.phase = self.phase - math.floor(self.phase)
        self.clock += 1
        return used
