"""Job count and measured child processes for the regression scripts"""

import ctypes
import hashlib
import json
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

TICKS = os.sysconf("SC_CLK_TCK")
SKIPPED_SUFFIXES = (".pyc", ".vcd", ".fst")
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


def source_digest(root, folders=("rtl", "dv", "sw", "tools")):
    """Digest of every file under the folders that a test run reads, less what runs leave there."""
    digest = hashlib.sha256()
    for folder in folders:
        for path in sorted((Path(root) / folder).rglob("*")):
            if not path.is_file() or path.suffix in SKIPPED_SUFFIXES or path.name == "results.xml":
                continue
            if "__pycache__" in path.parts or "sim_build" in path.parts:
                continue
            digest.update(path.relative_to(root).as_posix().encode() + b"\0")
            digest.update(path.read_bytes() + b"\0")
    return digest.hexdigest()


def pass_record(root, name):
    return Path(root) / "build" / "regress" / f"{name}.pass.json"


def write_pass(root, entry, digest, seconds):
    """Record that a suite entry passed on the default simulator with these sources."""
    record = {"entry": json.dumps(entry, sort_keys=True), "sources": digest, "seconds": round(seconds, 1)}
    pass_record(root, entry["name"]).write_text(json.dumps(record) + "\n")


def read_pass(root, entry, digest):
    """Seconds of a recorded pass of the same entry on the same sources, or None."""
    path = pass_record(root, entry["name"])
    try:
        record = json.loads(path.read_text())
    except (OSError, ValueError):
        return None
    if record.get("entry") != json.dumps(entry, sort_keys=True) or record.get("sources") != digest:
        return None
    return record.get("seconds")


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
