#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict


def seconds(text):
    minutes, rest = text.split("m")
    return float(minutes) * 60 + float(rest.rstrip("s"))


# Only recipe lines that make ran in the checkout count. Lines run inside a
# build folder (the compiles of a Verilator build) are part of the line that
# started them and would count twice.
def read_rows(path, root):
    rows = []
    with open(path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 6:
                sys.exit("%s:%d: not a row of six fields" % (path, number))
            folder, user, system, wall, status, recipe = fields
            if folder != root:
                continue
            rows.append((seconds(user) + seconds(system), float(wall), recipe))
    return rows


RULES = [
    ("mutants", r"scripts/mutants/run .*--one (\S+)"),
    ("formal", r"scripts/mutants/(prove) "),
    ("mutants", r"scripts/mutants/run .*(--report|--list|--harness)"),
    ("harness builds", r"^[\w ]*?verilat(?:or|e)\s+--cc .*?(memc_tb_\w+)\.sv"),
    ("top-level tests", r"log=\S+/logs/\$?\(?\d?\)?.*\+test=(\w+)"),
    ("unit tests", r"logs/([\w-]+)\.s\$\$?seed\.log"),
    ("unit builds", r"-o (\S+/dpi/\S+) "),
    ("formal", r"sby -f --prefix \S+ (\S+\.sby(?: \w+)?)"),
    ("lint", r"(verilator --lint-only|slang --top)"),
    ("coverage", r"(coverage_table\.py|fcov_report\.py)"),
    ("elab", r"(tools/elab)"),
]


def classify(recipe):
    for group, pattern in RULES:
        match = re.search(pattern, recipe)
        if match:
            return group, match.group(1)
    return None, recipe[:80]


def main():
    parser = argparse.ArgumentParser(description="CPU time of a make run by group and job")
    parser.add_argument("--root", required=True, help="folder make ran in")
    parser.add_argument("--top", type=int, default=15, help="jobs listed per group")
    parser.add_argument("log")
    args = parser.parse_args()

    totals, wall, jobs = defaultdict(float), defaultdict(float), defaultdict(list)
    for cpu, seconds_wall, recipe in read_rows(args.log, args.root):
        group, name = classify(recipe)
        # A line that runs make again holds the lines it ran, which have rows of their own
        if group is None and re.search(r"(^|[\s;&|(])make\s+-", recipe):
            continue
        group = group or "other"
        totals[group] += cpu
        wall[group] += seconds_wall
        jobs[group].append((cpu, seconds_wall, name))

    print("%-18s %10s %10s %6s" % ("group", "CPU s", "wall s", "jobs"))
    for group in sorted(totals, key=totals.get, reverse=True):
        print("%-18s %10.0f %10.0f %6d" % (group, totals[group], wall[group], len(jobs[group])))
    print("%-18s %10.0f" % ("all", sum(totals.values())))
    for group in sorted(totals, key=totals.get, reverse=True):
        print("\n%s, longest first (CPU s, wall s)" % group)
        for cpu, seconds_wall, name in sorted(jobs[group], reverse=True)[:args.top]:
            print("  %8.1f %8.1f  %s" % (cpu, seconds_wall, name))


if __name__ == "__main__":
    main()
