#!/usr/bin/env python3
"""Write a synthetic IPv4 route table for the bits-per-route bench.

Lengths 16, 23 and 24 follow the prefix-length statistics in section 3 of "IP Address Lookup Made
Fast and Simple" (Crescenzi, Dardini and Grossi), and the other lengths are spread by this script.
Clustered tables put every prefix longer than 16 under a limited set of /16s. That section counts
about 2,600 distinct /16 sub-tables in a table of about 44,000 routes, and the default number of
/16s keeps that ratio. Route counts per /16 are heavy-tailed, and placement inside a /16 is uniform.

Output: one route a line, "<address hex> <length> <result hex>".
"""
import argparse
import itertools
import random
import sys

# percent of routes per prefix length
LENGTH_MIX = {
    8: 0.10, 9: 0.05, 10: 0.05, 11: 0.10, 12: 0.15, 13: 0.25, 14: 0.35, 15: 0.45,
    16: 13.0,
    17: 1.5, 18: 2.0, 19: 5.0, 20: 3.5, 21: 3.5, 22: 5.0,
    23: 8.0,
    24: 56.0,
    25: 0.2, 26: 0.2, 27: 0.2, 28: 0.1, 29: 0.1, 30: 0.15, 32: 0.05,
}

SIXTEENS_PER_ROUTE = 2600 / 44000

# unicast space, first octet 1 to 223
FIRST_SIXTEEN = 1 << 8
LAST_SIXTEEN = (224 << 8) - 1


def length_counts(routes):
    counts = {length: round(routes * share / 100) for length, share in LENGTH_MIX.items()}
    counts[24] += routes - sum(counts.values())
    return counts


class Table:
    def __init__(self, rng, next_hops):
        self.rng = rng
        self.next_hops = next_hops
        self.routes = {}

    def add(self, length, address):
        address &= (0xFFFFFFFF << (32 - length)) & 0xFFFFFFFF
        if (length, address) in self.routes:
            return False
        self.routes[(length, address)] = self.rng.randrange(self.next_hops)
        return True

    def write(self, stream):
        ordered = sorted(self.routes.items(), key=lambda route: (route[0][1], route[0][0]))
        for (length, address), result in ordered:
            stream.write(f"{address:08x} {length} {result:05x}\n")


def random_address(rng):
    return (rng.randint(FIRST_SIXTEEN, LAST_SIXTEEN) << 16) | rng.getrandbits(16)


def random_table(table, counts):
    rng = table.rng
    for length, count in sorted(counts.items()):
        placed = 0
        while placed < count:
            placed += table.add(length, random_address(rng))


def clustered_table(table, counts, sixteens, skew, sixteen_overlap, stage2_reuse, stage2_header):
    rng = table.rng
    hosts = rng.sample(range(FIRST_SIXTEEN, LAST_SIXTEEN + 1), sixteens)
    cumulative = list(itertools.accumulate(rng.paretovariate(skew) for _ in hosts))

    # prefixes of lengths 17 to 24, in heavy-tailed amounts per /16 and uniform inside it
    for length in range(17, 25):
        placed = 0
        collisions = 0
        while placed < counts.get(length, 0):
            host = rng.choices(hosts, cum_weights=cumulative)[0]
            if table.add(length, (host << 16) | (rng.getrandbits(length - 16) << (32 - length))):
                placed += 1
                collisions = 0
            else:
                collisions += 1
                if collisions > 100000:
                    sys.exit(f"cannot place /{length} routes under {sixteens} /16s")

    # prefixes of lengths 25 to 32 under a few /24s of the same /16s
    twenty_fours = [address >> 8 for (length, address) in table.routes if length == 24]
    parents = []
    for length in range(25, 33):
        placed = 0
        while placed < counts.get(length, 0):
            if parents and rng.random() < stage2_reuse:
                parent = rng.choice(parents)
            else:
                if rng.random() < stage2_header:
                    parent = rng.choice(twenty_fours)
                else:
                    host = rng.choices(hosts, cum_weights=cumulative)[0]
                    parent = (host << 8) | rng.getrandbits(8)
                parents.append(parent)
            suffix = rng.getrandbits(length - 24) << (32 - length)
            placed += table.add(length, (parent << 8) | suffix)

    # prefixes of length 16 and shorter, some of the /16s over clustered ones
    placed = 0
    while placed < counts.get(16, 0):
        if rng.random() < sixteen_overlap:
            sixteen = rng.choice(hosts)
        else:
            sixteen = rng.randint(FIRST_SIXTEEN, LAST_SIXTEEN)
        placed += table.add(16, sixteen << 16)
    for length in range(1, 16):
        placed = 0
        while placed < counts.get(length, 0):
            placed += table.add(length, random_address(rng))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--routes", type=int, default=65536)
    parser.add_argument("--placement", choices=("clustered", "random"), default="clustered")
    parser.add_argument("--sixteens", type=int, default=0,
                        help="/16s holding the longer prefixes (default from the paper's ratio)")
    parser.add_argument("--skew", type=float, default=1.2,
                        help="Pareto shape of the route count per /16")
    parser.add_argument("--sixteen-overlap", type=float, default=0.3,
                        help="share of /16 routes placed over a clustered /16")
    parser.add_argument("--stage2-reuse", type=float, default=0.5,
                        help="chance that a route longer than 24 joins an existing /24")
    parser.add_argument("--stage2-header", type=float, default=0.5,
                        help="chance that a new /24 parent is itself a route")
    parser.add_argument("--next-hops", type=int, default=1024)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    table = Table(rng, args.next_hops)
    counts = length_counts(args.routes)
    if args.placement == "random":
        random_table(table, counts)
    else:
        sixteens = args.sixteens or round(args.routes * SIXTEENS_PER_ROUTE)
        clustered_table(table, counts, sixteens, args.skew, args.sixteen_overlap,
                        args.stage2_reuse, args.stage2_header)
    if len(table.routes) != args.routes:
        sys.exit(f"table has {len(table.routes)} routes, wanted {args.routes}")
    with open(args.out, "w", encoding="ascii") as stream:
        table.write(stream)


if __name__ == "__main__":
    main()
