#!/usr/bin/env python3
"""Run the unit and top-level simulation tests in parallel and print one tally."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

from cores import Cores, available, pinned

ROOT = pathlib.Path(__file__).resolve().parents[2]
PASS_LINE = re.compile(r"^TEST\s+(\S+)\s+PASS\b", re.M)
FAIL_LINE = re.compile(r"^TEST\s+(\S+)\s+FAIL\b", re.M)
# the testbench's verdict with its reason, "MISS" and the figure keys when it missed figures only
REASON_LINE = re.compile(r"^TEST\s+\S+\s+FAIL\s*(.*)$", re.M)
# The test runners clear the verdict's $error, so the exit code comes from the assertions and
# the simulator alone.
VERDICT_QUIET = "+verdict_error=0"


def unit_tests():
    tests = []
    for unit_dir in sorted((ROOT / "dv" / "unit").iterdir()):
        if not unit_dir.is_dir():
            continue
        files = unit_dir / "files.f"
        listing = unit_dir / "tests.txt"
        if listing.exists():
            for line in listing.read_text().splitlines():
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                top, seed, extra = words[0], words[1] if len(words) > 1 else "1", words[2:]
                flist = files
                for word in list(extra):
                    if word.endswith(".f"):
                        flist = ROOT / word
                        extra.remove(word)
                name = f"unit/{unit_dir.name}/{top}/{seed}" + "".join(
                    "/" + w.replace("+define+", "") for w in extra)
                tests.append(dict(name=name, files=[flist], top=top, seed=seed, args=extra))
        elif files.exists():
            top = f"tb_{unit_dir.name}"
            tests.append(dict(name=f"unit/{unit_dir.name}", files=[files], top=top, seed="1", args=[]))
    return tests


LISTS = [ROOT / "dv" / "tests" / "list.txt", ROOT / "dv" / "tests" / "perf.txt"]
LONG_RUNS = ROOT / "dv" / "tests" / "long_runs.txt"


def long_runs():
    """Runs long enough to repay the simulator's faster program; every other run is short."""
    if not LONG_RUNS.exists():
        return set()
    return {words[0] for words in (line.split("#", 1)[0].split()
                                   for line in LONG_RUNS.read_text().splitlines()) if words}


def simulator(sim, short_run, test, long):
    """The simulator's command for one run, with the short-run options unless it is long."""
    return shlex.split(sim) + ([] if test["name"] in long else shlex.split(short_run))


def top_files(build):
    """File lists of the top-level testbench on one build, with that build's checkers. Every
    top-level run takes the RAM macros and their simulation models, as synthesis does, so the
    list that defines ERM_MACROS comes first."""
    checkers = "chk_ai.f" if build == "ai" else "chk.f"
    return [ROOT / "dv" / "tb" / "macros.f", ROOT / "rtl" / f"erm_{build}.f", ROOT / "dv" / checkers,
            ROOT / "dv" / "tb" / "tb.f"]


def top_tests(listing=None):
    """The tests of one list, or of every list for the coverage and mutant runs."""
    if listing is None:
        return [test for path in LISTS for test in top_tests(path)]
    tests = []
    if not listing.exists():
        return tests
    for line in listing.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        name, args = words[0], words[1:]
        build = "ai" if "+define+ERM_BUILD_AI" in args else "hpc"
        seed = "1"
        for word in args:
            if word.startswith("+seed="):
                seed = word.split("=", 1)[1]
        # the file lists define ERM_MACROS already
        tests.append(dict(name=f"top/{name}" + ("/ai" if build == "ai" else ""),
                          files=top_files(build),
                          top="tb_top", seed=seed,
                          args=[f"+test={name}"] +
                          [a for a in args if a not in ("+define+ERM_BUILD_AI", "+define+ERM_MACROS")] +
                          (["+define+ERM_BUILD_AI"] if build == "ai" else []),
                          model=True))
    return tests


KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
GRADING = ROOT / "dv" / "tests" / "grading.txt"
ENTRY = re.compile(
    r'^(\S+)\s+(?:miss=(\S+)|fail="((?:[^"\\]|\\.)+)"(?:\s+assert=(\S+))?)\s+(\S.*)$')
SIM_ERROR = re.compile(r"^ERROR: .*$", re.M)
# a failed assertion: the simulator's error line, then the time and the assertion's full name
ASSERT_FAIL = re.compile(r"^ERROR: .*\n\s*Time: \d+\s+Scope: \S*?\.(\w+)$", re.M)


def known_issues():
    """Each listed test with the figure keys it may miss or the pattern of the first failure
    reason it may end with, and the reason given."""
    known = {}
    if not KNOWN_ISSUES.exists():
        return known
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        entry = ENTRY.match(line.strip())
        if not entry:
            sys.exit(f"{KNOWN_ISSUES.name} line {number}: want a test name, miss=KEY[,KEY] or "
                     f'fail="PATTERN" with an optional assert=NAME[,NAME], then the reason')
        name, keys, pattern, asserts, reason = entry.groups()
        known[name] = dict(misses=set(keys.split(",")) if keys else None,
                           pattern=re.compile(pattern.replace('\\"', '"')) if pattern else None,
                           asserts=set(asserts.split(",")) if asserts else set(),
                           reason=reason)
    return known


def allowed_asserts(output, code, issue):
    """Whether a run's non-zero exit comes only from checker assertions that its known-issue
    entry names: exit code 1, and every simulator error an assertion failure of such a name."""
    errors = SIM_ERROR.findall(output)
    fired = ASSERT_FAIL.findall(output)
    return (code == 1 and bool(issue.get("asserts")) and len(fired) == len(errors) > 0
            and set(fired) <= issue["asserts"])


def excused(output, code, issue):
    """Whether a failing run failed as its known-issue entry allows and in no other way: on
    figures that the entry names alone, or with a first failure reason that its pattern
    matches, and in both cases with exit code 0, or 1 where every simulator error is a failure of
    an assertion that the entry names."""
    reasons = REASON_LINE.findall(output)
    if issue is None or len(reasons) != 1:
        return False
    if code != 0 and not allowed_asserts(output, code, issue):
        return False
    words = reasons[0].split()
    if words[:1] == ["MISS"]:
        misses = set(words[1:])
        return issue["misses"] is not None and bool(misses) and misses <= issue["misses"]
    return issue["pattern"] is not None and issue["pattern"].search(reasons[0]) is not None


def grading_checks(tests):
    """Runs of selected tests with a fault injected by the testbench, each of which must be
    graded FAIL. A check runs when its test does."""
    checks = []
    if not GRADING.exists():
        return checks
    by_name = {test["name"]: test for test in tests}
    for number, line in enumerate(GRADING.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 2:
            sys.exit(f"{GRADING.name} line {number}: want a test name and its fault's plusargs")
        base = by_name.get(words[0])
        if base is None:
            continue
        faults = words[1:]
        suffix = "/".join(fault.lstrip("+").split("=", 1)[0] for fault in faults)
        checks.append(dict(base, name=f"grading/{words[0].split('/', 1)[1]}/{suffix}",
                           args=base["args"] + faults, graded=words[0]))
    return checks


def engines(test):
    """Engine copies a top-level test asks for, two when it names none, as in the testbench."""
    for word in test["args"]:
        if word.startswith("+engines="):
            return int(word.split("=", 1)[1])
    return 2


def expected_cost(test):
    """Full-size performance tests first, then engines times the cycle limit."""
    if test["name"].startswith(("top/bandwidth", "top/reconfig")):
        return float("inf")
    cycles = 400000
    for word in test["args"]:
        if word.startswith("+timeout="):
            cycles = int(word.split("=", 1)[1])
    return engines(test) * cycles if test.get("model") else 0


def run(test, sim, build_dir, timeout, model_sources, cores, issue=None):
    """One run on a core of its own; sim is the simulator's command as a list. The result says
    whether a failing run failed only as the known-issue entry issue allows."""
    with cores.one() as core:
        return run_on(core, test, sim, build_dir, timeout, model_sources, issue)


def run_on(core, test, sim, build_dir, timeout, model_sources, issue=None):
    work = build_dir / test["name"].replace("/", "_")
    work.mkdir(parents=True, exist_ok=True)
    cmd = pinned(core, sim)
    for flist in test["files"]:
        cmd += ["-f", str(flist)]
    if test.get("model"):
        cmd += model_sources + ["-I", str(ROOT / "include"), "-I", str(ROOT / "dv" / "model")]
    cmd += ["--top", test["top"], "--seed", test["seed"]]
    cmd += test["args"] + ([VERDICT_QUIET] if test.get("model") else [])
    log = work / "log.txt"
    start = time.time()
    with log.open("w") as out:
        out.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        timer = threading.Timer(timeout, stop, (proc.pid,))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
    seconds = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    code = os.waitstatus_to_exitcode(status)
    output = log.read_text(errors="replace")
    if seconds >= timeout:
        output += f"\nwall-clock limit of {timeout} s reached\n"
        log.write_text(output)
        code = -1
    passed = code == 0 and not FAIL_LINE.search(output) and (
        PASS_LINE.search(output) is not None or test["name"].startswith("unit/"))
    summary = [l for l in output.splitlines() if l.startswith(("TEST ", "BANDWIDTH", "RECONFIG"))
               or "turnaround" in l.lower() or " MISS " in l]
    reasons = REASON_LINE.findall(output)
    return dict(name=test["name"], passed=passed, code=code, seconds=seconds, cpu=cpu,
                summary=summary, log=log, excused=not passed and excused(output, code, issue),
                reason=reasons[0] if reasons else f"exit {code}, no TEST line")


def stop(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def main():
    began = time.time()
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--list", default=str(LISTS[0]), help="top-level tests to run")
    parser.add_argument("--no-unit", action="store_true", help="leave out the unit tests")
    parser.add_argument("--jobs", type=int, default=available())
    parser.add_argument("--short-run", default="",
                        help="simulator options for every run that the long-run list leaves out")
    parser.add_argument("--one-thread", default="",
                        help="simulator options for one thread, used when runs share the cores")
    # wall-clock limit per simulation; the cycle limit of each test is its +timeout
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    model_list = ROOT / "dv" / "model" / "model.f"
    args.model = [str(ROOT / l.strip()) for l in model_list.read_text().splitlines()
                  if l.strip()] if model_list.exists() else []

    tests = ([] if args.no_unit else unit_tests()) + top_tests(pathlib.Path(args.list))
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    tests += grading_checks(tests)
    # the longest runs start first, so the last ones to finish are short
    tests.sort(key=expected_cost, reverse=True)
    known = known_issues()
    build_dir = pathlib.Path(args.build)
    build_dir.mkdir(parents=True, exist_ok=True)
    sim = args.sim
    if args.one_thread and args.jobs > 1 and len(tests) > 1:
        sim += " " + args.one_thread

    passed = failed = expected = checked = 0
    cpu = 0.0
    cores = Cores(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        long = long_runs()
        # a grading check is graded against its test's entry
        graded = {t["name"]: t.get("graded") for t in tests}
        futures = [pool.submit(run, t, simulator(sim, args.short_run, t, long), build_dir,
                               args.timeout, args.model, cores,
                               known.get(graded[t["name"]] or t["name"])) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            name, log = result["name"], result["log"]
            cpu += result["cpu"]
            where = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
            issue = known.get(graded[name] or name)
            show = True
            if graded[name]:
                # a grading check: the fault must make its test FAIL, whatever the list says
                grade = ("PASS" if result["passed"] else
                         "KNOWN ISSUE" if result["excused"] else "FAIL")
                if grade == "FAIL":
                    checked += 1
                    show = False
                    state = f"graded FAIL as required ({result['reason']})"
                else:
                    failed += 1
                    state = f"FAIL (graded {grade} with a fault injected, log {where})"
            elif result["passed"]:
                passed += 1
                state = "PASS" if issue is None else "PASS (listed as a known issue: remove it)"
            elif result["excused"]:
                expected += 1
                state = f"KNOWN ISSUE ({issue['reason']})"
                words = result["reason"].split()
                if issue["misses"] and set(words[1:]) < issue["misses"]:
                    met = ", ".join(sorted(issue["misses"] - set(words[1:])))
                    state += f" (met {met}: take it out of the entry)"
            else:
                failed += 1
                state = f"FAIL (exit {result['code']}, log {where})"
                if issue is not None:
                    state += f" (listed as a known issue, but it failed on: {result['reason']})"
            print(f"{name:52s} {result['cpu']:7.1f}s cpu {result['seconds']:7.1f}s wall  {state}",
                  flush=True)
            for line in result["summary"] if show else []:
                print(f"    {line}")

    print(f"known issues failing as listed: {expected}")
    checks = sum(1 for t in tests if t.get("graded"))
    if checks:
        print(f"grading checks graded FAIL as required: {checked} of {checks}")
    print(f"{passed} passed, {failed} failed, {len(tests)} runs, {cpu:.0f} s of processor time, "
          f"{time.time() - began:.0f} s of wall time on {args.jobs} jobs")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
