#!/usr/bin/env python3
"""Mean slice fill of the reference model over the clip set at the middle rate"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

FILL_TARGET = 0.93

# Views of the ffmpeg sources that put most slices inside the search range: the
# mandelbrot set at other positions and zooms, and testsrc2 with seeded noise added
VIEWS = {
    "mandelbrot-wide": "mandelbrot=size={size}:rate=1:start_scale=0.3",
    "mandelbrot-valley": ("mandelbrot=size={size}:rate=1:start_x=-0.743643887037151:"
                          "start_y=0.131825904205330:start_scale=0.005"),
    "mandelbrot-elephant": ("mandelbrot=size={size}:rate=1:start_x=-1.25066:start_y=0.02012:"
                            "start_scale=0.002"),
    "testsrc2-grain": "testsrc2=size={size}:rate=1,format={pixel},{grain}",
    "testsrc2-light-grain": "testsrc2=size={size}:rate=1,format={pixel},{grain}",
}
GRAIN_PERCENT = {"testsrc2-grain": 6, "testsrc2-light-grain": 2}

# Source, size, chroma format, bit depth
CLIPS = [(source, size, fmt, depth)
         for size in ("640x360", "1280x720")
         for fmt, depth in (("422", 10), ("444", 12))
         for source in ("testsrc2", "mandelbrot", "noise")]
CLIPS.append(("testsrc2", "1920x1080", "422", 10))
CLIPS += [(source, size, fmt, depth)
          for size in ("640x360", "1280x720")
          for fmt, depth in (("422", 10), ("444", 12))
          for source in VIEWS]
SLICE_WIDTHS = (8, 1)


def make_clip(folder, source, size, fmt, depth):
    pixel = f"yuv{fmt}p{depth}le"
    path = os.path.join(folder, f"{source}_{size}_{fmt}p{depth}.yuv")
    if os.path.exists(path) and os.path.getsize(path) > 0:
        return path
    top = (1 << depth) - 1

    # Seed the noise per plane so every run makes the same picture
    if source == "noise":
        graph = (f"nullsrc=size={size}:rate=1,format={pixel},"
                 f"geq=lum='random(1)*{top}':cb='random(2)*{top}':cr='random(3)*{top}'")
    elif source in VIEWS:
        amplitude = top * GRAIN_PERCENT.get(source, 0) / 100
        grain = "geq=" + ":".join(
            f"{plane}='clip({plane}(X,Y)+(random({seed})-0.5)*{amplitude:.0f},0,{top})'"
            for seed, plane in enumerate(("lum", "cb", "cr"), 1))
        graph = VIEWS[source].format(size=size, pixel=pixel, grain=grain)
    else:
        graph = f"{source}=size={size}:rate=1"
    result = subprocess.run(["ffmpeg", "-nostdin", "-hide_banner", "-loglevel", "error", "-f",
                             "lavfi", "-i", graph, "-frames:v", "1", "-pix_fmt", pixel, "-f",
                             "rawvideo", "-y", path + ".part"], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"ffmpeg failed for {path}: {result.stderr.strip()}")
    os.replace(path + ".part", path)
    return path


def encode(rslenc, folder, clip, size, fmt, depth, slice_mbs):
    width, height = size.split("x")
    stem = os.path.splitext(os.path.basename(clip))[0]
    out = os.path.join(folder, f"{stem}_s{slice_mbs}.rsl")
    result = subprocess.run([rslenc, "encode", "-i", clip, "-W", width, "-H", height, "-f", fmt,
                             "-d", str(depth), "-s", str(slice_mbs), "-r", "middle", "-o", out,
                             "-v"], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"rslenc failed on {clip}: {result.stdout[-400:]}{result.stderr}")
    return result.stdout


def figures(output):
    target = int(re.search(r"target (\d+) bytes", output).group(1))
    frame_bytes = [int(x) for x in re.findall(r"^frame \d+: (\d+) bytes", output, re.M)]
    slices = [(int(s), int(b), int(z)) for s, b, z in
              re.findall(r"slice \d+: scale (\d+) budget (-?\d+) size (\d+)", output)]
    smaller = re.search(r"smaller fit\s+(\d+) of (\d+) slices", output)
    if not frame_bytes or not slices or not smaller or int(smaller.group(2)) != len(slices):
        raise RuntimeError("rslenc output lacks frames, slices or the smaller-fit line")

    # Fill of every frame over the slices that can spend more, and over every slice with a
    # positive budget, scale 1 included
    counted = [min(size / budget, 1.0) for scale, budget, size in slices
               if budget > 0 and scale > 1]
    positive = [min(size / budget, 1.0) for scale, budget, size in slices if budget > 0]
    return {
        "fill": sum(counted) / len(counted) if counted else None,
        "positive_fill": sum(positive) / len(positive) if positive else None,
        "counted": len(counted),
        "slices": len(slices),
        "bytes": sum(frame_bytes),
        "target": target * len(frame_bytes),
        "smaller": int(smaller.group(1)),
    }


def row(name, f):
    fill = f"{f['fill']:.4f}" if f["fill"] is not None else "  none"
    positive = f"{f['positive_fill']:.4f}" if f["positive_fill"] is not None else "  none"
    left_out = 100.0 * (f["slices"] - f["counted"]) / f["slices"]
    smaller = 100.0 * f["smaller"] / f["slices"]
    return (f"{name:<54} {fill:>7} {left_out:>8.2f}% {positive:>8} {f['bytes']:>9} "
            f"{f['target']:>9} {f['bytes'] / f['target']:>7.4f} {f['smaller']:>6} {smaller:>7.3f}%")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder with rslenc")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    rslenc = os.path.join(args.build, "rslenc")
    folder = os.path.join(args.build, "fill")
    for tool in ("ffmpeg", rslenc):
        if shutil.which(tool) is None:
            print(f"FAIL: {tool} not found")
            return 1
    os.makedirs(folder, exist_ok=True)

    # Clips
    print(f"making {len(CLIPS)} clips in {folder}", flush=True)
    paths = [make_clip(folder, *clip) for clip in CLIPS]

    # Encodes at the middle rate
    runs = [(clip, path, slice_mbs) for slice_mbs in SLICE_WIDTHS
            for clip, path in zip(CLIPS, paths)]
    print(f"encoding {len(runs)} runs at the middle rate", flush=True)
    print(f"{'clip':<54} {'fill':>7} {'left out':>9} {'fill B>0':>8} {'bytes':>9} {'target':>9} "
          f"{'ratio':>7} {'smaller fit':>15}")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(encode, rslenc, folder, path, size, fmt, depth, slice_mbs)
                for (source, size, fmt, depth), path, slice_mbs in runs]
        for ((source, size, fmt, depth), path, slice_mbs), job in zip(runs, jobs):
            f = figures(job.result())
            name = f"{source} {size} {fmt} {depth}-bit slices of {slice_mbs}"
            results.append((slice_mbs, f))
            print(row(name, f), flush=True)

    # Overall, each frame weighted equally
    def total(selected):
        merged = {key: sum(f[key] for f in selected)
                  for key in ("counted", "slices", "bytes", "target", "smaller")}
        for key in ("fill", "positive_fill"):
            fills = [f[key] for f in selected if f[key] is not None]
            merged[key] = sum(fills) / len(fills) if fills else None
        return merged

    for slice_mbs in SLICE_WIDTHS:
        print(row(f"all clips, slices of {slice_mbs}",
                  total([f for width, f in results if width == slice_mbs])))
    overall = total([f for _, f in results])
    print(row("all clips, both slice widths", overall))
    if overall["fill"] is None:
        print("FAIL: every slice left out of the fill")
        return 1
    left_out = 100.0 * (overall["slices"] - overall["counted"]) / overall["slices"]
    print(f"mean fill over every slice with a positive budget, scale 1 included: "
          f"{overall['positive_fill']:.4f} (not the format's figure)")
    verdict = overall["fill"] >= FILL_TARGET
    print(f"{'PASS' if verdict else 'FAIL'}: mean slice fill {overall['fill']:.4f} over the "
          f"{100.0 - left_out:.1f}% of slices that the format's definition counts, "
          f"target {FILL_TARGET:.2f}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
