#!/usr/bin/env python3
# Instance parameter check against a unit's defaults

import argparse
import json
import os
import subprocess
import sys
import tempfile


def fail(message):
    print(f"gate-top: FAIL: {message}")
    sys.exit(1)


# Collect the non-local parameters of one instance body
def parameters(slang, filelist, top, scope):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "ast.json")
        command = [slang, "-q", "-f", filelist, "--top", top, "--ast-json", path, "--ast-json-scope", scope]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(path):
            fail(f"slang could not elaborate {scope}:\n{result.stdout}{result.stderr}")
        with open(path) as handle:
            tree = json.load(handle)
    body = tree.get("body", tree)
    found = {}
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and not member.get("isLocal", False):
            found[member["name"]] = str(member.get("value"))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--instance", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--netlist", help="netlist module to copy with the parameters declared")
    parser.add_argument("--out", help="copy of the netlist")
    args = parser.parse_args()

    # Elaborate the instance inside the top, then the unit alone
    used = parameters(args.slang, args.filelist, args.top, args.instance)
    default = parameters(args.slang, args.filelist, args.unit, args.unit)

    # Compare every parameter by name
    if set(used) != set(default):
        fail(f"{args.instance} and {args.unit} list different parameters: {sorted(used)} and {sorted(default)}")
    differ = [name for name in sorted(used) if used[name] != default[name]]
    for name in differ:
        print(f"gate-top: {args.instance} sets {name} = {used[name]}, the default is {default[name]}")
    if differ:
        fail(f"{args.instance} is not instanced at the default parameters that the netlist was synthesized with")
    listed = ", ".join(f"{name} = {used[name]}" for name in sorted(used)) or "none"
    print(f"gate-top: {args.instance} uses the default parameters of {args.unit} ({listed})")

    # Declare the parameters in a copy of the netlist
    # The gates ignore them, but the instance in the top still overrides them by name.
    if args.netlist and args.out:
        with open(args.netlist) as handle:
            text = handle.read()
        header = text.find(f"module {args.unit}")
        end = text.find(";", header)
        if header < 0 or end < 0:
            fail(f"no module {args.unit} in {args.netlist}")
        lines = "".join(f"\n  parameter {name} = {used[name]};" for name in sorted(used))
        with open(args.out, "w") as handle:
            handle.write(text[:end + 1] + lines + text[end + 1:])


if __name__ == "__main__":
    main()
