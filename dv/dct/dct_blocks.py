#!/usr/bin/env python3
# DCT test blocks and accuracy figures

import argparse
import ctypes
import sys

import numpy as np
from scipy.fft import dctn

SAMPLE_MAX = 4095
SEED = 20261220

TARGET_WITHIN_ONE = 0.999
TARGET_MAX_ERROR = 2
TARGET_MEAN_ERROR = 0.01


def basis_signs():
    n = np.arange(8)
    k = np.arange(8)[:, None]
    basis = np.cos((2 * n + 1) * k * np.pi / 16)
    basis[np.abs(basis) < 1e-12] = 0.0
    return np.sign(basis)


def make_blocks(count, seed):
    rng = np.random.default_rng(seed)
    kinds = [
        ("uniform noise", 0.40),
        ("gaussian noise", 0.10),
        ("checkerboard", 0.10),
        ("ramp", 0.10),
        ("flat", 0.05),
        ("impulse", 0.05),
        ("basis pattern", 0.10),
        ("smooth", 0.10),
    ]
    signs = basis_signs()
    yy, xx = np.mgrid[0:8, 0:8]
    blocks = []
    names = []
    for name, share in kinds:
        for _ in range(int(round(count * share))):
            if name == "uniform noise":
                block = rng.integers(0, SAMPLE_MAX + 1, size=(8, 8))
            elif name == "gaussian noise":
                block = rng.normal(rng.uniform(0, SAMPLE_MAX), rng.uniform(1, 2000), size=(8, 8))
            elif name == "checkerboard":
                low, high = (0, SAMPLE_MAX) if rng.random() < 0.5 else sorted(rng.integers(0, SAMPLE_MAX + 1, 2))
                shift_x, shift_y = rng.integers(0, 4, 2)
                phase = rng.integers(0, 2)
                pattern = ((xx >> shift_x) ^ (yy >> shift_y) ^ phase) & 1
                block = np.where(pattern == 1, high, low)
            elif name == "ramp":
                slope_x, slope_y = rng.uniform(-600, 600, 2)
                if rng.random() < 0.3:
                    slope_x, slope_y = (SAMPLE_MAX / 7, 0.0) if rng.random() < 0.5 else (0.0, -SAMPLE_MAX / 7)
                base = rng.uniform(0, SAMPLE_MAX)
                block = base + slope_x * (xx - 3.5) + slope_y * (yy - 3.5)
            elif name == "flat":
                level = rng.choice([0, SAMPLE_MAX, 2048, 2047, int(rng.integers(0, SAMPLE_MAX + 1))])
                block = np.full((8, 8), level)
            elif name == "impulse":
                block = np.full((8, 8), rng.choice([0, SAMPLE_MAX, int(rng.integers(0, SAMPLE_MAX + 1))]))
                for _ in range(rng.integers(1, 4)):
                    block[rng.integers(0, 8), rng.integers(0, 8)] = rng.choice([0, SAMPLE_MAX])
            elif name == "basis pattern":
                v, u = rng.integers(0, 8, 2)
                pattern = np.outer(signs[v], signs[u])
                pattern = pattern * (1 if rng.random() < 0.5 else -1)
                block = np.where(pattern > 0, SAMPLE_MAX, np.where(pattern < 0, 0, rng.integers(0, SAMPLE_MAX + 1)))
            else:
                weights = rng.normal(0, 1, (8, 8)) / (1 + np.add.outer(np.arange(8), np.arange(8))) ** 2
                from scipy.fft import idctn
                block = 2048 + idctn(weights, norm="ortho") * rng.uniform(500, 8000)
            blocks.append(np.clip(np.rint(block), 0, SAMPLE_MAX).astype(np.int64))
            names.append(name)
    while len(blocks) < count:
        blocks.append(rng.integers(0, SAMPLE_MAX + 1, size=(8, 8)))
        names.append("uniform noise")
    return np.array(blocks[:count]), names[:count]


def write_blocks(path, blocks):
    with open(path, "w") as handle:
        for block in blocks:
            handle.write("\n".join(f"{int(s):03x}" for s in block.ravel()))
            handle.write("\n")


def read_blocks(path):
    with open(path) as handle:
        samples = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    return samples.reshape(-1, 8, 8)


def read_coefs(path):
    with open(path) as handle:
        values = np.array([int(line) for line in handle if line.strip()], dtype=np.int64)
    return values.reshape(-1, 8, 8)


def model_coefs(library, blocks):
    lib = ctypes.CDLL(library)
    lib.rsl_fdct_ref.argtypes = [ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
    out = np.zeros((len(blocks), 64), dtype=np.int64)
    source = (ctypes.c_int * 64)()
    result = (ctypes.c_int * 64)()
    for index, block in enumerate(blocks):
        source[:] = [int(s) - 2048 for s in block.ravel()]
        lib.rsl_fdct_ref(source, result)
        out[index] = result[:]
    return out.reshape(-1, 8, 8)


def score(blocks, coefs):
    expected = np.rint(dctn(blocks.astype(float) - 2048, axes=(1, 2), norm="ortho")).astype(np.int64)
    error = coefs - expected
    within = np.mean(np.abs(error) <= 1)
    largest = int(np.max(np.abs(error)))
    mean = float(np.mean(error))
    checks = [
        (f"coefficients within 1 LSB: {100 * within:.4f}% (target at least {100 * TARGET_WITHIN_ONE:.1f}%)",
         within >= TARGET_WITHIN_ONE),
        (f"largest error: {largest} LSB (target at most {TARGET_MAX_ERROR})", largest <= TARGET_MAX_ERROR),
        (f"mean error: {mean:+.5f} LSB (target within {TARGET_MEAN_ERROR})", abs(mean) <= TARGET_MEAN_ERROR),
    ]
    failed = 0
    print(f"accuracy over {len(blocks)} blocks, {error.size} coefficients, against SciPy dctn (ortho), rounded")
    for text, ok in checks:
        print(f"  {'PASS' if ok else 'FAIL'} {text}")
        failed += 0 if ok else 1
    print(f"{len(checks) - failed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser(description="DCT test blocks and accuracy against SciPy")
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--out", required=True)
    gen.add_argument("--count", type=int, default=10000)
    gen.add_argument("--seed", type=int, default=SEED)
    check = sub.add_parser("score")
    check.add_argument("--blocks", required=True)
    source = check.add_mutually_exclusive_group(required=True)
    source.add_argument("--coefs", help="coefficients dumped by the testbench")
    source.add_argument("--model", help="shared library holding rsl_fdct_ref")
    args = parser.parse_args()

    if args.command == "gen":
        blocks, names = make_blocks(args.count, args.seed)
        for name in dict.fromkeys(names):
            print(f"  {names.count(name):5d} {name}")
        write_blocks(args.out, blocks)
        print(f"wrote {len(blocks)} blocks to {args.out}")
        return 0

    blocks = read_blocks(args.blocks)
    if args.coefs:
        coefs = read_coefs(args.coefs)
        if coefs.shape != blocks.shape:
            print(f"FAIL: {len(coefs)} coefficient blocks for {len(blocks)} input blocks")
            return 1
    else:
        coefs = model_coefs(args.model, blocks)
    return 1 if score(blocks, coefs) else 0


if __name__ == "__main__":
    sys.exit(main())
