#!/usr/bin/env python3
"""Check that the full-size defaults of kl_lpm hold 512K IPv4 and 128K IPv6 routes over 1,024 VRFs."""
import argparse
import bisect
import io
import os
import random
import re
import sys
import time
from collections import defaultdict

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "bits_per_route"))
import generate_table  # noqa: E402

ROOT_BITS = 16
STRIDE = 8
STAGES = 8
ENTRIES_PER_LINE = 16
ROOT_FENCE_ENTRIES = 32
ROOT_RUN_LIMIT = ROOT_FENCE_ENTRIES * ENTRIES_PER_LINE
DIRECT_ROOTS = 4

# node pointer and record number fields
LINE_W = 17
ROOT_LINE_W = 16
RECORD_W = 20
FIRST_ALLOC_RECORD = 3 * 2048

IPV4_ROUTES = 512 * 1024
IPV6_ROUTES = 128 * 1024
VRFS = 1024
LARGE_VRFS = 4

# pool margins and the reserve of eight worst reservations
FRAGMENTATION = 8
CONTEXTS = 8
MAX_LEVELS = 14
LINES_PER_LEVEL = 16
ROOT_SHARE_LINES = ROOT_RUN_LIMIT // ENTRIES_PER_LINE

# a grace period of 91 cycles sees at most six descriptor write slots, each flipping both families
GRACE_FLIPS = 6
FAMILIES = 2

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

PLACEMENTS = ("clustered", "random", "blocks")
PLACEMENT_TEXT = {
    "clustered": "clustered IPv4 placement (the capacity shape)",
    "random": "IPv4 prefixes placed at random over the unicast space",
    "blocks": "IPv4 prefixes of each compact VRF placed at random inside one /8 of its own",
}


def ceil(value, unit):
    return -(-value // unit)


def parameter_defaults(path):
    text = open(path, encoding="ascii").read()
    start = text.index("module kl_lpm")
    header = text[start:text.index(") (", start)]

    def scalar(name):
        match = re.search(rf"\b{name}\s*=\s*(\d+)\s*[,)]", header)
        if not match:
            sys.exit(f"capacity: cannot read the default of {name}")
        return int(match.group(1))

    def array(name, run_lines=None):
        match = re.search(rf"\b{name}\[NUM_WALK_STAGES\]\s*=\s*'\{{([^}}]*)\}}", header)
        if not match:
            sys.exit(f"capacity: cannot read the default of {name}")
        values = []
        for element in match.group(1).split(","):
            element = element.strip()
            share = re.fullmatch(r"STAGE_RUN_LINES\[(\d)\]\s*/\s*(\d+)", element)
            if re.fullmatch(r"\d+", element):
                values.append(int(element))
            elif share and run_lines:
                values.append(run_lines[int(share.group(1))] // int(share.group(2)))
            else:
                sys.exit(f"capacity: cannot read {name} element '{element}'")
        if len(values) != STAGES:
            sys.exit(f"capacity: {name} has {len(values)} elements")
        return values

    sizes = {
        "root_fence": scalar("ROOT_FENCE_LINES"),
        "root_run": scalar("ROOT_RUN_LINES"),
        "stage_fence": array("STAGE_FENCE_LINES"),
        "stage_run": array("STAGE_RUN_LINES"),
        "records": scalar("RECORD_COUNT"),
    }
    sizes["stage_leaf"] = array("STAGE_LEAF_LINES", sizes["stage_run"])
    return sizes


def check_fields(sizes):
    problems = []
    for stage in range(STAGES):
        for name in ("stage_run", "stage_fence"):
            if sizes[name][stage] > 1 << LINE_W:
                problems.append(f"{name} of stage {stage + 1} exceeds the {LINE_W}-bit line field")
        if sizes["stage_leaf"][stage] > sizes["stage_run"][stage]:
            problems.append(f"stage {stage + 1} has more leaf lines than run lines")
    for name in ("root_run", "root_fence"):
        if sizes[name] > 1 << ROOT_LINE_W:
            problems.append(f"{name} exceeds the {ROOT_LINE_W}-bit root line field")
    if sizes["records"] > 1 << RECORD_W:
        problems.append(f"RECORD_COUNT exceeds the {RECORD_W}-bit record number")
    return problems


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


def clustered_ipv4(rng, routes):
    table = generate_table.Table(rng, 1024)
    counts = generate_table.length_counts(routes)
    sixteens = max(2, round(routes * generate_table.SIXTEENS_PER_ROUTE))
    generate_table.clustered_table(table, counts, sixteens, 1.2, 0.3, 0.5, 0.5)
    return table.routes


def random_ipv4(rng, routes):
    table = generate_table.Table(rng, 1024)
    generate_table.random_table(table, generate_table.length_counts(routes))
    return table.routes


def block_ipv4(rng, routes):
    table = generate_table.Table(rng, 1024)
    block = rng.randint(generate_table.FIRST_SIXTEEN >> 8, generate_table.LAST_SIXTEEN >> 8)
    for length, count in sorted(generate_table.length_counts(routes).items()):
        if length < 8 or (count and length == 8 and count > 1):
            sys.exit(f"capacity: {count} routes of /{length} do not fit one /8 block")
        placed = 0
        collisions = 0
        while placed < count:
            if table.add(length, (block << 24) | rng.getrandbits(24)):
                placed += 1
                collisions = 0
            else:
                collisions += 1
                if collisions > 100000:
                    sys.exit(f"capacity: cannot place /{length} routes in one /8 block")
    return table.routes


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
    """Provider /32 allocations under a few /16s, customer /48s under them, and longer prefixes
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
        self.roots = []
        self.direct = []

    def add(self, other):
        for stage in range(STAGES + 1):
            self.quarters[stage] += other.quarters[stage]
            self.halves[stage] += other.halves[stage]
            self.lines[stage] += other.lines[stage]
            self.leaf_lines[stage] += other.leaf_lines[stage]
            self.fences[stage] += other.fences[stage]
        self.root_quarters += other.root_quarters
        self.root_halves += other.root_halves
        self.root_lines += other.root_lines
        self.root_fences += other.root_fences
        self.records += other.records
        self.clusters += other.clusters
        self.largest_node = max(self.largest_node, other.largest_node)
        self.roots += other.roots
        self.direct += other.direct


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
    runs = 0
    attached = 0
    leaf_runs = []
    previous = None
    for start in sorted(points):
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
    fence_lines = ceil(runs, ENTRIES_PER_LINE)
    leaf_backed = len({run // ENTRIES_PER_LINE for run in leaf_runs})
    return packed, runs, fence_lines, leaf_backed


def root_runs(table, width, stage1):
    """Runs of a compact root over the 65,536 values of the first 16 bits."""
    painted = {}
    points = {0}
    intervals = []
    for length, address in sorted(key for key in table if 0 < key[0] <= ROOT_BITS):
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
    for (level, path) in clusters:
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
    usage.records += len(clusters) + len(sub_records)

    if direct:
        usage.direct.append(name)
        return
    runs = root_runs(table, width, stage1)
    usage.roots.append((name, runs))
    # a root past the limit cannot be built, so it takes at most a full root here and is a miss
    stored = min(runs, ROOT_RUN_LIMIT)
    if stored <= 4:
        usage.root_quarters += 1
    elif stored <= 8:
        usage.root_halves += 1
    elif stored <= ENTRIES_PER_LINE:
        usage.root_lines += 1
    else:
        usage.root_fences += 1
        usage.root_lines += ceil(stored, ENTRIES_PER_LINE)


def stage_levels(stage):
    """Levels of one IPv6 path that lie in a walk stage (pass 2 reuses stages 1 to 6)."""
    return 2 if stage <= 6 else 1


def demands(usage, sizes):
    """Rows of (memory, nodes, margin, reserve, deferred, size) for every memory and pool."""
    rows = []
    for stage in range(1, STAGES + 1):
        levels = stage_levels(stage)
        reserve_lines = CONTEXTS * levels * LINES_PER_LEVEL
        reserve_fences = CONTEXTS * levels
        pieces = ceil(usage.quarters[stage], 4) + ceil(usage.halves[stage], 2)
        margin = ceil(pieces, FRAGMENTATION)
        attached = usage.leaf_lines[stage]
        rows.append((f"stage {stage} leaf-backed lines", attached, 0, reserve_lines, 0,
                     sizes["stage_leaf"][stage - 1]))
        rows.append((f"stage {stage} run-line pool", usage.lines[stage] + pieces + attached, margin,
                     reserve_lines, reserve_lines, sizes["stage_run"][stage - 1]))
        rows.append((f"stage {stage} fence lines", usage.fences[stage], 0, reserve_fences,
                     reserve_fences, sizes["stage_fence"][stage - 1]))
    pieces = ceil(usage.root_quarters, 4) + ceil(usage.root_halves, 2)
    root_deferred = GRACE_FLIPS * FAMILIES
    rows.append(("root run-line pool", usage.root_lines + pieces, ceil(pieces, FRAGMENTATION),
                 CONTEXTS * ROOT_SHARE_LINES, root_deferred * ROOT_SHARE_LINES, sizes["root_run"]))
    rows.append(("root fence lines", usage.root_fences, 0, CONTEXTS, root_deferred,
                 sizes["root_fence"]))
    record_room = CONTEXTS * (MAX_LEVELS + 1)
    rows.append(("record numbers", usage.records + FIRST_ALLOC_RECORD, 0, record_room, record_room,
                 sizes["records"]))
    return rows


def report(placement, usage, sizes, header, out):
    """Write one placement's table and return its memory misses and its compact-root misses."""
    misses = []
    lines = [header,
             "| Memory | Nodes | Margin | Reserve | Deferred | Needed | Size | Share | |",
             "| --- | --- | --- | --- | --- | --- | --- | --- | --- |"]
    for memory, nodes, margin, reserve, deferred, size in demands(usage, sizes):
        needed = nodes + margin + reserve + deferred
        status = "fits" if needed <= size else "DOES NOT FIT"
        lines.append(f"| {memory} | {nodes:,} | {margin:,} | {reserve:,} | {deferred:,} | "
                     f"{needed:,} | {size:,} | {100.0 * needed / size:.1f}% | {status} |")
        if needed > size:
            misses.append(f"{memory}: {needed:,} needed, {size:,} in kl_lpm, "
                          f"short by {needed - size:,}")
    direct_status = "fits" if len(usage.direct) <= DIRECT_ROOTS else "DOES NOT FIT"
    lines.append(f"| direct roots | {len(usage.direct)} | | | | {len(usage.direct)} | "
                 f"{DIRECT_ROOTS} | | {direct_status} |")
    if len(usage.direct) > DIRECT_ROOTS:
        misses.append(f"direct roots: {len(usage.direct)} needed, {DIRECT_ROOTS} built")
    over = sorted(((runs, name) for name, runs in usage.roots if runs > ROOT_RUN_LIMIT),
                  reverse=True)
    largest = max((runs for _, runs in usage.roots), default=0)
    root_status = "fits" if not over else f"{len(over)} DO NOT FIT"
    lines.append(f"| compact roots (runs of the largest) | {largest:,} | | | | {largest:,} | "
                 f"{ROOT_RUN_LIMIT} | {100.0 * largest / ROOT_RUN_LIMIT:.1f}% | {root_status} |")
    lines.append("")
    lines.append(f"clusters: {usage.clusters:,}, largest cluster {usage.largest_node} runs, "
                 f"compact roots: {len(usage.roots)}, direct roots: {', '.join(usage.direct)}")
    root_misses = [f"{name}: compact root of {runs:,} runs, {runs - ROOT_RUN_LIMIT:,} past the "
                   f"limit of {ROOT_RUN_LIMIT}" for runs, name in over]
    if over:
        routes = sorted(int(re.search(r"\((\d+) routes\)", name).group(1)) for _, name in over)
        lines.append(f"compact roots past {ROOT_RUN_LIMIT} runs: {len(over)} VRFs of "
                     f"{routes[0]:,} to {routes[-1]:,} routes ({sum(routes):,} in all) need "
                     f"{over[-1][0]:,} to {over[0][0]:,} runs")
    if misses or root_misses:
        lines.append(f"misses ({placement}):")
        lines += [f"- {miss}" for miss in misses + root_misses]
    else:
        lines.append(f"misses ({placement}): none")
    out.write("\n".join(lines) + "\n\n")
    return misses, root_misses


def build(seed, placement, ipv6_usage, sizes4, order):
    rng = random.Random(f"{seed}-{placement}")
    usage = Usage()
    total4 = 0
    for index, vrf in enumerate(order):
        direct = index < LARGE_VRFS
        if placement == "clustered":
            table = clustered_ipv4(rng, sizes4[index])
        elif placement == "random" or direct:
            table = random_ipv4(rng, sizes4[index])
        else:
            table = block_ipv4(rng, sizes4[index])
        total4 += len(table)
        count_table(table, 32, direct, usage, f"VRF {vrf} IPv4 ({len(table)} routes)")
    usage.add(ipv6_usage)
    return usage, total4


def build_ipv6(seed, sizes6, order):
    rng = random.Random(f"{seed}-ipv6")
    usage = Usage()
    total6 = 0
    for index, vrf in enumerate(order):
        table = ipv6_table(rng, sizes6[index])
        total6 += len(table)
        count_table(table, 128, False, usage, f"VRF {vrf} IPv6 ({len(table)} routes)")
    return usage, total6


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default="rtl/kl_lpm.sv")
    parser.add_argument("--placement", choices=PLACEMENTS, action="append")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    start = time.time()
    sizes = parameter_defaults(args.rtl)
    problems = check_fields(sizes)
    rng = random.Random(args.seed)
    sizes4 = split_sizes(rng, IPV4_ROUTES, VRFS, LARGE_VRFS, LARGE_SHARE[4], 16)
    sizes6 = split_sizes(rng, IPV6_ROUTES, VRFS, LARGE_VRFS, LARGE_SHARE[6], 8)
    order = list(range(VRFS))
    rng.shuffle(order)
    ipv6_usage, total6 = build_ipv6(args.seed, sizes6, order)

    failed = []
    known = []
    text = io.StringIO()
    for placement in args.placement or PLACEMENTS:
        usage, total4 = build(args.seed, placement, ipv6_usage, sizes4, order)
        if total4 != IPV4_ROUTES or total6 != IPV6_ROUTES:
            problems.append(f"{placement}: route counts differ from the target")
        header = (f"{PLACEMENT_TEXT[placement]}, seed {args.seed}: {total4:,} IPv4 and "
                  f"{total6:,} IPv6 routes over {VRFS} VRFs, largest IPv4 tables "
                  f"{', '.join(f'{s:,}' for s in sizes4[:LARGE_VRFS])}")
        misses, root_misses = report(placement, usage, sizes, header, text)
        failed += [f"{placement}: {miss}" for miss in misses]
        # compact roots of randomly placed VRFs exceed what two root reads can hold
        if placement == "random":
            if root_misses:
                known.append(f"random: {len(root_misses)} compact roots past {ROOT_RUN_LIMIT} "
                             f"runs (listed above)")
        else:
            failed += [f"{placement}: {miss}" for miss in root_misses]

    for problem in problems:
        text.write(f"error: {problem}\n")
    text.write(f"capacity: {len(failed)} misses that fail the target"
               + (f", known miss not failing it: {'; '.join(known)}" if known else "")
               + f" ({time.time() - start:.0f} s)\n")
    with open(args.out, "w", encoding="ascii") as stream:
        stream.write(text.getvalue())
    sys.stdout.write(text.getvalue())
    if problems or failed:
        sys.exit("capacity: the route set does not fit the full-size defaults")
    return 0


if __name__ == "__main__":
    sys.exit(main())
