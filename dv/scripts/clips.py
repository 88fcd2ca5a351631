#!/usr/bin/env python3
import argparse
import json
import pathlib
import shutil
import subprocess
import sys
import tempfile

import numpy as np

# lavfi sources, at the progressive rate that the interlace filter halves
SOURCES = {
    "testsrc2": "testsrc2=size={width}x{height}:rate=120",
    "mandelbrot": "mandelbrot=size={width}x{height}:rate=120:end_pts=2:maxiter=256",
}


def ffmpeg_path():
    path = shutil.which("ffmpeg")
    if path is None:
        raise SystemExit("clips.py: ffmpeg is not installed")
    return path


def source_graph(args):
    graph = SOURCES[args.source].format(width=args.width, height=args.height)
    if args.static:
        # one picture repeated, so every field of one parity is the same
        graph += ",trim=end_frame=1,loop=loop=-1:size=1:start=0"
    return graph


def run_ffmpeg(args, filters, frames, path):
    command = [ffmpeg_path(), "-v", "error", "-nostdin", "-f", "lavfi", "-i", source_graph(args),
               "-vf", filters, "-frames:v", str(frames), "-f", "rawvideo",
               "-pix_fmt", "yuv422p10le", "-y", str(path)]
    subprocess.run(command, check=True)
    return command


def split_planes(words, width, height):
    luma = words[:width * height].reshape(height, width)
    chroma = words[width * height:].reshape(2, height, width // 2)
    return luma, chroma[0], chroma[1]


def make_clip(args):
    """Fields from ffmpeg's separatefields, each checked against the woven frame it came from."""
    scan = args.order
    interlace = f"format=yuv422p10le,interlace=scan={scan}:lowpass={args.lowpass}"
    frames = (args.fields + 1) // 2
    field_words = args.width * (args.height // 2) * 2
    frame_words = args.width * args.height * 2

    with tempfile.TemporaryDirectory() as work:
        work = pathlib.Path(work)
        command = run_ffmpeg(args, interlace + ",separatefields", args.fields, work / "fields.raw")
        run_ffmpeg(args, interlace, frames, work / "frames.raw")
        fields = np.fromfile(work / "fields.raw", dtype="<u2")
        woven = np.fromfile(work / "frames.raw", dtype="<u2")

    if fields.size != args.fields * field_words or woven.size != frames * frame_words:
        raise SystemExit(f"clips.py: ffmpeg wrote {fields.size} and {woven.size} words, "
                         f"expected {args.fields * field_words} and {frames * frame_words}")
    if fields.max() > 1023:
        raise SystemExit("clips.py: a sample is wider than ten bits")

    first_bottom = scan == "bff"
    out = []
    for n in range(args.fields):
        bottom = first_bottom != bool(n % 2)
        field = fields[n * field_words:(n + 1) * field_words]
        frame = woven[(n // 2) * frame_words:(n // 2 + 1) * frame_words]
        for plane, whole in zip(split_planes(field, args.width, args.height // 2),
                                split_planes(frame, args.width, args.height)):
            if not np.array_equal(plane, whole[int(bottom)::2]):
                raise SystemExit(f"clips.py: field {n} is not the "
                                 f"{'bottom' if bottom else 'top'} field of frame {n // 2}")
        out.append((bottom, field))
    return out, command


def write_clip(args, fields, command):
    args.folder.mkdir(parents=True, exist_ok=True)
    listed = []
    for n, (bottom, field) in enumerate(fields):
        name = f"field_{n:04d}.yuv"
        (args.folder / name).write_bytes(np.ascontiguousarray(field, dtype="<u2").tobytes())
        listed.append({"file": name, "bottom": int(bottom)})
    info = {
        "format": "yuv422p10le",
        "width": args.width,
        "height": args.height,
        "field_height": args.height // 2,
        "source": args.source,
        "static": args.static,
        "order": args.order,
        "lowpass": args.lowpass,
        "lavfi": command[command.index("-i") + 1],
        "filters": command[command.index("-vf") + 1],
        "fields": listed,
    }
    (args.folder / "clip.json").write_text(json.dumps(info, indent=2) + "\n")


def parse(argv):
    p = argparse.ArgumentParser(
        description="Write interlaced clips made by ffmpeg (a lavfi source through the interlace "
                    "filter) as one file per field, planar yuv422p10le of width by height/2, "
                    "and clip.json with the parity of every field.")
    p.add_argument("folder", type=pathlib.Path, help="output folder, created if missing")
    p.add_argument("--source", choices=sorted(SOURCES), default="testsrc2")
    p.add_argument("--width", type=int, default=256)
    p.add_argument("--height", type=int, default=128, help="frame lines")
    p.add_argument("--fields", type=int, default=8)
    p.add_argument("--order", choices=("tff", "bff"), default="tff")
    p.add_argument("--lowpass", choices=("off", "linear", "complex"), default="linear")
    p.add_argument("--static", action="store_true", help="repeat the first picture of the source")
    args = p.parse_args(argv)
    if args.width % 32 or args.height % 16 or args.width <= 0 or args.height <= 0:
        p.error("width must be a multiple of 32 and height a multiple of 16")
    if args.fields < 1:
        p.error("at least one field is needed")
    return args


def self_check():
    """Parity order, static and moving clips, determinism."""
    failures = []
    with tempfile.TemporaryDirectory() as work:
        root = pathlib.Path(work)

        def clip(name, *extra):
            args = parse([str(root / name), "--width", "128", "--height", "64", "--fields", "6",
                          *extra])
            fields, command = make_clip(args)
            write_clip(args, fields, command)
            return fields, json.loads((root / name / "clip.json").read_text())

        top, top_info = clip("top", "--order", "tff")
        again, _ = clip("again", "--order", "tff")
        bottom, _ = clip("bottom", "--order", "bff", "--source", "mandelbrot")
        frozen, _ = clip("frozen", "--order", "bff", "--static")

        if [f["bottom"] for f in top_info["fields"]] != [0, 1, 0, 1, 0, 1]:
            failures.append("top-first clip does not alternate from the top field")
        if [b for b, _ in bottom] != [True, False, True, False, True, False]:
            failures.append("bottom-first clip does not alternate from the bottom field")
        if any(not np.array_equal(x, y) for (_, x), (_, y) in zip(top, again)):
            failures.append("the same clip was made twice with different samples")
        if any(not np.array_equal(frozen[n][1], frozen[n + 2][1]) for n in range(4)):
            failures.append("static clip changes between fields of one parity")
        if np.array_equal(frozen[0][1], frozen[1][1]):
            failures.append("static clip has the same samples in both parities")
        if all(np.array_equal(top[n][1], top[n + 2][1]) for n in range(4)):
            failures.append("moving clip does not move")
        if np.array_equal(bottom[0][1], bottom[2][1]):
            failures.append("mandelbrot clip does not move")
        for name, fields in (("top", top), ("bottom", bottom), ("frozen", frozen)):
            for n, (_, field) in enumerate(fields):
                if (root / name / f"field_{n:04d}.yuv").read_bytes() != field.tobytes():
                    failures.append(f"{name} field {n} file differs from the samples")
    for failure in failures:
        print("FAIL", failure)
    print("PASS: clips_check" if not failures else "FAIL: clips_check")
    return 1 if failures else 0


def main(argv):
    if argv == ["--self-check"]:
        return self_check()
    args = parse(argv)
    fields, command = make_clip(args)
    write_clip(args, fields, command)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
