#!/usr/bin/env python3
"""Pictures for the directed top-level tests that the clip sources cannot give"""
import argparse
import os
import re
import subprocess
import sys
import tempfile

# The rising test codes this picture at this frame target (one slice, budget 23 bytes).
# Both were found by --search, which runs the reference encoder over seeds and targets.
RISING_SEED = 11
RISING_TARGET = 215
SIZE = 16


def xorshift(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def rising_picture(seed):
    """4:2:2 10-bit: uniform luma noise of a seeded amplitude around mid-gray, flat chroma"""
    state = xorshift((seed * 0x9E3779B9 + 0x6D2B79F5) & 0xFFFFFFFF or 1)
    amplitude = 8 + state % 393
    luma = []
    for _ in range(SIZE * SIZE):
        state = xorshift(state)
        luma.append(512 - amplitude + state % (2 * amplitude + 1))
    chroma = [512] * (SIZE // 2 * SIZE)
    return [luma, chroma, chroma]


def escape_picture():
    """4:2:2 10-bit: mid-gray top half over a white bottom half, in every plane.

    The top blocks have a DC level of zero, which takes the DC chain to state 0, so the
    bottom blocks' DC difference at scale 1 needs the 32-bit DC escape."""
    planes = []
    for width in (SIZE, SIZE // 2, SIZE // 2):
        planes.append([512 if y < 8 else 1023 for y in range(SIZE) for _ in range(width)])
    return planes


def write_picture(path, planes):
    with open(path + ".part", "wb") as out:
        for plane in planes:
            out.write(b"".join(v.to_bytes(2, "little") for v in plane))
    os.replace(path + ".part", path)


def smaller_fit(rslenc, path, target):
    rate = target * 8 / (SIZE * SIZE)
    with tempfile.TemporaryDirectory() as folder:
        result = subprocess.run([rslenc, "encode", "-i", path, "-W", str(SIZE), "-H", str(SIZE),
                                 "-f", "422", "-d", "10", "-s", "1", "-r", repr(rate), "-o",
                                 os.path.join(folder, "out.rsl"), "-v"],
                                capture_output=True, text=True, check=True)
    found = re.search(r"target (\d+) bytes", result.stdout)
    fit = re.search(r"smaller fit\s+(\d+) of", result.stdout)
    if not found or int(found.group(1)) != target or not fit:
        raise RuntimeError(f"unexpected rslenc output:\n{result.stdout}")
    return int(fit.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", help="folder for the pictures")
    parser.add_argument("--search", metavar="RSLENC", help="search seeds and targets with rslenc")
    parser.add_argument("--seeds", type=int, default=100)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    rising = os.path.join(args.outdir, f"rising_{SIZE}x{SIZE}_422p10.yuv")
    escape = os.path.join(args.outdir, f"escape_{SIZE}x{SIZE}_422p10.yuv")

    # Search for a seed and a target at which a scale below the chosen one fits
    if args.search:
        for seed in range(1, args.seeds + 1):
            write_picture(rising, rising_picture(seed))
            for target in range(192 + 5, 192 + 400):
                count = smaller_fit(args.search, rising, target)
                if count:
                    print(f"seed {seed} target {target}: a smaller scale fits in {count} slice")
                    return 0
            print(f"seed {seed}: none", flush=True)
        print("no seed found")
        return 1

    write_picture(rising, rising_picture(RISING_SEED))
    write_picture(escape, escape_picture())
    print(f"cases: made {rising} (target {RISING_TARGET}) and {escape}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
