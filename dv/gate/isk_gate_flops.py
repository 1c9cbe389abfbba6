#!/usr/bin/env python3
# Reset register list of a gate netlist

import argparse
import re
import sys

from isk_gate_unbind import statement_end

INSTANCE = re.compile(r"^\s*(DFF\w+)\s+(\\\S+|\w+)\s*\(")
NETLIST_MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)", re.MULTILINE)
MODULE = re.compile(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", re.DOTALL)
# Parameter values may nest parentheses two deep, as in .ROWS((c == 0) ? 16 : 4)
PARAMS = r"#\s*\((?:[^()]|\((?:[^()]|\([^()]*\))*\))*\)\s*"
CHILD = re.compile(r"^\s*(\w+)\s*(?:" + PARAMS + r")?(\w+)\s*(?:\[[^\]]*\]\s*)?\(", re.MULTILINE)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(\w+)\s*\)")
LABEL = re.compile(r"\bbegin\s*:\s*(\w+)")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b")
RESET_ONE = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*(\w+)\s*(?:\[[^;]*?\])?\s*<=")
TOKEN = re.compile(r"\bbegin\b|\bend\b")
ASSIGN = re.compile(r"\b(\w+)\s*(?:\[[^;]*?\])?\s*<=")
ALIAS = re.compile(r"\b(?:assign|wire)\s+(?:\[[^;\]]*\]\s*)?(\w+)\s*(?:\[[^;\]]*\])?\s*=\s*(\w+)\s*(?:\[[^;\]]*\])?\s*;")
INDEX = re.compile(r"\[\d+\]")


class Module:
    def __init__(self, name, text):
        self.name = name
        self.text = text
        self.resets = set()
        # Names a flop of this module may carry, each with the reset registers it stands for
        self.holds = {}
        self.children = {}
        self.connections = []
        self.labels = set(LABEL.findall(text))

    def hold(self, name, registers):
        known = self.holds.setdefault(name, set())
        added = not registers <= known
        known.update(registers)
        return added


def read_modules(paths):
    # Split the RTL into modules, comments removed
    modules = {}
    for path in paths:
        with open(path) as handle:
            text = re.sub(r"/\*.*?\*/", "", re.sub(r"//[^\n]*", "", handle.read()), flags=re.DOTALL)
        for match in MODULE.finditer(text):
            modules[match.group(1)] = Module(match.group(1), match.group(2))

    for module in modules.values():
        # Collect every register assigned inside an if (!rst_n) block or statement
        for match in RESET_IF.finditer(module.text):
            depth = 1
            position = match.end()
            while depth > 0:
                token = TOKEN.search(module.text, position)
                if token is None:
                    raise ValueError(f"{module.name}: unterminated reset block")
                depth += 1 if token.group() == "begin" else -1
                position = token.end()
            module.resets.update(ASSIGN.findall(module.text[match.end():position]))
        module.resets.update(RESET_ONE.findall(module.text))
        for register in module.resets:
            module.hold(register, {(module.name, register)})

        # Name the instances of the other listed modules and their port connections
        for match in CHILD.finditer(module.text):
            kind, instance = match.groups()
            if kind in modules:
                module.children.setdefault(instance, set()).add(kind)
                ports = module.text[match.end() - 1:statement_end(module.text, match.end() - 1)]
                module.connections.extend((kind, port, net) for port, net in CONNECTION.findall(ports))

    # Synthesis may name the flop of a register after the wire or port it drives, in its own module or in
    # the module above, so follow assigns and port connections until no name is added
    changed = True
    while changed:
        changed = False
        for module in modules.values():
            for target, source in ALIAS.findall(module.text):
                if source in module.holds:
                    changed |= module.hold(target, module.holds[source])
            for kind, port, net in module.connections:
                if port in modules[kind].holds:
                    changed |= module.hold(net, modules[kind].holds[port])
    return modules


def resolve(instance, top, modules):
    # Follow a flattened flop name down the instances to the modules that can hold its register
    parts = instance.lstrip("\\").split("$")[0].split(".")
    scope = {top}
    for part in parts[:-1]:
        part = INDEX.sub("", part)
        below = set()
        for name in scope:
            below.update(modules[name].children.get(part, set()))
        if below:
            scope = below
        elif not any(part in modules[name].labels for name in scope):
            return None, None
    return scope, INDEX.sub("", parts[-1])


def main():
    parser = argparse.ArgumentParser(description="Write a check of every reset register")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--instance", default="dut")
    args = parser.parse_args()

    modules = read_modules(args.rtl)
    if not any(module.resets for module in modules.values()):
        print("gate flops: FAIL: no reset block found in the RTL")
        return 1

    # Take the netlist's top module from the RTL list
    with open(args.netlist) as handle:
        netlist = handle.read()
    tops = [name.lstrip("\\") for name in NETLIST_MODULE.findall(netlist) if name.lstrip("\\") in modules]
    if len(tops) != 1:
        print(f"gate flops: FAIL: {args.netlist} holds {len(tops)} modules of the RTL list, not one")
        return 1
    top = tops[0]

    # Find the flops of reset registers, each in the module that holds it
    checked = []
    found = set()
    other = 0
    unresolved = []
    for line in netlist.splitlines():
        match = INSTANCE.match(line)
        if not match:
            continue
        cell, instance = match.groups()
        scope, name = resolve(instance, top, modules)
        if scope is None:
            unresolved.append(instance)
            continue
        registers = set()
        for module in scope:
            registers.update(modules[module].holds.get(name, set()))
        if registers:
            checked.append((instance, "QN" if "QN" in cell else "Q"))
            found.update(registers)
        else:
            other += 1
    if unresolved:
        for instance in unresolved[:20]:
            print(f"gate flops: FAIL: no RTL module holds flop {instance}")
        print(f"gate flops: FAIL: {len(unresolved)} flops not placed in a module of the RTL list")
        return 1
    if not checked:
        print(f"gate flops: FAIL: no reset register found in {args.netlist}")
        return 1

    # Name the reset registers of the reached modules that no checked flop stands for
    reached = set()
    pending = [top]
    while pending:
        module = pending.pop()
        if module not in reached:
            reached.add(module)
            for kinds in modules[module].children.values():
                pending.extend(kinds)
    missing = sorted(f"{module}.{register}" for module in reached for register in modules[module].resets
                     if (module, register) not in found)

    with open(args.output, "w") as out:
        out.write("// Generated by dv/gate/isk_gate_flops.py from the gate netlist; do not edit\n\n")
        out.write("task check_flops;\n  integer unknown;\n  begin\n    unknown = 0;\n")
        for instance, pin in checked:
            plain = instance.lstrip("\\")
            out.write(f"    if ($isunknown({args.instance}.{instance} .{pin})) begin\n")
            out.write("      unknown = unknown + 1;\n")
            out.write(f"      if (unknown <= 20) $display(\"gate: FAIL: register {plain} is unknown after reset\");\n")
            out.write("    end\n")
        out.write(f"    $display(\"gate: %0d of {len(checked)} reset register bits unknown after reset\", unknown);\n")
        out.write("    errors = errors + unknown;\n  end\nendtask\n")
    print(f"gate flops: {len(checked)} bits of {len(found)} reset registers in {len(reached)} modules to check, "
          f"{other} other flops")
    if missing:
        print(f"gate flops: reset registers without a flop of that name: {' '.join(missing)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
