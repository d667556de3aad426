#!/usr/bin/env python3
"""Monte Carlo of the symbol-timing lock test of rbx_tcd.

Per window of W symbols the test takes the DTTL error on each transition, e = M / A with M the
mid-symbol dump and A the symbol amplitude (the mean of abs(D)), limits abs(e) to one, and passes
when the mean over the transitions is at most 5/16 (gain) or 5/8 (keep). Windows without a
transition are not counted. The dumps are those of an ideal integrator at a fixed timing error tau
(in symbols) with white noise, Eb/N0 = A^2 / (2 sigma^2).

usage: tcd_sym_lock_model.py [--windows N] [--seed S]
"""
import argparse

import numpy as np

GAIN = 5.0 / 16.0
KEEP = 5.0 / 8.0


def windows(rng, ebn0_db, tau, width, count, signal=True):
    """Mean abs(e) over the transitions of each window, and whether the window had one."""
    n = width * count + 2
    amp = 1.0 if signal else 0.0
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (ebn0_db / 10.0)))
    bits = rng.choice([-1.0, 1.0], size=n + 1)
    if tau == "random":
        t = np.repeat(rng.uniform(-0.5, 0.5, size=count), width)
        t = np.concatenate([t, [0.0, 0.0]])
    else:
        t = np.full(n, float(tau))
    a = np.abs(t)
    late = t >= 0.0
    # dump of symbol k over [k + t, k + 1 + t], mid-symbol dump over [k - 1/2 + t, k + 1/2 + t]
    d = np.where(late, (1 - a) * bits[:n] + a * bits[1:n + 1], (1 - a) * bits[1:n + 1] + a * bits[:n])
    d = amp * d + sigma * rng.standard_normal(n)
    prev = np.concatenate([[1.0], bits[:n - 1]])
    m = np.where(late, (0.5 - a) * prev + (0.5 + a) * bits[:n], (0.5 + a) * prev + (0.5 - a) * bits[:n])
    m = amp * m + sigma * rng.standard_normal(n)
    sign = np.sign(d)
    trans = sign != np.concatenate([[sign[0]], sign[:-1]])
    e = np.minimum(np.abs(m) / np.mean(np.abs(d)), 1.0)
    e = e[2:2 + width * count].reshape(count, width)
    trans = trans[2:2 + width * count].reshape(count, width)
    nt = trans.sum(axis=1)
    mean = np.where(nt > 0, (e * trans).sum(axis=1) / np.maximum(nt, 1), 0.0)
    return mean, nt > 0


def rate(rng, ebn0_db, tau, width, count, limit, signal=True, below=True):
    mean, has = windows(rng, ebn0_db, tau, width, count, signal)
    ok = mean[has] <= limit
    return float(np.mean(ok if below else ~ok))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    count = args.windows
    for width in (16, 1):
        print(f"W = {width}, {count} windows per point")
        print("Eb/N0 dB  miss(tau=0)  keep-fail(tau=0)  pass(|tau|=0.25)  pass(tau random)")
        for ebn0 in (4.0, 6.8, 9.0, 12.0):
            miss = rate(rng, ebn0, 0.0, width, count, GAIN, below=False)
            loss = rate(rng, ebn0, 0.0, width, count, KEEP, below=False)
            false = rate(rng, ebn0, 0.25, width, count, GAIN)
            rand = rate(rng, ebn0, "random", width, count, GAIN)
            print(f"{ebn0:8.1f}  {miss:11.3g}  {loss:16.3g}  {false:16.3g}  {rand:16.3g}")
        noise = rate(rng, 0.0, 0.0, width, count, GAIN, signal=False)
        print(f"noise alone: pass {noise:.3g}")


if __name__ == "__main__":
    main()
