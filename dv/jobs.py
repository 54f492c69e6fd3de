"""Job count and measured child processes for the regression scripts"""

import ctypes
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

TICKS = os.sysconf("SC_CLK_TCK")
SET_CHILD_SUBREAPER = 36


def job_count(limit=None):
    """Jobs to run at once: SQB_JOBS if set, else the cores this process may use."""
    if os.environ.get("SQB_JOBS"):
        jobs = int(os.environ["SQB_JOBS"])
    else:
        jobs = len(os.sched_getaffinity(0))
    if limit:
        jobs = min(jobs, limit)
    return max(1, jobs)


def group_seconds(group, leader):
    """CPU seconds of the live members of a process group other than its leader."""
    total = 0
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit() or int(entry.name) == leader:
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / TICKS


def run_measured(command, cwd, log, timeout=None, env=None, poll=None):
    """Run a command in its own process group and return its exit code, wall and CPU seconds.

    The CPU time is user plus system time of the command and every descendant that it waited for,
    read from wait4, so that parallel jobs can be charged one by one. At the time limit the whole
    group is killed and the code is "timeout". A poll function, called every few seconds with the
    elapsed time, can stop the run early by returning a reason, which then stands as the code.
    """
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env,
                               start_new_session=True)
    code = None
    orphans = 0.0
    last_poll = start
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status) if code is None else code
            break
        elapsed = time.time() - start
        if code is None and timeout and elapsed > timeout:
            code = "timeout"
        elif code is None and poll and time.time() - last_poll >= 5:
            last_poll = time.time()
            code = poll(elapsed)
        if code is not None:
            # Charge the members that die orphaned before they go, then stop the group
            orphans = group_seconds(process.pid, process.pid)
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            _, _, usage = os.wait4(process.pid, 0)
            break
        time.sleep(0.2)
    process.returncode = code if isinstance(code, int) else -1
    return code, time.time() - start, usage.ru_utime + usage.ru_stime + orphans


def main():
    """Run a command, reap every orphan it leaves, and print its wall and CPU time."""
    if len(sys.argv) < 3 or sys.argv[1] != "time":
        print("usage: jobs.py time COMMAND ...")
        return 2
    libc = ctypes.CDLL(None, use_errno=True)
    libc.prctl(SET_CHILD_SUBREAPER, 1, 0, 0, 0)
    start = time.time()
    process = subprocess.Popen(sys.argv[2:])
    code = process.wait()

    # Reap what the command left behind, so that its time counts too
    while True:
        try:
            os.wait()
        except ChildProcessError:
            break
    usage = os.times()
    print(f"time: {' '.join(sys.argv[2:])}: wall {time.time() - start:.0f} s, CPU {usage.children_user + usage.children_system:.0f} s",
          flush=True)
    return code


if __name__ == "__main__":
    sys.exit(main())
