#!/usr/bin/env python3
"""Merge the interaction bins of the random, stateful and review tests and fail on a reachable bin hit too rarely.

Usage: python3 dv/coverage/interactions.py [--build DIR] [--sets NAME,...] [--coverage]
"""

import argparse
import json
import sys
from collections import Counter
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
sys.path[:0] = [str(DV)]

from run import DEFAULT_SETS, PLAN  # noqa: E402
from tb.interactions import RESULTS_FILE, TABLE_GROUPS, bins  # noqa: E402

MODULES = ("test_random", "test_stateful", "test_review")
RAREST = 10
MIN_HITS = 10  # per reachable bin over the merged runs, from the test plan


def expected_runs(sets):
    runs = []
    for module, module_sets, _, _, _ in PLAN:
        if module in MODULES:
            runs += [(module, name) for name in module_sets if name in sets and (module, name) not in runs]
    return runs


def read_hits(path, module, errors):
    """Summed hits of one results file; every line must parse and name the module."""
    hits = Counter()
    if not path.exists():
        errors.append(f"{path} is missing")
        return hits
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        errors.append(f"{path} is empty")
    for number, line in enumerate(lines, 1):
        try:
            record = json.loads(line)
            if record["module"] != module:
                raise ValueError(f"module {record['module']}")
            hits.update({str(name): int(count) for name, count in record["hits"].items()})
        except (ValueError, KeyError, TypeError, AttributeError) as exc:
            errors.append(f"{path}:{number} does not parse ({exc})")
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(DV.parent / "build" / "top"), help="top-level test build folder")
    parser.add_argument("--sets", default=",".join(DEFAULT_SETS), help="parameter sets whose results are merged")
    parser.add_argument("--coverage", action="store_true", help="read the coverage builds (folders SET-coverage)")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    sets = [name for name in args.sets.split(",") if name]
    errors = []

    # MERGE
    table = bins()
    hits = Counter()
    runs = expected_runs(sets)
    if not runs:
        errors.append(f"no random, stateful or review run is planned for sets {', '.join(sets)}")
    for module, name in runs:
        folder = build / (f"{name}-coverage" if args.coverage else name) / module
        hits.update(read_hits(folder / RESULTS_FILE, module, errors))
    unlisted = sorted(name for name in hits if name not in table)
    for name in unlisted:
        errors.append(f"results name a bin that is not in the bin list: {name}")

    # REPORT
    print(f"interaction bins over {len(runs)} runs: {', '.join(f'{m}@{s}' for m, s in runs)}")
    print(f"\n{'group':16} {'hit':>6} {'reachable':>10} {'%':>6} {f'under {MIN_HITS}':>9} {'fewest':>7} "
          f"{'unreachable':>12}")
    rare = {}
    for group in TABLE_GROUPS:
        names = [name for name, (where, _) in table.items() if where == group]
        reachable = [name for name in names if table[name][1] is None]
        hit = [name for name in reachable if hits[name]]
        share = 100.0 * len(hit) / len(reachable) if reachable else 100.0
        rare[group] = sorted((name for name in reachable if hits[name] < MIN_HITS), key=lambda name: (hits[name], name))
        fewest = min((hits[name] for name in reachable), default=0)
        print(f"{group:16} {len(hit):>6} {len(reachable):>10} {share:6.1f} {len(rare[group]):>9} {fewest:>7} "
              f"{len(names) - len(reachable):>12}")
    hit_unreachable = sorted(name for name, (_, why) in table.items() if why is not None and hits[name])
    for name in hit_unreachable:
        errors.append(f"bin listed as unreachable was hit: {name} ({table[name][1]})")
    counted = [name for name, (_, why) in table.items() if why is None]
    rarest = sorted(counted, key=lambda name: (hits[name], name))[:RAREST]
    print(f"\n{RAREST} rarest reachable bins:")
    for name in rarest:
        print(f"  {hits[name]:6}  {name}")
    for group in TABLE_GROUPS:
        if rare[group]:
            print(f"\n{group} under {MIN_HITS} hits:\n  " +
                  "\n  ".join(f"{hits[name]:6}  {name}" for name in rare[group]))
            empty = sum(1 for name in rare[group] if not hits[name])
            errors.append(f"{len(rare[group])} reachable {group} bins have fewer than {MIN_HITS} hits ({empty} "
                          f"empty), the rarest {', '.join(f'{name} ({hits[name]})' for name in rare[group][:RAREST])}")
    reasons = Counter(why for _, why in table.values() if why is not None)
    print("\nunreachable bins, not counted:")
    for why, count in reasons.items():
        print(f"  {count:4}  {why}")

    for error in errors:
        print(f"ERROR: {error}")
    failed_groups = sum(1 for group in TABLE_GROUPS if rare[group])
    other_errors = len(errors) - failed_groups
    print(f"{len(TABLE_GROUPS) - failed_groups} passed, {failed_groups + (1 if other_errors else 0)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
