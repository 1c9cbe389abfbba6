#!/usr/bin/env python3
# Coverage report of the RTL
import argparse
import collections
import os
import re
import sys


def fail(message):
    print(f"cov_report: {message}", file=sys.stderr)
    sys.exit(2)


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    fail(f"{path}:{number}: point without field {key}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(point):
    # A span reads like 12, 12-14 or 59,61,70-74; without one the point names its own line
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(rtl/\S+\.v):(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                fail(f"{path}:{number}: expected FILE:LINE[-LINE] REASON")
            first = int(match.group(2))
            exclusions.append((match.group(1), first, int(match.group(3) or first), match.group(4), number))
    return exclusions


def read_misses(path):
    misses = {}
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\w+)\s+(\S.*)", text)
            if not match:
                fail(f"{path}:{number}: expected NAME REASON")
            misses[match.group(1)] = match.group(2)
    return misses


def read_plan(path):
    # Cover points are the names in double back quotes that open a table row of the section
    names = []
    section = None
    with open(path) as plan:
        lines = plan.read().split("\n")
    for index, text in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1]):
            section = text.strip()
        if section == "Cover points":
            match = re.match(r"``(\w+)``\s{2,}\S", text)
            if match:
                names.append(match.group(1))
    if not names:
        fail(f"{path}: no cover points in a section named Cover points")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--misses", required=True)
    parser.add_argument("--uncovered", help="write every line and branch point never counted to this file")
    parser.add_argument("--runs", nargs="*", default=[], help="data files of single runs, to name the runs that hit each point")
    parser.add_argument("filelists", nargs="+")
    args = parser.parse_args()

    # Collect the modules of every build
    modules = []
    for filelist in args.filelists:
        with open(filelist) as files:
            for name in files.read().split():
                if name.endswith(".v") and name not in modules:
                    modules.append(name)

    # Sum each point over instances, simulators and runs
    print("coverage: reading", args.data)
    points = read_points(args.data)
    code = collections.defaultdict(int)
    covers = collections.defaultdict(lambda: [0, 0])
    for point in points:
        if point["t"] == "user":
            covers[point["o"]][0 if point["h"].startswith("tb.") else 1] += point["count"]
        elif point["f"].startswith("rtl/"):
            if point["t"] not in ("line", "branch"):
                fail(f"unexpected point type {point['t']} in {point['f']}")
            key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point["o"],
                   tuple(sorted(span_lines(point))))
            code[key] += point["count"]

    # Drop excluded points
    exclusions = read_exclusions(args.exclusions)
    used = collections.Counter()
    measured = {key[0] for key in code}
    for key in list(code):
        for name, first, last, reason, number in exclusions:
            if key[0] == name and first <= key[1] <= last:
                used[number] += 1
                if code[key] and not reason.startswith("generated:"):
                    fail(f"excluded point {name}:{key[1]} counted {code[key]} times")
                del code[key]
                break
    for name, first, last, reason, number in exclusions:
        if not used[number]:
            fail(f"exclusion {name}:{first}-{last} matches no coverage point")

    # List the points never counted
    if args.uncovered:
        sources = {}
        with open(args.uncovered, "w") as listing:
            for (name, line, _, kind, arm, _), count in sorted(code.items()):
                if count:
                    continue
                if name not in sources:
                    with open(name) as source:
                        sources[name] = source.read().split("\n")
                text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
                listing.write(f"{name}:{line} {kind} {arm}  {text}\n")

    # Total lines and branches per module
    line_counts = collections.defaultdict(int)
    branches = collections.defaultdict(lambda: [0, 0])
    for (name, _, _, kind, arm, lines), count in code.items():
        for line in lines:
            line_counts[(name, line)] = max(line_counts[(name, line)], count)
        if kind == "branch" or arm == "case":
            branches[name][0] += count > 0
            branches[name][1] += 1
    lines_of = collections.defaultdict(lambda: [0, 0])
    for (name, _), count in line_counts.items():
        lines_of[name][0] += count > 0
        lines_of[name][1] += 1

    status = 0
    width = max(len(os.path.basename(name)) for name in modules) + 2
    print()
    print("Lines: every source line in the span of a line or branch point of Verilator's")
    print("--coverage-line, hit when any point on it counted. Branches: each if, else and ?: arm")
    print("(branch points) and each case item (line points of kind case). Points are summed")
    print("over instances, simulators and runs. Modules without procedural code have no points.")
    print()
    print(f"{'module':<{width}}{'lines':<20}branches")
    totals = [0, 0, 0, 0]
    for name in modules:
        line_hit, line_all = lines_of[name]
        branch_hit, branch_all = branches[name]
        label = os.path.basename(name)[:-2]
        if line_all == 0:
            with open(name) as source:
                structural = not re.search(r"^\s*(always|initial|function|task)\b", source.read(), re.M)
            if structural:
                print(f"{label:<{width}}no procedural code")
            elif name in measured:
                print(f"{label:<{width}}all points excluded")
            else:
                print(f"{label:<{width}}no coverage data")
                status = 1
            continue
        line_text = f"{100.0 * line_hit / line_all:5.1f}% {line_hit:>5}/{line_all:<5}"
        branch_text = "no branches" if branch_all == 0 else \
            f"{100.0 * branch_hit / branch_all:5.1f}% {branch_hit:>5}/{branch_all:<5}"
        print(f"{label:<{width}}{line_text:<20}{branch_text:<20}".rstrip())
        totals = [totals[0] + line_hit, totals[1] + line_all, totals[2] + branch_hit, totals[3] + branch_all]
    line_total = 100.0 * totals[0] / max(totals[1], 1)
    branch_total = 100.0 * totals[2] / max(totals[3], 1)
    line_text = f"{line_total:5.1f}% {totals[0]:>5}/{totals[1]:<5}"
    branch_text = f"{branch_total:5.1f}% {totals[2]:>5}/{totals[3]:<5}"
    print(f"{'total':<{width}}{line_text:<20}{branch_text:<20}".rstrip())
    print(f"{len(exclusions)} exclusions removed {sum(used.values())} points")
    if totals[1] == 0 or totals[3] == 0:
        print("coverage: FAIL no line or branch points in rtl/")
        status = 1
    if line_total < args.min:
        print(f"coverage: FAIL line coverage {line_total:.1f}% below {args.min:g}%")
        status = 1
    if branch_total < args.min:
        print(f"coverage: FAIL branch coverage {branch_total:.1f}% below {args.min:g}%")
        status = 1

    # Cover points of the test plan
    plan = read_plan(args.plan)
    misses = read_misses(args.misses)
    for name in sorted(set(misses) - set(plan)):
        print(f"coverage: FAIL listed miss {name} is not a cover point of the test plan")
        status = 1
    print()
    print(f"{'cover point':<32}{'top level':>12}{'unit tests':>12}")
    for name in plan:
        if name not in covers:
            print(f"{name:<32}{'missing':>12}")
            status = 1
            continue
        top, unit = covers[name]
        if top + unit == 0 and name in misses:
            print(f"{name:<32}{top:>12}{unit:>12}  never hit, a listed miss: {misses[name]}")
        elif top + unit == 0:
            print(f"{name:<32}{top:>12}{unit:>12}  never hit")
            status = 1
        elif name in misses:
            print(f"{name:<32}{top:>12}{unit:>12}  hit, but listed as a miss")
            status = 1
        else:
            print(f"{name:<32}{top:>12}{unit:>12}")
    for name in sorted(set(covers) - set(plan)):
        print(f"{name:<32}{covers[name][0]:>12}{covers[name][1]:>12}  not in the test plan")
    # Name the runs that hit each point
    if args.runs:
        print()
        print("Runs that hit each cover point:")
        hitters = collections.defaultdict(list)
        for path in args.runs:
            run = os.path.basename(os.path.dirname(path)) + "/" + os.path.basename(path)[:-4]
            counts = collections.defaultdict(int)
            for point in read_points(path):
                if point["t"] == "user":
                    counts[point["o"]] += point["count"]
            for name, count in counts.items():
                if count:
                    hitters[name].append(run)
        for name in plan:
            runs = hitters.get(name, [])
            shown = " ".join(runs[:6]) + (f" and {len(runs) - 6} more" if len(runs) > 6 else "")
            print(f"  {name:<32}{shown or '-'}")

    hit = sum(1 for name in plan if sum(covers.get(name, [0, 0])) > 0)
    listed = sum(1 for name in plan if name in misses and sum(covers.get(name, [0, 0])) == 0)
    print(f"coverage: {hit} of {len(plan)} cover points of the test plan hit, {listed} listed misses")
    print("coverage:", "PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
