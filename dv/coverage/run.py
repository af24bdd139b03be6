#!/usr/bin/env python3
"""Build the tests in Verilator with coverage, run them, merge and report per RTL file."""

import argparse
import collections
import concurrent.futures
import fnmatch
import functools
import hashlib
import json
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "coverage"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402
from cores import available  # noqa: E402

TARGET = 90.0
TEST_PREFIXES = ("unit/", "top/", "formal/")
# A failed check stops Verilator at once by default. The tests run on to their end instead, as
# in the simulator, so that a failing run still leaves its coverage data and its verdict.
RUN_OPTIONS = ["+verilator+error+limit+1000000"]
ERROR_LINE = re.compile(r"^%Error", re.M)
# Splitting the C++ keeps any one file small, as the compiler takes minutes on
# the big testbenches otherwise. Verilator joins the pieces again into as many
# files as make has jobs, which left the top-level build waiting on one file
# for minutes, so it is asked for eight. Each file loads a precompiled header of
# about 130 MB, so a much finer split spends the build loading it. The slow
# files (constructors and the registration of every point) run once, so they
# are compiled without optimization.
VERILATOR = ["verilator", "--main", "--exe", "--timing", "--assert", "--coverage-line",
             "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--output-split", "40000",
             "--output-split-cfuncs", "4000", "--output-groups", "8", "dv/coverage/coverage.vlt"]
MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_exclusions():
    """Line rules as (path, first, last, reason), and test waivers as name: reason."""
    rules = []
    waived = {}
    for number, text in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        by_function = re.match(r"^(\S+?):(\S+)\(\)\s+(.*)$", text)
        if by_function:
            # the bodies of the functions and tasks whose names match
            rules.append((by_function.group(1), ("body", by_function.group(2)), None,
                          by_function.group(3).strip()))
            continue
        by_text = re.match(r"^(\S+?):/(.*)/\s+(.*)$", text)
        if by_text:
            # the lines whose text matches, which stays right when the file changes
            rules.append((by_text.group(1), re.compile(by_text.group(2)), None,
                          by_text.group(3).strip()))
            continue
        where, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: exclusion on line {number} has no reason")
        if where.startswith(TEST_PREFIXES):
            waived[where] = reason.strip()
            continue
        path, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        rules.append((path, int(first) if first else None,
                      int(last or first) if first else None, reason.strip()))
    return rules, waived


def file_excluded(rules, path):
    return any(fnmatch.fnmatch(path, pattern) and first is None
               for pattern, first, _, _ in rules)


@functools.lru_cache(maxsize=None)
def source_lines(path):
    file = ROOT / path
    return file.read_text(errors="replace").splitlines() if file.exists() else []


@functools.lru_cache(maxsize=None)
def bodies(path, name):
    """Line ranges of the functions and tasks of a file whose names match a pattern."""
    ranges, start = [], None
    for number, text in enumerate(source_lines(path), 1):
        code = text.split("//", 1)[0]
        header = re.search(r"\b(function|task)\b.*?(\w+)\s*\(", code)
        if start is None and header and fnmatch.fnmatch(header.group(2), name):
            start = number
        elif start is not None and re.search(r"\bend(function|task)\b", code):
            ranges.append((start, number))
            start = None
    return tuple(ranges)


def excluded(rules, path, line):
    for pattern, first, last, _ in rules:
        if not fnmatch.fnmatch(path, pattern):
            continue
        if isinstance(first, tuple):
            if any(a <= line <= b for a, b in bodies(path, first[1])):
                return True
        elif isinstance(first, re.Pattern):
            text = source_lines(path)
            if 0 < line <= len(text) and first.search(text[line - 1]):
                return True
        elif first is None or first <= line <= last:
            return True
    return False


def shipped_files():
    files = set()
    for build in ("hpc", "ai"):
        for text in (ROOT / "rtl" / f"erm_{build}.f").read_text().splitlines():
            word = text.split("//", 1)[0].strip()
            if word.endswith(".sv") and not word.startswith(("+", "-")):
                files.add(word)
    return sorted(files)


def chosen_tests():
    """The runs of tests.txt, one name a line."""
    names = []
    for text in (HERE / "tests.txt").read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if words:
            names.append(words[0])
    return names


def formal_tests():
    """The simulations of the formal properties, which hold cover points too."""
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


def procedural(path):
    """Whether a file has code that Verilator would give line or branch points."""
    text = re.sub(r"//.*", "", (ROOT / path).read_text())
    return re.search(r"\b(always|always_ff|always_comb|initial|function|task)\b", text) is not None


def names_c_sources(test):
    """Whether a file list of the test holds C sources, as the FP8 unit tests' reference model."""
    for flist in test["files"]:
        for text in pathlib.Path(flist).read_text().splitlines():
            if text.split("//", 1)[0].strip().endswith(".c"):
                return True
    return False


def split_args(test):
    compile_args = [a for a in test["args"] if a.startswith(("+define+", "+incdir+"))]
    plusargs = [a for a in test["args"] if a not in compile_args]
    return compile_args, plusargs


def build(test, folder, threads, engine_copies):
    compile_args, _ = split_args(test)
    cmd = list(VERILATOR)
    # The simulator model repeats the code of the whole engine for each copy, so a top-level
    # build has only as many copies as the most that its runs ask for.
    # A unit testbench compiles in about a fifth less processor time as one file group,
    # because each group loads the precompiled header again.
    if test.get("model"):
        cmd += [f"-GN_ENGINES={engine_copies}"]
    else:
        cmd[cmd.index("--output-groups") + 1] = "1"
    for flist in test["files"]:
        cmd += ["-f", str(pathlib.Path(flist).relative_to(ROOT))]
    if test.get("model"):
        model_list = ROOT / "dv" / "model" / "model.f"
        cmd += [line.strip() for line in model_list.read_text().splitlines() if line.strip()]
    # Verilator's include paths reach only the Verilog, so the C sources get their own.
    if test.get("model") or names_c_sources(test):
        cmd += ["-CFLAGS", f"-I{ROOT / 'include'}", "-CFLAGS", f"-I{ROOT / 'dv' / 'model'}"]
    cmd += compile_args + ["+incdir+include", "--top-module", test["top"],
                           "-Mdir", str(folder), "-j", str(threads)]
    make = ["make", "-C", str(folder), "-f", f"V{test['top']}.mk", "-j", str(threads)] + \
        MAKE_OPTIONS
    # The two top-level builds are the longest path, so the unit builds yield the cores to them.
    if not test.get("model"):
        cmd = ["nice", "-n", "10"] + cmd
        make = ["nice", "-n", "10"] + make

    # Verilator and the compiler are timed apart, as only the compiler runs in parallel.
    log = folder.with_suffix(".build.log")
    code, _, wall, verilate = execute(cmd, log, None)
    if code != 0:
        return False, wall, verilate, verilate
    code, _, more, compile_time = execute(make, log, None, append=True)
    return code == 0, wall + more, verilate + compile_time, verilate


def stop(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def execute(cmd, log, timeout, append=False):
    """Run a command into its log; returns exit code, output, wall and CPU seconds. The CPU
    time is the process's own and its children's (make and the compiler)."""
    start = time.time()
    with open(log, "a" if append else "w") as out:
        out.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        timer = threading.Timer(timeout, stop, (proc.pid,)) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    wall = time.time() - start
    output = log.read_text(errors="replace")
    if append:
        output = output[output.rfind(cmd[0]):]
    if timeout and wall >= timeout:
        output += f"\nwall-clock limit of {timeout} s reached\n"
        log.write_text(output)
        return None, output, wall, usage.ru_utime + usage.ru_stime
    return proc.returncode, output, wall, usage.ru_utime + usage.ru_stime


def run(test, binary, data, timeout, issue=None):
    """Run one test; returns its outcome, wall and CPU seconds. A run that ends without
    writing its coverage data (a crash, $fatal or $stop) did not reach its end. A failing
    run is a known issue only where it failed as its entry in the known-issue list allows."""
    _, plusargs = split_args(test)
    cmd = [str(binary), f"+verilator+seed+{test['seed']}",
           f"+verilator+coverage+file+{data}"] + RUN_OPTIONS + plusargs + \
        ([run_tests.VERDICT_QUIET] if test.get("model") else [])
    code, output, wall, cpu = execute(cmd, data.with_suffix(".log"), timeout)
    if code is None:
        return "time-out", wall, cpu
    if not data.exists():
        return f"no end (exit {code})", wall, cpu
    # assertion and simulator errors, by exit code or error line
    errors = code != 0 or ERROR_LINE.search(output) is not None
    passed = not errors and not run_tests.FAIL_LINE.search(output) and (
        run_tests.PASS_LINE.search(output) is not None or
        test["name"].startswith(("unit/", "formal/")))
    if passed:
        return "pass", wall, cpu
    if run_tests.excused(output, 1 if errors else 0, issue):
        return "known issue", wall, cpu
    return f"fail (exit {code})", wall, cpu


def cost(test):
    """A rough order for the runs, longest first: cycle limit times engines."""
    cycles = engines = 1
    for arg in test["args"]:
        if arg.startswith("+timeout="):
            cycles = int(arg.split("=", 1)[1])
        elif arg.startswith("+engines="):
            engines = int(arg.split("=", 1)[1])
    return cycles * max(engines, 2) if test["name"].startswith("top/") else 0


def read_points(path):
    points = collections.defaultdict(int)
    for text in path.read_text(errors="replace").splitlines():
        found = POINT.match(text)
        if not found:
            continue
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01")[1:]
                      if "\x02" in item)
        # one point per place and kind, summed over instances and tests
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""))
        points[key] += int(found.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    began = time.time()
    cores = available()
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=cores,
                        help="builds and runs at once")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit of one run in seconds")
    parser.add_argument("--only", default="")
    parser.add_argument("--all", action="store_true",
                        help="every test of the lists instead of those of tests.txt")
    parser.add_argument("--reuse", action="store_true",
                        help="run on the models already built in --build")
    parser.add_argument("--report-only", action="store_true",
                        help="report again from the data of the last run")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rules, waived = read_exclusions()
    known = run_tests.known_issues()

    tests = run_tests.unit_tests() + run_tests.top_tests() + formal_tests()
    if not args.all:
        chosen = chosen_tests()
        stale = sorted(set(chosen) - {test["name"] for test in tests})
        if stale:
            sys.exit("coverage: tests.txt names runs that no test list has: " + ", ".join(stale))
        tests = [test for test in tests if test["name"] in chosen]
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]

    if args.report_only:
        state = json.loads((build_dir / "outcomes.json").read_text())
        outcomes = state["outcomes"]
        seconds = state.get("seconds", {})
        cpu = state.get("cpu", {})
        tests = [test for test in tests if test["name"] in outcomes]
        # a report of a subset of the runs, such as tests.txt out of a run of every test
        names = {test["name"] for test in tests}
        runs = {name: pathlib.Path(path) for name, path in state["data"].items()
                if name in names}
        build_of = state.get("builds", {})
    else:
        # one build per file list, top and defines, shared by its seeds
        builds = {}
        for test in tests:
            key = (tuple(str(f) for f in test["files"]), test["top"], tuple(split_args(test)[0]))
            digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
            test["build"] = builds.setdefault(key, f"{test['top']}_{digest}")
        build_of = {test["name"]: test["build"] for test in tests}
        members = collections.defaultdict(list)
        for test in tests:
            members[test["build"]].append(test)

        # The build with the most tests goes first. A build compiles on a share of the cores
        # that the other builds leave free.
        order = sorted(members, key=lambda name: -sum(cost(t) + 1 for t in members[name]))
        threads = max(2, args.jobs // 2)
        outcomes, seconds, cpu, runs = {}, {}, {}, {}
        earlier = {}
        if args.reuse and (build_dir / "outcomes.json").exists():
            # keep the record of runs made before on the same models
            earlier = json.loads((build_dir / "outcomes.json").read_text())

        def save():
            state = dict(outcomes=outcomes, seconds=seconds, cpu=cpu,
                         builds={test["name"]: test["build"] for test in tests},
                         data={name: str(data) for name, data in runs.items()})
            for key, value in state.items():
                value.update({name: item for name, item in earlier.get(key, {}).items()
                              if name not in value})
            (build_dir / "outcomes.json").write_text(json.dumps(state, indent=1))

        # A free job takes a run of a finished build before it starts another build, so the
        # runs of the top-level builds do not wait behind the unit builds.
        builds_left = list(order)
        runs_left = []
        active = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            while builds_left or runs_left or active:
                while len(active) < args.jobs and (runs_left or builds_left):
                    if runs_left:
                        test, binary, data = runs_left.pop(0)
                        future = pool.submit(run, test, binary, data, args.timeout,
                                             known.get(test["name"]))
                        active[future] = ("run", test["name"])
                        continue
                    name = builds_left.pop(0)
                    if args.reuse and (build_dir / name / f"V{members[name][0]['top']}").exists():
                        future = pool.submit(lambda: (True, 0.0, 0.0, 0.0))
                    else:
                        future = pool.submit(build, members[name][0], build_dir / name, threads,
                                             max(run_tests.engines(t) for t in members[name]))
                    active[future] = ("build", name)
                done, _ = concurrent.futures.wait(active,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    kind, name = active.pop(future)
                    if kind == "run":
                        outcomes[name], seconds[name], cpu[name] = future.result()
                        print(f"  {name:52s} {outcomes[name]:16s} {seconds[name]:7.1f}s",
                              flush=True)
                        save()
                        continue
                    built, seconds[f"build/{name}"], cpu[f"build/{name}"], \
                        cpu[f"verilate/{name}"] = future.result()
                    for test in members[name]:
                        if not built:
                            outcomes[test["name"]] = "build error"
                            continue
                        data = build_dir / (test["name"].replace("/", "_") + ".dat")
                        if data.exists():
                            data.unlink()
                        runs[test["name"]] = data
                        runs_left.append((test, build_dir / name / f"V{test['top']}", data))
                    runs_left.sort(key=lambda item: -cost(item[0]))
        save()

    # merge what every run measured up to its end
    data_files = [str(runs[name]) for name in runs if runs[name].exists()]
    merged = build_dir / "merged.dat"
    if data_files:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + data_files, check=True,
                       capture_output=True)
        subprocess.run(["verilator_coverage", "--write-info", str(build_dir / "merged.info"),
                        str(merged)], check=True, capture_output=True)
        points = read_points(merged)
    else:
        points = {}

    report = []

    def say(text=""):
        print(text)
        report.append(text)

    # A run that fails here while it passes in the simulator points at a race or a difference
    # between the two, so it fails the target unless it fails as its known-issue entry allows
    # or is waived with its reason. A run that does not build or reach its end always fails it.
    broken = 0
    say("Tests")
    for test in tests:
        name = test["name"]
        state = outcomes[name]
        note = ""
        if state == "known issue" and name in known:
            note = "  (fails as listed)"
        elif state.startswith("fail") and name in waived:
            note = f"  (waived: {waived[name]})"
        elif state != "pass":
            broken += 1
            note = "  (fails the target)"
        say(f"  {name:52s} {state:16s} {seconds.get(name, 0):7.1f}s{note}")
    for name in sorted(set(waived) - {t["name"] for t in tests if outcomes[t["name"]] != "pass"}):
        if any(t["name"] == name for t in tests):
            say(f"  {name} passes here, so its waiver in exclusions.txt must go")
            broken += 1

    # per shipped RTL file
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    raw = collections.defaultdict(lambda: [0, 0, 0, 0])
    misses = collections.defaultdict(set)
    for (path, line, _, kind, what), count in points.items():
        if kind not in ("line", "branch"):
            continue
        slot = 0 if kind == "line" else 2
        raw[path][slot] += int(count > 0)
        raw[path][slot + 1] += 1
        if excluded(rules, path, line):
            continue
        slot = 0 if kind == "line" else 2
        totals[path][slot] += int(count > 0)
        totals[path][slot + 1] += 1
        if count == 0:
            misses[path].add((line, what))
    say(f"\n{'RTL file':44s} {'lines':>16s} {'branches':>16s}")
    below = 0
    sums = [0, 0, 0, 0]
    for path in shipped_files():
        if file_excluded(rules, path):
            say(f"{path:44s} {'excluded':>16s}")
            continue
        line_hit, line_all, branch_hit, branch_all = totals.get(path, [0, 0, 0, 0])
        sums = [a + b for a, b in zip(sums, [line_hit, line_all, branch_hit, branch_all])]
        line_pct = percent(line_hit, line_all) if line_all else 100.0
        branch_pct = percent(branch_hit, branch_all) if branch_all else 100.0
        measured = line_all + branch_all > 0
        if not measured and not procedural(path):
            say(f"{path:44s} {'no procedural code':>33s}")
            continue
        short = not measured or line_pct < TARGET or branch_pct < TARGET
        below += short
        mark = "  below target" if short else ""
        if not measured:
            say(f"{path:44s} {'not measured':>16s} {'':>16s}{mark}")
            continue
        say(f"{path:44s} {line_hit:5d}/{line_all:<5d}{line_pct:5.1f}% "
              f"{branch_hit:5d}/{branch_all:<5d}{branch_pct:5.1f}%{mark}")
        if short:
            say("    never reached: " + ", ".join(
                f"{line} {what}" for line, what in sorted(misses[path])))
    say(f"{'all shipped RTL':44s} {sums[0]:5d}/{sums[1]:<5d}{percent(sums[0], sums[1]):5.1f}% "
          f"{sums[2]:5d}/{sums[3]:<5d}{percent(sums[2], sums[3]):5.1f}%")

    # the same table without the exclusions, for the record
    say("\nBelow the target before exclusions")
    for path in shipped_files():
        line_hit, line_all, branch_hit, branch_all = raw.get(path, [0, 0, 0, 0])
        if (line_all and percent(line_hit, line_all) < TARGET) or \
                (branch_all and percent(branch_hit, branch_all) < TARGET):
            say(f"  {path:42s} {line_hit:5d}/{line_all:<5d}{percent(line_hit, line_all):5.1f}% "
                f"{branch_hit:5d}/{branch_all:<5d}{percent(branch_hit, branch_all):5.1f}%")

    # an exclusion of lines that no longer meets a point has outlived its line
    stale = 0
    if not args.only:
        for rule in rules:
            pattern, first, _, reason = rule
            if first is None:
                continue
            if not any(fnmatch.fnmatch(key[0], pattern) and key[3] in ("line", "branch") and
                       excluded([rule], key[0], key[1]) for key in points):
                say(f"exclusion meets no point: {pattern} {reason}")
                stale += 1

    # cover points of the testbenches and checkers
    user = [(key, count) for key, count in points.items() if key[3] == "user"]
    missed = sorted(f"{key[0]}:{key[1]} {key[4]}" for key, count in user if count == 0)
    say(f"\nCover points: {len(user) - len(missed)} of {len(user)} hit")
    for name in missed:
        say(f"  never hit: {name}")

    # Time spent, and an estimate for a run alone on the machine: the larger of the processor
    # time over the cores and the longest chain of Verilator, the compiler on its share of the
    # cores and the longest run of that build.
    chosen = {test["name"] for test in tests}
    used = {build_of[name] for name in chosen if name in build_of}
    build_cpu = sum(cpu.get(f"build/{name}", 0.0) for name in used)
    run_cpu = sum(cpu.get(name, 0.0) for name in chosen)
    share = max(2, cores // 2)
    chain = max((cpu.get(f"verilate/{build}", 0.0) +
                 (cpu.get(f"build/{build}", 0.0) - cpu.get(f"verilate/{build}", 0.0)) / share +
                 max(cpu.get(name, 0.0) for name in chosen if build_of.get(name) == build)
                 for build in used), default=0.0)
    if not args.report_only:
        say(f"\nTime: {time.time() - began:.0f} s of wall time on {args.jobs} jobs")
    say(f"Processor time: {build_cpu:.0f} s of builds and {run_cpu:.0f} s of runs, longest "
        f"chain {chain:.0f} s, so about {max((build_cpu + run_cpu) / cores, chain):.0f} s "
        f"of wall time alone on {cores} cores")

    say(f"\ncoverage: target {TARGET:.0f}% of lines and branches in every shipped RTL file, "
          f"{below} files below it, {len(missed)} cover points missed, "
          f"{broken} tests that did not build, finish or pass here, {stale} stale exclusions")
    (build_dir / "report.txt").write_text("\n".join(report) + "\n")
    return 1 if below or missed or broken or stale or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
