#!/usr/bin/env python3
"""Run every planted fault of the table against its own tests, in parallel, and tally them."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402
from cores import Cores, available, pinned  # noqa: E402

COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "operator", "test"]
MAX_WAIVERS = 2
SLOWDOWN = 10
COPIED = ["rtl", "dv", "include"]
GOOD = ("killed", "equivalent", "waived")


class Slots:
    """Simulation slots handed out by priority, so long runs start first."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.ticket = 0
        self.lock = threading.Condition()

    def take(self, wanted, priority):
        wanted = min(wanted, self.count)
        with self.lock:
            self.ticket += 1
            entry = (-priority, self.ticket)
            self.waiting.append(entry)
            self.waiting.sort()
            while self.waiting[0] != entry or self.free < wanted:
                self.lock.wait()
            self.waiting.pop(0)
            self.free -= wanted
            self.lock.notify_all()
        return wanted

    def give(self, count):
        with self.lock:
            self.free += count
            self.lock.notify_all()


def read_rows(path, columns):
    rows = []
    for text in path.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == columns[0]:
            continue
        if len(fields) != len(columns):
            sys.exit(f"mutants: {path.name}: expected {len(columns)} fields: {text}")
        rows.append(dict(zip(columns, fields)))
    return rows


def find_test(name, tests):
    for test in tests:
        if test["name"] == name:
            return test
    # a unit testbench without a tests.txt runs once, as unit/UNIT
    parts = name.split("/")
    if len(parts) == 4 and parts[0] == "unit":
        for test in tests:
            if test["name"] == f"unit/{parts[1]}" and test["top"] == parts[2] and \
                    test["seed"] == parts[3]:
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


def cost(test):
    """Rough run time, to start the longest runs first."""
    return 100 if test.get("model") else 1


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(ROOT / folder, work / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.vcd"))


def drawn_context(row, reach=4):
    """The lines around the row's line as drawn, taken from the commit that added the row,
    or nothing where the history is not at hand."""
    key = "\t".join(row[column] for column in COLUMNS[:6]) + "\t"
    try:
        commits = subprocess.run(["git", "log", "--format=%H", "-S", key, "--",
                                  "dv/mutants/table.tsv"], cwd=ROOT, capture_output=True,
                                 text=True, check=True).stdout.split()
        if not commits:
            return {}
        text = subprocess.run(["git", "show", f"{commits[-1]}:{row['file']}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return {}
    lines = text.split("\n")
    number = int(row["line"])
    return {offset: lines[number - 1 + offset].strip() for offset in range(-reach, reach + 1)
            if offset and 0 <= number - 1 + offset < len(lines) and
            lines[number - 1 + offset].strip()}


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
    # Where the old text occurs more than once, the copy whose neighbours match those
    # of the line as drawn wins, then the one nearest the recorded line number.
    context = drawn_context(row) if len(places) > 1 else {}

    def score(number):
        same = sum(1 for offset, text in context.items()
                   if 0 <= number - 1 + offset < len(lines) and
                   lines[number - 1 + offset].strip() == text)
        return (-same, abs(number - wanted))

    place = min(places, key=score)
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


def judge(test, code, output):
    """pass, fail, or unparsed for a run that neither failed nor printed its end line."""
    if run_tests.FAIL_LINE.search(output) or code == 1:
        return "fail"
    if code != 0:
        return "crash"
    if test.get("model"):
        name = test["args"][0].split("=", 1)[1]
        ended = re.search(rf"^TEST\s+{re.escape(name)}\s+PASS\b", output, re.M)
    else:
        ended = re.search(rf"^(TEST\s+)?{re.escape(test['top'])}\b", output, re.M)
    return "pass" if ended else "unparsed"


class Runner:
    def __init__(self, args):
        self.args = args
        self.slots = Slots(args.jobs)
        self.cores = Cores(args.jobs)
        self.long = run_tests.long_runs()
        self.clean = {}

    def sim_for(self, test):
        """The simulator's command for a run, with the short-run options unless it is long."""
        return " ".join(run_tests.simulator(self.args.sim, self.args.short_run, test, self.long))

    def limit(self, test):
        """Wall-clock limit of a mutated run: SLOWDOWN times its clean run, at least
        --timeout. Until the clean run is in, SLOWDOWN times --timeout bounds it."""
        clean = self.clean.get(test["name"])
        if clean is not None and clean.done():
            return max(self.args.timeout, SLOWDOWN * clean.result()[1])
        return self.args.timeout * SLOWDOWN

    def simulate(self, cmd, work, log, test, limit, priority):
        """One run in a slot; returns the judged outcome and its run time."""
        taken = self.slots.take(1, priority)
        try:
            start = time.time()
            with log.open("w") as out, self.cores.one() as core:
                cmd = pinned(core, cmd)
                out.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
                out.flush()
                proc = subprocess.Popen(cmd, cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                        start_new_session=True)
                while True:
                    try:
                        code = proc.wait(timeout=1)
                        break
                    except subprocess.TimeoutExpired:
                        if limit is not None and time.time() - start > limit(test):
                            os.killpg(proc.pid, 9)
                            proc.wait()
                            code = None
                            break
            seconds = time.time() - start
            if code is None:
                with log.open("a") as out:
                    out.write(f"\nwall-clock limit of {limit(test):.0f} s reached\n")
                return "timeout", seconds
            return judge(test, code, log.read_text(errors="replace")), seconds
        finally:
            self.slots.give(taken)

    def baseline(self, test):
        """The test on an unmutated copy: its outcome and run time."""
        work = self.args.build / "clean" / test["name"].replace("/", "_")
        copy_tree(work)
        return self.simulate(command(self.sim_for(test), test, work), work, work / "log.txt", test,
                             lambda test: self.args.timeout * SLOWDOWN, cost(test))

    def build_error(self, test, work, log):
        taken = self.slots.take(1, cost(test))
        start = time.time()
        try:
            with self.cores.one() as core:
                check = subprocess.run(pinned(core, command(self.args.build_check, test, work)),
                                       cwd=work, capture_output=True, text=True)
        finally:
            self.slots.give(taken)
        with log.open("a") as out:
            out.write("\nbuild check:\n" + check.stdout + check.stderr)
        return check.returncode != 0, time.time() - start

    def prove_equivalent(self, work, job):
        """The row's equivalence job, with gold/ the repository's rtl/ and rtl/ the copy."""
        shutil.copytree(ROOT / "rtl", work / "gold")
        log = work / "equivalence.log"
        taken = self.slots.take(self.args.eqy_jobs, 1000)
        start = time.time()
        try:
            proc = subprocess.run(["eqy", "-f", "-j", str(taken), "-d", "eqy",
                                   str(pathlib.Path(job))], cwd=work, capture_output=True,
                                  text=True, timeout=self.args.eqy_timeout)
        except subprocess.TimeoutExpired:
            log.write_text(f"wall-clock limit of {self.args.eqy_timeout} s reached\n")
            return "timeout", time.time() - start
        finally:
            self.slots.give(taken)
        log.write_text(proc.stdout + proc.stderr)
        return "equivalent" if proc.returncode == 0 else "survived", time.time() - start

    def mutant(self, row, tests, equivalent):
        """Plant the row's fault and run its tests in order until one fails. A row with an
        equivalence job goes first, since the job runs after its tests. The time returned
        is that of its own runs, without the wait for a slot."""
        busy = 0.0
        work = self.args.build / row["id"]
        copy_tree(work)
        place = apply(work, row)
        if place is None:
            return "line gone", "", 0.0
        notes = [] if place == int(row["line"]) else [f"now line {place}"]
        verdict = "survived"
        for index, test in enumerate(tests):
            log = work / f"log{index}.txt"
            outcome, seconds = self.simulate(command(self.sim_for(test), test, work), work, log,
                                             test, self.limit,
                                             cost(test) + 1000 * (row["id"] in equivalent))
            busy += seconds
            if outcome == "pass":
                continue
            broken = False
            if outcome == "fail":
                broken, seconds = self.build_error(test, work, log)
                busy += seconds
            if broken:
                verdict = "build error"
            elif outcome == "fail":
                verdict = "killed"
                notes.append(f"by {test['name']}")
            else:
                verdict = outcome
                notes.append(f"{outcome} in {test['name']}")
            break
        if verdict == "survived" and row["id"] in equivalent:
            job, reason = equivalent[row["id"]]
            verdict, seconds = self.prove_equivalent(work, job)
            busy += seconds
            notes.append(reason if verdict == "equivalent" else f"equivalence {verdict}")
        if not any(work.glob("log*.txt")):
            verdict = "no log"

        # a kill counts only where every test of the row passes unmutated
        for test in tests:
            state, _ = self.clean[test["name"]].result()
            if state != "pass":
                return "test fails unmutated", f"{test['name']} {state}", busy
        return verdict, " ".join(notes), busy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build-check", required=True)
    parser.add_argument("--short-run", default="",
                        help="simulator options for every run that the long-run list leaves out")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=available())
    parser.add_argument("--timeout", type=int, default=120,
                        help="least wall-clock limit of a mutated run in seconds")
    parser.add_argument("--only", default="", help="regular expression on id or unit")
    parser.add_argument("--table", default=str(HERE / "table.tsv"))
    parser.add_argument("--eqy-jobs", type=int, default=available())
    parser.add_argument("--eqy-timeout", type=int, default=900)
    args = parser.parse_args()
    args.build = pathlib.Path(args.build).resolve()
    started = time.time()

    table = pathlib.Path(args.table)
    if not table.exists():
        print(f"mutants: no table at {table}")
        return 1
    rows = read_rows(table, COLUMNS)
    if not rows:
        print("mutants: the table has no rows")
        return 1
    ids = {row["id"] for row in rows}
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
    stray = sorted((set(waivers) | set(equivalent)) - ids, key=int)
    if stray:
        print(f"mutants: waivers or equivalence jobs name rows not in the table: {stray}")
        return 1
    if args.only:
        rows = [row for row in rows if re.fullmatch(args.only, row["id"]) or
                re.fullmatch(args.only, row["unit"])]

    tests = run_tests.unit_tests() + run_tests.top_tests() + formal_tests()
    args.build.mkdir(parents=True, exist_ok=True)
    results = {}
    chosen = {}
    needed = {}
    for row in rows:
        names = row["test"].split(",")
        found = [find_test(name, tests) for name in names]
        if None in found:
            results[row["id"]] = ("no such test", row["test"], 0.0)
            continue
        chosen[row["id"]] = found
        needed.update({test["name"]: test for test in found})

    # One pool for clean and mutated runs. The slots bound the simulations, and the
    # longest runs take them first. A mutated run does not wait for its clean run.
    runner = Runner(args)
    order = sorted(rows, key=lambda row: -max((cost(t) for t in chosen.get(row["id"], [])),
                                              default=0) - 1000 * (row["id"] in equivalent))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows) + len(needed)) as pool:
        for test in sorted(needed.values(), key=cost, reverse=True):
            runner.clean[test["name"]] = pool.submit(runner.baseline, test)
        jobs = {pool.submit(runner.mutant, row, chosen[row["id"]], equivalent): row
                for row in order if row["id"] in chosen}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            results[row["id"]] = job.result()
            verdict, note, seconds = results[row["id"]]
            print(f"{row['id']:>3} {verdict:12s} {seconds:6.1f}s {note}", flush=True)

    # tally
    report = args.build / "results.tsv"
    bad = 0
    counts = {}
    print()
    with report.open("w") as out:
        out.write("id\tunit\tclass\ttest\tresult\tseconds\tnote\n")
        for row in sorted(rows, key=lambda row: int(row["id"])):
            verdict, note, seconds = results[row["id"]]
            state = verdict
            if verdict == "survived" and row["id"] in waivers:
                state, note = "waived", waivers[row["id"]]
            if state not in GOOD:
                bad += 1
            counts[state] = counts.get(state, 0) + 1
            out.write("\t".join([row["id"], row["unit"], row["class"], row["test"], state,
                                 f"{seconds:.1f}", note]) + "\n")
            print(f"{row['id']:>3} {row['unit']:8s} {row['class']:8s} {row['operator']:20s} "
                  f"{row['test']:30s} {state:12s} {seconds:6.1f}s {note}", flush=True)
    busy = sum(result[2] for result in results.values())
    for name, future in sorted(runner.clean.items()):
        state, seconds = future.result()
        busy += seconds
        print(f"clean {name:40s} {state:8s} {seconds:6.1f}s")
        if state != "pass":
            bad += 1
    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} run on {args.jobs} jobs in {time.time() - started:.0f} s, "
          f"{busy:.0f} s of runs, {summary} (results in {report})")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
