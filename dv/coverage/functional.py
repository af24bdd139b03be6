#!/usr/bin/env python3
"""Functional coverage: the bins every top-level test hit, merged over a test folder."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BIN_LINE = re.compile(r"^FCOV (\S+) (\S+) (\d+)\s*$")
END_LINE = re.compile(r"^FCOV_END (\S+) ")
TEST_LINE = re.compile(r"^TEST (\S+) (PASS|FAIL)\b", re.M)


def read_exclusions(path):
    excluded = {}
    if not path.exists():
        return excluded
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        if len(words) < 3:
            raise SystemExit(f"{path}:{number}: a line needs a point, a bin and a reason")
        excluded[(words[0], words[1])] = words[2]
    return excluded


def read_logs(build_dir):
    """Bins in the order first declared, hits by bin, and the folders without a dump."""
    order, hits, missing, tests = [], {}, [], []
    for log in sorted(build_dir.glob("top_*/log.txt")):
        test = log.parent.name
        text = log.read_text(errors="replace")
        lines = text.splitlines()
        ended = any(END_LINE.match(line) for line in lines)
        if not ended:
            missing.append(test)
            continue
        result = TEST_LINE.search(text)
        tests.append((test, result.group(2) if result else "no result"))
        for line in lines:
            match = BIN_LINE.match(line)
            if not match:
                continue
            key = (match.group(1), match.group(2))
            if key not in hits:
                order.append(key)
                hits[key] = {}
            count = int(match.group(3))
            if count:
                hits[key][test] = hits[key].get(test, 0) + count
    return order, hits, missing, tests


def table(rows, headers):
    widths = [max(len(str(r[i])) for r in rows + [headers]) for i in range(len(headers))]
    rule = " ".join("=" * w for w in widths)
    out = [rule, " ".join(h.ljust(w) for h, w in zip(headers, widths)), rule]
    out += [" ".join(str(c).ljust(w) for c, w in zip(r, widths)) for r in rows]
    out.append(rule)
    return "\n".join(out)


def short_list(names, limit=4):
    names = sorted(n.replace("top_", "", 1) for n in names)
    if len(names) <= limit:
        return ", ".join(names)
    return ", ".join(names[:limit]) + f" and {len(names) - limit} more"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "functional"))
    parser.add_argument("--sim", help="run the top-level tests into --build first")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" /
                                                    "functional_exclusions.txt"))
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build)

    if args.sim:
        only = "^top/" + (f"(?=.*{args.only})" if args.only else "")
        subprocess.run([sys.executable, str(ROOT / "dv" / "scripts" / "run_tests.py"),
                        "--sim", args.sim, "--build", str(build_dir), "--jobs", str(args.jobs),
                        "--only", only], cwd=ROOT, check=False)

    excluded = read_exclusions(pathlib.Path(args.exclusions))
    order, hits, missing, tests = read_logs(build_dir)
    problems = []
    if not tests:
        problems.append(f"no top-level test log with a coverage dump under {build_dir}")
    for test in missing:
        problems.append(f"{test}: the log has no coverage dump (the test did not finish)")

    rows = []
    unhit = 0
    for point, name in order:
        seen = hits[(point, name)]
        total = sum(seen.values())
        reason = excluded.get((point, name))
        if total == 0 and reason is None:
            state = "MISSED"
            unhit += 1
            problems.append(f"bin {point}.{name} never hit")
        elif total == 0:
            state = "excluded"
        elif reason is not None:
            state = "hit, but excluded"
            problems.append(f"bin {point}.{name} is hit, so its exclusion must go")
        else:
            state = "hit"
        rows.append((point, name, total, state, short_list(seen) if seen else reason or ""))
    for point, name in excluded:
        if (point, name) not in hits and order:
            problems.append(f"exclusion of {point}.{name} names no declared bin")

    report = ["Functional coverage", "===================", "",
              f"{len(tests)} top-level tests, {len(order)} bins, {len(order) - unhit} hit or "
              "excluded.", ""]
    if rows:
        report.append(table(rows, ["point", "bin", "hits", "state", "tests or reason"]))
    text = "\n".join(report) + "\n"
    build_dir.mkdir(parents=True, exist_ok=True)
    (build_dir / "functional.rst").write_text(text)
    print(text)
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"functional coverage: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
