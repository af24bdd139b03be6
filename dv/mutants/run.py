#!/usr/bin/env python3
"""Run every mutant of the table against its test and tally the kills."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "operator", "test"]
MAX_WAIVERS = 2
SLOWDOWN = 10
COPIED = ["rtl", "dv", "include"]


def read_rows(path, columns):
    rows = []
    if not path.exists():
        return rows
    for text in path.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == columns[0]:
            continue
        rows.append(dict(zip(columns, fields)))
    return rows


def find_test(name, tests):
    for test in tests:
        if test["name"] == name:
            return test
    # a unit test that later moved into a tests.txt keeps its top and seed
    parts = name.split("/")
    if len(parts) >= 4 and parts[0] == "unit":
        for test in tests:
            if test["name"] == f"unit/{parts[1]}" and test["top"] == parts[2] and \
                    test["seed"] == parts[3] and len(parts) == 4:
                return test
    return None


def formal_tests():
    """The simulations of the formal properties, named formal/TOP/SEED[/DEFINE]."""
    tests = []
    listing = ROOT / "dv" / "formal" / "sby" / "tests.txt"
    for text in listing.read_text().splitlines() if listing.exists() else []:
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        top, seed, flist, extra = words[0], words[1], words[2], words[3:]
        name = "/".join(["formal", top, seed] + [w.replace("+define+", "") for w in extra])
        tests.append(dict(name=name, files=[ROOT / flist], top=top, seed=seed, args=extra))
    return tests


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(ROOT / folder, work / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.vcd"))


def apply(work, row):
    """Plant the fault, returning the line it went on or None if the line is gone."""
    path = work / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    wanted = int(row["line"])
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return None
    # the recorded line if it still holds the old text, else the nearest copy
    place = min(places, key=lambda number: abs(number - wanted))
    text = lines[place - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[place - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return place


def command(sim, test, work):
    """The test runner's command, with every repository path moved into the copy."""
    cmd = shlex.split(sim)
    for flist in test["files"]:
        cmd += ["-f", str(work / pathlib.Path(flist).relative_to(ROOT))]
    if test.get("model"):
        model_list = work / "dv" / "model" / "model.f"
        if model_list.exists():
            cmd += [str(work / line.strip()) for line in model_list.read_text().splitlines()
                    if line.strip()]
        cmd += ["-I", str(work / "include"), "-I", str(work / "dv" / "model")]
    cmd += ["--top", test["top"], "--seed", test["seed"]]
    return cmd + test["args"]


def simulate(args, test, work, log, timeout):
    """Build check, then the test, from the copy; returns build, timeout, pass or fail."""
    check = subprocess.run(command(args.build_check, test, work), cwd=work,
                           capture_output=True, text=True)
    log.write_text(check.stdout + check.stderr)
    if check.returncode != 0:
        return "build error"
    cmd = command(args.sim, test, work)
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        with log.open("a") as out:
            out.write(f"\nwall-clock limit of {timeout:.0f} s reached\n")
        return "timeout"
    output = proc.stdout + proc.stderr
    with log.open("a") as out:
        out.write(" ".join(shlex.quote(c) for c in cmd) + "\n" + output)
    passed = proc.returncode == 0 and not run_tests.FAIL_LINE.search(output) and (
        run_tests.PASS_LINE.search(output) is not None or
        test["name"].startswith(("unit/", "formal/")))
    return "pass" if passed else "fail"


def baseline(args, test):
    """The test on an unmutated copy: its outcome and the wall-clock limit for its mutants,
    which is the larger of --timeout and SLOWDOWN times its own run, so that a loaded
    machine does not turn a slow test into a time-out."""
    work = args.build / "clean" / test["name"].replace("/", "_")
    copy_tree(work)
    start = time.time()
    outcome = simulate(args, test, work, work / "log.txt", args.timeout * SLOWDOWN)
    return outcome, max(args.timeout, SLOWDOWN * (time.time() - start))


def prove_equivalent(args, work, job):
    """Run the row's equivalence job on the repository's rtl/ (gold) and the copy (gate)."""
    shutil.copytree(ROOT / "rtl", work / "gold")
    log = work / "equivalence.log"
    try:
        proc = subprocess.run(["eqy", "-f", "-j", str(args.eqy_jobs), "-d", "eqy",
                               str(pathlib.Path(job))], cwd=work, capture_output=True,
                              text=True, timeout=args.eqy_timeout)
    except subprocess.TimeoutExpired:
        log.write_text(f"wall-clock limit of {args.eqy_timeout} s reached\n")
        return False
    log.write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0


def mutant(args, row, tests, equivalent, clean):
    work = args.build / row["id"]
    copy_tree(work)
    start = time.time()
    place = apply(work, row)
    if place is None:
        return row["id"], "line gone", "", 0.0
    moved = "" if place == int(row["line"]) else f"now line {place}"
    verdict = "survived"
    for index, test in enumerate(tests):
        state, limit = clean[test["name"]].result()
        if state != "pass":
            return row["id"], "test fails unmutated", test["name"], time.time() - start
        outcome = simulate(args, test, work, work / f"log{index}.txt", limit)
        if outcome == "pass":
            continue
        verdict = {"fail": "killed"}.get(outcome, outcome)
        if outcome == "fail":
            moved = " ".join(filter(None, [moved, f"by {test['name']}"]))
        break
    if verdict == "survived" and row["id"] in equivalent:
        if prove_equivalent(args, work, equivalent[row["id"]][0]):
            verdict = "equivalent"
            moved = " ".join(filter(None, [moved, equivalent[row["id"]][1]]))
    # every test of the row must pass unmutated, also those after the one that killed it
    for test in tests:
        if clean[test["name"]].result()[0] != "pass":
            return row["id"], "test fails unmutated", test["name"], time.time() - start
    return row["id"], verdict, moved, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build-check", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--only", default="", help="regular expression on id or unit")
    parser.add_argument("--eqy-jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--eqy-timeout", type=int, default=1800)
    args = parser.parse_args()
    args.build = pathlib.Path(args.build).resolve()

    rows = read_rows(HERE / "table.tsv", COLUMNS)
    if args.only:
        rows = [row for row in rows if re.fullmatch(args.only, row["id"]) or
                re.fullmatch(args.only, row["unit"])]
    waivers = {row["id"]: row["reason"] for row in
               read_rows(HERE / "waivers.txt", ["id", "reason"])}
    equivalent = {row["id"]: (row["job"], row["reason"]) for row in
                  read_rows(HERE / "equivalent.txt", ["id", "job", "reason"])}
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    if any(not reason.strip() for reason in waivers.values()):
        print("mutants: every waiver needs a reason")
        return 1

    tests = run_tests.unit_tests() + run_tests.top_tests() + formal_tests()
    args.build.mkdir(parents=True, exist_ok=True)
    results = {}
    needed = {}
    for row in rows:
        found = [find_test(name, tests) for name in row["test"].split(",")]
        if None in found:
            results[row["id"]] = ("no such test", "", 0.0)
        else:
            needed.update({name: test for name, test in zip(row["test"].split(","), found)})

    # Each test runs once unmutated, in a pool of its own so that the rows need not wait for
    # all of them. A row waits only for the tests it reaches, and for all of them at its end.
    first = {row["test"].split(",")[0] for row in rows if row["id"] not in results}
    order = sorted(needed.values(), key=lambda test: test["name"] not in first)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as clean_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean = {test["name"]: clean_pool.submit(baseline, args, test) for test in order}
        jobs = []
        for row in rows:
            if row["id"] in results:
                continue
            chosen = [needed[name] for name in row["test"].split(",")]
            jobs.append(pool.submit(mutant, args, row, chosen, equivalent, clean))
        for job in concurrent.futures.as_completed(jobs):
            mutant_id, verdict, moved, seconds = job.result()
            results[mutant_id] = (verdict, moved, seconds)

    # tally
    report = args.build / "results.tsv"
    bad = 0
    counts = {}
    with report.open("w") as out:
        out.write("id\tunit\tclass\ttest\tresult\tnote\n")
        for row in rows:
            verdict, note, seconds = results[row["id"]]
            state = verdict
            if verdict == "survived" and row["id"] in waivers:
                state, note = "waived", waivers[row["id"]]
            elif verdict not in ("killed", "equivalent"):
                bad += 1
            counts[state] = counts.get(state, 0) + 1
            out.write("\t".join([row["id"], row["unit"], row["class"], row["test"], state,
                                 note]) + "\n")
            print(f"{row['id']:>3} {row['unit']:8s} {row['class']:8s} {row['operator']:22s} "
                  f"{row['test']:34s} {state:12s} {seconds:6.1f}s {note}", flush=True)
    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} run, {summary or 'none'} (results in {report})")
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
