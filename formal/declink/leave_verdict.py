#!/usr/bin/env python3
"""Read the verdicts of the tasks of memc_dec_link_leave.sby after a run."""

import os
import re
import sys

OPTION = re.compile(r"^(\w+):\s*depth\s+(\d+)\s*$")
REACHED = re.compile(r"reached cover statement \S*?\.(\w+_c) at \S+ step (\d+)")


def depths(path):
    found = {}
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[options]":
                match = OPTION.match(line)
                if match:
                    found[match.group(1)] = int(match.group(2))
    return found


def status(workdir):
    path = os.path.join(workdir, "status")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        words = handle.read().split()
    return words[0] if words else None


def main(argv):
    if len(argv) < 3:
        sys.stderr.write("usage: leave_verdict.py SBYFILE PREFIX TASK [TASK ...]\n")
        return 2
    sby, prefix, tasks = argv[0], argv[1], argv[2:]
    depth = depths(sby)
    failed = False

    for task in tasks:
        workdir = prefix + "_" + task
        verdict = status(workdir)
        if verdict != "PASS":
            print(task + ": " + (verdict or "no status") + " in " + workdir)
            failed = True
            continue
        if task.startswith("prove_"):
            print(task + ": PASS, k-induction at depth " + str(depth.get("prove", "?")))
            continue
        if not task.startswith("cover_"):
            print(task + ": PASS, " + str(depth.get(task, "?")) + " cycles from reset")
            continue

        # Each cover must be reached inside the depth of the bmc task of its
        # wiring, so that the bounded check reaches the settles.
        bound = depth.get("bmc_" + task[len("cover_"):])
        with open(os.path.join(workdir, "logfile.txt")) as handle:
            reached = REACHED.findall(handle.read())
        if not reached or bound is None:
            print(task + ": no cover reached or no bmc depth to compare with")
            failed = True
            continue
        for name, step in reached:
            inside = int(step) < bound
            print(task + ": " + name + " at step " + step + (" inside " if inside else " past ")
                  + str(bound) + " cycles")
            failed = failed or not inside

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
