#!/usr/bin/env python3
# Constant-time result report
import argparse
import collections
import os
import re
import sys

HEADER = re.compile(r"^# make (ct|ct-directed) CT_CURVES=(\S+) CT_OPS=(\S+) CT_SHARD=(\d+|directed) CT_SHARDS=(\d+) "
                    r"CT_N=(\d+) CT_REDRAW=(\d+) CT_MIX=(\d+) CT_SEED=(\d+) CT_SIM=(\S+) on rtl (\S+)$")
COLUMNS = "# curve operation seed job cycles seq hash kind"
JOB = re.compile(r"^(\S+) (\S+) (\d+) (\d+) (\d+) (\d+) ([0-9a-f]{8}) (\S+)$")
NAME = re.compile(r"^(\S+)\.(\S+)\.(\d+|directed)\.txt$")


def read_file(path, name, curve, op, shard, errors):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    header = HEADER.match(lines[0]) if lines else None
    if len(lines) > 1 and lines[1] == "# curve operation seed job cycles hash kind":
        errors.append(f"{name}: written before results carried the start-to-done cycles, run it again")
        return None
    if not header or len(lines) < 2 or lines[1] != COLUMNS:
        errors.append(f"{name}: no header")
        return None
    if (header[2], header[3], header[4]) != (curve, op, shard) or (header[1] == "ct-directed") != (shard == "directed"):
        errors.append(f"{name}: header names {header[1]} {header[2]} {header[3]} shard {header[4]}")
        return None
    seed = int(header[9]) + (0 if shard == "directed" else int(shard))
    jobs = []
    for number, line in enumerate(lines[2:], 3):
        job = JOB.match(line)
        if not job or (job[1], job[2]) != (curve, op) or int(job[3]) != seed:
            errors.append(f"{name} line {number}: not parsed: {line}")
            continue
        jobs.append((int(job[4]), int(job[5]), int(job[6]), job[7], job[8]))
    if [job[0] for job in jobs] != list(range(int(header[6]))):
        errors.append(f"{name}: {len(jobs)} job lines for CT_N={header[6]}")
    return {"shards": int(header[5]), "rtl": header[11], "sim": header[10], "mix": int(header[8]), "jobs": jobs,
            "seed": seed}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--rtl", required=True, help="tree hash of rtl/ that every result must have run on")
    parser.add_argument("--keys", type=int, required=True, help="keys each curve and operation needs")
    parser.add_argument("--curves", required=True, help="curves that need results")
    parser.add_argument("--ops", required=True, help="operations that need results")
    args = parser.parse_args()
    errors = []
    groups = collections.defaultdict(dict)
    directed = {}

    # Read every shard file and directed set
    if not os.path.isdir(args.dir):
        print(f"ct-report: ERROR no results in {args.dir}")
        sys.exit(1)
    names = sorted(name for name in os.listdir(args.dir) if not name.startswith("."))
    print(f"ct-report: {len(names)} result files in {args.dir}")
    for name in names:
        match = NAME.match(name)
        if not match:
            errors.append(f"{name}: not named curve.operation.shard.txt or curve.operation.directed.txt")
            continue
        curve, op, shard = match[1], match[2], match[3]
        entry = read_file(os.path.join(args.dir, name), name, curve, op, shard, errors)
        if entry is None:
            continue
        if shard == "directed":
            directed[(curve, op)] = entry
        else:
            groups[(curve, op)][int(shard)] = entry

    # Check and total each curve and operation, the named ones first
    wanted = [(curve, op) for curve in args.curves.split() for op in args.ops.split()]
    pairs = wanted + sorted((set(groups) | set(directed)) - set(wanted))
    for curve, op in pairs:
        label = f"{curve} {op}"
        shards = groups.get((curve, op), {})
        cases = directed.get((curve, op))
        if not shards:
            errors.append(f"{label}: no shard results")
        if cases is None:
            errors.append(f"{label}: no directed set results")
        if not shards and cases is None:
            continue
        entries = list(shards.values()) + ([cases] if cases else [])
        counts = {entry["shards"] for entry in shards.values()}
        rtls = {entry["rtl"] for entry in entries}
        mixes = {entry["mix"] for entry in entries}
        seeds = [entry["seed"] for entry in shards.values()]
        if len(counts) > 1:
            errors.append(f"{label}: shard files of {len(counts)} different CT_SHARDS")
            continue
        total = counts.pop() if counts else 0
        missing = sorted(set(range(total)) - set(shards))
        if missing:
            errors.append(f"{label}: shards {' '.join(map(str, missing))} of {total} missing")
        if len(rtls) != 1:
            errors.append(f"{label}: shards and directed set ran on {len(rtls)} different RTL trees")
        elif rtls != {args.rtl}:
            errors.append(f"{label}: results ran on rtl {rtls.pop()}, not on the tree checked, {args.rtl}")
        for rtl in rtls:
            if not re.fullmatch(r"[0-9a-f]{40}", rtl):
                errors.append(f"{label}: results ran on rtl {rtl}, not a committed tree")
        if len(seeds) != len(set(seeds)):
            errors.append(f"{label}: shards share a seed")

        # Every job apart from the redraws must show one figure of both cycle counts and the hash
        figures = collections.Counter()
        redraws = collections.Counter()
        keys = 0
        for entry in entries:
            for job, cycles, seq, digest, kind in entry["jobs"]:
                if kind == "redraw":
                    redraws[(cycles, seq)] += 1
                    continue
                figures[(cycles, seq, digest)] += 1
                keys += entry is not cases and kind == "key"
        if keys < args.keys:
            errors.append(f"{label}: {keys} of {args.keys} keys run")
        if len(figures) > 1:
            seen = ", ".join(f"{count} jobs at {cycles} cycles, {seq} from start to done, hash {digest}"
                             for (cycles, seq, digest), count in figures.most_common())
            errors.append(f"{label}: jobs differ: {seen}")
        if cases:
            named = [kind for job, cycles, seq, digest, kind in cases["jobs"][1:]]
            unlike = [kind for job, cycles, seq, digest, kind in cases["jobs"] if kind != "redraw"
                      and figures and (cycles, seq, digest) != figures.most_common(1)[0][0]]
            if not named:
                errors.append(f"{label}: the directed set ran no case")
            for kind in unlike:
                errors.append(f"{label}: directed case {kind} differs from the other jobs")
        rtl = " ".join(sorted(rtls))
        state = "the tree checked" if rtls == {args.rtl} else "another tree than the one checked"
        figure = ", ".join(f"{cycles} cycles and {seq} from start to done, hash {digest}"
                           for cycles, seq, digest in figures)
        redrawn = ", ".join(f"{count} redraws at {cycles} cycles and {seq} from start to done"
                            for (cycles, seq), count in redraws.items()) or "no redraws"
        mix = f"{max(mixes)} public jobs before each but the first" if max(mixes) else "no public jobs between"
        directed_note = f"{len(cases['jobs']) - 1} directed cases" if cases else "no directed set"
        print(f"ct-report: {label}: {keys} of {args.keys} keys in {len(shards)} of {total} shards, "
              f"{directed_note}, {figure}, {redrawn} apart, {mix}, rtl {rtl} ({state})")

    for error in errors:
        print(f"ct-report: ERROR {error}")
    print(f"ct-report: {len(pairs)} curve and operation pairs, {len(errors)} errors")
    sys.exit(1 if errors or not pairs else 0)


if __name__ == "__main__":
    main()
