#!/usr/bin/env python3
# Layout summary by stage

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_KEYS = ("setup_ws", "setup_tns", "hold_ws", "hold_tns", "power_w")
DESIGN_KEYS = ("cells", "macros", "physical_cells", "design_area_um2", "core_area_um2",
               "utilization", "nets", "unrouted_nets")
DRC_METRIC = "detailedroute__route__drc_errors"
FINAL_STAGE = "6_final"
STAGE_RE = re.compile(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_figures(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "parasitics" and len(fields) == 2:
                figures["parasitics"] = fields[1]
                continue
            if len(fields) == 2:
                key, text = fields
            elif len(fields) == 3 and fields[0] in CORNERS:
                key, text = f"{fields[0]}.{fields[1]}", fields[2]
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
            try:
                figures[key] = float(text)
            except ValueError:
                raise ReportError(f"{path}:{number}: '{text}' is not a number")
    wanted = [f"{c}.{k}" for c in CORNERS for k in CORNER_KEYS]
    wanted += list(DESIGN_KEYS) + ["parasitics"]
    missing = [key for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return figures


def read_drc(logs, reports):
    path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        try:
            metrics = json.load(handle)
        except json.JSONDecodeError as error:
            raise ReportError(f"{path}: {error}")
    if DRC_METRIC not in metrics:
        raise ReportError(f"{path} has no {DRC_METRIC}")
    count = int(metrics[DRC_METRIC])

    # Cross-check the count against the router's own report
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    if os.path.isfile(drc_report):
        with open(drc_report) as handle:
            listed = sum(1 for line in handle if line.startswith("violation type"))
        if listed != count:
            raise ReportError(f"{drc_report} lists {listed} violations, the metrics {count}")
    return count


def read_stages(logs):
    if not os.path.isdir(logs):
        raise ReportError(f"{logs} is missing")
    stages = []
    for name in sorted(os.listdir(logs)):
        if not name.endswith(".log") or name.endswith(".tmp.log") or name.startswith("isk_"):
            continue
        path = os.path.join(logs, name)
        found = None
        with open(path) as handle:
            for line in handle:
                match = STAGE_RE.search(line)
                if match:
                    found = match
        if found is None:
            stages.append((name[:-4], None, None))
            continue
        seconds = 0.0
        for part in found.group(1).split(":"):
            seconds = seconds * 60 + float(part)
        stages.append((name[:-4], seconds, int(found.group(2))))
    if not stages:
        raise ReportError(f"{logs} holds no stage log")
    return stages


def print_stages(title, stages):
    print(f"{title}")
    print(f"  {'stage':34}{'time':>10}{'peak memory':>14}")
    timed = [stage for stage in stages if stage[1] is not None]
    for name, seconds, peak_kb in stages:
        if seconds is None:
            print(f"  {name:34}{'no time and peak memory in its log':>24}")
        else:
            print(f"  {name:34}{seconds / 60:>7.1f}min{peak_kb / 1048576:>10.2f}GiB")
    if timed:
        total = sum(seconds for _, seconds, _ in timed)
        peak = max(peak_kb for _, _, peak_kb in timed)
        print(f"  {'timed stages':34}{total / 60:>7.1f}min{peak / 1048576:>10.2f}GiB")


def read_peak_memory(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*Maximum resident set size \(kbytes\): (\d+)", line)
            if match:
                return int(match.group(1))
    raise ReportError(f"{path} has no maximum resident set size")


def main():
    parser = argparse.ArgumentParser(description="Summarize a unit's layout")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--stage", default=FINAL_STAGE, choices=(FINAL_STAGE, "5_1_grt"))
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--block-logs", action="append", default=[],
                        help="logs of a hardened block of the unit")
    parser.add_argument("--time", action="append", default=[],
                        help="output of /usr/bin/time -v for a run")
    args = parser.parse_args()
    final = args.stage == FINAL_STAGE

    print(f"pnr report: reading the {args.stage} reports of {args.unit}")
    try:
        name = "isk_pnr.txt" if final else f"isk_pnr_{args.stage}.txt"
        figures = read_figures(os.path.join(args.reports, name))
        drc = read_drc(args.logs, args.reports) if final else None
        stages = read_stages(args.logs)
        block_stages = [(logs, read_stages(logs)) for logs in args.block_logs]
        peak_kb = max([read_peak_memory(path) for path in args.time], default=None)
    except ReportError as error:
        print(f"pnr report: FAIL: {error}")
        return 2

    print(f"{'corner':8}{'setup WS':>12}{'setup TNS':>12}{'hold WS':>12}{'hold TNS':>12}{'power':>12}")
    for corner in CORNERS:
        row = [figures[f"{corner}.{key}"] for key in CORNER_KEYS]
        print(f"{corner:8}{row[0]:>10.1f}ps{row[1]:>10.1f}ps{row[2]:>10.1f}ps{row[3]:>10.1f}ps"
              f"{row[4] * 1e3:>10.3f}mW")
    print(f"cells              {int(figures['cells'])}")
    print(f"macros             {int(figures['macros'])}")
    print(f"fill and taps      {int(figures['physical_cells'])}")
    print(f"cell area          {figures['design_area_um2']:.1f} um^2")
    print(f"core area          {figures['core_area_um2']:.1f} um^2")
    print(f"utilization        {figures['utilization'] * 100:.1f} %")
    print(f"signal nets        {int(figures['nets'])}")
    print(f"unrouted nets      {int(figures['unrouted_nets'])}")
    if final:
        print(f"routing DRC        {drc}")
    print(f"parasitics         {figures['parasitics']}")
    if peak_kb is not None:
        print(f"peak memory        {peak_kb / 1048576:.1f} GiB")
    for logs, block in block_stages:
        print_stages(f"stages of block {os.path.basename(os.path.dirname(logs))}", block)
    print_stages(f"stages of {args.unit}", stages)

    # Apply the release criteria, or the timing criteria alone after global routing
    failures = []
    for logs, block in block_stages + [(args.logs, stages)]:
        for name, seconds, _ in block:
            if seconds is None:
                failures.append(f"no time and peak memory in {os.path.join(logs, name)}.log")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{corner}.{check}_ws"] < 0:
                failures.append(f"negative {check} slack at {corner}")
    if figures["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if final and drc > 0:
        failures.append("routing DRC violations")
    if final and figures["parasitics"] != "extracted":
        failures.append("estimated parasitics, not extracted ones")
    for failure in failures:
        print(f"pnr report: FAIL: {args.unit} has {failure}")
    if failures:
        return 1
    if final:
        print(f"pnr report: PASS: {args.unit} is routed and meets timing at every corner")
    else:
        print(f"pnr report: {args.unit} meets setup and hold at every corner after global routing."
              " It has no detailed route yet, so this is no release result.")
    return 0


if __name__ == "__main__":
    sys.exit(main())
