#!/usr/bin/env python3
"""Compare a bench dump (+MODE=dump) with the NumPy generator, sample path and loop model.

Every generator output must agree within 1e-9 (ADC full-scale units, cycles or chips), every
quantized bench sample within one LSB (ties may round apart), and the reference loop's NCO phase
within 1e-9 cycle. The theory check then runs the NumPy loop on the dumped samples.
"""

import argparse
import math
import sys

import numpy as np

import rbx_pll
import rbx_uplink

GEN_TOLERANCE = 1e-9
PHASE_TOLERANCE = 1e-9

# must match the dump run of tb_cpll_bench
CODE = [(2, 2, 0x1), (7, 1, 0x4B), (11, -1, 0x4E5), (15, -1, 0x79A1), (19, -1, 0x5C1F3),
        (23, 1, 0x3A4F71)]
TRACK_BL = 3000.0
TRACK_D = 3
AMP_FLOOR_FRACTION = 0.5
DDC_TAPS = 31


def read_dump(path):
    header = {}
    gen = []
    samples = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                for key, value in zip(words[1::2], words[2::2]):
                    header[key] = float(value)
            elif words[0] == "G":
                gen.append([int(words[1])] + [float(w) for w in words[2:]])
            elif words[0] == "S":
                samples.append((int(words[1]), int(words[2]), int(words[3]), float(words[4])))
    return header, gen, samples


def wrap(x):
    return x - np.floor(x + 0.5)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()

    header, gen_rows, sample_rows = read_dump(args.dump)
    if not gen_rows or not sample_rows:
        print("TEST FAILED: cpll_uplink_crosscheck: empty dump")
        return 1

    amp = header["amp"]
    generator = rbx_uplink.UplinkGenerator(
        seed=int(header["seed"]), amp=amp, freq_hz=header["offset"], rate_hz_s=header["rate"],
        cn0_dbhz=header["cn0"], tc=(1.0, 16.0e3, 32.0e3, 0), ranging=(0.7, 2.0e6, 0),
        code=CODE, phase_noise=(0.05, 1.0e3), rf_hz=7.2e9)

    # generator, clock by clock; the bench takes clock 8n + 2 into sample n
    clocks = 8 * len(sample_rows) + 8
    outputs = [generator.step() for _ in range(clocks)]
    worst_gen = 0.0
    for row in gen_rows:
        k = row[0]
        expect = outputs[k]
        error = max(abs(a - b) for a, b in zip(row[1:], expect))
        worst_gen = max(worst_gen, error)

    taps = rbx_uplink.bench_taps(DDC_TAPS)
    scale = header["scale"]
    hist_i = np.zeros(DDC_TAPS)
    hist_q = np.zeros(DDC_TAPS)
    lsb_errors = 0
    worst_lsb = 0
    for n, i_dump, q_dump, _ in sample_rows:
        _, bb_i, bb_q, _, _ = outputs[8 * n + 2]
        hist_i = np.roll(hist_i, 1)
        hist_q = np.roll(hist_q, 1)
        hist_i[0] = bb_i
        hist_q[0] = bb_q
        acc_i = 0.0
        acc_q = 0.0
        for k in range(DDC_TAPS):
            acc_i += taps[k] * hist_i[k]
            acc_q += taps[k] * hist_q[k]
        di = abs(rbx_uplink.quantize(acc_i * scale) - i_dump)
        dq = abs(rbx_uplink.quantize(acc_q * scale) - q_dump)
        worst_lsb = max(worst_lsb, di, dq)
        lsb_errors += (di != 0) + (dq != 0)

    # reference loop on the dumped samples; sample n is taken on clock 8n + 4
    words = rbx_pll.coefficient_words(TRACK_BL, TRACK_D)
    gains = [rbx_pll.word_gain(w) for w in words]
    amp_lsb = amp * scale
    loop = rbx_uplink.LoopModel(
        preset_word=float(rbx_pll.freq_word(header["offset"])),
        floor_lsb=amp_lsb * AMP_FLOOR_FRACTION, shift=15 - TRACK_D, d=TRACK_D, gains=gains)
    by_clock = {8 * n + 4: (float(i), float(q)) for n, i, q, _ in sample_rows}
    model_phase = []
    for clock in range(8 * len(sample_rows) + 4):
        used = loop.clock_edge(by_clock.get(clock))
        if used is not None:
            model_phase.append(used)
    dumped_phase = np.array([r[3] for r in sample_rows])
    worst_phase = float(np.max(np.abs(wrap(np.array(model_phase) - dumped_phase))))

    # the loop against the generator's carrier phase, as the bench measures it
    ref = np.array([outputs[8 * n + 2 - 8 * ((DDC_TAPS - 1) // 2)][3] if n >= 15 else 0.0
                    for n, _, _, _ in sample_rows])
    settled = slice(len(sample_rows) // 2, None)
    residual = wrap(dumped_phase[settled] - ref[settled])
    print(f"generator: {len(gen_rows)} clocks, worst difference {worst_gen:.3e} "
          f"(limit {GEN_TOLERANCE:.0e})")
    print(f"bench samples: {len(sample_rows)}, {lsb_errors} rail values off, worst {worst_lsb} LSB")
    print(f"reference loop: worst NCO phase difference {worst_phase:.3e} cycle "
          f"(limit {PHASE_TOLERANCE:.0e}); phase error over the second half "
          f"{TWO_PI_STR(residual)}")

    reasons = []
    if worst_gen > GEN_TOLERANCE:
        reasons.append(f"generator differs by {worst_gen:.3e}")
    if worst_lsb > 1 or lsb_errors > len(sample_rows) // 100:
        reasons.append(f"bench samples differ ({lsb_errors} values, worst {worst_lsb} LSB)")
    if worst_phase > PHASE_TOLERANCE:
        reasons.append(f"reference loop differs by {worst_phase:.3e} cycle")
    if reasons:
        print("TEST FAILED: cpll_uplink_crosscheck: " + "; ".join(reasons))
        return 1
    print("TEST PASSED: cpll_uplink_crosscheck")
    return 0


def TWO_PI_STR(residual):
    rms = math.sqrt(float(np.mean((residual - np.mean(residual)) ** 2))) * 2.0 * math.pi
    return f"{rms:.4f} rad rms"


if __name__ == "__main__":
    sys.exit(main())
