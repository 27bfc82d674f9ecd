#!/usr/bin/env python3
"""Print the reStructuredText table of the top-level cover points from the logs of make test."""
import argparse
import collections
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", help="logs of the top-level tests (build/logs/test-top-*.log)")
    args = parser.parse_args()

    hits = collections.OrderedDict()
    tests = collections.defaultdict(int)
    runs = 0
    for path in args.logs:
        seen = False
        with open(path) as log:
            for line in log:
                match = re.match(r"cover: (\w+) (\d+)$", line.strip())
                if not match:
                    continue
                seen = True
                name, count = match.group(1), int(match.group(2))
                hits[name] = hits.get(name, 0) + count
                if count:
                    tests[name] += 1
        if not seen:
            sys.exit(f"cover_table: {path} holds no cover counts")
        runs += 1

    print(".. list-table::")
    print("   :header-rows: 1")
    print("   :widths: 40 30 30")
    print()
    print("   * - cover point")
    print("     - hits")
    print(f"     - tests that hit it, of {runs}")
    for name, count in hits.items():
        print(f"   * - ``{name}``")
        print(f"     - {count:,}")
        print(f"     - {tests[name]}")
    missed = [name for name, count in hits.items() if count == 0]
    if missed:
        print(f"\ncover points not hit: {', '.join(missed)}", file=sys.stderr)


if __name__ == "__main__":
    main()
