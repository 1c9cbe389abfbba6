#!/usr/bin/env python3
# Gate against RTL output comparison

import argparse
import sys


def read_dump(path):
    cycles = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            values = {}
            for field in fields[1:]:
                name, _, value = field.partition("=")
                if not value:
                    raise ValueError(f"{path}:{number}: cannot parse '{field}'")
                values[name] = value.lower()
            cycles.append((int(fields[0]), values))
    return cycles


def main():
    parser = argparse.ArgumentParser(description="Compare gate-level outputs with the RTL's")
    parser.add_argument("rtl")
    parser.add_argument("gate")
    parser.add_argument("--show", type=int, default=10)
    parser.add_argument("--payload-under-valid", action="store_true",
                        help="compare X_field only in cycles where the RTL's X_valid has a bit set")
    args = parser.parse_args()

    try:
        rtl = read_dump(args.rtl)
        gate = read_dump(args.gate)
    except (OSError, ValueError) as error:
        print(f"gate compare: FAIL: {error}")
        return 1
    if not rtl or len(rtl) != len(gate):
        print(f"gate compare: FAIL: {len(rtl)} RTL cycles against {len(gate)} gate cycles")
        return 1

    # Pair each payload output with the valid of its port
    qualifier = {}
    if args.payload_under_valid:
        prefixes = [name[:-len("valid")] for name in rtl[0][1] if name.endswith("_valid")]
        for name in rtl[0][1]:
            owners = [prefix for prefix in prefixes if name.startswith(prefix) and name != prefix + "valid"]
            if owners:
                qualifier[name] = max(owners, key=len) + "valid"

    # Compare every bit the RTL knows; an unknown RTL bit has no reference
    mismatches = 0
    compared = 0
    unknown = 0
    idle = 0
    for (cycle, rtl_values), (gate_cycle, gate_values) in zip(rtl, gate):
        if cycle != gate_cycle or rtl_values.keys() != gate_values.keys():
            print(f"gate compare: FAIL: dumps differ in form at cycle {cycle}")
            return 1
        for name, reference in rtl_values.items():
            value = gate_values[name]
            if name in qualifier and "1" not in rtl_values[qualifier[name]]:
                idle += len(reference)
                continue
            if len(value) != len(reference):
                print(f"gate compare: FAIL: {name} is {len(value)} bits wide, not {len(reference)}")
                return 1
            bad = [i for i, (r, g) in enumerate(zip(reference, value)) if r in "01" and g != r]
            known = sum(1 for r in reference if r in "01")
            compared += known
            unknown += len(reference) - known
            if bad:
                mismatches += 1
                if mismatches <= args.show:
                    print(f"gate compare: cycle {cycle} {name}: RTL {reference} gate {value}")

    print(f"gate compare: {len(rtl)} cycles, {compared} known RTL output bits compared, "
          f"{unknown} unknown RTL bits skipped"
          + (f", {idle} payload bits of idle ports skipped" if args.payload_under_valid else ""))
    if mismatches:
        print(f"gate compare: FAIL: {mismatches} mismatching outputs")
        return 1
    print("gate compare: PASS: the gate outputs match the RTL's cycle for cycle")
    return 0


if __name__ == "__main__":
    sys.exit(main())
