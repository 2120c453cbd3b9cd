#!/usr/bin/env python3
"""Sums the generic gates of a hierarchical Yosys stat by module kind and by RAM instance."""

import collections
import re
import sys


def main():
    text = open(sys.argv[1]).read()
    by_kind = collections.Counter()
    instances = collections.Counter()
    by_ram = collections.Counter()
    for block in re.split(r"\n=== ", text)[1:]:
        name = block.split(" ===")[0]
        if name.startswith("design hierarchy"):
            continue
        match = re.search(r"^\s+(\d+)\s+cells$", block, re.M)
        if not match:
            continue
        # own gates only: instances of modules and macros are counted where they are defined
        children = sum(int(count) for count, kind in re.findall(r"^\s+(\d+)\s+(\S+)$", block, re.M)
                       if kind.startswith(("kl_", "fakeram", "$paramod")))
        own = int(match.group(1)) - children
        kind, _, path = name.partition("$")
        by_kind[kind] += own
        instances[kind] += 1
        ram = re.match(r"(.*_ram)(\.|$)", path)
        if ram:
            by_ram[ram.group(1)] += own
    total = sum(by_kind.values())
    print(f"generic gates {total}")
    print("by module kind (instances, gates)")
    for kind, gates in by_kind.most_common():
        print(f"  {kind:24s} {instances[kind]:5d} {gates:8d}")
    print(f"RAM wrappers with their codecs {sum(by_ram.values())}")
    for ram, gates in by_ram.most_common(12):
        print(f"  {ram:56s} {gates:8d}")


if __name__ == "__main__":
    main()
