#!/usr/bin/env python3
"""Run the SymbiYosys jobs and the simulations of the same properties."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = ROOT / "dv" / "formal" / "sby"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from cores import Cores, available, pinned  # noqa: E402


def job_tasks(path):
    """Tasks of a job with their mode, engine and depth."""
    sections = {}
    name = None
    for text in path.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", text)
        if header:
            name = header.group(1)
            sections[name] = []
        elif name and text.strip():
            sections[name].append(text.strip())
    tasks = sections.get("tasks", [""])
    for task in tasks:
        if task and not re.fullmatch(r"\w+", task):
            raise ValueError(f"{path.name}: task line '{task}' is not one task name")

    def setting(task, section, key=None):
        value = None
        for text in sections.get(section, []):
            scope, _, rest = text.rpartition(": ") if ": " in text else ("", "", text)
            if scope and scope != task:
                continue
            if key is None:
                value = rest
            elif rest.split()[0] == key:
                value = rest.split()[1]
        return value

    found = []
    for task in tasks:
        found.append(dict(task=task, mode=setting(task, "options", "mode") or "bmc",
                          depth=setting(task, "options", "depth") or "20",
                          engine=setting(task, "engines")))
    return found


def describe(task):
    if task["mode"] == "prove" and task["engine"].startswith("abc pdr"):
        return "unbounded (PDR)"
    if task["mode"] == "prove":
        return f"unbounded ({task['depth']}-induction)"
    if task["mode"] == "cover":
        return f"cover, depth {task['depth']}"
    return f"bounded, depth {task['depth']}"


def task_status(folder):
    """PASS only when the status file and the last line of the task's log both say so."""
    status_file = folder / "status"
    if not status_file.exists():
        return "NO ANSWER"
    words = status_file.read_text().split()
    status = words[0] if words else "UNPARSED"
    if status not in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
        return "UNPARSED"
    logfile = folder / "logfile.txt"
    lines = logfile.read_text().splitlines() if logfile.exists() else []
    if status == "PASS" and not (lines and "DONE (PASS, rc=0)" in lines[-1]):
        return "UNPARSED"
    return status


def run_job(path, build, timeout, sby_jobs):
    prefix = build / path.stem
    start = time.time()
    log = build / f"{path.stem}.log"
    cmd = ["sby", "-f", "--prefix", str(prefix)]
    if sby_jobs:
        cmd += ["-j", str(sby_jobs)]
    try:
        tasks = job_tasks(path)
    except ValueError as error:
        log.write_text(f"{error}\n")
        return [(f"{path.stem}/", "unparsed job", "UNPARSED", 0.0)]
    # sby runs in a session of its own, so its solvers go with it at the limit
    proc = subprocess.Popen(cmd + [path.name], cwd=HERE, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        log.write_text(output)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        log.write_text(f"wall-clock limit of {timeout} s reached\n")
    results = []
    for task in tasks:
        folder = pathlib.Path(f"{prefix}_{task['task']}" if task["task"] else prefix)
        results.append((f"{path.stem}/{task['task']}", describe(task), task_status(folder),
                        time.time() - start))
    return results


def known_failures():
    """Tasks that fail today with a counterexample, each with its reason."""
    known = {}
    path = HERE / "known_failures.txt"
    if path.exists():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1] if len(words) > 1 else ""
    return known


def run_sim(sim, words, build, timeout, cores):
    top, seed, flist, extra = words[0], words[1], words[2], words[3:]
    name = "/".join([top, seed] + [word.replace("+define+", "") for word in extra])
    cmd = shlex.split(sim) + ["-f", str(ROOT / flist), "+incdir+" + str(ROOT / "include"),
                              "--top", top, "--seed", seed] + extra
    start = time.time()
    log = build / (name.replace("/", "_") + ".log")
    try:
        with cores.one() as core:
            cmd = pinned(core, cmd)
            proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        log.write_text(" ".join(shlex.quote(c) for c in cmd) + "\n" + proc.stdout + proc.stderr)
        status = "PASS" if proc.returncode == 0 else f"FAIL (exit {proc.returncode})"
    except subprocess.TimeoutExpired:
        status = "FAIL (time-out)"
    return f"sim/{name}", "simulation", status, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=available())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--sby-jobs", type=int, default=0,
                        help="solver processes per job, 0 for one per task")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    sims = []
    for text in (HERE / "tests.txt").read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if words:
            sims.append(words)

    rows = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_job, path, build, args.timeout, args.sby_jobs)
                for path in sorted(HERE.glob("*.sby"))]
        cores = Cores(args.jobs)
        runs = [pool.submit(run_sim, args.sim, words, build, args.timeout, cores)
                for words in sims]
        for job in jobs:
            rows += job.result()
        rows += [run.result() for run in runs]

    # A listed task counts only when it fails with a counterexample. One that
    # passes must leave the list, and one without an answer fails as usual.
    known = known_failures()
    failed = 0
    listed = 0
    for name, kind, status, seconds in rows:
        if name in known:
            if status == "FAIL":
                status = "FAIL (known)"
                listed += 1
            elif status == "PASS":
                status = "PASS (listed)"
        failed += status not in ("PASS", "FAIL (known)")
        print(f"{name:40s} {kind:26s} {status:16s} {seconds:7.1f}s")
    missing = sorted(set(known) - {row[0] for row in rows})
    for name in missing:
        print(f"{name:40s} listed as a known failure but not run")
    failed += len(missing)
    print(f"known failures failing as listed: {listed}")
    print(f"{len(rows) - failed - listed} passed, {failed} failed, "
          f"{time.time() - start:.0f} s wall time")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
