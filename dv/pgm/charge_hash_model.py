#!/usr/bin/env python3
"""Count the charge pairs that find no free way in fk_pgm_pipe's charge table.

The table has two banks of 4-way sets, P / 8 sets a bank, divided by tenant: the
upper address bits of both banks are the tenant's, so one tenant's pairs only
meet each other, in T parts of P / (8 T) sets a bank. A pair goes to the
candidate set with more free ways (bank 0 on a tie), as in the RTL. Bit j of
the set within a part is the parity of three page bits and two tenant bits, on
taps of their own in each bank. The taps of hash0 and hash1 in
rtl/fk_pgm_pipe.sv are PAGE_TAPS and TENANT_TAPS below, and a hash that takes
the low page bits is counted beside them for comparison. Every pair goes to
the table and none is released.

Run outside CI: python3 dv/pgm/charge_hash_model.py
"""

import random

PAGE_W = 16
TENANT_W = 6
WAYS = 4
BUILDS = {"small": (16384, 16), "large": (65536, 64)}

# bit j: page[j] ^ page[(j + a) % 16] ^ page[(j + b) % 16] ^ tenant[c j % 6] ^ tenant[(c j + d) % 6]
PAGE_TAPS = ((8, 9), (7, 15))
TENANT_TAPS = ((5, 5), (5, 1))


def part_width(pages, tenants):
    return (pages // 8).bit_length() - 1 - (tenants.bit_length() - 1)


def tap_hash(bank, tenant, width):
    a, b = PAGE_TAPS[bank]
    c, d = TENANT_TAPS[bank]

    def hash_of(page):
        value = 0
        for j in range(width):
            bit = ((page >> j) ^ (page >> ((j + a) % PAGE_W)) ^ (page >> ((j + b) % PAGE_W)) ^
                   (tenant >> (c * j % TENANT_W)) ^ (tenant >> ((c * j + d) % TENANT_W))) & 1
            value |= bit << j
        return value
    return hash_of


def low_bits(offset, width):
    def hash_of(page):
        return (page + offset) % (1 << width)
    return hash_of


def place(pages, width, hashes):
    # one tenant's part: 2^width sets a bank
    used = [[0] * (1 << width), [0] * (1 << width)]
    failed = 0
    for page in pages:
        set0 = hashes[0](page)
        set1 = hashes[1](page)
        free0 = WAYS - used[0][set0]
        free1 = WAYS - used[1][set1]
        if free1 > free0:
            used[1][set1] += 1
        elif free0 > 0:
            used[0][set0] += 1
        else:
            failed += 1
    return failed


def runs(pages, count, rng):
    # runs of consecutive pages, as a shared prefix allocated in order
    chosen = []
    while len(chosen) < count:
        run = rng.randint(16, 256)
        base = rng.randrange(pages - run)
        chosen.extend(range(base, base + run))
    return list(dict.fromkeys(chosen))[:count]


def strided(pages, count, stride, rng):
    # the start moves on by one page at each wrap, so no page comes twice
    chosen = []
    start = rng.randrange(pages)
    page = start
    while len(chosen) < count:
        chosen.append(page % pages)
        page += stride
        if page >= start + pages:
            start += 1
            page = start
    return chosen


def uniform(pages, count, rng):
    return rng.sample(range(pages), count)


def cases(pages, count, rng):
    result = [("runs", runs(pages, count, rng))]
    for stride in (1, 2, 16, 128, 256, 1024):
        result.append((f"stride {stride}", strided(pages, count, stride, rng)))
    result.append(("random", uniform(pages, count, rng)))
    return result


def main():
    rng = random.Random(1)
    print("build  pairs a tenant  pattern      failed  failed, low page bits")
    for build, (pages, tenants) in BUILDS.items():
        width = part_width(pages, tenants)
        low = (low_bits(0, width), low_bits(1 << (width - 1), width))
        for fraction in (4, 2, 1.5):
            count = int((8 << width) / fraction)
            for name, pairs in cases(pages, count, rng):
                tenant = rng.randrange(tenants)
                taps = (tap_hash(0, tenant, width), tap_hash(1, tenant, width))
                print(f"{build:6} {count:<15} {name:12} "
                      f"{place(pairs, width, taps):<7} {place(pairs, width, low)}")


if __name__ == "__main__":
    main()
