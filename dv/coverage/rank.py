#!/usr/bin/env python3
"""Rank the runs of a coverage build by the points each adds per processor second."""

import argparse
import collections
import json
import pathlib
import re
import sys

import run as coverage


def points_of(data, rules, shipped):
    hit, every = set(), set()
    for (path, line, column, kind, what), count in coverage.read_points(data).items():
        if kind not in ("line", "branch") or path not in shipped:
            continue
        if coverage.excluded(rules, path, line):
            continue
        key = (path, line, column, kind, what)
        every.add(key)
        if count:
            hit.add(key)
    return hit, every


def short_files(hit, every):
    """Files under the target with the points hit so far."""
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key in every:
        slot = 0 if key[3] == "line" else 2
        totals[key[0]][slot + 1] += 1
        totals[key[0]][slot] += key in hit
    short = []
    for path, (line_hit, line_all, branch_hit, branch_all) in sorted(totals.items()):
        if (line_all and 100.0 * line_hit / line_all < coverage.TARGET) or \
                (branch_all and 100.0 * branch_hit / branch_all < coverage.TARGET):
            short.append(path)
    return short


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(coverage.ROOT / "build" / "coverage"))
    parser.add_argument("--keep", default="",
                        help="runs always taken, first (a regular expression)")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build)
    state = json.loads((build_dir / "outcomes.json").read_text())
    rules, _ = coverage.read_exclusions()
    shipped = set(coverage.shipped_files())

    cpu = state.get("cpu", state["seconds"])
    builds = state.get("builds", {})
    runs = {}
    every = set()
    for name, data in state["data"].items():
        data = pathlib.Path(data)
        if not data.exists():
            continue
        hit, seen = points_of(data, rules, shipped)
        runs[name] = hit
        every |= seen

    # A run costs its CPU time, and the CPU time of its build when it is the first on it.
    def cost(name, built):
        build = builds.get(name)
        extra = cpu.get(f"build/{build}", 0.0) if build and build not in built else 0.0
        return max(cpu.get(name, 1.0), 1.0) + extra

    keep = re.compile(args.keep)
    taken, hit, built, total = [], set(), set(), 0.0
    for name in sorted(runs):
        if args.keep and keep.search(name):
            total += cost(name, built)
            built.add(builds.get(name))
            taken.append(name)
            hit |= runs[name]
    print(f"{len(taken)} fixed runs, {total:.0f} CPU s, {len(hit)} of {len(every)} points, "
          f"{len(short_files(hit, every))} files short")
    left = {name: value for name, value in runs.items() if name not in taken}
    while left:
        name = max(left, key=lambda n: len(left[n] - hit) / cost(n, built))
        gain = len(left[name] - hit)
        if gain == 0:
            break
        spent = cost(name, built)
        total += spent
        built.add(builds.get(name))
        hit |= left[name]
        short = short_files(hit, every)
        print(f"+ {name:44s} {gain:5d} points {spent:7.1f} s  total {total:7.0f} CPU s  "
              f"{len(short)} files short")
        del left[name]
    print("still short: " + ", ".join(short_files(hit, every)))
    print("adding nothing: " + ", ".join(sorted(left)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
