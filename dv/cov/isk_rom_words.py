#!/usr/bin/env python3
# Microcode ROM word coverage
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import isk_ucasm  # noqa: E402

BRANCHES = ("br", "brx", "loop")

# Branch words that the cover checker names, by the source text of each
SITES = {
    "ADD_EQUAL_BRANCH": lambda text, previous: re.fullmatch(r"br zero, dbl_(zero|m3|gen)", text),
    "VERIFY_CURVE_BRANCH": lambda text, previous: text == "br !zero, verify_off_curve",
    "VERIFY_INF_BRANCH": lambda text, previous: text == "br inf, verify_invalid" and
    previous == "call ladder_any",
    "PEER_CURVE_BRANCH": lambda text, previous: re.fullmatch(r"br !?\w+, peer_off_curve", text),
}


def fail(message):
    print(f"isk_rom_words: {message}", file=sys.stderr)
    sys.exit(2)


def mnemonic(text):
    return text.split()[0].split(".")[0].lower()


def operands(text):
    words = text.split(None, 1)
    return [part.strip() for part in words[1].split(",")] if len(words) > 1 else []


def successors(asm, address):
    text = asm.sources[address][1]
    name = mnemonic(text)
    args = operands(text)
    following = [address + 1] if address + 1 < len(asm.words) else []
    if name in ("end", "fail", "ret"):
        return []
    if name == "jmp":
        return [asm.labels[args[0]]]
    if name in ("br", "brx", "loop"):
        return [asm.labels[args[1]]] + following
    if name == "call":
        return [asm.labels[args[0]]] + following
    return following


def reachable_words(asm):
    # Follow every edge from every entry; a call also falls through to the word after it
    seen = set()
    stack = [asm.labels[label] for _, label, _, _ in asm.entries]
    while stack:
        address = stack.pop()
        if address in seen:
            continue
        seen.add(address)
        stack.extend(successors(asm, address))
    return seen


def label_of(asm):
    # Name each word by the last label at or before it
    names = {}
    for name, address in asm.labels.items():
        names.setdefault(address, name)
    current = "(none)"
    result = []
    for address in range(len(asm.words)):
        current = names.get(address, current)
        result.append(current)
    return result


def runs(addresses, labels):
    # Group sorted addresses into first-last ranges under one label
    groups = []
    for address in sorted(addresses):
        if groups and address == groups[-1][1] + 1 and labels[address] == labels[groups[-1][0]]:
            groups[-1][1] = address
        else:
            groups.append([address, address])
    return groups


def check_checker(asm, path):
    with open(path) as source:
        text = source.read()
    status = 0
    for name, rule in SITES.items():
        match = re.search(r"parameter logic \[[^\]]*\] " + name + r" = (\{[^}]*\}|\d+'d\d+)", text)
        if not match:
            print(f"isk_rom_words: {path} has no parameter {name}")
            status = 1
            continue
        given = {int(value) for value in re.findall(r"\d+'d(\d+)", match.group(1))}
        want = set()
        for address, (_, source_text) in enumerate(asm.sources):
            previous = asm.sources[address - 1][1] if address else ""
            if rule(source_text, previous):
                want.add(address)
        if given == want:
            print(f"isk_rom_words: {name} names words {sorted(want)}, as the microcode has them")
        else:
            print(f"isk_rom_words: FAIL {name} names {sorted(given)}, the microcode has {sorted(want)}")
            status = 1
    return status


def read_misses(path, asm, reachable):
    # Each line is FIRST[-LAST] and the reason no run fetches those words
    misses = {}
    status = 0
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                fail(f"{path}:{number}: expected FIRST[-LAST] REASON")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first or last >= len(asm.words):
                fail(f"{path}:{number}: range {first}-{last} outside the {len(asm.words)} words")
            for address in range(first, last + 1):
                if address in misses:
                    fail(f"{path}:{number}: word {address} listed twice")
                if address not in reachable:
                    print(f"isk_rom_words: FAIL {path}:{number}: word {address} is listed but no entry reaches it")
                    status = 1
                misses[address] = match.group(3)
    return misses, status


def read_traces(paths):
    fetched = {}
    taken = {}
    not_taken = {}
    for path in paths:
        if not os.path.isfile(path):
            fail(f"no trace file {path}")
        with open(path) as trace:
            for number, line in enumerate(trace, 1):
                match = re.fullmatch(r"(\d+) (\d+) (\d+) (\d+)", line.strip())
                if not match:
                    fail(f"{path}:{number}: unparsed line")
                address, fetch, take, skip = (int(value) for value in match.groups())
                fetched[address] = fetched.get(address, 0) + fetch
                taken[address] = taken.get(address, 0) + take
                not_taken[address] = not_taken.get(address, 0) + skip
    return fetched, taken, not_taken


def main():
    parser = argparse.ArgumentParser(description="Reachable and executed microcode ROM words")
    parser.add_argument("--check", help="cover checker whose branch word parameters to check")
    parser.add_argument("--unreachable", action="store_true", help="list the words no entry reaches")
    parser.add_argument("--misses", help="reachable words no run fetches, each range with its reason")
    parser.add_argument("traces", nargs="*", help="ROM trace files of the runs")
    args = parser.parse_args()

    try:
        _, asm = isk_ucasm.build(os.path.join(ROOT, "rtl", "ucode"), os.path.join(ROOT, "rtl", "isk_defs.vh"))
    except isk_ucasm.AsmError as error:
        fail(f"microcode does not assemble: {error}")
    labels = label_of(asm)
    reachable = reachable_words(asm)
    unreachable = set(range(len(asm.words))) - reachable
    print(f"isk_rom_words: {len(asm.words)} words, {len(asm.entries)} entries, "
          f"{len(reachable)} reachable from an entry, {len(unreachable)} not")
    status = 0

    if args.check:
        status |= check_checker(asm, args.check)

    if args.unreachable:
        print()
        print("Words that no entry reaches:")
        for first, last in runs(unreachable, labels):
            span = f"{first}" if first == last else f"{first}-{last}"
            print(f"  {span:<10} {labels[first]:<24} {asm.sources[first][0]}  {asm.sources[first][1]}")

    if args.traces:
        fetched, taken, not_taken = read_traces(args.traces)
        executed = {address for address, count in fetched.items() if count}
        outside = executed - set(range(len(asm.words)))
        if outside:
            print(f"isk_rom_words: FAIL fetches outside the program at {sorted(outside)[:8]}")
            status = 1
        hit = executed & reachable
        stray = executed & unreachable
        print()
        print(f"ROM words: {len(hit)} of {len(reachable)} reachable words fetched "
              f"({100.0 * len(hit) / max(len(reachable), 1):.1f}%) in {len(args.traces)} runs")
        if stray:
            print(f"isk_rom_words: FAIL {len(stray)} fetched words that no entry reaches: {sorted(stray)[:8]}")
            status = 1

        # Branch outcomes of the reachable branch words
        branch_words = [address for address in sorted(reachable)
                        if mnemonic(asm.sources[address][1]) in BRANCHES]
        both = sum(1 for address in branch_words if taken.get(address) and not_taken.get(address))
        print(f"ROM branches: {both} of {len(branch_words)} reachable branch words both taken and not taken")
        # Check the unfetched words against the listed misses
        unfetched = reachable - executed
        misses = {}
        if args.misses:
            misses, listed_status = read_misses(args.misses, asm, reachable)
            status |= listed_status
            unlisted = unfetched - set(misses)
            stale = set(misses) & executed
            print(f"ROM misses: {len(unfetched & set(misses))} of {len(unfetched)} unfetched reachable words "
                  f"listed in {args.misses}, {len(unlisted)} not listed, {len(stale)} listed words fetched")
            for first, last in runs(unlisted, labels):
                print(f"isk_rom_words: FAIL words {first}-{last} ({labels[first]}) are never fetched and not listed")
                status = 1
            for first, last in runs(stale, labels):
                print(f"isk_rom_words: FAIL words {first}-{last} ({labels[first]}) are listed as never fetched "
                      f"but a run fetched them")
                status = 1
        print()
        print("Reachable words never fetched:")
        for first, last in runs(unfetched, labels):
            span = f"{first}" if first == last else f"{first}-{last}"
            print(f"  {span:<10} {labels[first]:<24} {asm.sources[first][0]}  {asm.sources[first][1]}")
            reasons = sorted({misses[address] for address in range(first, last + 1) if address in misses})
            for reason in reasons:
                print(f"  {'':<10} {reason}")
        print()
        print("Reachable branch words with one outcome only:")
        for address in branch_words:
            if address not in executed:
                continue
            if taken.get(address) and not_taken.get(address):
                continue
            outcome = "taken" if taken.get(address) else "not taken" if not_taken.get(address) else "not run"
            print(f"  {address:<10} {labels[address]:<24} {asm.sources[address][1]:<36} only {outcome}")
    return status


if __name__ == "__main__":
    sys.exit(main())
