#!/usr/bin/env python3
"""Writes the die and core area of a layout from its flow synthesis statistics.

The core holds the cells and macros at the target utilization, and its perimeter holds every port
pin with room to spare, whichever is larger. The core is square with a fixed margin to the die.

Usage: pnr_floorplan.py STAT UTILIZATION MARGIN OUTPUT
"""

import math
import re
import sys

# the pin spacing of syn/config.mk (four routing tracks of 48 nm), and half as much again for
# spreading
PIN_SPACE = 4 * 0.048 * 1.5


def main():
    stat, utilization, margin, output = sys.argv[1], float(sys.argv[2]), float(sys.argv[3]), sys.argv[4]
    text = open(stat).read()
    area = re.search(r"Chip area for (?:top )?module '\\?\S+': ([\d.]+)", text)
    pins = re.search(r"^\s+(\d+)\s+(?:\S+\s+)?port bits$", text, re.M)
    if not area or not pins:
        sys.exit(f"no chip area or port bits in {stat}")
    core = max(math.sqrt(float(area.group(1)) / utilization), int(pins.group(1)) * PIN_SPACE / 4)
    core = math.ceil(core)
    die = core + 2 * margin
    with open(output, "w") as out:
        out.write(f"export DIE_AREA = 0 0 {die:g} {die:g}\n")
        out.write(f"export CORE_AREA = {margin:g} {margin:g} {core + margin:g} {core + margin:g}\n")
    print(f"core {core} um square for {area.group(1)} um2 of cells and macros and "
          f"{pins.group(1)} port pins")


if __name__ == "__main__":
    main()
