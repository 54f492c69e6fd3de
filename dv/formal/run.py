#!/usr/bin/env python3
"""Run every proof in dv/formal and fail on anything short of a full pass."""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
BUILD = ROOT / "build" / "formal"

# Proof file, task, and what a pass means
PROOFS = [
    ("sqb_seq.sby", "bank", "proved"),
    ("sqb_seq.sby", "start_bmc", "bounded"),
    ("sqb_seq.sby", "cover", "covered"),
    ("sqb_event.sby", "slots", "proved"),
    ("sqb_event.sby", "order_bmc", "bounded"),
    ("sqb_event.sby", "cover", "covered"),
    ("sqb_hdr_ctrl.sby", "prove", "proved"),
    ("sqb_hdr_ctrl.sby", "cover", "covered"),
    ("sqb_hdr_stats.sby", "read", "proved"),
    ("sqb_hdr_stats.sby", "sum_bmc", "bounded"),
    ("sqb_hdr_stats.sby", "cover", "covered"),
]


def depth_of(sby_file, task):
    """Read the depth option that applies to a task."""
    depth = None
    for line in (HERE / sby_file).read_text().splitlines():
        match = re.match(r"\s*(?:(\w+):\s*)?depth\s+(\d+)", line)
        if match and match.group(1) in (None, task):
            depth = int(match.group(2))
    return depth


def run_proof(sby_file, task, meaning, timeout):
    name = f"{Path(sby_file).stem}_{task}"
    work = BUILD / name
    log_path = BUILD / f"{name}.log"
    start = time.time()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(["sby", "-f", "-d", str(work), sby_file, task], cwd=HERE,
                                  stdout=log, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    text = log_path.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "NO RESULT"
    details = [line.split("summary:", 1)[1].strip() for line in text.splitlines()
               if "summary:" in line and ("failed" in line or "reached" in line or "trace:" in line)]
    passed = code == 0 and status == "PASS"
    if passed and meaning == "proved":
        result = "proved (unbounded)"
    elif passed and meaning == "bounded":
        result = f"no failure within depth {depth_of(sby_file, task)} (bounded)"
    elif passed:
        result = f"every cover point reached within depth {depth_of(sby_file, task)}"
    elif code == "timeout":
        result = f"undecided after {timeout} s"
    else:
        result = f"{status} (exit {code})"
    return name, passed, result, details, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof")
    parser.add_argument("--only", help="run proofs whose name contains this text")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    proofs = [p for p in PROOFS if not args.only or args.only in f"{Path(p[0]).stem}_{p[1]}"]
    print(f"formal: {len(proofs)} proofs, {args.jobs} at a time", flush=True)

    passed = failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, *proof, args.timeout) for proof in proofs]
        for future in futures:
            name, ok, result, details, seconds, log_path = future.result()
            print(f"formal: {name}: {result} ({seconds:.0f} s)", flush=True)
            for line in details:
                print(f"  {line}")
            if ok:
                passed += 1
            else:
                failed += 1
                print(f"  FAIL, see {log_path.relative_to(ROOT)}")
    if passed + failed == 0:
        print("formal: no proof ran")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
