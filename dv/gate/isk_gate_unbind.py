#!/usr/bin/env python3
# Checker copies without the binds into a swapped unit's modules

import argparse
import os
import re
import sys

BIND = re.compile(r"^\s*bind\s+(\w+)\s+(\w+)", re.MULTILINE)


# Find the end of the statement that starts at start
def statement_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
        elif text[index] == ";" and depth == 0:
            return index + 1
    return -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module", action="append", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("checkers", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    dropped = 0
    for path in args.checkers:
        with open(path) as handle:
            text = handle.read()

        # Cut every bind statement whose target is a swapped module
        kept = []
        position = 0
        for match in BIND.finditer(text):
            if match.group(1) not in args.module or match.start() < position:
                continue
            end = statement_end(text, match.start())
            if end < 0:
                print(f"gate-top: FAIL: unterminated bind in {path}")
                sys.exit(1)
            kept.append(text[position:match.start()])
            kept.append(f"// bind into {match.group(1)} left out for the netlist build\n")
            position = end
            dropped += 1
            print(f"gate-top: left out checker {match.group(2)} bound into {match.group(1)} ({os.path.basename(path)})")
        kept.append(text[position:])

        with open(os.path.join(args.out, os.path.basename(path)), "w") as handle:
            handle.write("".join(kept))

    print(f"gate-top: {dropped} checker binds into {', '.join(args.module)} left out")


if __name__ == "__main__":
    main()
