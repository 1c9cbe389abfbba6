#!/usr/bin/env python3
# Constant-time result report
import argparse
import collections
import os
import re
import sys

HEADER = re.compile(r"^# make ct CT_CURVES=(\S+) CT_OPS=(\S+) CT_SHARD=(\d+) CT_SHARDS=(\d+) CT_N=(\d+) "
                    r"CT_REDRAW=(\d+) CT_MIX=(\d+) CT_SEED=(\d+) CT_SIM=(\S+) on rtl (\S+)$")
COLUMNS = "# curve operation seed job cycles hash kind"
JOB = re.compile(r"^(\S+) (\S+) (\d+) (\d+) (\d+) ([0-9a-f]{8}|-) (key|repeat|redraw)$")
NAME = re.compile(r"^(\S+)\.(\S+)\.(\d+)\.txt$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--rtl", required=True, help="tree hash of the current rtl/")
    parser.add_argument("--keys", type=int, required=True, help="keys each curve and operation needs")
    args = parser.parse_args()
    errors = []
    groups = collections.defaultdict(dict)

    # Read every shard file
    if not os.path.isdir(args.dir):
        print(f"ct-report: ERROR no results in {args.dir}")
        sys.exit(1)
    names = sorted(name for name in os.listdir(args.dir) if not name.startswith("."))
    print(f"ct-report: {len(names)} result files in {args.dir}")
    for name in names:
        path = os.path.join(args.dir, name)
        match = NAME.match(name)
        if not match:
            errors.append(f"{name}: not named curve.operation.shard.txt")
            continue
        curve, op, shard = match[1], match[2], int(match[3])
        with open(path) as handle:
            lines = [line.rstrip("\n") for line in handle]
        header = HEADER.match(lines[0]) if lines else None
        if not header or len(lines) < 2 or lines[1] != COLUMNS:
            errors.append(f"{name}: no header")
            continue
        if (header[1], header[2], int(header[3])) != (curve, op, shard):
            errors.append(f"{name}: header names {header[1]} {header[2]} shard {header[3]}")
            continue
        jobs = []
        for number, line in enumerate(lines[2:], 3):
            job = JOB.match(line)
            if not job or (job[1], job[2]) != (curve, op) or int(job[3]) != int(header[8]) + shard:
                errors.append(f"{name} line {number}: not parsed: {line}")
                continue
            jobs.append((int(job[4]), int(job[5]), job[6], job[7]))
        if [job[0] for job in jobs] != list(range(int(header[5]))):
            errors.append(f"{name}: {len(jobs)} job lines for CT_N={header[5]}")
        groups[(curve, op)][shard] = {"shards": int(header[4]), "rtl": header[10], "sim": header[9], "mix": int(header[7]),
                                      "jobs": jobs, "seed": int(header[8]) + shard}

    # Check and total each curve and operation
    for (curve, op), shards in sorted(groups.items()):
        label = f"{curve} {op}"
        counts = {entry["shards"] for entry in shards.values()}
        rtls = {entry["rtl"] for entry in shards.values()}
        mixes = {entry["mix"] for entry in shards.values()}
        seeds = [entry["seed"] for entry in shards.values()]
        if len(counts) != 1:
            errors.append(f"{label}: shard files of {len(counts)} different CT_SHARDS")
            continue
        total = counts.pop()
        missing = sorted(set(range(total)) - set(shards))
        if missing:
            errors.append(f"{label}: shards {' '.join(map(str, missing))} of {total} missing")
        if len(rtls) != 1:
            errors.append(f"{label}: shards ran on {len(rtls)} different RTL trees")
        for rtl in rtls:
            if not re.fullmatch(r"[0-9a-f]{40}", rtl):
                errors.append(f"{label}: shards ran on rtl {rtl}, not a committed tree")
        if len(seeds) != len(set(seeds)):
            errors.append(f"{label}: shards share a seed")
        figures = collections.Counter()
        keys = 0
        redraws = 0
        for shard in sorted(shards):
            for job, cycles, digest, kind in shards[shard]["jobs"]:
                if kind == "redraw":
                    redraws += 1
                    continue
                figures[(cycles, digest)] += 1
                keys += kind == "key"
        if len(figures) > 1:
            seen = ", ".join(f"{count} jobs at {cycles} cycles hash {digest}"
                             for (cycles, digest), count in figures.most_common())
            errors.append(f"{label}: jobs differ: {seen}")
        rtl = " ".join(sorted(rtls))
        state = "the current RTL" if rtls == {args.rtl} else "other RTL than the current tree"
        figure = ", ".join(f"{cycles} cycles, hash {digest}" for cycles, digest in figures)
        mix = f"{max(mixes)} public jobs before each but the first" if max(mixes) else "no public jobs between"
        print(f"ct-report: {label}: {keys} of {args.keys} keys in {len(shards)} of {total} shards, {figure}, "
              f"{redraws} redraws apart, {mix}, rtl {rtl} ({state})")

    for error in errors:
        print(f"ct-report: ERROR {error}")
    print(f"ct-report: {len(groups)} curve and operation pairs, {len(errors)} errors")
    sys.exit(1 if errors or not groups else 0)


if __name__ == "__main__":
    main()
