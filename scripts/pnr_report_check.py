#!/usr/bin/env python3
"""Checks a layout of make pnr and prints one status line.

cells STAT LAYOUT LIMIT: the standard cells of the flow's synthesis statistics, macros and
black-boxed parts excluded, must be at most LIMIT.

layout REPORT LAYOUT DRC_REPORT: the report of syn/pnr_check.tcl must have every section, no
unrouted net, no negative setup or hold slack at any corner, and the router's DRC report no
violation.
"""

import re
import sys

SECTIONS = ["cells", "routing", "setup_WC", "hold_WC", "setup_path_WC", "hold_path_WC", "setup_BC",
            "hold_BC", "setup_path_BC", "hold_path_BC", "design_rules", "end"]
MACRO = re.compile(r"^(fakeram|kl_part_)")


def fail(layout, reason):
    print(f"pnr-{layout}: FAILED, {reason}")
    sys.exit(1)


def synthesized_cells(path, layout):
    try:
        text = open(path).read()
    except OSError:
        fail(layout, f"no synthesis statistics in {path}")
    blocks = re.split(r"^=== ", text, flags=re.M)
    if len(blocks) < 2:
        fail(layout, f"no module in {path}")
    block = blocks[1]
    total = re.search(r"^\s+(\d+)\s+\S+\s+cells$", block, re.M)
    if not total:
        fail(layout, f"no cell count in {path}")
    macros = sum(int(count) for count, name in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)$", block, re.M)
                 if MACRO.match(name))
    return int(total.group(1)) - macros, macros


def check_cells(path, layout, limit):
    cells, macros = synthesized_cells(path, layout)
    if cells > limit:
        fail(layout, f"{cells} standard cells after synthesis, over the limit of {limit}")
    print(f"pnr-{layout}: {cells} standard cells and {macros} macros after synthesis")


def sections(text):
    found = {}
    for block in re.split(r"^== ", text, flags=re.M)[1:]:
        name, _, body = block.partition("\n")
        found[name.strip()] = body
    return found


def number(body, label, layout):
    match = re.search(rf"^{label} (-?[\d.]+)$", body, re.M)
    if not match:
        fail(layout, f"no '{label}' in the check report")
    return float(match.group(1))


def drc_violations(path, layout):
    try:
        text = open(path).read()
    except OSError:
        fail(layout, f"no router DRC report in {path}")
    return len(re.findall(r"^\s*violation type:", text, re.M))


def check_layout(path, layout, drc_path):
    try:
        found = sections(open(path).read())
    except OSError:
        fail(layout, f"no check report in {path}")
    missing = [name for name in SECTIONS if name not in found]
    if missing:
        fail(layout, "the check report lacks " + ", ".join(missing))
    cells = int(number(found["cells"], "standard cells", layout))
    unrouted = int(number(found["routing"], "unrouted nets", layout))
    drc = drc_violations(drc_path, layout)
    slacks = {f"{kind} {corner}": number(found[f"{kind}_{corner}"], "worst slack", layout)
              for corner in ("WC", "BC") for kind in ("setup", "hold")}
    figures = ", ".join(f"{name} {slack:+.1f} ps" for name, slack in slacks.items())
    summary = f"{cells} cells, {unrouted} unrouted nets, {drc} DRC violations, {figures}"
    problems = []
    if unrouted:
        problems.append("unrouted nets")
    if drc:
        problems.append("DRC violations")
    problems += [f"negative {name} slack" for name, slack in slacks.items() if slack < 0]
    if problems:
        fail(layout, "; ".join(problems) + f" ({summary})")
    print(f"pnr-{layout}: passed, {summary}")


def main():
    mode = sys.argv[1]
    if mode == "cells":
        check_cells(sys.argv[2], sys.argv[3], int(sys.argv[4]))
    elif mode == "layout":
        check_layout(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        sys.exit(f"unknown mode {mode}")


if __name__ == "__main__":
    main()
