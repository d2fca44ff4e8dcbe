#!/usr/bin/env python3
"""PSNR per plane of a decoded clip against its source"""
import argparse
import sys

import numpy as np


def read_frames(path, width, height, chroma444):
    chroma_w = width if chroma444 else (width + 1) // 2
    sizes = [width * height, chroma_w * height, chroma_w * height]
    shapes = [(height, width), (height, chroma_w), (height, chroma_w)]
    data = np.fromfile(path, dtype="<u2")
    per_frame = sum(sizes)
    frames = []
    for start in range(0, len(data) - per_frame + 1, per_frame):
        planes, offset = [], start
        for size, shape in zip(sizes, shapes):
            planes.append(data[offset:offset + size].reshape(shape).astype(np.float64))
            offset += size
        frames.append(planes)
    return frames


def psnr(source, decoded, bit_depth):
    peak = float((1 << bit_depth) - 1)
    mse = np.mean((source - decoded) ** 2)
    return float("inf") if mse == 0 else 10.0 * np.log10(peak * peak / mse)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("decoded")
    parser.add_argument("-W", "--width", type=int, required=True)
    parser.add_argument("-H", "--height", type=int, required=True)
    parser.add_argument("-f", "--format", choices=["422", "444"], default="422")
    parser.add_argument("-d", "--depth", type=int, choices=[10, 12], default=10)
    parser.add_argument("--floor", type=float, help="fail when any plane is below this (dB)")
    parser.add_argument("--fields", action="store_true",
                        help="report the even lines (top field) and odd lines (bottom field) apart")
    args = parser.parse_args()

    # Read both clips
    chroma444 = args.format == "444"
    source = read_frames(args.source, args.width, args.height, chroma444)
    decoded = read_frames(args.decoded, args.width, args.height, chroma444)
    if not decoded or len(decoded) > len(source):
        print(f"FAIL: {len(decoded)} decoded frames for {len(source)} source frames")
        return 1

    # Compare frame by frame, or field by field
    parts = [("top", 0), ("bottom", 1)] if args.fields else [("", None)]
    worst = float("inf")
    totals = {name: [0.0, 0.0, 0.0] for name, _ in parts}
    for index, (src, dec) in enumerate(zip(source, decoded)):
        for name, parity in parts:
            lines = slice(None) if parity is None else slice(parity, None, 2)
            values = [psnr(s[lines], d[lines], args.depth) for s, d in zip(src, dec)]
            worst = min(worst, *values)
            totals[name] = [t + v for t, v in zip(totals[name], values)]
            label = f"frame {index}" + (f" {name} field" if name else "")
            print(f"{label}: Y {values[0]:.2f} dB, Cb {values[1]:.2f} dB, Cr {values[2]:.2f} dB")
    for name, _ in parts:
        means = [t / len(decoded) for t in totals[name]]
        label = "mean" + (f" {name} field" if name else "")
        print(f"{label}: Y {means[0]:.2f} dB, Cb {means[1]:.2f} dB, Cr {means[2]:.2f} dB")

    # Check the floor
    if args.floor is not None:
        verdict = "PASS" if worst >= args.floor else "FAIL"
        print(f"{verdict}: lowest plane {worst:.2f} dB, floor {args.floor:.2f} dB")
        return 0 if verdict == "PASS" else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
