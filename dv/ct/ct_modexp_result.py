#!/usr/bin/env python3
# MODEXP constant-time run result
import argparse
import re
import sys

JOB = re.compile(r"^ct modexp (\d+) job (\d+): (\d+) cycles from fetch to record, (\d+) from the last operand beat to "
                 r"the result, (\d+) from start to done, hash ([0-9a-f]{8}), tail ([0-9a-f]{8}), exponent (\d+) bytes, "
                 r"(\d+) effective$")
CASE = re.compile(r"^ct modexp (\d+) job (\d+): directed case (\S+)$")
START = re.compile(r"^ct modexp (\d+): (\d+) jobs, one in flight$")
SUMMARY = re.compile(r"^ct modexp (\d+): (\d+) jobs, (\d+) differ$")
COLUMNS = "# bits seed job cycles compute seq hash tail bytes effective kind"


def fail(message):
    print(f"ct-modexp-result: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--bits", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--directed", action="store_true")
    parser.add_argument("--header", required=True)
    args = parser.parse_args()

    # Collect the lines of the ct_modexp test
    with open(args.log) as log:
        lines = [line.rstrip("\n") for line in log]
    if "1 passed, 0 failed" not in lines:
        fail(f"{args.log} has no passing result line")
    jobs = {}
    cases = {}
    started = None
    summary = None
    for line in lines:
        if not line.startswith("ct modexp "):
            continue
        for pattern in (JOB, CASE, START, SUMMARY):
            match = pattern.match(line)
            if match:
                break
        if not match:
            continue
        if int(match[1]) != args.bits:
            fail(f"{args.log}: a line of {match[1]} bits in a run of {args.bits}: {line}")
        if pattern is JOB:
            jobs[int(match[2])] = [int(match[i]) for i in (3, 4, 5)] + [match[6], match[7]] + \
                [int(match[i]) for i in (8, 9)]
        elif pattern is CASE:
            cases[int(match[2])] = match[3]
        elif pattern is START:
            started = int(match[2])
        else:
            summary = (int(match[2]), int(match[3]))

    # Check the run against what was asked of it
    if started != args.jobs:
        fail(f"{args.log}: the test announced {started} jobs, {args.jobs} were asked for")
    if summary is None or summary != (args.jobs, 0):
        fail(f"{args.log}: summary {summary}, expected {args.jobs} jobs and none differing")
    if sorted(jobs) != list(range(args.jobs)):
        fail(f"{args.log}: job lines printed for {len(jobs)} of {args.jobs} jobs")
    if args.directed and sorted(cases) != list(range(1, args.jobs)):
        fail(f"{args.log}: directed cases named for {len(cases)} of jobs 1 to {args.jobs - 1}")
    if not args.directed and cases:
        fail(f"{args.log}: directed cases in a run of random jobs")

    # Write a line per job; the kind is random or the name of the directed case
    with open(args.out, "w") as out:
        out.write(f"# {args.header}\n")
        out.write(COLUMNS + "\n")
        for job in range(args.jobs):
            cycles, compute, seq, digest, tail, length, effective = jobs[job]
            kind = cases.get(job, "random")
            out.write(f"{args.bits} {args.seed} {job} {cycles} {compute} {seq} {digest} {tail} {length} {effective} "
                      f"{kind}\n")
    figures = sorted({(job[0], job[1], job[3]) for job in jobs.values()})
    print(f"ct-modexp-result: {args.out}: {args.jobs} jobs, " +
          ", ".join(f"{cycles} cycles from fetch to record and {compute} from the last operand beat, hash {digest}"
                    for cycles, compute, digest in figures))


if __name__ == "__main__":
    main()
