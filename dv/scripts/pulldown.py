#!/usr/bin/env python3
import argparse
import json
import pathlib
import shutil
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import textures  # noqa: E402

SOURCES = ("testsrc2", "mandelbrot", "sierpinski", "texture")


def ffmpeg_path():
    path = shutil.which("ffmpeg")
    if path is None:
        raise SystemExit("pulldown.py: ffmpeg is not installed")
    return path


# SOURCE FRAMES
# A frame is a (2, lines, width) array: luma, and chroma with Cb and Cr alternating by pixel.
def texture_scene(args, width, lines, seed):
    """Translating texture of textures.py at its own default band, moving per film frame."""
    options = textures.parse(["unused", "--width", str(width), "--height", str(lines),
                              "--vx", str(args.vx), "--vy", str(args.vy), "--seed", str(seed)])
    return textures.Scene(options)


def texture_frame(scene, time):
    luma, cb, cr = scene.render(time)
    chroma = np.empty(luma.shape, dtype=np.uint16)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    return np.stack([luma.astype(np.uint16), chroma])


def render(source, width, lines, rate, count, args=None, second=False):
    if source == "texture":
        # a second texture scene takes the next seed, so the two scenes differ
        seed = args.seed + (1 if second else 0)
        scene = texture_scene(args, width, lines, seed)
        graph = f"texture vx={args.vx} vy={args.vy} seed={seed} per film frame"
        return [texture_frame(scene, float(n)) for n in range(count)], graph
    graph = f"{source}=size={width}x{lines}:rate={rate}"
    if source == "sierpinski":
        # Seeded, because its default seed is drawn at random on every run, and a
        # clip with it would then differ from one run of a test to the next.
        graph += f":seed={(args.seed if args else 1) + (1 if second else 0)}"
    command = [ffmpeg_path(), "-v", "error", "-nostdin", "-f", "lavfi", "-i", graph,
               "-frames:v", str(count), "-f", "rawvideo", "-pix_fmt", "yuv422p10le", "-"]
    words = np.frombuffer(subprocess.run(command, check=True, capture_output=True).stdout, "<u2")
    size = width * lines * 2
    if words.size != count * size:
        raise SystemExit(f"pulldown.py: {source} gave {words.size} words, expected {count * size}")
    frames = []
    for n in range(count):
        planar = words[n * size:(n + 1) * size]
        luma = planar[:width * lines].reshape(lines, width)
        chroma = np.empty((lines, width), dtype=np.uint16)
        half = width * lines // 2
        chroma[:, 0::2] = planar[width * lines:width * lines + half].reshape(lines, width // 2)
        chroma[:, 1::2] = planar[width * lines + half:].reshape(lines, width // 2)
        frames.append(np.stack([luma, chroma]))
    return frames, graph


def to_planar(frame):
    luma, chroma = frame
    return np.concatenate([luma.ravel(), chroma[:, 0::2].ravel(), chroma[:, 1::2].ravel()])


def from_planar(words, width, lines):
    luma = words[:width * lines].reshape(lines, width)
    chroma = np.empty((lines, width), dtype=np.uint16)
    half = width * lines // 2
    chroma[:, 0::2] = words[width * lines:width * lines + half].reshape(lines, width // 2)
    chroma[:, 1::2] = words[width * lines + half:].reshape(lines, width // 2)
    return np.stack([luma, chroma])


# FILTERS
# Frames go through ffmpeg as raw video on stdin, so both scenes of a cut share one filter run.
def filter_frames(frames, width, lines, rate, filters):
    command = [ffmpeg_path(), "-v", "error", "-nostdin", "-f", "rawvideo",
               "-pix_fmt", "yuv422p10le", "-s", f"{width}x{lines}", "-r", str(rate), "-i", "-",
               "-vf", filters, "-f", "rawvideo", "-pix_fmt", "yuv422p10le", "-"]
    data = b"".join(np.ascontiguousarray(to_planar(f), dtype="<u2").tobytes() for f in frames)
    words = np.frombuffer(subprocess.run(command, input=data, check=True,
                                         capture_output=True).stdout, "<u2")
    size = width * lines * 2
    if words.size % size:
        raise SystemExit(f"pulldown.py: {filters} gave {words.size} words, not whole frames")
    return [from_planar(words[n * size:(n + 1) * size], width, lines)
            for n in range(words.size // size)], command


def split_fields(woven):
    """Top field first, as telecine with first_field=top and interlace with scan=tff weave."""
    fields = []
    for frame in woven:
        fields.append((False, frame[:, 0::2]))
        fields.append((True, frame[:, 1::2]))
    return fields


# PICTURES OF ONE SCENE OR TWO
def pictures(args, frames):
    """Pictures as (bottom, samples) from the source frames of one run through ffmpeg."""
    width, height = args.width, args.height
    if args.pattern == "video":
        if args.scan == "frames":
            return [(False, f) for f in frames], None
        woven, command = filter_frames(frames, width, height, args.rate,
                                       "interlace=scan=tff:lowpass=off")
        return split_fields(woven), command
    telecine = f"telecine=first_field=top:pattern={args.pattern}"
    if args.scan == "frames":
        # Every line doubled, so both fields of a woven frame hold the whole film frame
        doubled = [np.repeat(f, 2, axis=1) for f in frames]
        woven, command = filter_frames(doubled, width, 2 * height, args.rate, telecine)
        return [(False, samples) for _, samples in split_fields(woven)], command
    woven, command = filter_frames(frames, width, height, args.rate, telecine)
    return split_fields(woven), command


def frames_needed(args, count):
    if args.pattern == "video":
        return count + 2
    fields_per_frame = 2.0 if args.pattern == "22" else 2.5
    return int(count / fields_per_frame) + 4


# PROVENANCE
def identify(sample, bottom, scenes, scan):
    """(scene, frame) of the source frame whose field or frame equals the picture exactly."""
    found = []
    for scene, frames in enumerate(scenes):
        for n, frame in enumerate(frames):
            whole = frame if scan == "frames" else frame[:, int(bottom)::2]
            if whole.shape == sample.shape and np.array_equal(whole, sample):
                found.append((scene, n))
    return found


def make_clip(args):
    wanted = args.pictures
    count = frames_needed(args, wanted)
    first, graph_a = render(args.source, args.width, args.height, args.rate, count, args)
    scenes = [first]
    graphs = [graph_a]
    if args.join or args.splice:
        second, graph_b = render(args.second, args.width, args.height, args.rate, count, args,
                                 second=True)
        scenes.append(second)
        graphs.append(graph_b)

    if args.join:
        joined = first[:args.join] + second
        out, command = pictures(args, joined)
    elif args.splice:
        at, start = args.splice
        before, command = pictures(args, first)
        after, _ = pictures(args, second)
        out = before[:at] + after[start:]
    else:
        out, command = pictures(args, first)
    if len(out) < wanted:
        raise SystemExit(f"pulldown.py: ffmpeg gave {len(out)} pictures, {wanted} asked for")
    out = out[:wanted]

    listed = []
    for n, (bottom, samples) in enumerate(out):
        if samples.max() > 1023:
            raise SystemExit(f"pulldown.py: picture {n} has a sample wider than ten bits")
        found = identify(samples, bottom, scenes, args.scan)
        if len(found) != 1:
            raise SystemExit(f"pulldown.py: picture {n} matches {len(found)} source frames")
        if args.scan == "fields" and n and bottom == out[n - 1][0]:
            raise SystemExit(f"pulldown.py: pictures {n - 1} and {n} have one parity")
        listed.append({"bottom": int(bottom), "scene": found[0][0], "frame": found[0][1]})
    return out, listed, graphs, command


def write_clip(args, out, listed, graphs, command):
    args.folder.mkdir(parents=True, exist_ok=True)
    for n, (_, samples) in enumerate(out):
        name = f"picture_{n:04d}.yuv"
        listed[n]["file"] = name
        (args.folder / name).write_bytes(np.ascontiguousarray(to_planar(samples),
                                                              dtype="<u2").tobytes())
    info = {
        "format": "yuv422p10le",
        "width": args.width,
        "lines": out[0][1].shape[1],
        "pattern": args.pattern,
        "scan": args.scan,
        "rate": args.rate,
        "lavfi": graphs,
        "filters": command[command.index("-vf") + 1] if command else "",
        "pictures": listed,
    }
    (args.folder / "clip.json").write_text(json.dumps(info, indent=1) + "\n")
    if args.truth:
        write_truth(args)


# Film frame n of the texture rendered at n + j/64 for every j asked for, the position that an
# output at alpha j between frames n and n + 1 shows
def write_truth(args):
    scene = texture_scene(args, args.width, args.height, args.seed)
    frames = frames_needed(args, args.pictures)
    for n in range(frames):
        for step in args.truth:
            name = f"truth_{n:04d}_{step:02d}.yuv"
            (args.folder / name).write_bytes(np.ascontiguousarray(
                to_planar(texture_frame(scene, n + step / 64.0)), dtype="<u2").tobytes())


def parse(argv):
    p = argparse.ArgumentParser(
        description="Write pull-down clips made by ffmpeg's telecine filter (or video clips made "
                    "by its interlace filter) as one planar yuv422p10le file per picture, and "
                    "clip.json with the parity, scene and source frame of every picture.")
    p.add_argument("folder", type=pathlib.Path, help="output folder, created if missing")
    p.add_argument("--pattern", choices=("23", "22", "video"), default="23")
    p.add_argument("--scan", choices=("fields", "frames"), default="fields",
                   help="send fields of height/2 lines, or whole frames of height lines")
    p.add_argument("--source", choices=SOURCES, default="testsrc2")
    p.add_argument("--second", choices=SOURCES, default="sierpinski",
                   help="scene after a join or a splice")
    p.add_argument("--rate", type=int, default=24,
                   help="film frames per second, or progressive frames for video")
    p.add_argument("--width", type=int, default=128)
    p.add_argument("--height", type=int, default=64, help="frame lines")
    p.add_argument("--pictures", type=int, default=20)
    p.add_argument("--join", type=int, default=0, metavar="FRAME",
                   help="film frames from the second scene from this frame on, before pull-down")
    p.add_argument("--splice", type=int, nargs=2, default=None, metavar=("AT", "FROM"),
                   help="pictures from AT on are those from FROM on of the second scene's "
                        "pull-down")
    p.add_argument("--vx", type=int, default=8,
                   help="texture motion per film frame, quarter pels horizontally")
    p.add_argument("--vy", type=int, default=0,
                   help="texture motion per film frame, quarter pels vertically")
    p.add_argument("--seed", type=int, default=1, help="texture seed")
    p.add_argument("--truth", type=lambda text: [int(j) for j in text.split(",")], default=[],
                   metavar="J,J", help="texture only: also write every film frame n at n + J/64 "
                                       "as truth_NNNN_JJ.yuv")
    args = p.parse_args(argv)
    if args.width % 32 or args.height % 16 or args.width <= 0 or args.height <= 0:
        p.error("width must be a multiple of 32 and height a multiple of 16")
    if args.join and args.splice:
        p.error("a clip has a join or a splice, not both")
    if args.truth and (args.source != "texture" or args.join or args.splice or
                       any(not 0 <= j < 64 for j in args.truth)):
        p.error("--truth needs the texture source alone and steps from 0 to 63")
    if args.splice and args.scan == "fields" and (args.splice[0] - args.splice[1]) % 2:
        p.error("a splice of fields keeps the parity order, so AT and FROM must be both even or "
                "both odd")
    return args


def self_check():
    """Cadence of every pattern, the join and the splice, determinism."""
    failures = []

    def frames_of(listed):
        return [(p["scene"], p["frame"]) for p in listed]

    with tempfile.TemporaryDirectory() as work:
        root = pathlib.Path(work)

        def clip(name, *extra):
            args = parse([str(root / name), "--width", "128", "--height", "64", "--pictures",
                          "12", *extra])
            out, listed, graphs, command = make_clip(args)
            write_clip(args, out, listed, graphs, command)
            return out, json.loads((root / name / "clip.json").read_text())["pictures"]

        _, fields32 = clip("f32")
        _, again = clip("again")
        _, frames32 = clip("p32", "--scan", "frames")
        _, fields22 = clip("f22", "--pattern", "22")
        _, video = clip("video", "--pattern", "video", "--rate", "60")
        joined_out, joined = clip("join", "--join", "3")
        joined_again, _ = clip("join_again", "--join", "3")
        _, spliced = clip("splice", "--splice", "6", "2")
        texture_out, texture = clip("texture", "--source", "texture", "--vx", "8", "--vy", "4",
                                    "--truth", "32")

        counts = [0] * 8
        for scene, frame in frames_of(fields32):
            if frame < 8:
                counts[frame] += 1
        if counts[:4] != [2, 3, 2, 3]:
            failures.append(f"3:2 fields show the film frames {counts[:4]} times, 2 3 2 3 "
                            "expected")
        if [p["bottom"] for p in fields32] != [n % 2 for n in range(12)]:
            failures.append("3:2 fields do not alternate from the top field")
        if fields32 != again:
            failures.append("the same clip was made twice with different pictures")
        if any(not np.array_equal(a[1], b[1]) for a, b in zip(joined_out, joined_again)):
            failures.append("the same clip with a sierpinski scene was made twice with different pictures")
        if [f for _, f in frames_of(frames32)][:5] != [0, 0, 1, 1, 1]:
            failures.append("3:2 frames do not repeat the film frames 2 and 3 times")
        if [f for _, f in frames_of(fields22)][:6] != [0, 0, 1, 1, 2, 2]:
            failures.append("2:2 fields do not take two fields from every film frame")
        if [f for _, f in frames_of(video)] != list(range(12)):
            failures.append("video fields do not come from one frame each")
        if frames_of(joined)[6:8] != [(0, 2), (1, 0)]:
            failures.append("the join does not start the second scene at film frame 3")
        if frames_of(spliced)[5][0] != 0 or frames_of(spliced)[6] != (1, 1):
            failures.append("the splice does not take the second scene from its picture 2 on")

        # 2 pels right and 1 line down per film frame, top field first
        if [f for _, f in frames_of(texture)][:5] != [0, 0, 1, 1, 1]:
            failures.append("3:2 texture fields do not repeat the film frames 2 and 3 times")
        top0, top1 = texture_out[0][1], texture_out[2][1]
        if not np.array_equal(top1[:, 1:, 2:], texture_out[1][1][:, :-1, :-2]):
            failures.append("texture frame 1 is not frame 0 moved by (2, 1)")
        if np.array_equal(top0, top1):
            failures.append("texture frames 0 and 1 are the same")
        half = np.fromfile(root / "texture" / "truth_0000_32.yuv", dtype="<u2")
        if half.size != 128 * 64 * 2 or np.array_equal(half, to_planar(np.stack(
                [np.zeros((64, 128)), np.zeros((64, 128))]))):
            failures.append("no truth picture at frame 0 plus one half")
    for failure in failures:
        print("FAIL", failure)
    print("PASS: pulldown_check" if not failures else "FAIL: pulldown_check")
    return 1 if failures else 0


def main(argv):
    if argv == ["--self-check"]:
        return self_check()
    args = parse(argv)
    out, listed, graphs, command = make_clip(args)
    write_clip(args, out, listed, graphs, command)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
