#!/usr/bin/env python3
"""Count the node-memory lines that a provider-edge route set takes at the full-size defaults.

The route set holds 512K IPv4 and 128K IPv6 routes over 1,024 VRFs. IPv4 tables follow the length
mix and /16 clustering of the bits-per-route tables (see generate_table.py beside this directory).
IPv6 tables are built from provider allocations: mostly /32 to /48, some /56 and /64, a few longer.
In both families four VRFs are large and the rest are small, with heavy-tailed sizes.

Every cluster is expanded over its 256 addresses and merged into runs, and its node format and
lines follow the microarchitecture's cluster formats: packed nodes count one entry per run, one per
attached leaf and one for a header, and a fence node one entry per run, with its run lines that hold
a child with leaf taken from the leaf-backed class. The four largest IPv4 tables take the direct
roots with empty overlays, and every other table a compact root. Memory sizes are read from the
parameter defaults of kl_lpm.
"""
import argparse
import bisect
import itertools
import os
import random
import re
import sys
from collections import defaultdict

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "bits_per_route"))
import generate_table  # noqa: E402

ROOT_BITS = 16
STRIDE = 8
STAGES = 8
ENTRIES_PER_LINE = 16
ROOT_RUN_LIMIT = 256
DIRECT_ROOTS = 4

IPV4_ROUTES = 512 * 1024
IPV6_ROUTES = 128 * 1024
VRFS = 1024
LARGE_VRFS = 4

# share of the routes of each family in the large VRFs; the small ones average about 110 IPv4 and
# 60 IPv6 routes, like VPN tables
LARGE_SHARE = {4: 0.78, 6: 0.5}
SMALL_SPREAD = 40.0

# IPv6 lengths, percent
IPV6_MIX = [
    (32, 14.0), ((33, 47), 8.0), (48, 46.0), (56, 10.0), (64, 14.0), ((17, 31), 1.0),
    ((65, 80), 2.0), ((81, 127), 2.0), (128, 3.0),
]

# global unicast /16s used as IPv6 provider blocks
IPV6_SIXTEENS = [0x2001, 0x2400, 0x2401, 0x2402, 0x2403, 0x2404, 0x2600, 0x2601, 0x2602, 0x2603,
                 0x2604, 0x2605, 0x2606, 0x2607, 0x2800, 0x2801, 0x2803, 0x2a00, 0x2a01, 0x2a02,
                 0x2a03, 0x2a04, 0x2a05, 0x2a06, 0x2a07, 0x2a0a, 0x2a0b, 0x2a0c, 0x2a0d, 0x2a0e,
                 0x2c0f, 0x2406]


def parameter_defaults(path):
    text = open(path, encoding="ascii").read()
    header = text[:text.index(") (")]

    def scalar(name):
        return int(re.search(rf"\b{name}\s*=\s*(\d+)", header).group(1))

    def array(name):
        body = re.search(rf"\b{name}\[NUM_WALK_STAGES\]\s*=\s*'\{{([^}}]*)\}}", header).group(1)
        return [int(value) for value in re.findall(r"\d+", body)]

    sizes = {
        "root_fence": scalar("ROOT_FENCE_LINES"),
        "root_run": scalar("ROOT_RUN_LINES"),
        "stage_fence": array("STAGE_FENCE_LINES"),
        "stage_run": array("STAGE_RUN_LINES"),
        "records": scalar("RECORD_COUNT"),
    }
    # the leaf-line default is an eighth of each stage's run lines
    if "STAGE_RUN_LINES[0] / 8" not in header:
        sys.exit("capacity: STAGE_LEAF_LINES default changed, update this script")
    sizes["stage_leaf"] = [lines // 8 for lines in sizes["stage_run"]]
    return sizes


def split_sizes(rng, total, count, large, large_share, smallest):
    """Four large tables sharing large_share of the routes, heavy-tailed small ones for the rest."""
    large_total = round(total * large_share)
    weights = [1.0, 0.6, 0.45, 0.35][:large]
    sizes = [round(large_total * w / sum(weights)) for w in weights]
    sizes[0] += large_total - sum(sizes)
    small = count - large
    draws = [min(SMALL_SPREAD, rng.paretovariate(1.3)) for _ in range(small)]
    rest = total - large_total - smallest * small
    scale = rest / sum(draws)
    small_sizes = [smallest + int(d * scale) for d in draws]
    small_sizes[0] += total - large_total - sum(small_sizes)
    return sizes + small_sizes


def ipv4_table(rng, routes):
    table = generate_table.Table(rng, 1024)
    counts = generate_table.length_counts(routes)
    sixteens = max(2, round(routes * generate_table.SIXTEENS_PER_ROUTE))
    generate_table.clustered_table(table, counts, sixteens, 1.2, 0.3, 0.5, 0.5)
    return {(length, address): result for (length, address), result in table.routes.items()}


def ipv6_length(rng):
    roll = rng.uniform(0, 100)
    for length, share in IPV6_MIX:
        if roll < share:
            return rng.randint(*length) if isinstance(length, tuple) else length
        roll -= share
    return 48


def mask(value, length, width=128):
    return value & (((1 << length) - 1) << (width - length)) if length else 0


def ipv6_table(rng, routes):
    """Provider allocations of /32 under a few /16s, customer /48s under them, and longer prefixes
    mostly under existing shorter ones."""
    table = {}
    blocks = rng.sample(IPV6_SIXTEENS, min(len(IPV6_SIXTEENS), 1 + routes // 2000))
    allocations = [(rng.choice(blocks) << 16 | rng.getrandbits(16)) << 96
                   for _ in range(max(1, routes // 50))]
    parents = defaultdict(list)
    while len(table) < routes:
        length = ipv6_length(rng)
        if length <= 32:
            address = mask(rng.choice(allocations), length)
        else:
            shorter = [p for p in (64, 56, 48) if p < length and parents[p]]
            if shorter and rng.random() < 0.7:
                base = rng.choice(parents[shorter[0]])
                base_length = shorter[0]
            else:
                base = rng.choice(allocations)
                base_length = 32
            address = mask(base | (rng.getrandbits(128 - base_length)), length)
        key = (length, address)
        if key in table:
            continue
        table[key] = rng.randrange(1024)
        if length in (48, 56, 64):
            parents[length].append(address)
    return table


class Usage:
    def __init__(self):
        self.quarters = [0] * (STAGES + 1)
        self.halves = [0] * (STAGES + 1)
        self.lines = [0] * (STAGES + 1)
        self.leaf_lines = [0] * (STAGES + 1)
        self.fences = [0] * (STAGES + 1)
        self.root_quarters = 0
        self.root_halves = 0
        self.root_lines = 0
        self.root_fences = 0
        self.records = 0
        self.clusters = 0
        self.largest_node = 0
        self.over_root_limit = []
        self.direct = []


def node_runs(prefixes, children, header):
    """Entries of one cluster: packed count, fence run count, and fence run lines with a leaf."""
    leaf = [None] * 256
    points = {0}
    for rel, start, result in sorted(prefixes):
        count = 1 << (STRIDE - rel)
        leaf[start:start + count] = [(result, rel)] * count
        points.add(start)
        if start + count < 256:
            points.add(start + count)
    for a in children:
        points.add(a)
        if a + 1 < 256:
            points.add(a + 1)
    ordered = sorted(points)
    runs = 0
    attached = 0
    leaf_runs = []
    previous = None
    for index, start in enumerate(ordered):
        value = leaf[start]
        if start in children:
            if value is not None and value[1] < STRIDE:
                attached += 1
                leaf_runs.append(runs)
            runs += 1
            previous = ("child",)
            continue
        if previous is not None and previous == value:
            continue
        if value is None and start == 0:
            previous = value
            continue
        runs += 1
        previous = value
    packed = runs + attached + (1 if header else 0)
    fence_lines = (runs + ENTRIES_PER_LINE - 1) // ENTRIES_PER_LINE
    leaf_backed = len({run // ENTRIES_PER_LINE for run in leaf_runs})
    return packed, runs, fence_lines, leaf_backed


def root_runs(table, width, stage1):
    """Runs of a compact root over the 65,536 values of the first 16 bits."""
    painted = {}
    points = {0}
    short = sorted(((length, address) for (length, address) in table if 0 < length <= ROOT_BITS))
    intervals = []
    for length, address in short:
        start = address >> (width - ROOT_BITS)
        stop = start + (1 << (ROOT_BITS - length))
        intervals.append((start, stop, length, table[(length, address)]))
        points.add(start)
        if stop < 1 << ROOT_BITS:
            points.add(stop)
    for x in stage1:
        points.add(x)
        if x + 1 < 1 << ROOT_BITS:
            points.add(x + 1)
    ordered = sorted(points)
    for start, stop, length, result in intervals:
        first = bisect.bisect_left(ordered, start)
        last = bisect.bisect_left(ordered, stop)
        for i in range(first, last):
            painted[ordered[i]] = (result, length)
    runs = 0
    previous = object()
    last_child = False
    for x in ordered:
        child = x in stage1
        value = painted.get(x)
        if runs == 0 or child or last_child or value != previous:
            runs += 1
        previous = value
        last_child = child
    return runs


def count_table(table, width, direct, usage, name):
    clusters = defaultdict(list)
    children = defaultdict(set)
    full_length = set()
    sub_records = set()
    for (length, address), result in table.items():
        if length == 0:
            continue
        if length <= ROOT_BITS:
            if length > 8:
                sub_records.add(address >> (width - 8))
            continue
        level = (length - ROOT_BITS - 1) // STRIDE + 1
        base = ROOT_BITS + STRIDE * (level - 1)
        path = address >> (width - base)
        start = (address >> (width - base - STRIDE)) & 0xff
        clusters[(level, path)].append((length - base, start, result))
        if length == base + STRIDE:
            full_length.add((level + 1, address >> (width - base - STRIDE)))
        while level > 1:
            parent = (level - 1, path >> STRIDE)
            if path & 0xff in children[parent]:
                break
            children[parent].add(path & 0xff)
            clusters.setdefault(parent, [])
            level, path = parent
    stage1 = set()
    for (level, path) in list(clusters):
        if level == 1:
            stage1.add(path)
            sub_records.add(path >> 8)

    for (level, path), prefixes in clusters.items():
        stage = level if level <= STAGES else level - STAGES
        header = level >= 2 and (level, path) in full_length
        packed, runs, fence_lines, leaf_backed = node_runs(prefixes, children[(level, path)], header)
        usage.largest_node = max(usage.largest_node, runs)
        if packed <= 4:
            usage.quarters[stage] += 1
        elif packed <= 8:
            usage.halves[stage] += 1
        elif packed <= ENTRIES_PER_LINE:
            usage.lines[stage] += 1
        else:
            usage.fences[stage] += 1
            usage.leaf_lines[stage] += leaf_backed
            usage.lines[stage] += fence_lines - leaf_backed
    usage.clusters += len(clusters)
    usage.records += len(clusters) + len(sub_records) + 1

    if direct:
        usage.direct.append(name)
        return
    runs = root_runs(table, width, stage1)
    if runs > ROOT_RUN_LIMIT:
        usage.over_root_limit.append((name, runs))
    if runs <= 4:
        usage.root_quarters += 1
    elif runs <= 8:
        usage.root_halves += 1
    elif runs <= ENTRIES_PER_LINE:
        usage.root_lines += 1
    else:
        usage.root_fences += 1
        usage.root_lines += (runs + ENTRIES_PER_LINE - 1) // ENTRIES_PER_LINE


def classes(run_lines, leaf_lines):
    """Run-line classes: leaf-backed, then an eighth of the rest quarters, a quarter halves."""
    rest = run_lines - leaf_lines
    quarter_lines = rest // 8
    half_lines = rest // 4
    return leaf_lines, quarter_lines, half_lines, rest - quarter_lines - half_lines


def report(usage, sizes, out):
    rows = []
    misses = []

    def row(memory, used, capacity):
        share = 100.0 * used / capacity if capacity else 0.0
        status = "fits" if used <= capacity else "DOES NOT FIT"
        rows.append(f"| {memory} | {used:,} | {capacity:,} | {share:.1f}% | {status} |")
        if used > capacity:
            misses.append(f"{memory}: {used:,} lines needed, {capacity:,} at the full-size default")

    for stage in range(1, STAGES + 1):
        run_lines = sizes["stage_run"][stage - 1]
        leaf, quarter, half, line = classes(run_lines, sizes["stage_leaf"][stage - 1])
        q = (usage.quarters[stage] + 3) // 4
        h = (usage.halves[stage] + 1) // 2
        row(f"stage {stage} quarter class (run lines)", q, quarter)
        row(f"stage {stage} half class (run lines)", h, half)
        row(f"stage {stage} line class (run lines)", usage.lines[stage], line)
        row(f"stage {stage} leaf-backed class (run and leaf lines)", usage.leaf_lines[stage], leaf)
        row(f"stage {stage} run lines, all classes", q + h + usage.lines[stage]
            + usage.leaf_lines[stage], run_lines)
        row(f"stage {stage} fence lines", usage.fences[stage], sizes["stage_fence"][stage - 1])
    _, quarter, half, line = classes(sizes["root_run"], 0)
    q = (usage.root_quarters + 3) // 4
    h = (usage.root_halves + 1) // 2
    row("root quarter class (run lines)", q, quarter)
    row("root half class (run lines)", h, half)
    row("root line class (run lines)", usage.root_lines, line)
    row("root fence lines", usage.root_fences, sizes["root_fence"])
    row("shadow records", usage.records, sizes["records"])
    row("direct roots", len(usage.direct), DIRECT_ROOTS)
    for name, runs in usage.over_root_limit:
        misses.append(f"{name}: compact root of {runs} runs, above the limit of {ROOT_RUN_LIMIT}")

    lines = ["| Memory | Lines used | Full-size lines | Share | |", "| --- | --- | --- | --- | --- |"]
    lines += rows
    lines.append("")
    lines.append(f"clusters: {usage.clusters:,}, largest cluster {usage.largest_node} runs")
    lines.append(f"direct roots: {', '.join(usage.direct)}")
    if misses:
        lines.append("misses:")
        lines += [f"- {miss}" for miss in misses]
    else:
        lines.append("misses: none")
    text = "\n".join(lines) + "\n"
    out.write(text)
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default="rtl/kl_lpm.sv")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    sizes = parameter_defaults(args.rtl)
    sizes4 = split_sizes(rng, IPV4_ROUTES, VRFS, LARGE_VRFS, LARGE_SHARE[4], 16)
    sizes6 = split_sizes(rng, IPV6_ROUTES, VRFS, LARGE_VRFS, LARGE_SHARE[6], 8)
    order = list(range(VRFS))
    rng.shuffle(order)

    usage = Usage()
    total4 = 0
    total6 = 0
    for index, vrf in enumerate(order):
        table = ipv4_table(rng, sizes4[index])
        total4 += len(table)
        count_table(table, 32, index < LARGE_VRFS, usage, f"VRF {vrf} IPv4 ({len(table)} routes)")
        table = ipv6_table(rng, sizes6[index])
        total6 += len(table)
        count_table(table, 128, False, usage, f"VRF {vrf} IPv6 ({len(table)} routes)")

    with open(args.out, "w", encoding="ascii") as stream:
        header = (f"capacity: {total4:,} IPv4 and {total6:,} IPv6 routes over {VRFS} VRFs, "
                  f"largest IPv4 tables {', '.join(str(s) for s in sizes4[:LARGE_VRFS])}, "
                  f"largest IPv6 tables {', '.join(str(s) for s in sizes6[:LARGE_VRFS])}\n")
        stream.write(header)
        sys.stdout.write(header)
        report(usage, sizes, stream)
    with open(args.out, encoding="ascii") as stream:
        sys.stdout.write(stream.read().split("\n", 1)[1])
    if total4 != IPV4_ROUTES or total6 != IPV6_ROUTES:
        sys.exit("capacity: route counts differ from the target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
