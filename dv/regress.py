#!/usr/bin/env python3
"""Run the regression suite in parallel and report every test case."""

import argparse
import os
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv"))

from jobs import job_count, pass_record, run_measured, source_digest, write_pass  # noqa: E402
from suite import SUITE  # noqa: E402

BLOCKS = sorted({entry["block"] for entry in SUITE})


def known_failures():
    """Read the test cases listed as known failures."""
    listed = {}
    path = ROOT / "dv" / "tests" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                listed[name] = reason.strip()
    return listed


def cocotb_command(entry, sim, coverage=False):
    command = [sys.executable, str(ROOT / "dv" / "run.py"), "--tests", entry["tests"], "--top", entry["top"],
               "--sim", sim, "--name", entry["name"], "--seed", str(entry.get("seed", 1))]
    if coverage:
        command.append("--coverage")
    for list_file in entry.get("filelists", []):
        command += ["-f", list_file]
    if entry.get("sources"):
        command += ["--sources", *entry["sources"]]
    for definition in entry.get("defines", []):
        command += ["--define", definition]
    for item in entry.get("env", []):
        command += ["--env", item]
    if entry.get("random_init"):
        command += ["--random-init", entry["random_init"]]
    if entry.get("timeout"):
        command += ["--timeout", str(entry["timeout"])]
    return command


def assertions_failed(folder):
    """Whether the simulator's log of a cocotb run reports a failed assertion"""
    pattern = re.compile(r"assertion failed", re.IGNORECASE)
    for name in ("sim.log", "test.log"):
        log = folder / name
        if log.exists():
            with open(log, errors="replace") as lines:
                if any(pattern.search(line) for line in lines):
                    return True
    return False


def run_entry(entry, sim, coverage=False):
    """Run one suite entry and return its case results."""
    start = time.time()
    log_dir = ROOT / "build" / ("coverage" if coverage else "regress")
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / f"{entry['name']}.{sim}.log"
    if entry.get("kind") == "pytest":
        results = log_dir / f"{entry['name']}.xml"
        command = [sys.executable, "-m", "pytest", "-q", entry["tests"], f"--junitxml={results}"]
    else:
        sim_dir = ROOT / "build" / "coverage" if coverage else ROOT / "build" / "sim" / sim
        results = sim_dir / entry["name"] / "results.xml"
        command = cocotb_command(entry, sim, coverage)
    if results.exists():
        results.unlink()
    pass_record(ROOT, entry["name"]).unlink(missing_ok=True)
    with open(log_path, "w") as log:
        code, _, cpu = run_measured(command, ROOT, log, timeout=entry.get("timeout", 1800))
    cases = []
    if results.exists():
        for case in ElementTree.parse(results).iter("testcase"):
            if case.find("skipped") is not None:
                continue
            bad = case.find("failure") is not None or case.find("error") is not None
            cases.append((f"{entry['name']}.{case.get('name')}", bad))
    # A concurrent assertion marks the run, not a case, so it is reported on its own even when a case
    # of the module fails or is a known failure
    asserted = entry.get("kind") != "pytest" and assertions_failed(results.parent)
    if not cases:
        cases.append((f"{entry['name']}.<run>", True))
    elif code != 0 and not asserted and not any(bad for _, bad in cases):
        cases.append((f"{entry['name']}.<exit {code}>", True))
    if asserted:
        cases.append((f"{entry['name']}.<assertions>", True))
    return entry["name"], cases, time.time() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default=os.environ.get("SIM", "default"), choices=["default", "verilator"])
    parser.add_argument("--jobs", type=int, default=job_count(), help="entries run at once (default: cores)")
    parser.add_argument("--only", help="run entries whose name contains this text")
    parser.add_argument("--tier", default="ci", help="ci or all")
    parser.add_argument("--block", default=os.environ.get("BLOCK", "all"),
                        help="all, or one or more of " + ", ".join(BLOCKS) + " separated by commas")
    parser.add_argument("--coverage", action="store_true",
                        help="measure line and branch coverage (Verilator only)")
    args = parser.parse_args()
    if args.coverage and args.sim != "verilator":
        print("regress: coverage is measured on Verilator only (--sim verilator)")
        return 1

    listed = known_failures()
    entries = [e for e in SUITE if not args.only or args.only in e["name"]]
    blocks = BLOCKS if args.block == "all" else args.block.split(",")
    unknown = [block for block in blocks if block not in BLOCKS]
    if unknown:
        print(f"regress: no block {', '.join(unknown)} in the suite")
        return 1
    entries = [e for e in entries if e["block"] in blocks]
    if args.tier == "ci":
        entries = [e for e in entries if e.get("tier", "ci") == "ci"]
    if args.sim == "verilator":
        entries = [e for e in entries if e.get("kind") != "pytest"]
    print(f"regress: {len(entries)} entries on the {args.sim} simulator, {args.jobs} at a time", flush=True)

    # Record the entries that pass on the default simulator, so that the mutant step need not run
    # their unmutated tests again on the same sources
    digest = None if args.coverage else source_digest(ROOT)
    clean = []

    passed = failed = known = 0
    start = time.time()
    cpu_total = 0.0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_entry, entry, entry.get("sim", args.sim), args.coverage)
                   for entry in entries]
        for entry, future in zip(entries, futures):
            name, cases, seconds, cpu, log_path = future.result()
            cpu_total += cpu
            print(f"regress: {name} ({seconds:.0f} s, CPU {cpu:.0f} s)", flush=True)
            if entry.get("sim", args.sim) == "default" and not any(bad for _, bad in cases):
                clean.append((entry, seconds))
            for case, bad in cases:
                if bad and case in listed:
                    known += 1
                    print(f"  known failure {case}: {listed[case]}")
                elif bad:
                    failed += 1
                    print(f"  FAIL {case} (log {log_path.relative_to(ROOT)})")
                else:
                    passed += 1
                    note = " (listed as a known failure, now passes)" if case in listed else ""
                    print(f"  pass {case}{note}")
    print(f"regress: wall {time.time() - start:.0f} s, CPU {cpu_total:.0f} s over the entries")
    if digest and clean:
        if source_digest(ROOT) == digest:
            for entry, seconds in clean:
                write_pass(ROOT, entry, digest, seconds)
            print(f"regress: {len(clean)} passing entries recorded for the mutant step")
        else:
            print("regress: the sources changed during the run, so no passing entry is recorded")
    if known:
        print(f"regress: {known} known failures, listed in doc/known_issues.rst")
    if passed + failed == 0:
        print("regress: no test ran")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
