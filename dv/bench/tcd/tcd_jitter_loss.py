#!/usr/bin/env python3
"""Costas and DTTL jitter at 4 bit/s and the Eb/N0 loss at a BER of 1e-3 they cause.

Reads the TCD_JITTER lines of the jitter runs (dv/bench/tcd/jitter4.list). For each loop the
linearized jitter is sigma^2 = var(e) 2 B T / K^2, with var(e) the measured variance of the
normalized error per update, K the measured detector gain and B the noise bandwidth of the loop
with its gains times K, B = (K Kp + Ki / Kp) / (4 T). For the Costas loop K = s c / A, with s the
mean of I times the sent bit, c the mean of sign(I) times the sent bit and A the amplitude
estimate; for the DTTL K = s / A with s the mean of D times the sent bit. The loss is the rise in
Eb/N0 needed for a BER of 1e-3, against 6.79 dB for ideal BPSK, with the BER averaged over a
Gaussian subcarrier phase error and a Gaussian timing error:

    Pb = E[ Q(sqrt(2 g) cos(phi)) / 2 + Q(sqrt(2 g) (1 - 2 |tau|) cos(phi)) / 2 ]

usage: tcd_jitter_loss.py LOG...
"""
import math
import re
import sys

import numpy as np


def qfunc(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def ber(gamma, sigma_phi, sigma_tau, points=41):
    """BER of BPSK at Eb/N0 gamma under Gaussian phase and timing jitter (Gauss-Hermite)."""
    nodes, weights = np.polynomial.hermite_e.hermegauss(points)
    weights = weights / weights.sum()
    total = 0.0
    for x, wx in zip(nodes, weights):
        c = math.cos(sigma_phi * x)
        for y, wy in zip(nodes, weights):
            t = min(abs(sigma_tau * y), 0.5)
            a = math.sqrt(2.0 * gamma) * c
            total += wx * wy * 0.5 * (qfunc(a) + qfunc(a * (1.0 - 2.0 * t)))
    return total


def ebn0_for(target, sigma_phi, sigma_tau):
    lo, hi = 0.0, 20.0
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if ber(10.0 ** (mid / 10.0), sigma_phi, sigma_tau) > target:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def fields(line):
    words = line.split()
    return {words[k]: words[k + 1] for k in range(2, len(words) - 1, 2)}


def linear_jitter(f, costas):
    n = float(f["n"])
    t = float(f["T"])
    kp = float(f["kp"])
    ki = float(f["ki"])
    var = float(f["e_var"])
    amp = float(f["amp"])
    s = abs(float(f["s"]))
    k = s * abs(float(f["sign"])) / amp if costas else s / amp
    band = (k * kp + ki / kp) / (4.0 * t)
    return math.sqrt(var * 2.0 * band * t) / k, k, band, n


def main():
    ideal = ebn0_for(1e-3, 0.0, 0.0)
    status = 0
    print(f"ideal BPSK needs {ideal:.3f} dB for 1e-3")
    print("run                              loop    updates  K        B (Hz)   jitter   seen rms  loss (dB)")
    for path in sys.argv[1:]:
        text = open(path).read()
        run = re.search(r"^TCD_JITTER run .*$", text, re.M)
        costas = re.search(r"^TCD_JITTER costas .*$", text, re.M)
        dttl = re.search(r"^TCD_JITTER dttl .*$", text, re.M)
        bits = re.search(r"^TCD_JITTER bits .*$", text, re.M)
        if not (run and costas and dttl):
            print(f"{path}: TCD_JITTER lines missing")
            status = 1
            continue
        name = " ".join(run.group(0).split()[2:8])
        c = fields(costas.group(0))
        d = fields(dttl.group(0))
        phi, kc, bc, nc = linear_jitter(c, True)
        tau, kd, bd, nd = linear_jitter(d, False)
        loss_phi = ebn0_for(1e-3, phi, 0.0) - ideal
        loss_tau = ebn0_for(1e-3, 0.0, tau) - ideal
        loss = ebn0_for(1e-3, phi, tau) - ideal
        print(f"{name:32s} Costas  {nc:7.0f}  {kc:7.4f}  {bc:7.4f}  {phi:7.4f}  "
              f"{float(c['phase_rms']):7.4f}  {loss_phi:6.3f}")
        print(f"{'':32s} DTTL    {nd:7.0f}  {kd:7.4f}  {bd:7.4f}  {tau:7.4f}  "
              f"{float(d['timing_rms']):7.4f}  {loss_tau:6.3f}")
        print(f"{'':32s} both                                                    {loss:6.3f}")
        if bits:
            print(f"{'':32s} {bits.group(0)[11:]}")
    return status


if __name__ == "__main__":
    sys.exit(main())
