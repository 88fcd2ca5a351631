#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict

# UNITS
# The units of the architecture, each a top module with the files it owns. The estimation
# shell goes with the candidate generator, and the shell of the processing pass and the
# shared blocks have rows of their own.
UNITS = [
    ("sequencer and registers", ["memc_regs*.sv", "memc_seq*.sv"]),
    ("input writer", ["memc_in_*.sv", "memc_stats_link.sv"]),
    ("buffer manager and AXI master", ["memc_fbm.sv", "memc_axi_*.sv"]),
    ("reference tile cache", ["memc_tile_cache*.sv"]),
    ("up-converter", ["memc_upconv*.sv", "memc_out_raster.sv"]),
    ("candidate generator and vector memory", ["memc_me.sv", "memc_me_cand*.sv",
                                               "memc_vec_mem*.sv"]),
    ("match engine", ["memc_match*.sv"]),
    ("vector post-processor", ["memc_vpost*.sv"]),
    ("global motion fitter", ["memc_gmf*.sv"]),
    ("de-interlacer", ["memc_deint*.sv"]),
    ("noise reducer", ["memc_nr.sv"]),
    ("cadence and decision link", ["memc_cadence.sv", "memc_dec_link.sv"]),
    ("processing pass shell", ["memc_proc*.sv"]),
    ("top and shared blocks", ["memc_top.sv", "memc_pkg.sv", "memc_fifo.sv", "memc_ram_*.sv",
                               "memc_eroded_read.sv", "memc_reset_sync.sv", "fake*.sv"]),
]

# Files whose elaborated code has no procedural block, so Verilator gives them no points. Any
# other file without points fails the table.
NO_POINTS = {
    "memc_pkg.sv": "declarations only",
    "memc_seq.sv": "instances and continuous assignments only",
    "memc_ram_sp.sv": "one row of macros in its only instance, no flops and no bank mux",
}

RECORD = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def read_points(paths):
    points = {}
    for path in paths:
        try:
            text = open(path, encoding="latin-1").read()
        except OSError as error:
            raise CoverageError(f"cannot read {path}: {error}")
        lines = text.splitlines()
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path}: not Verilator coverage data")
        for number, line in enumerate(lines[1:], start=2):
            match = RECORD.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if fields.get("t") != "line":
                continue
            try:
                key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["o"])
                attached = parse_lines(fields.get("S", fields["l"]))
            except (KeyError, ValueError):
                raise CoverageError(f"{path}:{number}: point without file, line or kind")
            point = points.setdefault(key, [0, set()])
            point[0] += int(match.group(2))
            point[1] |= attached
    return points


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Verilator 5.052 places the count of a case arm after its statements, so an arm that ends in
# return is never counted. Such arms are left out of the figures and listed.
RETURN_ARM = re.compile(r"\breturn\b")


def countable(points):
    sources = {}
    kept, left_out = {}, []
    for key, value in points.items():
        file, line, column, kind = key
        if kind == "case":
            if file not in sources:
                try:
                    sources[file] = open(file, encoding="latin-1").read().splitlines()
                except OSError:
                    sources[file] = []
            text = sources[file][line - 1] if line <= len(sources[file]) else ""
            if RETURN_ARM.search(text):
                left_out.append((file, line, value[0]))
                continue
        kept[key] = value
    return kept, sorted(left_out)


# A branch is one arm of an if, else or case, as --coverage-line counts it. A line is covered
# when every point attached to it was hit. Instances of one module are summed, in both
# harnesses, and so are the lines a point is attached to in either build. The cover properties
# of --coverage-user are left to their own count.
def file_figures(points):
    line_counts = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    uncovered = defaultdict(list)
    for (file, line, column, kind), (count, attached) in points.items():
        for number in attached:
            previous = line_counts[file].get(number)
            line_counts[file][number] = count if previous is None else min(previous, count)
        if kind != "block":
            branches[file][1] += 1
            branches[file][0] += count > 0
        if count == 0:
            uncovered[file].append((line, column, kind))
    figures = {}
    for file, counts in line_counts.items():
        hit = sum(1 for count in counts.values() if count > 0)
        figures[file] = (hit, len(counts), branches[file][0], branches[file][1],
                         sorted(uncovered[file]))
    return figures


def unit_of(file):
    name = file.rsplit("/", 1)[-1]
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return None


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def row(name, figures, width):
    lines_hit, lines, branches_hit, branches = figures[:4]
    return (f"{name:<{width}}  {percent(lines_hit, lines)} {lines_hit:>6}/{lines:<6}"
            f"  {percent(branches_hit, branches)} {branches_hit:>6}/{branches:<6}")


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage per RTL file and per unit")
    parser.add_argument("--files", nargs="+", required=True,
                        help="file lists of the RTL (rtl/memc.f, rtl/memc_macros.f)")
    parser.add_argument("--min", type=float, default=90.0,
                        help="lowest line and branch coverage of a unit and overall, in percent")
    parser.add_argument("--partial", action="store_true",
                        help="data of some units only: skip the files without data, no minimum")
    parser.add_argument("--uncovered", action="store_true",
                        help="list the points never hit, file by file")
    parser.add_argument("data", nargs="+", help="coverage data files (.dat)")
    args = parser.parse_args()

    try:
        rtl = []
        for listing in args.files:
            rtl += [name for name in open(listing).read().split() if name.endswith(".sv")]
        points = read_points(args.data)
    except (OSError, CoverageError) as error:
        print(f"coverage_table: {error}")
        return 1

    points, left_out = countable(points)
    figures = file_figures(points)
    problems = []
    width = max(len(name) for name in rtl + [unit for unit, _ in UNITS])
    units = {unit: [0, 0, 0, 0] for unit, _ in UNITS}
    print(f"{'file':<{width}}  {'line':>20}  {'branch':>20}")
    for file in rtl:
        unit = unit_of(file)
        if unit is None:
            problems.append(f"{file} belongs to no unit")
            continue
        if file not in figures and args.partial:
            continue
        if file not in figures:
            reason = NO_POINTS.get(file.rsplit("/", 1)[-1])
            if reason is None:
                problems.append(f"no coverage data for {file}")
            print(f"{file:<{width}}  no points ({reason or 'missing'})")
            continue
        print(row(file, figures[file], width))
        units[unit] = [a + b for a, b in zip(units[unit], figures[file][:4])]

    print()
    print(f"{'unit':<{width}}  {'line':>20}  {'branch':>20}")
    for unit, totals in units.items():
        print(row(unit, totals, width))
        if args.partial:
            continue
        if totals[1] == 0:
            problems.append(f"no coverage data for unit {unit}")
            continue
        for name, hit, total in (("line", totals[0], totals[1]),
                                 ("branch", totals[2], totals[3])):
            if total and 100.0 * hit / total < args.min:
                problems.append(f"{unit}: {name} coverage {percent(hit, total).strip()} "
                                f"below {args.min:g}%")
    overall = [sum(column) for column in zip(*units.values())]
    print(row("overall", overall, width))
    if not args.partial:
        for name, hit, total in (("line", overall[0], overall[1]),
                                 ("branch", overall[2], overall[3])):
            if not total or 100.0 * hit / total < args.min:
                problems.append(f"overall {name} coverage {percent(hit, total).strip()} "
                                f"below {args.min:g}%")

    if args.uncovered:
        for file in rtl:
            for line, column, kind in figures.get(file, (0, 0, 0, 0, []))[4]:
                print(f"uncovered: {file}:{line}:{column} {kind}")

    for file, line, count in left_out:
        print(f"left out, case arm ending in return: {file}:{line} (count {count})")

    for problem in problems:
        print(f"coverage_table: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
