#!/usr/bin/env python3
"""Run the random scenario test on any number of seeds of one build, outside CI."""

import argparse
import concurrent.futures
import pathlib
import shlex
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from cores import Cores  # noqa: E402

ROOT = run_tests.ROOT


def engines_of(seed):
    """The engine count that dv/tests/list.txt also gives a seed."""
    return seed % 8 + 1


def random_test(seed, build, timeout_cycles, extra):
    name = f"random_{seed}"
    args = [f"+test={name}", f"+seed={seed}", f"+engines={engines_of(seed)}",
            f"+timeout={timeout_cycles}"] + extra
    if build == "ai":
        args.append("+define+ERM_BUILD_AI")
    return dict(name=f"top/{name}" + ("/ai" if build == "ai" else ""),
                files=run_tests.top_files(build), top="tb_top",
                seed=str(seed), args=args, model=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--seeds", type=int, default=100)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--kind", choices=["hpc", "ai"], default="hpc")
    parser.add_argument("--build", default=str(ROOT / "build" / "regress"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--cycles", type=int, default=2000000)
    parser.add_argument("--plusargs", default="", help="more plusargs for every seed, such as +reset=2")
    args = parser.parse_args()
    model = [str(ROOT / line.strip()) for line in
             (ROOT / "dv" / "model" / "model.f").read_text().splitlines() if line.strip()]
    build_dir = pathlib.Path(args.build)
    build_dir.mkdir(parents=True, exist_ok=True)
    tests = [random_test(seed, args.kind, args.cycles, args.plusargs.split())
             for seed in range(args.first, args.first + args.seeds)]

    failed = []
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        cores = Cores(args.jobs)
        futures = [pool.submit(run_tests.run, t, shlex.split(args.sim), build_dir,
                               args.timeout, model, cores) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            name, ok, code, seconds = (result[key] for key in ("name", "passed", "code", "seconds"))
            summary, log = result["summary"], result["log"]
            print(f"{name:40s} {'PASS' if ok else 'FAIL'} {seconds:6.1f}s {result['cpu']:6.1f}s cpu",
                  flush=True)
            reason = ""
            if not ok:
                failed.append((name, log))
                for line in summary:
                    print(f"    {line}")
                reason = next((l.split(" FAIL ", 1)[1] for l in summary
                               if l.startswith("TEST ") and " FAIL " in l),
                              f"exit {code}, no TEST line")
            results.append((int(name.split("_")[1].split("/")[0]), ok, seconds, reason))

    # one line per seed, kept beside the logs for the sign-off record
    with open(build_dir / "summary.txt", "w") as out:
        out.write(f"build {args.kind}, seeds {args.first} to {args.first + args.seeds - 1}\n")
        for seed, ok, seconds, reason in sorted(results):
            out.write(f"{seed} {'PASS' if ok else 'FAIL'} {seconds:.0f}s {reason}\n")
        out.write(f"{len(tests) - len(failed)} passed, {len(failed)} failed\n")
    for name, log in sorted(failed):
        print(f"failed: {name} (log {log})")
    print(f"{len(tests) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
