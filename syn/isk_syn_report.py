#!/usr/bin/env python3
# Ishikawa-PKA synthesis checks and summary

import argparse
import os
import re
import sys

LATCH_MAPPED = re.compile(r"for cells of type \$(?:_DLATCH|_SR_|dlatch|adlatch|sr\b)", re.IGNORECASE)
LATCH_CELLS = re.compile(r"\$_DLATCH|\$_SR_|\bD[HL]Lx\d+_ASAP7")
LOOP = re.compile(r"found logic loop", re.IGNORECASE)


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing file {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def metric_of(unit):
    return unit.replace(".", "_")


def check_synth(args):
    problems = []

    # Scan the synthesis logs and the cell statistics
    for name in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        text = read(os.path.join(args.logs, name))
        print(f"check: scanning {name}")
        for line in text.splitlines():
            if LOOP.search(line):
                problems.append(f"{name}: {line.strip()}")
            elif LATCH_MAPPED.search(line):
                problems.append(f"{name}: {line.strip()}")
    stat = read(os.path.join(args.reports, "synth_stat.txt"))
    print("check: scanning synth_stat.txt")
    for line in stat.splitlines():
        if LATCH_CELLS.search(line):
            problems.append(f"synth_stat.txt: {line.strip()}")

    if problems:
        print("check: synthesis inferred latches or combinational loops:")
        for problem in problems[:40]:
            print(f"  {problem}")
        return 1
    print("check: no latch and no combinational loop after synthesis")
    return 0


def summary(args):
    # Collect the metrics the timing script printed
    metrics = {}
    for line in read(args.timing_log).splitlines():
        if not line.startswith("isk_metric "):
            continue
        match = re.match(r"isk_metric (\w+) (-?[0-9.]+)$", line.strip())
        if not match:
            raise ReportError(f"unparsed metric line: {line.strip()}")
        metrics[match.group(1)] = float(match.group(2))
    units = args.units + ["top"]
    names = ["setup_ws_ps", "setup_tns_ps", "cells", "area_um2"]
    for prefix in ("setup_ws_ps", "setup_tns_ps", "cells", "area_um2", "flops", "failing"):
        names += [f"{prefix}_{metric_of(unit)}" for unit in units]
    missing = [name for name in names if name not in metrics]
    if missing:
        raise ReportError("timing log lacks " + ", ".join(missing))

    # Print the whole build, then each unit
    rows = [
        ("worst setup slack, slow corner", f"{metrics['setup_ws_ps']:,.0f} ps"),
        ("total negative slack, slow corner", f"{metrics['setup_tns_ps']:,.0f} ps"),
        ("cells", f"{int(metrics['cells']):,}"),
        ("cell area", f"{metrics['area_um2']:,.0f} um2"),
    ]
    width = max(len(label) for label, _ in rows)
    print(f"\n{args.design} at {args.period} ps, timed at {args.stage}")
    for label, value in rows:
        print(f"  {label:<{width}}  {value:>14}")
    header = ("unit", "WS (ps)", "TNS (ps)", "cells", "area (um2)", "flops", "failing")
    print(f"\n  {header[0]:<12} {header[1]:>9} {header[2]:>13} {header[3]:>10} {header[4]:>11} "
          f"{header[5]:>8} {header[6]:>8}")
    for unit in units:
        key = metric_of(unit)
        print(f"  {unit:<12} {metrics['setup_ws_ps_' + key]:>9,.0f} {metrics['setup_tns_ps_' + key]:>13,.0f} "
              f"{int(metrics['cells_' + key]):>10,} {metrics['area_um2_' + key]:>11,.0f} "
              f"{int(metrics['flops_' + key]):>8,} {int(metrics['failing_' + key]):>8,}")
    flops = sum(int(metrics["flops_" + metric_of(unit)]) for unit in units)
    print(f"  {'total':<12} {'':>9} {'':>13} {int(metrics['cells']):>10,} {metrics['area_um2']:>11,.0f} {flops:>8,}")
    print(f"\nworst paths by unit: {os.path.join(args.reports, 'isk_timing.txt')}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("check", "summary"))
    parser.add_argument("--logs")
    parser.add_argument("--reports", required=True)
    parser.add_argument("--timing-log")
    parser.add_argument("--design", default="")
    parser.add_argument("--period", default="")
    parser.add_argument("--stage", default="2_1_floorplan")
    parser.add_argument("--units", nargs="*", default=[])
    args = parser.parse_args()
    try:
        if args.mode == "check":
            if not args.logs:
                raise ReportError("no log folder given")
            return check_synth(args)
        return summary(args)
    except ReportError as error:
        print(f"{args.mode}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
