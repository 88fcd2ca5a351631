#!/usr/bin/env python3

import json
import os
import re
import sys
from pathlib import Path

BEGIN = ".. layout table begin"
END = ".. layout table end"
EQUIV_BEGIN = ".. equiv table begin"
EQUIV_END = ".. equiv table end"
EQUIV_COLUMNS = ("Unit", "Result", "x in the RTL", "Wall time", "Peak memory")
CORNERS = ("WC", "BC")

COLUMNS = (
    "Unit",
    "Size",
    "Setup WC",
    "Hold WC",
    "Setup BC",
    "Hold BC",
    "Wires",
    "Cells",
    "Cell area",
    "Macros",
    "Macro area",
    "Utilization",
    "DRC",
    "DRC at macro edges",
    "Antenna",
    "Wall time",
    "Peak memory",
)


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def corner_slacks(path):
    slacks = {}
    for line in need(path).read_text().splitlines()[1:]:
        fields = line.split()
        if len(fields) != 5:
            raise ReportError(f"{path}: cannot read '{line}'")
        corner, check, worst, failing, _total = fields
        slacks[corner, check] = (float(worst), int(failing))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    return slacks


def run_figures(path):
    # A run that went on from an earlier call (PNR_CONTINUE) has one pair of
    # figures per call: the wall times add up and the peak is the largest.
    text = need(path).read_text()
    walls = re.findall(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peaks = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not walls or len(walls) != len(peaks):
        raise ReportError(f"{path} has no wall time or peak memory for each call")
    minutes = 0.0
    for wall in walls:
        parts = [float(part) for part in wall.split(":")]
        minutes += (parts[0] * 60 + parts[1] + parts[2] / 60) if len(parts) == 3 else parts[0] + parts[1] / 60
    peak = max(int(value) for value in peaks)
    return f"{minutes:.0f} min", f"{peak / 1024 / 1024:.1f} GB"


def macro_sizes(masters):
    lef_dir = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lef"
    sizes = {}
    for master in masters:
        lef = need(lef_dir / f"{master}.lef")
        size = re.search(r"SIZE ([\d.]+) BY ([\d.]+)", lef.read_text())
        if not size:
            raise ReportError(f"{lef} has no SIZE")
        sizes[master] = (float(size.group(1)), float(size.group(2)))
    return sizes


def drc_at_macros(def_path, drc_path):
    # The macros' pins lie on one vertical edge, 24 nm from their own M4 power
    # stripes. Both vertical edges are counted, within 0.3 um.
    placed = re.findall(r"- \S+ (fake\w+) \+ (?:FIXED|PLACED) \( (\d+) (\d+) \) (\w+)", need(def_path).read_text())
    units = re.search(r"UNITS DISTANCE MICRONS (\d+)", def_path.read_text())
    if not units:
        raise ReportError(f"{def_path} has no UNITS")
    scale = int(units.group(1))
    sizes = macro_sizes({master for master, *_ in placed})
    edges = []
    for master, x, y, orient in placed:
        width, height = sizes[master]
        if orient in ("E", "W", "FE", "FW"):
            width, height = height, width
        x, y = int(x) / scale, int(y) / scale
        edges.append((x, x + width, y, y + height))
    boxes = re.findall(r"bbox = \(([\d.]+), ([\d.]+)\) - \(([\d.]+), ([\d.]+)\)", need(drc_path).read_text())
    near = 0
    for box in boxes:
        left, bottom, right, top = map(float, box)
        for x_low, x_high, y_low, y_high in edges:
            if y_low - 0.3 <= bottom and top <= y_high + 0.3 and (
                abs(left - x_low) < 0.3 or abs(right - x_high) < 0.3 or abs(left - x_high) < 0.3
            ):
                near += 1
                break
    return near


def slack_cell(figure):
    worst, failing = figure
    return f"{worst:.0f}" if failing == 0 else f"{worst:.0f} ({failing} fail)"


def unit_row(work):
    designs = sorted((work / "results" / "asap7").glob("*/base/6_final.odb"))
    if len(designs) != 1:
        raise ReportError(f"{work} holds {len(designs)} finished layouts")
    unit = work.name
    base = Path("asap7") / designs[0].parent.parent.name / "base"
    reports = work / "reports" / base
    logs = work / "logs" / base
    finish_path = need(logs / "6_report.json")
    route_path = need(logs / "5_2_route.json")
    finish = json.loads(finish_path.read_text())
    route = json.loads(route_path.read_text())
    slacks = corner_slacks(reports / "6_corners.rpt")
    wall, peak = run_figures(work / "flow.log")
    size = need(work / "size.txt").read_text().strip()
    wires = need(work / "parasitics.txt").read_text().strip()
    return [
        f"``{unit}``",
        size if size == "full" else f"``{size}``",
        slack_cell(slacks["WC", "setup"]),
        slack_cell(slacks["WC", "hold"]),
        slack_cell(slacks["BC", "setup"]),
        slack_cell(slacks["BC", "hold"]),
        wires,
        f"{metric(finish, 'finish__design__instance__count__stdcell', finish_path):,}",
        f"{metric(finish, 'finish__design__instance__area__stdcell', finish_path):,.0f}",
        f"{metric(finish, 'finish__design__instance__count__macros', finish_path):,}",
        f"{metric(finish, 'finish__design__instance__area__macros', finish_path):,.0f}",
        f"{100 * metric(finish, 'finish__design__instance__utilization', finish_path):.0f} %",
        str(metric(route, "detailedroute__route__drc_errors", route_path)),
        str(drc_at_macros(work / "results" / base / "6_final.def", reports / "5_route_drc.rpt")),
        str(metric(route, "detailedroute__antenna__violating__nets", route_path)),
        wall,
        peak,
    ]


def equiv_step(work):
    # Verdict, wall time in s, peak memory in KB and x rule of one check
    report_path = need(work / "report.json")
    report = json.loads(report_path.read_text())
    if "verdict" not in report:
        raise ReportError(f"{report_path} has no verdict")
    times = re.search(r"wall ([\d.]+) s, peak (\d+) KB", need(work / "time.txt").read_text())
    if not times:
        raise ReportError(f"{work / 'time.txt'} has no wall time")
    golden_x = re.search(r"^golden_x: (\S+)$", need(work / "job.yaml").read_text(), re.M)
    return report["verdict"].lower(), float(times.group(1)), int(times.group(2)), golden_x


def equiv_row(work, layout):
    if not work.is_dir():
        return [f"``{work.name}``", "not run", "", "", ""]
    routed = sorted((layout / "results" / "asap7").glob("*/base/6_final.v"))
    checked = need(work / "layout" / "in" / "net.v")
    if len(routed) != 1 or checked.read_bytes() != routed[0].read_bytes():
        raise ReportError(f"{work} did not check the netlist of {layout}")
    steps = [equiv_step(work / step) for step in ("synthesis", "layout")]
    if not steps[0][3]:
        raise ReportError(f"{work / 'synthesis' / 'job.yaml'} has no golden_x")
    verdicts = [step[0] for step in steps if step[0] != "equivalent"]
    return [
        f"``{work.name}``",
        verdicts[0] if verdicts else "equivalent",
        {"free": "free", "dont_care": "don't-care"}[steps[0][3].group(1)],
        " + ".join(f"{step[1]:.0f} s" for step in steps),
        ", ".join(f"{step[2] / 1024 / 1024:.1f} GB" for step in steps),
    ]


def replace_between(text, begin, end, lines):
    if begin not in text or end not in text:
        raise ReportError(f"no '{begin}' and '{end}' lines")
    first = text.index(begin) + 1
    last = text.index(end)
    return text[:first] + [""] + lines + [""] + text[last:]


def old_rows(text, begin, end):
    # Rows of a table already in the document, by their first cell
    rows = {}
    if begin not in text or end not in text:
        return rows
    row = None
    for line in text[text.index(begin) + 1 : text.index(end)]:
        if line.startswith("   * - "):
            row = [line[len("   * - ") :]]
            rows[row[0]] = row
        elif line.startswith("     -") and row is not None:
            row.append(line[len("     -") :].strip())
    return rows


def table(rows, columns=COLUMNS):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [list(columns)] + rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}".rstrip() for cell in row[1:])
    return lines


def main():
    if len(sys.argv) < 3:
        print("usage: layout_table.py DOC PNR_DIR [UNIT..]", file=sys.stderr)
        return 2
    doc = Path(sys.argv[1])
    pnr = Path(sys.argv[2])
    units = sys.argv[3:] or sorted(path.name for path in pnr.iterdir() if path.is_dir())
    equiv = pnr.parent / "equiv"
    try:
        # A unit without a layout folder keeps its rows from the document, so
        # that one unit can be run again without the others.
        text = doc.read_text().splitlines()
        kept = old_rows(text, BEGIN, END)
        kept_equiv = old_rows(text, EQUIV_BEGIN, EQUIV_END)
        rows = []
        equiv_rows = []
        for unit in units:
            name = f"``{unit}``"
            if (pnr / unit).is_dir():
                rows.append(unit_row(pnr / unit))
                equiv_rows.append(equiv_row(equiv / unit, pnr / unit))
            elif name in kept and len(kept[name]) == len(COLUMNS) and name in kept_equiv:
                rows.append(kept[name])
                equiv_rows.append(kept_equiv[name])
            else:
                raise ReportError(f"no layout of {unit} in {pnr} and no row in {doc}")
        text = replace_between(text, BEGIN, END, table(rows))
        text = replace_between(text, EQUIV_BEGIN, EQUIV_END, table(equiv_rows, EQUIV_COLUMNS))
    except ReportError as error:
        print(f"layout_table: {error}", file=sys.stderr)
        return 1
    doc.write_text("\n".join(text) + "\n")
    for row in rows:
        print(" ".join(row[:6]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
