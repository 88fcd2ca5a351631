#!/usr/bin/env python3
import argparse
import json
import math
import pathlib
import sys

import numpy as np

LUMA_MID = 502.0
LUMA_SWING = 420.0  # stays inside 64..940
CHROMA_MID = 512.0
CHROMA_SWING = 200.0
PHOTO_NAME = "scikit-image astronaut"


def make_waves(rng, count, cutoff, swing):
    """Random plane waves below cutoff (cycles per pixel), amplitudes summing to swing."""
    radius = cutoff * np.sqrt(rng.uniform(0.02, 1.0, count))
    angle = rng.uniform(0.0, 2.0 * math.pi, count)
    weight = 1.0 / (0.02 + radius)  # more energy at low frequencies
    amplitude = swing * weight / weight.sum()
    return {
        "fx": radius * np.cos(angle),
        "fy": radius * np.sin(angle),
        "phase": rng.uniform(0.0, 2.0 * math.pi, count),
        "amplitude": amplitude,
    }


def evaluate(waves, u, v, mid):
    """Sum of waves at the grid u (columns) by v (rows), both texture coordinates."""
    total = np.full((v.size, u.size), mid)
    for fx, fy, phase, amplitude in zip(waves["fx"], waves["fy"], waves["phase"],
                                        waves["amplitude"]):
        # sin(a + b) split into outer products, so the cost is one pass per wave
        a = 2.0 * math.pi * fx * u
        b = 2.0 * math.pi * fy * v + phase
        total += amplitude * (np.outer(np.cos(b), np.sin(a)) + np.outer(np.sin(b), np.cos(a)))
    return total


def to_samples(values, low, high):
    return np.clip(np.floor(values + 0.5), low, high).astype("<u2")


def photo_planes(scale):
    """The photograph as 10-bit Y, Cb and Cr planes (BT.709, video range), resized by scale."""
    from scipy import ndimage
    from skimage import data, transform

    rgb = data.astronaut().astype(np.float64) / 255.0
    if scale != 1.0:
        shape = (round(rgb.shape[0] * scale), round(rgb.shape[1] * scale))
        rgb = transform.resize(rgb, shape, order=3, anti_aliasing=scale < 1.0)
    red, green, blue = rgb[..., 0], rgb[..., 1], rgb[..., 2]
    luma = 0.2126 * red + 0.7152 * green + 0.0722 * blue
    cb = (blue - luma) / 1.8556
    cr = (red - luma) / 1.5748

    # Cubic spline coefficients, so every picture samples the same continuous image
    planes = (64.0 + 876.0 * luma, 512.0 + 896.0 * cb, 512.0 + 896.0 * cr)
    return [ndimage.spline_filter(plane, order=3, mode="mirror") for plane in planes]


def sample_photo(coefficients, u, v):
    """Spline of one plane at columns u by rows v, photograph centred on texture (0, 0)."""
    from scipy import ndimage

    rows, columns = coefficients.shape
    grid_v, grid_u = np.meshgrid(v + rows / 2.0, u + columns / 2.0, indexing="ij")
    return ndimage.map_coordinates(coefficients, [grid_v, grid_u], order=3, mode="mirror",
                                   prefilter=False)


class Scene:
    def __init__(self, args):
        rng = np.random.default_rng(args.seed)
        self.args = args
        if args.scene == "photo":
            self.photo = photo_planes(args.photo_scale)
            return
        self.luma = make_waves(rng, args.waves, args.cutoff, LUMA_SWING)
        self.cb = make_waves(rng, args.waves // 2, args.cutoff / 2, CHROMA_SWING)
        self.cr = make_waves(rng, args.waves // 2, args.cutoff / 2, CHROMA_SWING)

    def coordinates(self, x, y, t):
        """Texture coordinates seen at picture position (x, y) at time t in pictures."""
        a = self.args
        if a.scene == "translate":
            return x - t * a.vx / 4.0, y - t * a.vy / 4.0
        # pan with zoom about the picture centre, the photograph too
        scale = a.zoom ** t
        cx, cy = a.width / 2.0, a.height / 2.0
        return ((x - cx) / scale + cx - t * a.vx / 4.0,
                (y - cy) / scale + cy - t * a.vy / 4.0)

    def render(self, t):
        a = self.args
        x = np.arange(a.width, dtype=np.float64)
        y = np.arange(a.height, dtype=np.float64)
        u, v = self.coordinates(x, y, t)

        # chroma sited at the even luma columns
        uc, vc = self.coordinates(x[0::2], y, t)
        if a.scene == "photo":
            luma, cb, cr = self.photo
            return (to_samples(sample_photo(luma, u - a.width / 2.0, v - a.height / 2.0), 0, 1023),
                    to_samples(sample_photo(cb, uc - a.width / 2.0, vc - a.height / 2.0), 0, 1023),
                    to_samples(sample_photo(cr, uc - a.width / 2.0, vc - a.height / 2.0), 0, 1023))
        luma = to_samples(evaluate(self.luma, u, v, LUMA_MID), 0, 1023)
        cb = to_samples(evaluate(self.cb, uc, vc, CHROMA_MID), 0, 1023)
        cr = to_samples(evaluate(self.cr, uc, vc, CHROMA_MID), 0, 1023)
        return luma, cb, cr


def write_picture(path, planes):
    with open(path, "wb") as out:
        for plane in planes:
            out.write(np.ascontiguousarray(plane, dtype="<u2").tobytes())


def parse(argv):
    p = argparse.ArgumentParser(
        description="Write band-limited pictures, or a photograph, with known motion as "
                    "yuv422p10le files (planes Y, Cb, Cr of little-endian 16-bit words, chroma "
                    "sited at the even columns) and scene.json with the geometry and motion.")
    p.add_argument("folder", type=pathlib.Path, help="output folder, created if missing")
    p.add_argument("--scene", choices=("translate", "panzoom", "photo"), default="translate",
                   help="photo pans and zooms the astronaut picture that scikit-image ships")
    p.add_argument("--width", type=int, default=256)
    p.add_argument("--height", type=int, default=128)
    p.add_argument("--pictures", type=int, default=8)
    p.add_argument("--vx", type=int, default=5, help="horizontal motion, quarter pels per picture")
    p.add_argument("--vy", type=int, default=-3, help="vertical motion, quarter pels per picture")
    p.add_argument("--zoom", type=float, default=1.01, help="scale per picture (panzoom, photo)")
    p.add_argument("--photo-scale", type=float, default=0.5,
                   help="size of the photograph against its 512x512 original")
    p.add_argument("--cutoff", type=float, default=0.18, help="highest frequency, cycles per pixel")
    p.add_argument("--waves", type=int, default=24)
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--midpoints", action="store_true",
                   help="also write each picture at t + 1/2, the true position at alpha one half")
    args = p.parse_args(argv)
    if args.width % 32 or args.height % 8 or args.width <= 0 or args.height <= 0:
        p.error("width must be a multiple of 32 and height a multiple of 8")
    if not 0 < args.cutoff < 0.5:
        p.error("cutoff must be between 0 and 0.5 cycles per pixel")
    if args.waves < 2:
        p.error("at least two waves are needed")
    return args


def read_picture(path, width, height):
    words = np.fromfile(path, dtype="<u2")
    luma = words[:width * height].reshape(height, width)
    chroma = words[width * height:].reshape(2, height, width // 2)
    return luma, chroma[0], chroma[1]


def self_check():
    """Determinism, exact whole-pel translation, zoom 1 equals translation, sample range."""
    import tempfile
    failures = []
    with tempfile.TemporaryDirectory() as work:
        root = pathlib.Path(work)

        def run(name, *extra):
            main([str(root / name), "--width", "128", "--height", "32", "--pictures", "2",
                  *extra])
            return [read_picture(root / name / f"picture_{n:04d}.yuv", 128, 32) for n in range(2)]

        first = run("a", "--vx", "8", "--vy", "-4", "--seed", "5")
        again = run("b", "--vx", "8", "--vy", "-4", "--seed", "5")
        other = run("c", "--vx", "8", "--vy", "-4", "--seed", "6")
        zoom = run("d", "--vx", "8", "--vy", "-4", "--seed", "5", "--scene", "panzoom",
                   "--zoom", "1.0")
        if any(not np.array_equal(x, y) for p, q in zip(first, again) for x, y in zip(p, q)):
            failures.append("same seed gave different pictures")
        if np.array_equal(first[0][0], other[0][0]):
            failures.append("another seed gave the same picture")
        if any(not np.array_equal(x, y) for p, q in zip(first, zoom) for x, y in zip(p, q)):
            failures.append("panzoom at zoom 1 differs from translate")

        # 2 pels right and 1 line up per picture, one chroma sample right
        (y0, cb0, cr0), (y1, cb1, cr1) = first
        if not np.array_equal(y1[:-1, 2:], y0[1:, :-2]):
            failures.append("luma does not translate by (2, -1)")
        if not (np.array_equal(cb1[:-1, 1:], cb0[1:, :-1]) and
                np.array_equal(cr1[:-1, 1:], cr0[1:, :-1])):
            failures.append("chroma does not translate by (1, -1)")
        if y0.min() < 64 or y0.max() > 940:
            failures.append("luma outside 64..940")

        # chroma waves drawn on the luma grid land on chroma at even columns
        args = parse([str(root / "e"), "--scene", "panzoom", "--width", "64", "--height", "16"])
        scene = Scene(args)
        scene.luma = scene.cb
        luma, cb, _ = scene.render(1.3)
        offset = int(CHROMA_MID - LUMA_MID)
        if not np.array_equal(luma[:, 0::2].astype(int), cb.astype(int) - offset):
            failures.append("chroma is not sited at the even columns")

        # The photograph comes from scikit-image, so a missing package fails the check
        try:
            photo = run("f", "--vx", "8", "--vy", "-4", "--scene", "photo", "--zoom", "1.0")
            photo_again = run("g", "--vx", "8", "--vy", "-4", "--scene", "photo", "--zoom", "1.0")
        except ImportError as error:
            failures.append(f"photograph not available: {error}")
        else:
            (y0, cb0, _), (y1, cb1, _) = photo
            if any(not np.array_equal(x, y) for p, q in zip(photo, photo_again)
                   for x, y in zip(p, q)):
                failures.append("the photograph rendered twice differs")
            if not (np.array_equal(y1[:-1, 2:], y0[1:, :-2]) and
                    np.array_equal(cb1[:-1, 1:], cb0[1:, :-1])):
                failures.append("the photograph does not translate by (2, -1)")
            if y0.min() < 64 or y0.max() > 940 or y0.std() < 20:
                failures.append("photograph luma outside 64..940 or nearly flat")
    for failure in failures:
        print("FAIL", failure)
    print("PASS: textures_check" if not failures else "FAIL: textures_check")
    return 1 if failures else 0


def main(argv):
    if argv == ["--self-check"]:
        return self_check()
    args = parse(argv)
    args.folder.mkdir(parents=True, exist_ok=True)
    scene = Scene(args)

    pictures, midpoints = [], []
    for n in range(args.pictures):
        name = f"picture_{n:04d}.yuv"
        write_picture(args.folder / name, scene.render(float(n)))
        pictures.append(name)
        if args.midpoints and n + 1 < args.pictures:
            name = f"half_{n:04d}.yuv"
            write_picture(args.folder / name, scene.render(n + 0.5))
            midpoints.append(name)

    info = {
        "format": "yuv422p10le",
        "width": args.width,
        "height": args.height,
        "scene": args.scene,
        "vx_quarter_pels": args.vx,
        "vy_quarter_pels": args.vy,
        "zoom_per_picture": args.zoom if args.scene != "translate" else 1.0,
        "cutoff": args.cutoff if args.scene != "photo" else None,
        "photo": PHOTO_NAME if args.scene == "photo" else None,
        "photo_scale": args.photo_scale if args.scene == "photo" else None,
        "waves": args.waves,
        "seed": args.seed,
        "pictures": pictures,
        "midpoints": midpoints,
    }
    (args.folder / "scene.json").write_text(json.dumps(info, indent=2) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
