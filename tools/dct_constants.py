#!/usr/bin/env python3
# Forward DCT constant search

import argparse
import sys

import numpy as np
from scipy.optimize import minimize

NAMES = ["c4", "c1", "c2", "c3", "c5", "c6", "c7"]
INPUT_MAX = 2048


def ideal_constants():
    return np.array([np.cos(np.pi / 4) / 2] + [np.cos(k * np.pi / 16) / 2 for k in (1, 2, 3, 5, 6, 7)])


def dct_matrix(k):
    # Place c0..c7 by the reduced angle of cos((2n+1)u pi/16)
    c4, c1, c2, c3, c5, c6, c7 = k
    by_angle = {0: c4, 1: c1, 2: c2, 3: c3, 4: c4, 5: c5, 6: c6, 7: c7}
    m = np.zeros((8, 8))
    for u in range(8):
        for n in range(8):
            angle = ((2 * n + 1) * u) % 32
            sign = 1.0
            if angle > 16:
                angle = 32 - angle
            if angle > 8:
                angle = 16 - angle
                sign = -1.0
            m[u, n] = 0.0 if angle == 8 else sign * by_angle[angle]
    return m


def csd_digits(n):
    digits = []
    position = 0
    while n:
        if n & 1:
            digit = 2 - (n & 3)
            digits.append((digit, position))
            n -= digit
        n >>= 1
        position += 1
    return digits


def spt_integers(terms, scale_bits):
    # Every integer below 2^(scale_bits+1) with at most `terms` nonzero CSD digits
    values = np.arange(0, 1 << (scale_bits + 1), dtype=np.int64)
    weight = np.zeros_like(values)
    rest = values.copy()
    while np.any(rest):
        odd = (rest & 1) == 1
        digit = np.where(odd, 2 - (rest & 3), 0)
        weight += odd
        rest = (rest - digit) >> 1
    return values[weight <= terms]


class Problem:
    def __init__(self, terms, scale_bits, row_frac):
        self.terms = terms
        self.scale_bits = scale_bits
        self.row_frac = row_frac
        self.allowed = spt_integers(terms, scale_bits)
        self.ideal = ideal_constants()
        a = dct_matrix(self.ideal)
        self.exact = np.einsum("vy,ux->vuyx", a, a)

    def quantize(self, values):
        i = np.clip(np.searchsorted(self.allowed, values), 1, len(self.allowed) - 1)
        low = self.allowed[i - 1]
        high = self.allowed[i]
        return np.where(np.abs(high - values) < np.abs(low - values), high, low)

    def errors(self, row_k, col_k):
        q1 = dct_matrix(row_k) / 2.0 ** self.scale_bits
        q2 = dct_matrix(col_k) / 2.0 ** self.scale_bits
        d = np.einsum("vy,ux->vuyx", q2, q1) - self.exact
        rounding = 2.0 ** -(self.row_frac + 1) * np.abs(q2).sum(axis=1)[:, None]
        bound = INPUT_MAX * np.abs(d).sum(axis=(2, 3)) + rounding
        rms = np.sqrt((d**2).sum(axis=(2, 3)) * (4096.0**2 / 12.0))
        return bound.max(), rms.max()

    def cost(self, vector, quantized=True):
        row_k = self.quantize(vector[:7]) if quantized else vector[:7]
        col_k = self.quantize(vector[7:]) if quantized else vector[7:]
        bound, rms = self.errors(row_k, col_k)
        return bound + 0.5 * rms


def main():
    parser = argparse.ArgumentParser(description="Search signed-power-of-two DCT constants")
    parser.add_argument("--terms", type=int, default=5)
    parser.add_argument("--scale-bits", type=int, default=16)
    parser.add_argument("--row-frac", type=int, default=3)
    parser.add_argument("--gain-steps", type=int, default=20000)
    parser.add_argument("--starts", type=int, default=8)
    parser.add_argument("--rounds", type=int, default=3)
    args = parser.parse_args()

    problem = Problem(args.terms, args.scale_bits, args.row_frac)
    unit = 2.0**args.scale_bits
    print(f"{len(problem.allowed)} integers with at most {args.terms} signed-power-of-two terms", flush=True)

    # Scan the row gain
    gains = np.linspace(1.0, 2.0, args.gain_steps + 1)
    row_all = problem.quantize(problem.ideal[None, :] * gains[:, None] * unit)
    col_all = problem.quantize(problem.ideal[None, :] / gains[:, None] * unit)
    proxy = (np.abs(row_all / unit / gains[:, None] - problem.ideal).max(axis=1) * gains
             + np.abs(col_all / unit * gains[:, None] - problem.ideal).max(axis=1))
    shortlist = np.argsort(proxy)[:200]
    scored = sorted((problem.cost(np.concatenate([row_all[j], col_all[j]]).astype(float)), j) for j in shortlist)
    print(f"gain scan: best cost {scored[0][0]:.4f} at gain {gains[scored[0][1]]:.5f}", flush=True)

    # Re-optimize each start with Nelder-Mead against the floating-point DCT
    best_cost = np.inf
    best_vector = None
    for rank, (start_cost, j) in enumerate(scored[:args.starts]):
        row_k = row_all[j].astype(float)
        col_k = col_all[j].astype(float)
        for _ in range(args.rounds):
            # Absorb the column quantization error in continuous row constants
            result = minimize(lambda v: problem.cost(np.concatenate([v, col_k]), quantized=False),
                              row_k, method="Nelder-Mead", options={"maxfev": 4000, "xatol": 0.01, "fatol": 1e-9})
            row_k = problem.quantize(result.x).astype(float)
            result = minimize(lambda v: problem.cost(np.concatenate([row_k, v]), quantized=False),
                              col_k, method="Nelder-Mead", options={"maxfev": 4000, "xatol": 0.01, "fatol": 1e-9})
            col_k = problem.quantize(result.x).astype(float)
        vector = np.concatenate([row_k, col_k])
        cost = problem.cost(vector)
        print(f"start {rank}: gain {gains[j]:.5f} cost {start_cost:.4f} -> {cost:.4f}", flush=True)
        if cost < best_cost:
            best_cost = cost
            best_vector = vector

    # Polish by single steps between neighbouring representable values
    row_k = problem.quantize(best_vector[:7])
    col_k = problem.quantize(best_vector[7:])
    vector = np.concatenate([row_k, col_k]).astype(np.int64)
    improved = True
    while improved:
        improved = False
        for axis in range(14):
            i = np.searchsorted(problem.allowed, vector[axis])
            for neighbour in (problem.allowed[max(i - 1, 0)], problem.allowed[min(i + 1, len(problem.allowed) - 1)]):
                trial = vector.copy()
                trial[axis] = neighbour
                if problem.cost(trial.astype(float)) < problem.cost(vector.astype(float)) - 1e-12:
                    vector = trial
                    improved = True
    row_k = vector[:7]
    col_k = vector[7:]
    bound, rms = problem.errors(row_k, col_k)

    # Report
    print(f"\nscale 2^{args.scale_bits}, row fraction bits {args.row_frac}, "
          f"at most {args.terms} terms per constant")
    print(f"row gain {row_k[1] / unit / problem.ideal[1]:.6f}")
    for label, ks in (("row", row_k), ("column", col_k)):
        for name, k in zip(NAMES, ks):
            digits = " ".join(f"{'+' if s > 0 else '-'}2^{p}" for s, p in sorted(csd_digits(int(k)), key=lambda d: -d[1]))
            print(f"  {label:6s} {name} = {int(k):6d}  {digits}")
    print(f"worst-case error before final rounding: {bound:.4f} LSB")
    print(f"largest rms error for uniform inputs: {rms:.4f} LSB")
    if bound >= 1.0:
        print("FAIL: bound is not below 1 LSB")
        sys.exit(1)
    print("PASS: every coefficient is within 1 LSB of the rounded orthonormal DCT")


if __name__ == "__main__":
    main()
