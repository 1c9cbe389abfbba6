#!/usr/bin/env python3
# MODEXP constant-time result report
import argparse
import collections
import os
import re
import sys

HEADER = re.compile(r"^# make (ct-rsa|ct-rsa-directed) CT_RSA_BITS=(\d+) CT_SHARD=(\d+|directed) CT_SHARDS=(\d+) "
                    r"CT_N=(\d+) CT_SEED=(\d+) CT_SIM=(\S+) on rtl (\S+)$")
COLUMNS = "# bits seed job cycles compute seq hash tail bytes effective kind"
JOB = re.compile(r"^(\d+) (\d+) (\d+) (\d+) (\d+) (\d+) ([0-9a-f]{8}) ([0-9a-f]{8}) (\d+) (\d+) (\S+)$")
NAME = re.compile(r"^modexp\.(\d+)\.(\d+|directed)\.txt$")
Job = collections.namedtuple("Job", "file job cycles compute seq digest tail length effective kind")


def say(message):
    print(f"ct-rsa-report: {message}")


def read_file(path, name, bits, shard, errors):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    header = HEADER.match(lines[0]) if lines else None
    if not header or len(lines) < 2 or lines[1] != COLUMNS:
        errors.append(f"{name}: no header")
        return None
    if int(header[2]) != bits or header[3] != shard or (header[1] == "ct-rsa-directed") != (shard == "directed"):
        errors.append(f"{name}: header names {header[1]} at {header[2]} bits, shard {header[3]}")
        return None
    seed = int(header[6]) + (0 if shard == "directed" else int(shard))
    jobs = []
    for number, line in enumerate(lines[2:], 3):
        job = JOB.match(line)
        if not job or int(job[1]) != bits or int(job[2]) != seed:
            errors.append(f"{name} line {number}: not parsed: {line}")
            continue
        jobs.append(Job(name, int(job[3]), int(job[4]), int(job[5]), int(job[6]), job[7], job[8], int(job[9]),
                        int(job[10]), job[11]))
    if [job.job for job in jobs] != list(range(int(header[5]))):
        errors.append(f"{name}: {len(jobs)} job lines for CT_N={header[5]}")
    return {"shards": int(header[4]), "rtl": header[8], "seed": seed, "jobs": jobs}


# Cases of the case file at each length of m
def read_cases(path, errors):
    cases = collections.defaultdict(list)
    if not os.path.isfile(path):
        errors.append(f"no case file {path}")
        return cases
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 4 or not fields[0].isdigit() or not fields[1].isdigit():
                errors.append(f"{path} line {number}: not parsed: {line}")
                continue
            cases[int(fields[0])].append((fields[2], int(fields[1])))
    return cases


def figures(jobs, fields):
    return collections.Counter(tuple(getattr(job, field) for field in fields) for job in jobs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--rtl", required=True, help="tree hash of the current rtl/")
    parser.add_argument("--keys", type=int, required=True, help="random jobs each length of m needs")
    parser.add_argument("--bits", required=True, help="lengths of m that need results")
    parser.add_argument("--cases", required=True, help="case file of the directed sets")
    args = parser.parse_args()
    errors = []
    shards = collections.defaultdict(dict)
    directed = {}

    # Read every result file
    if not os.path.isdir(args.dir):
        say(f"ERROR no results in {args.dir}")
        sys.exit(1)
    names = sorted(name for name in os.listdir(args.dir) if not name.startswith("."))
    say(f"{len(names)} result files in {args.dir}")
    for name in names:
        match = NAME.match(name)
        if not match:
            errors.append(f"{name}: not named modexp.<bits>.<shard>.txt or modexp.<bits>.directed.txt")
            continue
        bits, shard = int(match[1]), match[2]
        entry = read_file(os.path.join(args.dir, name), name, bits, shard, errors)
        if entry is None:
            continue
        if shard == "directed":
            directed[bits] = entry
        else:
            shards[bits][int(shard)] = entry
    cases = read_cases(args.cases, errors)

    # Check each length of m, the named ones first
    wanted = [int(bits) for bits in args.bits.split()]
    lengths = wanted + sorted((set(shards) | set(directed)) - set(wanted))
    for bits in lengths:
        label = f"{bits} bits"
        files = shards.get(bits, {})
        cases_run = directed.get(bits)
        if not files:
            errors.append(f"{label}: no shard results")
        if cases_run is None:
            errors.append(f"{label}: no directed set results")
        if not files and cases_run is None:
            continue
        entries = list(files.values()) + ([cases_run] if cases_run else [])
        counts = {entry["shards"] for entry in files.values()}
        rtls = {entry["rtl"] for entry in entries}
        seeds = [entry["seed"] for entry in files.values()]
        if len(counts) > 1:
            errors.append(f"{label}: shard files of {len(counts)} different CT_SHARDS")
            continue
        total = counts.pop() if counts else 0
        missing = sorted(set(range(total)) - set(files))
        if missing:
            errors.append(f"{label}: shards {' '.join(map(str, missing))} of {total} missing")
        if len(rtls) != 1:
            errors.append(f"{label}: shards and directed set ran on {len(rtls)} different RTL trees")
        elif rtls != {args.rtl}:
            errors.append(f"{label}: results ran on rtl {next(iter(rtls))}, not on the current tree {args.rtl}")
        for rtl in rtls:
            if not re.fullmatch(r"[0-9a-f]{40}", rtl):
                errors.append(f"{label}: results ran on rtl {rtl}, not a committed tree")
        if len(seeds) != len(set(seeds)):
            errors.append(f"{label}: shards share a seed")

        # Random jobs take an exponent of m's byte length
        full = (bits + 7) // 8
        jobs = [job for entry in entries for job in entry["jobs"]]
        randoms = [job for entry in files.values() for job in entry["jobs"]]
        for job in jobs:
            if job.kind == "random" and job.length != full:
                errors.append(f"{label}: {job.file} job {job.job} is random with {job.length} exponent bytes")
        for job in randoms:
            if job.kind != "random":
                errors.append(f"{label}: {job.file} job {job.job} names directed case {job.kind} in a shard")
        if len(randoms) < args.keys:
            errors.append(f"{label}: {len(randoms)} of {args.keys} random jobs run")
        if cases_run:
            named = [(job.kind, job.effective) for job in cases_run["jobs"][1:]]
            if sorted(named) != sorted(cases.get(bits, [])):
                errors.append(f"{label}: the directed set ran {len(named)} cases, the case file holds "
                              f"{len(cases.get(bits, []))}")

        # One figure per effective exponent length from the last operand beat on, and one per exponent byte
        # length from fetch to record
        for effective in sorted({job.effective for job in jobs}):
            group = [job for job in jobs if job.effective == effective]
            tails = figures(group, ("compute", "tail"))
            if len(tails) > 1:
                seen = ", ".join(f"{count} jobs at {compute} cycles, tail {tail}"
                                 for (compute, tail), count in tails.most_common())
                errors.append(f"{label}, {effective} effective exponent bytes: jobs differ from the last operand "
                              f"beat on: {seen}")
            random_count = sum(job.kind == "random" for job in group)
            names = sorted({job.kind for job in group if job.kind != "random"})
            tail_text = ", ".join(f"{compute} cycles from the last operand beat to the result, tail {tail}"
                                  for compute, tail in tails)
            say(f"{label}, {effective} effective exponent bytes: {random_count} jobs with random e and "
                f"{len(names)} directed cases ({' '.join(names) or 'none'}), {tail_text}")
            for length in sorted({job.length for job in group}):
                part = [job for job in group if job.length == length]
                whole = figures(part, ("cycles", "seq", "digest"))
                if len(whole) > 1:
                    seen = ", ".join(f"{count} jobs at {cycles} cycles, {seq} from start to done, hash {digest}"
                                     for (cycles, seq, digest), count in whole.most_common())
                    errors.append(f"{label}, {length}-byte exponents: jobs differ: {seen}")
                whole_text = ", ".join(f"{cycles} cycles from fetch to record, {seq} from start to done, hash "
                                       f"{digest}" for cycles, seq, digest in whole)
                say(f"  {length}-byte exponents: {len(part)} job{'s' if len(part) > 1 else ''}, {whole_text}")
        state = "the current RTL" if rtls == {args.rtl} else "other RTL than the current tree"
        say(f"{label}: {len(randoms)} of {args.keys} random jobs in {len(files)} of {total} shards, "
            f"{len(cases_run['jobs']) - 1 if cases_run else 0} directed cases, rtl {' '.join(sorted(rtls))} "
            f"({state})")

    for error in errors:
        say(f"ERROR {error}")
    say(f"{len(lengths)} lengths of m, {len(errors)} errors")
    sys.exit(1 if errors or not lengths else 0)


if __name__ == "__main__":
    main()
