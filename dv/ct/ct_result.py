#!/usr/bin/env python3
# Constant-time shard result
import argparse
import re
import sys

JOB = re.compile(r"^ct (\S+) (\S+) job (\d+): (\d+) cycles, (\d+) from fetch to record, hash ([0-9a-f]{8})(, redraw)?\s*$")
REFERENCE = re.compile(
    r"^ct (\S+) (\S+): reference (\d+) cycles from first to last issue, (\d+) from fetch to record, "
    r"(\d+) micro-ops, hash ([0-9a-f]{8})$")
REDRAW = re.compile(r"^ct (\S+) (\S+): job (\d+) redrew: (\d+) cycles$")
SUMMARY = re.compile(r"^ct (\S+) (\S+): (\d+) jobs alike at (-?\d+) cycles, (\d+) differ, (\d+) with a redraw$")
START = re.compile(r"^ct (\S+) (\S+): (\d+) jobs, one in flight$")
MIX = re.compile(r"^ct (\S+) (\S+): (\d+) public jobs ran between the keyed jobs, (\d+) after each$")


def fail(message):
    print(f"ct-result: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--curve", required=True)
    parser.add_argument("--op", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--mix", type=int, required=True)
    parser.add_argument("--header", required=True)
    args = parser.parse_args()

    # Collect the lines of the ct test
    with open(args.log) as log:
        lines = [line.rstrip("\n") for line in log]
    if "1 passed, 0 failed" not in lines:
        fail(f"{args.log} has no passing result line")
    printed = {}
    redraws = {}
    reference = None
    summary = None
    started = None
    mix = 0
    for line in lines:
        if not line.startswith("ct "):
            continue
        match = JOB.match(line)
        if match:
            printed[int(match[3])] = (int(match[4]), match[6], bool(match[7]))
            continue
        match = REFERENCE.match(line)
        if match:
            reference = (int(match[3]), match[6])
            continue
        match = REDRAW.match(line)
        if match:
            redraws[int(match[3])] = int(match[4])
            continue
        match = SUMMARY.match(line)
        if match:
            summary = [int(match[i]) for i in range(3, 7)]
            continue
        match = START.match(line)
        if match:
            started = int(match[3])
            continue
        match = MIX.match(line)
        if match:
            mix = int(match[4])
            if int(match[3]) != mix * (args.jobs - 1):
                fail(f"{args.log}: {match[3]} public jobs for {args.jobs} keyed jobs, {mix} after each")

    # Check the run against what was asked of it
    if started != args.jobs:
        fail(f"{args.log}: the test announced {started} jobs, {args.jobs} were asked for")
    if reference is None or summary is None:
        fail(f"{args.log}: no reference or summary line")
    alike, cycles, differ, redraw_count = summary
    if differ != 0 or cycles != reference[0]:
        fail(f"{args.log}: {differ} jobs differ from the reference")
    if alike + redraw_count != args.jobs or len(redraws) != redraw_count:
        fail(f"{args.log}: {alike} alike and {redraw_count} redraws for {args.jobs} jobs")
    if mix != args.mix:
        fail(f"{args.log}: public jobs before each keyed job: {mix} run, {args.mix} asked for")
    if printed and sorted(printed) != list(range(args.jobs)):
        fail(f"{args.log}: job lines printed for {len(printed)} of {args.jobs} jobs")

    # Write a line per job; without job lines each job carries the reference it matched
    with open(args.out, "w") as out:
        out.write(f"# {args.header}\n")
        out.write("# curve operation seed job cycles hash kind\n")
        for job in range(args.jobs):
            if job in printed:
                span, digest, redrew = printed[job]
            else:
                redrew = job in redraws
                span, digest = (redraws[job], "-") if redrew else reference
            kind = "redraw" if redrew else "repeat" if job == 3 else "key"
            out.write(f"{args.curve} {args.op} {args.seed} {job} {span} {digest} {kind}\n")
    print(f"ct-result: {args.out}: {alike} jobs at {reference[0]} cycles, hash {reference[1]}, "
          f"{redraw_count} redraws")


if __name__ == "__main__":
    main()
