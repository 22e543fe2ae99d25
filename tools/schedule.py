#!/usr/bin/env python3
"""Runs a list of jobs on a fixed number of cores, longest path first.

Usage: tools/schedule.py CORES JOBS_FILE [TIMES_FILE]

JOBS_FILE holds one job a line, fields separated by tabs:
    NAME  CORES  SECONDS  AFTER  COMMAND
CORES is how many cores the job keeps busy (a Verilator build's -j, 1 for a
single-threaded run), SECONDS its expected length, AFTER a comma-separated
list of jobs that must end first ("-" for none), and COMMAND a bash command.

The jobs in flight never hold more than CORES cores together; a job wider
than CORES is narrowed to it, which is only a count: its command sets its own
threads. Among the jobs whose predecessors have ended, the one with the
longest expected path to the end of the list (its own length and that of its
longest chain of followers) starts first. A job that does not fit in the free
cores waits, and shorter jobs go ahead of it only when they are expected to
end before enough cores free up for it, so a wide build is not held back.
Once every core is free, the first job in that order starts even if the free
cores are fewer than it asks for.

A job's output is printed as a whole when it ends, so the lines of parallel
jobs do not mix. A job starts when its predecessors end, whatever their exit
codes; the commands check what they need. TIMES_FILE, if given, gets one line
a job: NAME, cores, seconds taken, exit code. The exit code is 0 when every
job exits 0.
"""
import os
import subprocess
import sys
import tempfile
import time


def main():
    cores = max(1, int(sys.argv[1]))
    jobs = {}
    order = []
    with open(sys.argv[2]) as lines:
        for line in lines:
            if not line.strip() or line.startswith("#"):
                continue
            name, width, seconds, after, command = line.rstrip("\n").split("\t", 4)
            deps = [] if after in ("", "-") else after.split(",")
            jobs[name] = {"width": min(cores, max(1, int(width))), "cost": float(seconds),
                          "deps": deps, "command": command, "followers": []}
            order.append(name)
    for name in order:
        jobs[name]["deps"] = [dep for dep in jobs[name]["deps"] if dep in jobs]
        for dep in jobs[name]["deps"]:
            jobs[dep]["followers"].append(name)

    # Longest expected path from the start of each job to the end of the list
    path = {}

    def path_of(name):
        if name not in path:
            job = jobs[name]
            path[name] = job["cost"] + max((path_of(f) for f in job["followers"]), default=0.0)
        return path[name]

    for name in order:
        path_of(name)

    waiting = {name: len(jobs[name]["deps"]) for name in order}
    ready = [name for name in order if waiting[name] == 0]
    running = {}  # process id -> (name, process, output file, start)
    free = cores
    failed = 0
    times = open(sys.argv[3], "w") if len(sys.argv) > 3 else None
    start_all = time.time()

    def start(name):
        nonlocal free
        job = jobs[name]
        out = tempfile.TemporaryFile()
        proc = subprocess.Popen(["bash", "-c", job["command"]], stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
        running[proc.pid] = (name, proc, out, time.time())
        free -= job["width"]
        ready.remove(name)

    while ready or running:
        ready.sort(key=lambda n: -path[n])
        now = time.time()
        # Expected times at which the running jobs hand their cores back
        ends = sorted((start_at + jobs[n]["cost"], jobs[n]["width"]) for n, _, _, start_at in running.values())
        for name in list(ready):
            width = jobs[name]["width"]
            if width <= free:
                start(name)
                continue
            if not running:
                start(name)
                continue
            # The first job in order does not fit: it holds its place, and a
            # later job may go ahead only if it ends before that job can start.
            gained = free
            due = now
            for end, w in ends:
                gained += w
                due = end
                if gained >= width:
                    break
            for other in list(ready):
                if other == name or jobs[other]["width"] > free:
                    continue
                if now + jobs[other]["cost"] <= due:
                    start(other)
            break
        if not running:
            continue
        pid, status = os.wait()
        if pid not in running:
            continue
        name, proc, out, start_at = running.pop(pid)
        proc.returncode = os.waitstatus_to_exitcode(status)
        free += jobs[name]["width"]
        out.seek(0)
        sys.stdout.write(out.read().decode(errors="replace"))
        sys.stdout.flush()
        out.close()
        if proc.returncode != 0:
            failed += 1
        if times:
            times.write(f"{name}\t{jobs[name]['width']}\t{time.time() - start_at:.1f}\t{proc.returncode}\n")
            times.flush()
        for follower in jobs[name]["followers"]:
            waiting[follower] -= 1
            if waiting[follower] == 0:
                ready.append(follower)
    if times:
        times.write(f"all\t{cores}\t{time.time() - start_all:.1f}\t{1 if failed else 0}\n")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
