#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

LABEL = re.compile(r"^\s*(cover_\w+)\s*:\s*(?:\n\s*)?cover\s+property", re.M)
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def file_bins(folder):
    bins = collections.OrderedDict()
    for path in sorted(folder.glob("*.sv")):
        unit = path.stem.replace("memc_fcov_", "")
        for label in LABEL.findall(path.read_text()):
            if label in bins:
                sys.exit(f"{path}: {label} appears twice")
            bins[label] = unit
    return bins


def data_counts(paths):
    counts = collections.Counter()
    seen = set()
    for path in paths:
        for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not line.startswith("C "):
                continue
            match = RECORD.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed record")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") != "user" or "/cov/" not in "/" + fields.get("f", ""):
                continue
            label = fields.get("o", "")
            seen.add(label)
            counts[label] += int(match.group(2))
    return counts, seen


def unhit_reasons(path):
    reasons = {}
    if not path.exists():
        return reasons
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t", 1)
        if len(parts) != 2 or not parts[1].strip():
            sys.exit(f"{path}:{number}: expected a bin and a reason separated by a tab")
        reasons[parts[0].strip()] = parts[1].strip()
    return reasons


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bins", type=pathlib.Path, default=pathlib.Path("dv/cov"))
    parser.add_argument("--unhit", type=pathlib.Path, default=pathlib.Path("dv/cov/unhit.tsv"))
    parser.add_argument("data", type=pathlib.Path, nargs="*")
    args = parser.parse_args()

    bins = file_bins(args.bins)
    if not bins:
        print(f"no cover points in {args.bins}")
        return 1
    if not args.data:
        print("no coverage data given")
        return 1
    counts, seen = data_counts(args.data)
    reasons = unhit_reasons(args.unhit)

    missing, unexplained, stale, listed = [], [], [], []
    width = max(len(label) for label in bins)
    print(f"{'unit':<8} {'bin':<{width}} {'count':>10}")
    for label, unit in bins.items():
        if label not in seen:
            missing.append(label)
            note = "MISSING from the data"
            shown = "-"
        else:
            shown = str(counts[label])
            note = ""
            if counts[label] == 0:
                if label in reasons:
                    listed.append(label)
                    note = "unhit: " + reasons[label]
                else:
                    unexplained.append(label)
                    note = "UNHIT, no reason listed"
            elif label in reasons:
                stale.append(label)
                note = "HIT but listed as unhit"
        print(f"{unit:<8} {label:<{width}} {shown:>10}  {note}".rstrip())
    for label in reasons:
        if label not in bins:
            stale.append(label)
            print(f"listed as unhit but not a bin: {label}")

    hit = sum(1 for label in bins if counts[label] > 0)
    print(f"{len(bins)} bins from {len(args.data)} data files: {hit} hit, "
          f"{len(listed)} unhit with a reason, {len(unexplained)} unhit without one, "
          f"{len(missing)} missing, {len(stale)} stale entries in the unhit list")
    return 1 if missing or unexplained or stale else 0


if __name__ == "__main__":
    sys.exit(main())
