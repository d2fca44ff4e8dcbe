#!/usr/bin/env python3
"""Reference model self-test"""
import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# Source, size, format, depth, slice width, rate, frames, PSNR floor (None: decode only)
CLIPS = [
    ("testsrc2", "360x200", "422", 10, 8, "high", 2, 40.0),
    ("mandelbrot", "360x200", "422", 10, 4, "high", 2, 40.0),
    ("testsrc2", "200x120", "444", 12, 2, "high", 2, 40.0),
    ("mandelbrot", "232x136", "444", 12, 8, "high", 1, 40.0),
    ("noise", "360x200", "422", 10, 8, "low", 2, None),
    ("noise", "136x72", "444", 12, 1, "low", 1, None),
    ("mandelbrot", "360x200", "422", 10, 1, "middle", 1, None),
]


def run(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        return 127, f"{command[0]}: {error}\n"
    return result.returncode, result.stdout + result.stderr


def make_clip(build, source, size, fmt, depth, frames):
    pixel = f"yuv{fmt}p{depth}le"
    path = os.path.join(build, f"{source}_{size}_{pixel}.yuv")
    if source == "noise":
        graph = f"color=c=gray:size={size}:rate=25,noise=alls=100:allf=t+u,format={pixel}"
    else:
        graph = f"{source}=size={size}:rate=25,format={pixel}"
    code, output = run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-f", "lavfi",
                        "-i", graph, "-frames:v", str(frames), "-f", "rawvideo", path])
    return path if code == 0 else None, output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder with rslenc and rsl_model_test")
    args = parser.parse_args()
    passed = failed = 0

    # Unit checks and rate control cases
    programs = [
        ("model unit checks", ["rsl_model_test", "--dump-rising",
                               os.path.join(args.build, "rising_16x16.yuv")]),
        ("rate control cases", ["rsl_rate_test"]),
    ]
    for title, command in programs:
        print(title, flush=True)
        code, output = run([os.path.join(args.build, command[0])] + command[1:])
        print(output, end="", flush=True)
        counts = re.search(r"(\d+) passed, (\d+) failed\s*$", output)
        if counts:
            passed += int(counts.group(1))
            failed += int(counts.group(2))
        if not counts or (code != 0 and int(counts.group(2)) == 0):
            failed += 1

    # Clips
    print("clips", flush=True)
    if shutil.which("ffmpeg") is None:
        print("  FAIL  ffmpeg not found")
        failed += 1
        CLIPS.clear()
    rslenc = os.path.join(args.build, "rslenc")
    for source, size, fmt, depth, slice_mbs, rate, frames, floor in CLIPS:
        width, height = size.split("x")
        name = f"{source} {size} {fmt} {depth}-bit slices of {slice_mbs} at {rate} rate"
        clip, output = make_clip(args.build, source, size, fmt, depth, frames)
        stem = clip[:-4] if clip else ""
        steps = []
        if clip:
            steps = [
                [rslenc, "encode", "-i", clip, "-W", width, "-H", height, "-f", fmt, "-d",
                 str(depth), "-s", str(slice_mbs), "-r", rate, "-o", f"{stem}_{rate}.rsl"],
                [rslenc, "decode", "-i", f"{stem}_{rate}.rsl", "-o", f"{stem}_{rate}_dec.yuv"],
                [sys.executable, os.path.join(HERE, "psnr.py"), clip, f"{stem}_{rate}_dec.yuv",
                 "-W", width, "-H", height, "-f", fmt, "-d", str(depth)]
                + (["--floor", str(floor)] if floor is not None else []),
            ]
        ok = clip is not None
        for step in steps:
            code, output = run(step)
            summary = [line for line in output.splitlines()
                       if re.match(r"(bytes|mean|scales|smaller|PASS|FAIL|decoded)", line)]
            for line in summary:
                print(f"        {line}")
            if code != 0:
                print(output)
                ok = False
                break
        if not ok and clip is None:
            print(output)
        print(f"  {'pass' if ok else 'FAIL'}  {name}", flush=True)
        passed += ok
        failed += not ok

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
