#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its unit test."""

import argparse
import csv
import re
import runpy
import shutil
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from jobs import job_count, read_pass, run_measured, source_digest  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COPIED = ("rtl", "dv", "sw", "tools")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "suite", "test", "result"]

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


def run_test(copy, row, timeout):
    """Run the unit test in the copy; return killed, survived, no-build or timeout."""
    try:
        command, name = test_command(copy, row)
    except (OSError, KeyError, ValueError) as error:
        return "no-test", str(error), 0.0
    for list_file in [copy / item for item in command if item.endswith(".f")]:
        if not list_file.exists():
            return "no-test", f"missing {list_file.relative_to(copy)}", 0.0
    build = copy / "build" / "sim" / "default" / name
    results = build / "results.xml"
    sim_log = build / "sim.log"
    log_path = copy / "test.log"
    failed_pattern = re.compile(r"cocotb\.regression\s+\S+\.(\S+) failed")
    first_failure = []

    # Stop at the first failed test
    def watch(_elapsed):
        text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
        failed = failed_pattern.findall(text)
        if failed:
            first_failure.append(failed[0])
            return "killed"
        return None

    with open(log_path, "w") as log:
        code, _, cpu = run_measured(command, copy, log, timeout=timeout, poll=watch)
    if code == "killed":
        return "killed", f"by {first_failure[0]}", cpu
    if code == "timeout":
        return "timeout", f"over {timeout} s", cpu
    text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    started = "Running tests" in text
    if results.exists():
        failed = [case.get("name") for case in ElementTree.parse(results).iter("testcase")
                  if case.find("failure") is not None or case.find("error") is not None]
        if failed:
            return "killed", "by " + ", ".join(failed[:3]) + (" ..." if len(failed) > 3 else ""), cpu
        if code != 0:
            return "killed", f"simulator exited {code}", cpu
        return "survived", "", cpu
    if started:
        return "killed", "simulation stopped during a test", cpu
    return "no-build", f"see {sim_log.relative_to(ROOT)}", cpu


def recorded_pass(suite, digest):
    """Seconds of the regression's pass of the suite entry on these sources, or None."""
    entries = runpy.run_path(str(ROOT / "dv" / "tests" / "suite.py"))["SUITE"]
    entry = next((item for item in entries if item["name"] == suite), None)
    if entry is None or entry.get("sim", "default") != "default":
        return None
    return read_pass(ROOT, entry, digest)


def run_baseline(suite, row, timeout, digest):
    """Run one unit test without a mutant and time it, unless the regression passed it on these sources."""
    seconds = recorded_pass(suite, digest)
    if seconds is not None:
        report(f"baseline: {suite} passes in the regression on the same sources [{seconds:.0f} s there]")
        return suite, "survived", seconds, 0.0
    start = time.time()
    copy = make_copy(f"base_{suite}")
    result, detail, cpu = run_test(copy, row, timeout)
    seconds = time.time() - start
    state = "passes" if result == "survived" else f"FAILS ({result} {detail})"
    report(f"baseline: {suite} {state} [{seconds:.0f} s, CPU {cpu:.0f} s]")
    return suite, result, seconds, cpu


def run_proof(row, table, timeout):
    """Run the row's equivalence proof; a failed, undecided or unfinished proof is no pass."""
    command = [sys.executable, str(ROOT / "dv" / "mutants" / "equiv" / "prove.py"), row["id"], "--table", table]
    log_path = WORK / f"proof_{row['id']}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        code, _, cpu = run_measured(command, ROOT, log, timeout=timeout)
    if code == "timeout":
        return "timeout", f"equivalence proof over {timeout} s", cpu
    if code == 0:
        return "equivalent", "by its equivalence proof", cpu
    return "survived", f"its equivalence proof fails, see {log_path.relative_to(ROOT)}", cpu


def run_row(row, baseline, timeout, table):
    start = time.time()

    # Rows proved equivalent are checked again by their proof, not by a test
    if row["result"] == "equivalent":
        result, detail, cpu = run_proof(row, table, timeout)
        return row, result, detail, time.time() - start, cpu

    base_result, base_seconds = baseline
    if base_result != "survived":
        return row, "no-test", f"the unmutated {row['suite']} test does not pass ({base_result})", 0.0, 0.0
    copy = make_copy(row["id"])
    note = apply_mutant(copy, row)
    if note is None:
        return row, "line gone", "", time.time() - start, 0.0

    # Allow a hung mutant a few times the clean run before calling a time-out
    limit = min(timeout, max(300, int(4 * base_seconds)))
    result, detail, cpu = run_test(copy, row, limit)
    if result in ("killed", "survived"):
        shutil.rmtree(copy / "build", ignore_errors=True)

    # A survivor that its table waives, with the reason in the table's header, stays waived
    if result == "survived" and row["result"] == "waived":
        result = "waived"
    return row, result, (detail + note).strip(), time.time() - start, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", action="append", help="mutant table, once for each table to run together")
    parser.add_argument("--jobs", type=int, default=job_count(), help="mutants run at once (default: cores)")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids to run")
    parser.add_argument("--units", nargs="*", default=[], help="units whose mutants run")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    parser.add_argument("--record", action="store_true", help="write results into the table")
    args = parser.parse_args()

    # Read every table; rows of all of them share one pool
    tables = {}
    chosen = []
    for name in args.table or [str(TABLE)]:
        table = str(Path(name).resolve())
        comments, rows = read_table(table)
        tables[table] = (comments, rows)
        for row in rows:
            if (not args.only or row["id"] in args.only) and (not args.units or row["unit"] in args.units):
                row["table"] = table
                chosen.append(row)
    if not chosen:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1
    total_rows = sum(len(rows) for _, rows in tables.values())
    report(f"mutants: {len(chosen)} of {total_rows} rows in {len(tables)} tables, {args.jobs} at a time")

    # Check each unit test without a mutant, then start that unit's mutants
    by_suite = {}
    proved = [row for row in chosen if row["result"] == "equivalent"]
    for row in chosen:
        if row not in proved:
            by_suite.setdefault(row["suite"], []).append(row)
    results = {}
    start = time.time()
    cpu_total = 0.0
    digest = source_digest(ROOT)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the proofs at once, since they need no baseline
        pending = {pool.submit(run_row, row, None, args.timeout, row["table"]) for row in proved}
        pending |= {pool.submit(run_baseline, suite, rows_of[0], args.timeout, digest)
                    for suite, rows_of in by_suite.items()}
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                outcome = future.result()
                if isinstance(outcome[0], str):
                    suite, result, seconds, cpu = outcome
                    cpu_total += cpu
                    pending |= {pool.submit(run_row, row, (result, seconds), args.timeout, row["table"])
                                for row in by_suite[suite]}
                    continue
                row, result, detail, seconds, cpu = outcome
                cpu_total += cpu
                results[(row["table"], row["id"])] = result
                verdict = "pass" if result in ("killed", "equivalent", "waived") else "FAIL"
                report(f"  {verdict} {row['id']} {row['unit']} {row['file']}:{row['line']} {result}"
                       f"{' ' + detail if detail else ''} [{seconds:.0f} s, CPU {cpu:.0f} s]")
    report(f"mutants: wall {time.time() - start:.0f} s, CPU {cpu_total:.0f} s over the baselines, tests and proofs")

    if args.record:
        for table, (comments, rows) in tables.items():
            for row in rows:
                if (table, row["id"]) in results:
                    row["result"] = results[(table, row["id"])]
            write_table(table, comments, rows)
            report(f"mutants: results written to {Path(table).relative_to(ROOT)}")

    passed = sum(1 for result in results.values() if result in ("killed", "equivalent", "waived"))
    failed = len(results) - passed

    # The requirements allow at most two waived survivors in a block's table
    for table, (_, rows) in tables.items():
        waived = [row["id"] for row in rows if row["result"] == "waived"]
        if len(waived) > 2:
            print(f"mutants: {Path(table).relative_to(ROOT)} waives {len(waived)} rows, more than two")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
