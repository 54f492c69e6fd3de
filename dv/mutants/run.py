#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its unit test."""

import argparse
import csv
import os
import re
import runpy
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COPIED = ("rtl", "dv", "sw", "tools")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "suite", "test", "result"]
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"

print_lock = threading.Lock()


def report(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    """Split the table into its comment lines and its rows."""
    rows = []
    with open(path, newline="") as handle:
        lines = handle.read().splitlines()
    body = [line for line in lines if not line.startswith("#")]
    comments = [line for line in lines if line.startswith("#")]
    reader = csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE)
    for row in reader:
        rows.append(row)
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w", newline="") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[field] for field in FIELDS) + "\n")


def known_failures():
    """Name the test cases listed as failing on the unmutated design, as suite.case."""
    listed = set()
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                listed.add(line.split()[0])
    return listed


def make_copy(name):
    """Copy the design and testbench into a fresh folder under build/mutants."""
    target = WORK / name
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")
    for folder in COPIED:
        shutil.copytree(ROOT / folder, target / folder, ignore=ignore)
    return target


def apply_mutant(copy, row):
    """Change the one line in the copy; return a note, or None if the line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if 0 < number <= len(lines) and row["old"] in lines[number - 1]:
        index = number - 1
        note = ""
    else:
        # Follow a line that other edits have shifted, but only to one exact match
        matches = [i for i, text in enumerate(lines) if text.strip().startswith(row["old"])]
        if len(matches) != 1:
            return None
        index = matches[0]
        note = f" (moved to line {index + 1})"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return note


def test_command(copy, row):
    """Build the dv/run.py command for the row's unit test in the copy."""
    suite = runpy.run_path(str(copy / "dv" / "tests" / "suite.py"))["SUITE"]
    entry = next((item for item in suite if item["name"] == row["suite"]), None)
    if entry is None:
        # The unit's suite entry has not landed; use its own harness list
        unit = row["unit"]
        entry = {
            "name": row["suite"],
            "tests": row["test"],
            "top": f"sqb_{unit}_tb",
            "filelists": [f"dv/tests/unit/{unit}/{unit}_tb.f"],
        }
    if entry["tests"] != row["test"]:
        raise ValueError(f"suite entry {entry['name']} runs {entry['tests']}, not {row['test']}")
    command = [sys.executable, str(copy / "dv" / "run.py"), "--tests", entry["tests"], "--top", entry["top"],
               "--name", entry["name"], "--seed", str(entry.get("seed", 1)), "--sim", "default"]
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
    return command, entry["name"]


def failed_assertions(text):
    """Name the concurrent assertions that the simulator hook reports as failing."""
    names = set(re.findall(r"assertion failed: (\S+)", text))
    if not names and "concurrent assertion failures" in text:
        names.add("(unnamed)")
    return names


def run_test(copy, row, timeout, allowed=None):
    """Run the unit test in the copy; return killed, survived, no-build or timeout.

    allowed names the concurrent assertions that already fail in the unmutated run; only another
    one kills. The unmutated run itself passes None, so that its failing assertions are left to
    run_baseline to report.
    """
    try:
        command, name = test_command(copy, row)
    except (OSError, KeyError, ValueError) as error:
        return "no-test", str(error)
    for list_file in [copy / item for item in command if item.endswith(".f")]:
        if not list_file.exists():
            return "no-test", f"missing {list_file.relative_to(copy)}"
    build = copy / "build" / "sim" / "default" / name
    results = build / "results.xml"
    sim_log = build / "sim.log"
    log_path = copy / "test.log"
    failed_pattern = re.compile(r"cocotb\.regression\s+\S+\.(\S+) failed")

    # A case that already fails on the unmutated design kills no mutant
    listed = known_failures()

    def new_failures(names):
        return [case for case in names if f"{name}.{case}" not in listed]

    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while True:
            try:
                code = process.wait(timeout=5)
                break
            except subprocess.TimeoutExpired:
                pass

            # Stop at the first failed test, or at the wall-clock limit
            text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
            failed = new_failures(failed_pattern.findall(text))
            if failed or time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                if failed:
                    return "killed", f"by {failed[0]}"
                return "timeout", f"over {timeout} s"
    text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    started = "Running tests" in text
    if results.exists():
        bad = [case.get("name") for case in ElementTree.parse(results).iter("testcase")
               if case.find("failure") is not None or case.find("error") is not None]
        failed = new_failures(bad)
        if failed:
            return "killed", "by " + ", ".join(failed[:3]) + (" ..." if len(failed) > 3 else "")
        assertions = failed_assertions(text)
        if allowed is not None and assertions - allowed:
            return "killed", "by the assertion " + sorted(assertions - allowed)[0]

        # The test runner exits 1 for a listed failure or a failing assertion too, so only an
        # unexplained exit kills
        if code != 0 and not bad and not assertions:
            return "killed", f"simulator exited {code}"
        return "survived", ""
    if started:
        return "killed", "simulation stopped during a test"
    return "no-build", f"see {sim_log.relative_to(ROOT)}"


def run_baseline(suite, row, timeout):
    """Run one unit test without a mutant and time it."""
    start = time.time()
    copy = make_copy(f"base_{suite}")
    result, detail = run_test(copy, row, timeout)
    seconds = time.time() - start
    sim_log = copy / "build" / "sim" / "default" / suite / "sim.log"
    assertions = failed_assertions(sim_log.read_text(errors="replace")) if sim_log.exists() else set()
    state = "passes" if result == "survived" else f"FAILS ({result} {detail})"
    report(f"baseline: {suite} {state} [{seconds:.0f} s]")

    # An assertion that fails without a mutant cannot tell a mutant apart, so it is left out
    for name in sorted(assertions):
        report(f"baseline: {suite} already fails the assertion {name}; it kills no mutant of this test")
    return suite, result, seconds, frozenset(assertions)


def run_proof(row, table, timeout):
    """Run the row's equivalence proof; a failed, undecided or unfinished proof is no pass."""
    command = [sys.executable, str(ROOT / "dv" / "mutants" / "equiv" / "prove.py"), row["id"], "--table", table]
    try:
        proof = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", f"equivalence proof over {timeout} s"
    if proof.returncode == 0:
        return "equivalent", "by its equivalence proof"
    return "survived", "its equivalence proof fails"


def run_row(row, baseline, timeout, table):
    start = time.time()

    # Rows proved equivalent are checked again by their proof, not by a test
    if row["result"] == "equivalent":
        result, detail = run_proof(row, table, timeout)
        return row, result, detail, time.time() - start

    base_result, base_seconds, base_assertions = baseline
    if base_result != "survived":
        return row, "no-test", f"the unmutated {row['suite']} test does not pass ({base_result})", 0.0
    copy = make_copy(row["id"])
    note = apply_mutant(copy, row)
    if note is None:
        return row, "line gone", "", time.time() - start

    # Allow a hung mutant a few times the clean run before calling a time-out
    limit = min(timeout, max(300, int(4 * base_seconds)))
    result, detail = run_test(copy, row, limit, allowed=base_assertions)
    if result in ("killed", "survived"):
        shutil.rmtree(copy / "build", ignore_errors=True)
    return row, result, (detail + note).strip(), time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE), help="mutant table")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids to run")
    parser.add_argument("--units", nargs="*", default=[], help="units whose mutants run")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    parser.add_argument("--record", action="store_true", help="write results into the table")
    args = parser.parse_args()

    comments, rows = read_table(args.table)
    chosen = [row for row in rows
              if (not args.only or row["id"] in args.only) and (not args.units or row["unit"] in args.units)]
    if not chosen:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1
    report(f"mutants: {len(chosen)} of {len(rows)} rows, {args.jobs} at a time")

    # Check each unit test without a mutant, then start that unit's mutants
    by_suite = {}
    for row in chosen:
        by_suite.setdefault(row["suite"], []).append(row)
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(run_baseline, suite, rows_of[0], args.timeout)
                   for suite, rows_of in by_suite.items()}
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                outcome = future.result()
                if isinstance(outcome[0], str):
                    suite, result, seconds, assertions = outcome
                    pending |= {pool.submit(run_row, row, (result, seconds, assertions), args.timeout,
                                                 str(Path(args.table).resolve()))
                                for row in by_suite[suite]}
                    continue
                row, result, detail, seconds = outcome
                results[row["id"]] = result
                verdict = "pass" if result in ("killed", "equivalent") else "FAIL"
                report(f"  {verdict} {row['id']} {row['unit']} {row['file']}:{row['line']} {result}"
                       f"{' ' + detail if detail else ''} [{seconds:.0f} s]")

    if args.record:
        for row in rows:
            if row["id"] in results:
                row["result"] = results[row["id"]]
        write_table(args.table, comments, rows)
        report(f"mutants: results written to {Path(args.table).resolve().relative_to(ROOT)}")

    passed = sum(1 for result in results.values() if result in ("killed", "equivalent"))
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
