"""One core for each simulation run by the test, mutant and proof runners."""

import contextlib
import os
import queue


# Memory set aside for each parallel simulation. Most top-level runs take 1.5 to 3 GB and one with
# eight engines nears 4 GB, and a run killed for memory would fail the suite.
JOB_MEMORY_KIB = 7 * 512 * 1024


def available():
    """Cores this process may run on, which taskset and CI's cgroup limit, and no more jobs
    than the machine's memory holds."""
    cores = len(os.sched_getaffinity(0))
    try:
        with open("/proc/meminfo") as info:
            total = next(int(line.split()[1]) for line in info if line.startswith("MemTotal:"))
    except (OSError, StopIteration, ValueError):
        return cores
    return max(1, min(cores, total // JOB_MEMORY_KIB))


class Cores:
    """Hands each job a core of its own among those this process may run on. The simulator
    keeps a second thread busy beside the one that simulates, and when the scheduler can
    move both across the cores a run takes one and a half to three times the wall time and
    three to five times the processor time, so each run is held to its core with taskset."""

    def __init__(self, jobs):
        allowed = sorted(os.sched_getaffinity(0))
        self.free = queue.Queue()
        for index in range(max(1, jobs)):
            self.free.put(allowed[index % len(allowed)])

    @contextlib.contextmanager
    def one(self):
        core = self.free.get()
        try:
            yield core
        finally:
            self.free.put(core)


def pinned(core, cmd):
    return ["taskset", "-c", str(core)] + list(cmd)
