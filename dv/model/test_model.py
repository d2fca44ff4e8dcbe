#!/usr/bin/env python3
"""Reference model self-test"""
import argparse
import os
import re
import shutil
import subprocess
import sys

import numpy as np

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

# Interlaced clips, one frame woven from two: source, size, format, depth, slice width, rate,
# field first in time, PSNR floor of every field (None: decode only). The generated pictures
# carry noise of +-20, which holds their PSNR near 40 dB.
INTERLACED_CLIPS = [
    ("testsrc2", "360x200", "422", 10, 8, "high", "top", 40.0),
    ("mandelbrot", "200x120", "444", 12, 2, "high", "bottom", 40.0),
    ("noise", "136x72", "444", 12, 1, "low", "top", None),
    ("generated", "129x33", "422", 10, 4, "high", "bottom", 36.0),
    ("generated", "97x34", "444", 12, 1, "middle", "top", 36.0),
]

# Alpha clips: colour source, size, format, depth, slice width, rate, frames, alpha source
ALPHA_CLIPS = [
    ("testsrc2", "360x200", "422", 10, 8, "middle", 2, "luma"),
    ("mandelbrot", "232x136", "444", 12, 2, "high", 1, "matte"),
    ("noise", "136x72", "444", 12, 1, "low", 1, "noise"),
    ("generated", "185x45", "444", 12, 4, "middle", 1, "matte"),
    ("generated", "201x33", "422", 10, 8, "low", 2, "noise"),
    ("generated", "97x18", "422", 10, 2, "high", 1, "steps"),
]

# Interlaced alpha clips: as the alpha clips, with the field first in time
INTERLACED_ALPHA_CLIPS = [
    ("generated", "201x33", "422", 10, 8, "middle", 1, "matte", "bottom"),
    ("mandelbrot", "136x72", "444", 12, 2, "high", 1, "noise", "top"),
]

# Proxy clips: source, size, format, depth, slice width, rate, field first in time (None:
# progressive), alpha from luma, PSNR floor of the decoded proxy (None: decode only)
PROXY_CLIPS = [
    ("testsrc2", "360x200", "422", 10, 8, "high", None, False, 36.0),
    ("mandelbrot", "200x120", "444", 12, 2, "high", "bottom", False, 36.0),
    ("generated", "33x33", "422", 10, 2, "high", None, False, 30.0),
    ("generated", "35x33", "444", 12, 1, "high", None, False, 30.0),
    ("generated", "65x34", "422", 10, 4, "high", "top", False, 36.0),
    ("generated", "99x34", "444", 12, 1, "high", "bottom", False, 36.0),
    ("generated", "77x41", "444", 12, 4, "middle", None, True, None),
    ("noise", "136x72", "422", 10, 8, "low", None, False, None),
]


def run(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        return 127, f"{command[0]}: {error}\n"
    return result.returncode, result.stdout + result.stderr


def make_clip(build, source, size, fmt, depth, frames, woven=False):
    """Raw clip, or with woven one frame from two: even lines from the first, odd from the second"""
    pixel = f"yuv{fmt}p{depth}le"
    path = os.path.join(build, f"{source}_{size}_{pixel}{'_tff' if woven else ''}.yuv")
    if source == "noise":
        graph = f"color=c=gray:size={size}:rate=25,noise=alls=100:allf=t+u,format={pixel}"
    else:
        graph = f"{source}=size={size}:rate=25,format={pixel}"
    if woven:
        graph += ",interlace=scan=tff:lowpass=off"
    code, output = run(["ffmpeg", "-hide_banner", "-loglevel", "error", "-y", "-f", "lavfi",
                        "-i", graph, "-frames:v", str(frames), "-f", "rawvideo", path])
    return path if code == 0 else None, output


def generate_clip(build, size, fmt, depth, frames, seed):
    """Smooth colour planes with noise, for sizes that ffmpeg does not make"""
    width, height = (int(value) for value in size.split("x"))
    chroma_w = width if fmt == "444" else (width + 1) // 2
    rng = np.random.default_rng(seed)
    top = (1 << depth) - 1
    planes = []
    for _ in range(frames):
        for plane_w in (width, chroma_w, chroma_w):
            x = np.arange(plane_w)[None, :]
            y = np.arange(height)[:, None]
            smooth = (top + 1) / 2 + top / 4 * np.sin(x * 0.13 + rng.uniform(0, 6)) * np.cos(y * 0.09)
            value = np.clip(smooth + rng.integers(-20, 21, (height, plane_w)), 0, top)
            planes.append(value.astype("<u2").ravel())
    path = os.path.join(build, f"generated_{size}_{fmt}_{depth}.yuv")
    np.concatenate(planes).tofile(path)
    return path


def weave_clip(path, size, fmt, frames):
    """Weave each pair of frames into one: even lines from the first, odd from the second"""
    width, height = (int(value) for value in size.split("x"))
    chroma_w = width if fmt == "444" else (width + 1) // 2
    data = np.fromfile(path, dtype="<u2").reshape(frames // 2, 2, -1)
    woven, offset = [], 0
    for plane_w in (width, chroma_w, chroma_w):
        count = plane_w * height
        pair = data[:, :, offset:offset + count].reshape(frames // 2, 2, height, plane_w)
        plane = pair[:, 0].copy()
        plane[:, 1::2] = pair[:, 1, 1::2]
        woven.append(plane.reshape(frames // 2, -1))
        offset += count
    woven_path = path[:-4] + "_tff.yuv"
    np.concatenate(woven, axis=1).tofile(woven_path)
    return woven_path


def generate_alpha(build, stem, kind, width, height, depth, frames, seed):
    """Alpha planes with random upper container bits, which the encoder ignores"""
    rng = np.random.default_rng(seed)
    top = (1 << depth) - 1
    x = np.arange(width)[None, :]
    y = np.arange(height)[:, None]
    planes = []
    for frame in range(frames):
        if kind == "matte":
            inside = (x - width / 3 - 5 * frame) ** 2 + 3 * (y - height / 2) ** 2 < (width / 4) ** 2
            value = np.where(inside | ((x > 3 * width // 4) & (y < height // 2)), top, 0)
        elif kind == "noise":
            value = rng.integers(0, top + 1, (height, width))
        else:
            value = np.broadcast_to((x // 7 * 37 + y // 5 * 101) % (top + 1), (height, width))
        upper = rng.integers(0, 1 << (16 - depth), (height, width)) << depth
        planes.append((value | upper).astype("<u2").ravel())
    path = f"{stem}_alpha_{kind}.yuv"
    np.concatenate(planes).tofile(path)
    return path


# Independent alpha decoder, written from the bitstream format
class BitReader:
    def __init__(self, data):
        self.bits = "".join(f"{byte:08b}" for byte in data)
        self.pos = 0

    def read(self, count):
        if self.pos + count > len(self.bits):
            raise ValueError("alpha data ends inside a code")
        value = int(self.bits[self.pos:self.pos + count], 2) if count else 0
        self.pos += count
        return value

    def ones(self, limit):
        """Leading ones up to limit; the zero after fewer ones is read too"""
        count = 0
        while count < limit and self.read(1) == 1:
            count += 1
        return count


def hybrid_rest(reader, ones, k, rice):
    if ones < rice:
        return (ones << k) | reader.read(k)
    n = ones - rice
    t = (1 << n) | reader.read(n)
    return (((t - 1) << k) | reader.read(k)) + (rice << k)


def next_state(state, value):
    return (state + min(value.bit_length(), 8)) >> 1


def decode_alpha_slice(data, mbs, depth):
    total = 256 * mbs
    reader = BitReader(data)
    values = [0] * total
    pos = run_state = value_state = 0
    while pos < total:
        ones = reader.ones(5)
        escaped = ones == 5
        run = reader.read(12) if escaped else hybrid_rest(reader, ones, run_state, 2)
        if pos + run > total:
            raise ValueError(f"run of {run} at {pos} passes the slice end")
        if pos + run == total:
            break
        if escaped:
            value_minus1 = reader.read(12)
        else:
            value_minus1 = hybrid_rest(reader, reader.ones(64), value_state, 3)
        if value_minus1 + 1 >= 1 << depth:
            raise ValueError(f"value {value_minus1 + 1} beyond {depth} bits")
        values[pos + run] = value_minus1 + 1
        run_state = next_state(run_state, run)
        value_state = next_state(value_state, value_minus1)
        pos += run + 1
    if (reader.pos + 7) // 8 != len(data) or "1" in reader.bits[reader.pos:]:
        raise ValueError("alpha_bytes or padding wrong")

    # Undo the mapping and add each prediction
    size = 1 << depth
    samples = [0] * total
    for n in range(total):
        m, y, x = n >> 8, (n >> 4) & 15, n & 15
        if x > 0:
            prediction = samples[n - 1]
        elif m > 0:
            prediction = samples[(m - 1) * 256 + y * 16 + 15]
        elif y > 0:
            prediction = samples[(y - 1) * 16]
        else:
            prediction = size // 2
        value = values[n]
        difference = value // 2 if value % 2 == 0 else -((value + 1) // 2)
        samples[n] = (prediction + difference) % size
    return samples


def decode_alpha_frames(path):
    """Alpha plane of every frame of a file of frames"""
    data = open(path, "rb").read()
    offset, planes = 0, []
    while offset < len(data):
        frame = data[offset:]
        if frame[:4] != b"RSLV" or frame[24] != 1:
            raise ValueError(f"frame at {offset}: no alpha flag")
        depth, slice_mbs = frame[6], 1 << frame[7]
        width, height = int.from_bytes(frame[8:10], "big"), int.from_bytes(frame[10:12], "big")
        num_slices = int.from_bytes(frame[12:16], "big")
        frame_bytes = int.from_bytes(frame[16:20], "big")
        position = int.from_bytes(frame[20:24], "big")
        version, field_mode = frame[4], frame[25]
        first_slices = int.from_bytes(frame[28:32], "big")
        mb_cols = (width + 15) // 16
        per_row = (mb_cols + slice_mbs - 1) // slice_mbs

        # Fields in coded order: parity and lines
        if version == 1 and field_mode == 0 and first_slices == 0:
            fields = [(0, height)]
        elif version == 2 and field_mode in (1, 2):
            top, bottom = ((height + 1) // 2, 0), (height // 2, 1)
            fields = [(parity, lines) for lines, parity in
                      ((top, bottom) if field_mode == 1 else (bottom, top))]
        else:
            raise ValueError(f"version {version} with field mode {field_mode}")
        counts = [per_row * ((lines + 15) // 16) for _, lines in fields]
        if version == 2 and first_slices != counts[0] or num_slices != sum(counts):
            raise ValueError(f"n0 {first_slices} and {num_slices} slices, fields give {counts}")

        plane = np.zeros((height, width), dtype=np.int64)
        for j in range(num_slices):
            field = 1 if j >= counts[0] else 0
            parity, lines = fields[field]
            local = j - counts[0] * field
            size = int.from_bytes(frame[160 + 2 * j:162 + 2 * j], "big")
            alpha_bytes = int.from_bytes(frame[position + 4:position + 6], "big")
            row, first_mb = local // per_row, (local % per_row) * slice_mbs
            mbs = min(slice_mbs, mb_cols - first_mb)
            samples = decode_alpha_slice(frame[position + size - alpha_bytes:position + size],
                                         mbs, depth)
            for n, sample in enumerate(samples):
                x = (first_mb + (n >> 8)) * 16 + (n & 15)
                y = row * 16 + ((n >> 4) & 15)
                if x < width and y < lines:
                    plane[2 * y + parity if version == 2 else y, x] = sample
            position += size
        if position != frame_bytes:
            raise ValueError("slice sizes do not add up to the frame size")
        planes.append(plane)
        offset += frame_bytes
    return planes


def alpha_clip(build, rslenc, clip_spec, index, field_order=None):
    """Encode a clip with alpha, decode it with rslenc and with the Python decoder"""
    source, size, fmt, depth, slice_mbs, rate, frames, kind = clip_spec
    width, height = (int(value) for value in size.split("x"))
    if field_order and source == "generated":
        clip = generate_clip(build, size, fmt, depth, 2 * frames, 200 + index)
        clip, output = weave_clip(clip, size, fmt, 2 * frames), ""
    elif source == "generated":
        clip, output = generate_clip(build, size, fmt, depth, frames, 200 + index), ""
    else:
        clip, output = make_clip(build, source, size, fmt, depth, frames, woven=bool(field_order))
    if clip is None:
        print(output)
        return False
    stem = clip[:-4]
    if kind == "luma":
        raw = np.fromfile(clip, dtype="<u2").reshape(frames, -1)
        source_alpha = raw[:, :width * height]
        option = ["-l"]
    else:
        alpha_path = generate_alpha(build, stem, kind, width, height, depth, frames, 300 + index)
        source_alpha = np.fromfile(alpha_path, dtype="<u2").reshape(frames, -1)
        option = ["-a", alpha_path]
    source_alpha = source_alpha.reshape(frames, height, width) & ((1 << depth) - 1)
    if field_order:
        option += ["-I", field_order]
        stem += f"_{field_order}"
    coded, decoded = f"{stem}_{kind}_{rate}.rsl", f"{stem}_{kind}_{rate}_alpha_dec.yuv"
    steps = [
        [rslenc, "encode", "-i", clip, "-W", str(width), "-H", str(height), "-f", fmt, "-d",
         str(depth), "-s", str(slice_mbs), "-r", rate, "-o", coded] + option,
        [rslenc, "decode", "-i", coded, "-o", f"{stem}_{kind}_{rate}_dec.yuv", "-a", decoded],
    ]
    for step in steps:
        code, output = run(step)
        for line in output.splitlines():
            if re.match(r"(bytes|alpha|mean|scales|decoded)", line):
                print(f"        {line}")
        if code != 0:
            print(output)
            return False
    decoded_alpha = np.fromfile(decoded, dtype="<u2")
    if decoded_alpha.size != source_alpha.size or \
            not np.array_equal(decoded_alpha.reshape(source_alpha.shape), source_alpha):
        print("        rslenc decode: alpha differs from the source")
        return False
    try:
        planes = decode_alpha_frames(coded)
    except (ValueError, IndexError) as error:
        print(f"        Python alpha decoder: {error}")
        return False
    if len(planes) != frames or any(not np.array_equal(plane, source_alpha[frame])
                                    for frame, plane in enumerate(planes)):
        print("        Python alpha decoder: alpha differs from the source")
        return False
    print(f"        {frames} frames of {width}x{height} alpha exact in both decoders")
    return True


def halve(plane):
    """Rounded mean of each 2 x 2 square, the last line and column replicated"""
    if plane.shape[0] % 2:
        plane = np.vstack([plane, plane[-1:]])
    if plane.shape[1] % 2:
        plane = np.hstack([plane, plane[:, -1:]])
    total = plane[0::2, 0::2] + plane[1::2, 0::2] + plane[0::2, 1::2] + plane[1::2, 1::2]
    return (total + 2) >> 2


def proxy_planes(planes, depth, interlaced):
    """Proxy of every plane, an interlaced picture halved field by field"""
    result = []
    for plane in planes:
        plane = plane.astype(np.int64) & ((1 << depth) - 1)
        if not interlaced:
            result.append(halve(plane))
            continue
        top, bottom = halve(plane[0::2]), halve(plane[1::2])
        woven = np.zeros((top.shape[0] + bottom.shape[0], top.shape[1]), dtype=np.int64)
        woven[0::2], woven[1::2] = top, bottom
        result.append(woven)
    return result


def read_planes(path, width, height, fmt):
    """Y, Cb and Cr of the first frame of a raw clip"""
    chroma_w = width if fmt == "444" else (width + 1) // 2
    data = np.fromfile(path, dtype="<u2")
    planes, offset = [], 0
    for plane_w in (width, chroma_w, chroma_w):
        planes.append(data[offset:offset + plane_w * height].reshape(height, plane_w))
        offset += plane_w * height
    return planes


def proxy_clip(build, rslenc, clip_spec, index):
    """Code a clip with its proxy and check the proxy picture, frame and decode"""
    source, size, fmt, depth, slice_mbs, rate, order, alpha, floor = clip_spec
    width, height = (int(value) for value in size.split("x"))
    if source == "generated" and order:
        clip = generate_clip(build, size, fmt, depth, 2, 600 + index)
        clip = weave_clip(clip, size, fmt, 2)
    elif source == "generated":
        clip = generate_clip(build, size, fmt, depth, 1, 600 + index)
    else:
        clip, output = make_clip(build, source, size, fmt, depth, 1, woven=bool(order))
        if clip is None:
            print(output)
            return False
    stem = clip[:-4] + (f"_{order}" if order else "") + ("_alpha" if alpha else "") + "_proxy"
    options = (["-I", order] if order else []) + (["-l"] if alpha else [])
    encode = [rslenc, "encode", "-i", clip, "-W", str(width), "-H", str(height), "-f", fmt,
              "-d", str(depth), "-s", str(slice_mbs), "-r", rate, "-n", "1"] + options

    # Main frame with and without the proxy
    steps = [
        encode + ["-o", f"{stem}_plain.rsl"],
        encode + ["-o", f"{stem}_main.rsl", "-p", f"{stem}.rsl", "-P", f"{stem}.yuv"],
        [rslenc, "decode", "-i", f"{stem}.rsl", "-o", f"{stem}_dec.yuv", "-a",
         f"{stem}_alpha_dec.yuv"],
    ]
    for step in steps:
        code, output = run(step)
        for line in output.splitlines():
            if re.match(r"(proxy|frame 0: proxy)", line):
                print(f"        {line}")
        if code != 0:
            print(output)
            return False
        if step[1] == "decode" and "frame 0: proxy" not in output:
            print("        decoder did not report a proxy frame")
            return False
    with open(f"{stem}_plain.rsl", "rb") as plain, open(f"{stem}_main.rsl", "rb") as main:
        if plain.read() != main.read():
            print("        main frame changed when the proxy was coded")
            return False

    # Proxy picture against the rule worked out here
    planes = read_planes(clip, width, height, fmt)
    expected = proxy_planes(planes, depth, bool(order))
    proxy_w, proxy_h = expected[0].shape[1], expected[0].shape[0]
    seen = read_planes(f"{stem}.yuv", proxy_w, proxy_h, fmt)
    for name, want, got in zip(("Y", "Cb", "Cr"), expected, seen):
        if want.shape != got.shape or not np.array_equal(want, got):
            print(f"        proxy {name} plane differs from the 2 x 2 mean")
            return False
    if alpha:
        decoded_alpha = np.fromfile(f"{stem}_alpha_dec.yuv", dtype="<u2")
        if decoded_alpha.size != expected[0].size or \
                not np.array_equal(decoded_alpha.reshape(expected[0].shape), expected[0]):
            print("        decoded proxy alpha differs from the proxy of the luma")
            return False
    print(f"        proxy picture {proxy_w}x{proxy_h} equals the 2 x 2 mean of every plane")

    # Decoded proxy against the proxy picture
    psnr = [sys.executable, os.path.join(HERE, "psnr.py"), f"{stem}.yuv", f"{stem}_dec.yuv",
            "-W", str(proxy_w), "-H", str(proxy_h), "-f", fmt, "-d", str(depth)]
    psnr += (["--floor", str(floor)] if floor is not None else []) + (["--fields"] if order else [])
    code, output = run(psnr)
    for line in output.splitlines():
        if re.match(r"(mean|PASS|FAIL)", line):
            print(f"        {line}")
    if code != 0:
        print(output)
        return False
    return True


def code_clip(rslenc, clip, output, size, fmt, depth, slice_mbs, rate, floor, order=None):
    """Encode, decode and compare one clip, interlaced when the field order is given"""
    if clip is None:
        print(output)
        return False
    width, height = size.split("x")
    stem = clip[:-4] + (f"_{order}" if order else "")
    interlace = ["-I", order] if order else []
    steps = [
        [rslenc, "encode", "-i", clip, "-W", width, "-H", height, "-f", fmt, "-d",
         str(depth), "-s", str(slice_mbs), "-r", rate, "-o", f"{stem}_{rate}.rsl"] + interlace,
        [rslenc, "decode", "-i", f"{stem}_{rate}.rsl", "-o", f"{stem}_{rate}_dec.yuv"],
        [sys.executable, os.path.join(HERE, "psnr.py"), clip, f"{stem}_{rate}_dec.yuv",
         "-W", width, "-H", height, "-f", fmt, "-d", str(depth)]
        + (["--floor", str(floor)] if floor is not None else [])
        + (["--fields"] if order else []),
    ]
    for step in steps:
        code, output = run(step)
        summary = [line for line in output.splitlines()
                   if re.match(r"(bytes|mean|scales|smaller|PASS|FAIL|decoded)", line)]
        for line in summary:
            print(f"        {line}")
        if code != 0:
            print(output)
            return False

        # The decoder reads the field order back from the header
        if order and step[1] == "decode" and f"interlaced {order} field first" not in output:
            print(f"        decoder did not report the {order} field first")
            return False
    return True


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
        name = f"{source} {size} {fmt} {depth}-bit slices of {slice_mbs} at {rate} rate"
        clip, output = make_clip(args.build, source, size, fmt, depth, frames)
        ok = code_clip(rslenc, clip, output, size, fmt, depth, slice_mbs, rate, floor)
        print(f"  {'pass' if ok else 'FAIL'}  {name}", flush=True)
        passed += ok
        failed += not ok

    # Interlaced clips, PSNR per field
    print("interlaced clips", flush=True)
    for index, clip_spec in enumerate(INTERLACED_CLIPS):
        source, size, fmt, depth, slice_mbs, rate, order, floor = clip_spec
        name = (f"{source} {size} {fmt} {depth}-bit slices of {slice_mbs} at {rate} rate, "
                f"{order} field first")
        if source == "generated":
            clip = generate_clip(args.build, size, fmt, depth, 2, 400 + index)
            clip, output = weave_clip(clip, size, fmt, 2), ""
        elif shutil.which("ffmpeg") is None:
            clip, output = None, "ffmpeg not found"
        else:
            clip, output = make_clip(args.build, source, size, fmt, depth, 1, woven=True)
        ok = code_clip(rslenc, clip, output, size, fmt, depth, slice_mbs, rate, floor, order)
        print(f"  {'pass' if ok else 'FAIL'}  {name}", flush=True)
        passed += ok
        failed += not ok

    # Alpha clips, checked by rslenc and by the Python decoder
    print("alpha clips", flush=True)
    for index, clip_spec in enumerate(ALPHA_CLIPS):
        source, size, fmt, depth, slice_mbs, rate, frames, kind = clip_spec
        if source != "generated" and shutil.which("ffmpeg") is None:
            ok = False
        else:
            ok = alpha_clip(args.build, rslenc, clip_spec, index)
        print(f"  {'pass' if ok else 'FAIL'}  {source} {size} {fmt} {depth}-bit slices of "
              f"{slice_mbs} at {rate} rate, {kind} alpha", flush=True)
        passed += ok
        failed += not ok

    # Interlaced alpha clips, alpha fields placed by both decoders
    print("interlaced alpha clips", flush=True)
    for index, clip_spec in enumerate(INTERLACED_ALPHA_CLIPS):
        source, size, fmt, depth, slice_mbs, rate, frames, kind, order = clip_spec
        if source != "generated" and shutil.which("ffmpeg") is None:
            ok = False
        else:
            ok = alpha_clip(args.build, rslenc, clip_spec[:8], 50 + index, order)
        print(f"  {'pass' if ok else 'FAIL'}  {source} {size} {fmt} {depth}-bit slices of "
              f"{slice_mbs} at {rate} rate, {kind} alpha, {order} field first", flush=True)
        passed += ok
        failed += not ok

    # Proxy clips, main frame unchanged and proxy picture checked here
    print("proxy clips", flush=True)
    for index, clip_spec in enumerate(PROXY_CLIPS):
        source, size, fmt, depth, slice_mbs, rate, order, alpha, _ = clip_spec
        if source != "generated" and shutil.which("ffmpeg") is None:
            ok = False
        else:
            ok = proxy_clip(args.build, rslenc, clip_spec, index)
        print(f"  {'pass' if ok else 'FAIL'}  {source} {size} {fmt} {depth}-bit slices of "
              f"{slice_mbs} at {rate} rate with a proxy"
              + (f", {order} field first" if order else "") + (", luma alpha" if alpha else ""),
              flush=True)
        passed += ok
        failed += not ok

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
