#!/usr/bin/env python3

import csv
import json
import re
import sys
from pathlib import Path

BEGIN = ".. layout table begin"
END = ".. layout table end"
EQUIV_BEGIN = ".. equiv table begin"
EQUIV_END = ".. equiv table end"
EQUIV_COLUMNS = ("Unit", "Result", "x in the RTL", "Wall time", "Peak memory")
EQUIV_CAPTION = "Equivalence of the routed netlists"
CORNERS = ("WC", "BC")
CAPTIONS = {"WC": "Layout at WC", "BC": "Layout at BC"}

# Columns of the table of each corner
COLUMNS = (
    "Unit",
    "Size",
    "Setup",
    "Hold",
    "Cell area",
    "Macro area",
    "Utilization",
    "DRC",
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
    wall = "under 1 min" if minutes < 0.5 else f"{minutes:.0f} min"
    return wall, f"{peak / 1024 / 1024:.1f} GB"


def slack_cell(figure, wires):
    worst, failing = figure
    cell = f"{worst:,.0f}" if failing == 0 else f"{worst:,.0f} ({failing} fail)"
    # Extraction refuses a layout with shorts, see tools/pnr
    return cell if wires == "extracted" else f"{cell} ({wires})"


def unit_rows(work):
    # One row of the unit for each corner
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
    shared = [
        f"{metric(finish, 'finish__design__instance__area__stdcell', finish_path):,.0f}",
        f"{metric(finish, 'finish__design__instance__area__macros', finish_path):,.0f}",
        f"{100 * metric(finish, 'finish__design__instance__utilization', finish_path):.0f} %",
        str(metric(route, "detailedroute__route__drc_errors", route_path)),
        str(metric(route, "detailedroute__antenna__violating__nets", route_path)),
        wall,
        peak,
    ]
    rows = {}
    for corner in CORNERS:
        rows[corner] = [
            f"``{unit}``",
            size if size == "full" else f"``{size}``",
            slack_cell(slacks[corner, "setup"], wires),
            slack_cell(slacks[corner, "hold"], wires),
        ] + shared
    return rows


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
        " + ".join("under 1 s" if step[1] < 0.5 else f"{step[1]:.0f} s" for step in steps),
        ", ".join(f"{step[2] / 1024 / 1024:.1f} GB" for step in steps),
    ]


def replace_between(text, begin, end, lines):
    if begin not in text or end not in text:
        raise ReportError(f"no '{begin}' and '{end}' lines")
    first = text.index(begin) + 1
    last = text.index(end)
    return text[:first] + [""] + lines + [""] + text[last:]


def old_rows(text, begin, end):
    # Rows of the tables already in the document, by caption and first cell
    rows = {}
    if begin not in text or end not in text:
        return rows
    caption = None
    for line in text[text.index(begin) + 1 : text.index(end)]:
        if line.startswith(".. csv-table::"):
            caption = line[len(".. csv-table::") :].strip()
        elif line.startswith("   ") and not line.strip().startswith(":") and caption is not None:
            row = next(csv.reader([line.strip()], skipinitialspace=True))
            rows[caption, row[0]] = row
    return rows


def table(caption, rows, columns=COLUMNS):
    def line(cells):
        return "   " + ", ".join('"' + cell.replace('"', '""') + '"' for cell in cells)

    lines = [f".. csv-table:: {caption}", "   :header-rows: 1", ""]
    return lines + [line(row) for row in [list(columns)] + rows]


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
        rows = {corner: [] for corner in CORNERS}
        equiv_rows = []
        for unit in units:
            name = f"``{unit}``"
            if (pnr / unit).is_dir():
                for corner, row in unit_rows(pnr / unit).items():
                    rows[corner].append(row)
                equiv_rows.append(equiv_row(equiv / unit, pnr / unit))
            elif all((CAPTIONS[corner], name) in kept for corner in CORNERS) and (EQUIV_CAPTION, name) in kept_equiv:
                for corner in CORNERS:
                    rows[corner].append(kept[CAPTIONS[corner], name])
                equiv_rows.append(kept_equiv[EQUIV_CAPTION, name])
            else:
                raise ReportError(f"no layout of {unit} in {pnr} and no row in {doc}")
        tables = []
        for corner in CORNERS:
            tables += table(CAPTIONS[corner], rows[corner]) + [""]
        text = replace_between(text, BEGIN, END, tables[:-1])
        text = replace_between(text, EQUIV_BEGIN, EQUIV_END, table(EQUIV_CAPTION, equiv_rows, EQUIV_COLUMNS))
    except ReportError as error:
        print(f"layout_table: {error}", file=sys.stderr)
        return 1
    doc.write_text("\n".join(text) + "\n")
    for corner in CORNERS:
        for row in rows[corner]:
            print(corner, " ".join(row[:4]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
