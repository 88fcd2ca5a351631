#!/usr/bin/env python3
"""Plant the deliberate test bugs of faults.tsv and check that each is caught."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "faults.tsv")
SBY = os.path.join(HERE, "memc_dec_link_leave.sby")
FAILED = re.compile(r"failed assertion \S*?\.\\?(?:checks|dut)\.(\w+) ")
SCOPE = re.compile(r"Scope: \S*\.(\w+)\s*$", re.M)


def rows(wanted):
    found = []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        if not line.strip():
            continue
        fields = dict(zip(header, line.split("\t")))
        if not wanted or fields["id"] in wanted:
            found.append(fields)
    return found


def config(rtl_copy, wiring, check):
    """The sby text of one row: the bmc task of its wiring on the copy."""
    out = []
    with open(SBY) as handle:
        for line in handle:
            stripped = line.strip()
            if stripped == "rtl/memc_dec_link.sv":
                line = "memc_dec_link.sv " + rtl_copy + "\n"
            elif re.match(r"^(rtl|formal)/", stripped):
                line = os.path.join(ROOT, stripped) + "\n"
            out.append(line)
            if stripped.startswith("prep "):
                out.append("flatten\n")
                out.append("chformal -assert -remove c:* c:checks." + check + " c:dut." + check + " %u %d\n")
    return "".join(out), "bmc_" + wiring


def run(row, build, rtl):
    # The row's text must match exactly once in the copy. The bmc task of its
    # wiring then runs with every assertion but the row's check removed, and
    # the row is caught when that check alone fails.
    workdir = os.path.join(build, row["id"])
    os.makedirs(workdir, exist_ok=True)
    with open(rtl) as handle:
        text = handle.read()
    old = row["old"]
    if text.count(old) != 1:
        return row, "error", "text found " + str(text.count(old)) + " times"
    rtl_copy = os.path.join(workdir, "memc_dec_link.sv")
    with open(rtl_copy, "w") as handle:
        handle.write(text.replace(old, row["new"]))

    sby_text, task = config(rtl_copy, row["wiring"], row["check"])
    sby = os.path.join(workdir, "leave.sby")
    with open(sby, "w") as handle:
        handle.write(sby_text)
    log = os.path.join(workdir, "sby.log")
    with open(log, "w") as handle:
        subprocess.run(["sby", "-f", "--prefix", os.path.join(workdir, "run"), sby, task],
                       stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    with open(log) as handle:
        output = handle.read()
    status_path = os.path.join(workdir, "run_" + task, "status")
    status = open(status_path).read().split()[0] if os.path.exists(status_path) else "none"

    # The optimizer merges a check with an equal one, so the model must still
    # hold the row's check under its own name.
    model = os.path.join(workdir, "run_" + task, "model", "design.il")
    kept = os.path.exists(model) and re.search(
        r"cell \$check \\(checks|dut)\." + row["check"] + r"\n", open(model).read())
    if not kept:
        return row, "error", "check not in the model"
    failed = FAILED.findall(output)
    if status == "FAIL" and failed and all(name == row["check"] for name in failed):
        step = re.search(r"failed assertion .* step (\d+)", output)
        return row, "caught", "at step " + (step.group(1) if step else "?")
    if status == "PASS":
        return row, "missed", "passed " + task
    return row, "error", "status " + status + (", failed " + ",".join(failed) if failed else "")


def simulate(row, build, rtl, command, seeds):
    # The random bench runs on the copy for every seed. Every check runs
    # there, so the row is caught when its own check fails in a seed, with
    # others or alone.
    workdir = os.path.join(build, row["id"])
    os.makedirs(workdir, exist_ok=True)
    with open(rtl) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        return row, "error", "text found " + str(text.count(row["old"])) + " times"
    rtl_copy = os.path.join(workdir, "memc_dec_link.sv")
    with open(rtl_copy, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))

    failing = []
    for seed in seeds:
        log = os.path.join(workdir, "s" + seed + ".log")
        words = [word.replace("{rtl}", rtl_copy).replace("{seed}", seed) for word in command.split()]
        with open(log, "w") as handle:
            done = subprocess.run(words, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
        with open(log) as handle:
            output = handle.read()
        scopes = set(SCOPE.findall(output))
        if done.returncode == 0 and not scopes and "RESULT: PASS" in output:
            continue
        if row["check"] not in scopes:
            return row, "error", "seed " + seed + " rc " + str(done.returncode) + ", failed " + ",".join(sorted(scopes))
        failing.append(seed)
    if failing:
        return row, "caught", "seeds " + " ".join(failing)
    return row, "missed", "passed seeds " + " ".join(seeds)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal", "declink_faults"))
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl", "memc_dec_link.sv"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rows", default="")
    parser.add_argument("--sim", default="", help="simulator command, with {rtl} and {seed}")
    parser.add_argument("--seeds", default="1 2 3 4 5 6 7 8")
    args = parser.parse_args()
    wanted = set(filter(None, (name.strip() for name in args.rows.split(","))))
    table = rows(wanted)
    if not table:
        print("no rows")
        return 1

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.sim:
            jobs = [pool.submit(simulate, row, os.path.abspath(args.build), os.path.abspath(args.rtl), args.sim,
                                args.seeds.split()) for row in table]
        else:
            jobs = [pool.submit(run, row, os.path.abspath(args.build), os.path.abspath(args.rtl)) for row in table]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail = job.result()
            results[row["id"]] = verdict
            print(row["id"] + "\t" + row["wiring"] + "\t" + row["check"] + "\t" + verdict + "\t" + detail,
                  flush=True)

    caught = sum(verdict == "caught" for verdict in results.values())
    print(str(caught) + " of " + str(len(results)) + " caught")
    return 0 if caught == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
