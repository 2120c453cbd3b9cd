#!/usr/bin/env python3
"""Checks a synthesis timing report: every section written, figures readable, no negative data slack.

Usage: syn_report_check.py REPORT RUN SECTION...
"""

import re
import sys

MIN_PATHS = 32


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (\S+)$", line)
        if match:
            name = match.group(1)
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def first_value(lines):
    for line in lines:
        if line.strip():
            return float(line.split()[-1])
    raise ValueError("empty section")


def first_path(lines):
    points = [line.strip() for line in lines if line.startswith(("Startpoint:", "Endpoint:"))]
    return points[:2]


def main():
    report, run, required = sys.argv[1], sys.argv[2], sys.argv[3:]
    try:
        text = open(report).read()
    except OSError as error:
        print(f"{run}: report missing ({error.strerror}): {report}")
        return 1
    found = sections(text)
    errors = [f"section {name} missing" for name in required if name not in found]
    if text.count("\nStartpoint:") < MIN_PATHS:
        errors.append(f"fewer than {MIN_PATHS} timing paths")

    slacks = {}
    for name in found:
        if name.endswith("_worst_setup_slack"):
            try:
                slacks[name] = first_value(found[name])
            except ValueError:
                errors.append(f"section {name} has no slack figure")
    if "cells" in found:
        match = re.search(r"^standard cells (\d+)$", "\n".join(found["cells"]), re.M)
        if not match:
            errors.append("section cells has no cell count")

    for name, slack in slacks.items():
        print(f"{run}: {name} {slack:.1f} ps")
    data_slack = slacks.get("data_worst_setup_slack")
    if data_slack is not None and data_slack < 0:
        path = ", ".join(first_path(found.get("data_top_paths", [])))
        errors.append(f"negative data setup slack {data_slack:.1f} ps ({path})")

    for error in errors:
        print(f"{run}: FAILED, {error} in {report}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
