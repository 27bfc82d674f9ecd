#!/usr/bin/env python3
"""Count the charge pairs that find no free way in fk_pgm_pipe's charge table.

The table has two banks of 4-way sets, P / 8 sets a bank, and a pair goes to
the candidate set with more free ways (bank 0 on a tie), as in the RTL. The
hash functions repeat hash0 and hash1 of rtl/fk_pgm_pipe.sv, and a hash that
adds the tenant to the page number is counted beside them for comparison. Every pair of a
tenant other than a page's first holder goes to the table, and no pair is
released. Run outside CI: python3 dv/pgm/charge_hash_model.py
"""

import random

PAGE_W = 16
TENANT_W = 6
WAYS = 4
BUILDS = {"small": (16384, 16), "large": (65536, 64)}


def hash0(tenant, page, set_w):
    value = 0
    for j in range(set_w):
        bit = ((page >> j) ^ (page >> ((j + 8) % PAGE_W)) ^ (page >> ((j + 9) % PAGE_W)) ^
               (tenant >> ((5 * j) % TENANT_W)) ^ (tenant >> ((5 * j + 5) % TENANT_W))) & 1
        value |= bit << j
    return value


def hash1(tenant, page, set_w):
    value = 0
    for j in range(set_w):
        bit = ((page >> j) ^ (page >> ((j + 7) % PAGE_W)) ^ (page >> ((j + 15) % PAGE_W)) ^
               (tenant >> ((5 * j) % TENANT_W)) ^ (tenant >> ((5 * j + 1) % TENANT_W))) & 1
        value |= bit << j
    return value


def additive0(tenant, page, set_w):
    return (page + tenant) % (1 << set_w)


def additive1(tenant, page, set_w):
    return (page + 2 * tenant + 1) % (1 << set_w)


def place(pairs, pages, hashes):
    sets = pages // 8
    set_w = sets.bit_length() - 1
    used = [[0] * sets, [0] * sets]
    failed = 0
    for tenant, page in pairs:
        set0 = hashes[0](tenant, page, set_w)
        set1 = hashes[1](tenant, page, set_w)
        free0 = WAYS - used[0][set0]
        free1 = WAYS - used[1][set1]
        if free1 > free0:
            used[1][set1] += 1
        elif free0 > 0:
            used[0][set0] += 1
        else:
            failed += 1
    return failed


def shared_prefix(pages, tenants, count, rng):
    # runs of consecutive pages, each held by its first tenant and shared by the others
    pairs = []
    while len(pairs) < count:
        run = rng.randint(16, 1024)
        base = rng.randrange(pages - run)
        sharers = rng.sample(range(tenants), rng.randint(2, tenants))
        for page in range(base, base + run):
            for tenant in sharers[1:]:
                pairs.append((tenant, page))
    return list(dict.fromkeys(pairs))[:count]


def strided(pages, tenants, count, stride, rng):
    # one tenant a page, the start moved on by one page at each wrap
    pairs = []
    start = rng.randrange(pages)
    page = start
    while len(pairs) < count:
        pairs.append((rng.randrange(tenants), page))
        page += stride
        if page >= start + pages:
            start += 1
            page = start
    return [(tenant, page % pages) for tenant, page in pairs]


def uniform(pages, tenants, count, rng):
    pairs = set()
    while len(pairs) < count:
        pairs.add((rng.randrange(tenants), rng.randrange(pages)))
    return list(pairs)


def main():
    rng = random.Random(1)
    print("build  pairs  pattern          failed  failed, additive hash")
    for build, (pages, tenants) in BUILDS.items():
        for fraction in (4, 3):
            count = pages // fraction
            cases = [("shared prefix", shared_prefix(pages, tenants, count, rng))]
            for stride in (1, 2, 16, 256):
                cases.append((f"stride {stride}", strided(pages, tenants, count, stride, rng)))
            cases.append(("random", uniform(pages, tenants, count, rng)))
            for name, pairs in cases:
                taps = place(pairs, pages, (hash0, hash1))
                additive = place(pairs, pages, (additive0, additive1))
                print(f"{build:6} P/{fraction}    {name:16} {taps:<7} {additive}")


if __name__ == "__main__":
    main()
