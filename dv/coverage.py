#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points over the suite on Verilator."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

from jobs import job_count  # noqa: E402
from run import collect  # noqa: E402
from suite import SUITE  # noqa: E402

DATA = ROOT / "build" / "coverage"
UNREACHABLE_HEADING = "Points that cannot be hit"
POINT = re.compile(r"``(c_[a-z0-9_]+)``")
LABEL = re.compile(r"^\s*(c_[a-z0-9_]+)\s*:\s*$")
HEADING_RULE = re.compile(r"^([=\-~^\"'`#*+])\1+\s*$")
TARGET = 90.0
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|initial)\b")


# Sources, exclusions, plan, cover modules and report folder of each block
BLOCKS = {
    "bnn": {
        "builds": ["rtl/sqb_default.f", "rtl/sqb_lanes8.f", "rtl/sqb_lanes32.f", "rtl/sqb_vec128.f",
                   "rtl/sqb_spadq.f"],
        "exclusions": ROOT / "dv" / "coverage_exclusions.txt",
        "plan": ROOT / "doc" / "test_plan.rst",
        "cover_sources": ROOT / "dv" / "checkers",
        "cover_glob": "*_cov.sv",
        "report": DATA,
    },
    "hdr": {
        "builds": ["rtl/sqb_hdr_default.f", "rtl/sqb_hdr_narrow.f"],
        "exclusions": ROOT / "dv" / "tests" / "hdr" / "coverage_exclusions.txt",
        "plan": ROOT / "doc" / "hdr" / "test_plan.rst",
        "cover_sources": ROOT / "dv" / "tests" / "hdr" / "checkers",
        "cover_glob": "sqb_hdr_*_cov.sv",
        "report": DATA / "hdr",
    },
    "enc": {
        "builds": ["rtl/sqb_enc_default.f", "rtl/sqb_enc_narrow.f"],
        "exclusions": ROOT / "dv" / "tests" / "enc" / "coverage_exclusions.txt",
        "plan": ROOT / "doc" / "enc" / "test_plan.rst",
        "cover_sources": ROOT / "dv" / "tests" / "enc" / "checkers",
        "cover_glob": "sqb_enc_*_cov.sv",
        "report": DATA / "enc",
    },
}

EXCLUSIONS = BLOCKS["bnn"]["exclusions"]
PLAN = BLOCKS["bnn"]["plan"]
COVER_SOURCES = BLOCKS["bnn"]["cover_sources"]
COVER_GLOB = BLOCKS["bnn"]["cover_glob"]
REPORT = BLOCKS["bnn"]["report"]
BUILDS = BLOCKS["bnn"]["builds"]
BLOCK = "bnn"


def select_block(block):
    """Point the sources, exclusions, plan, cover modules and report folder at one block."""
    global EXCLUSIONS, PLAN, COVER_SOURCES, COVER_GLOB, REPORT, BUILDS, BLOCK
    settings = BLOCKS[block]
    EXCLUSIONS = settings["exclusions"]
    PLAN = settings["plan"]
    COVER_SOURCES = settings["cover_sources"]
    COVER_GLOB = settings["cover_glob"]
    REPORT = settings["report"]
    BUILDS = settings["builds"]
    BLOCK = block


def unit_of(path):
    """Group a file under its folder, or under its module for the blocks whose units share one."""
    for block in ("hdr", "enc"):
        if BLOCK == block and path.startswith(f"rtl/{block}/"):
            return Path(path).stem.removeprefix(f"sqb_{block}_")
    return path.split("/")[1] if path.count("/") > 1 else "top"


class FileLists:
    def __init__(self, lists):
        self.filelist = lists
        self.sources = []
        self.define = []


def rtl_files():
    """RTL sources of every shipped build, less the macro simulation models."""
    files = set()
    for build in BUILDS:
        for source in collect(FileLists([build]))["sources"]:
            relative = Path(source).relative_to(ROOT).as_posix()
            if not relative.startswith("rtl/common/macro_models/"):
                files.add(relative)
    return sorted(files)


def read_exclusions():
    """Read the points excluded from the figures, each with its reason.

    An entry is "PATH | SOURCE LINE | REASON" or "PATH | SOURCE LINE | BRANCH | REASON",
    matched on the text of the line so that edits above it do not move it, or
    "PATH | REASON" for a file that no build elaborates.
    """
    entries = []
    problems = []
    if not EXCLUSIONS.exists():
        return entries, problems
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split(" | ")]
        entry = {"path": fields[0], "whole": len(fields) == 2, "lines": set(), "branch": "",
                 "reason": fields[-1], "used": False}
        source = ROOT / entry["path"]
        if len(fields) not in (2, 3, 4) or not entry["reason"] or not source.exists():
            problems.append(f"{EXCLUSIONS.name}:{number}: needs PATH | [SOURCE LINE | [BRANCH |]] REASON")
            continue
        if not entry["whole"]:
            text = fields[1]
            entry["branch"] = fields[2] if len(fields) == 4 else ""
            entry["lines"] = {index for index, line in enumerate(source.read_text().splitlines(), 1)
                              if line.strip() == text}
            if not entry["lines"]:
                problems.append(f"{EXCLUSIONS.name}:{number}: no line of {entry['path']} reads '{text}'")
                continue
        entries.append(entry)
    return entries, problems


def read_info(info_file):
    """Collect line and branch points per source file from an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for raw in info_file.read_text().splitlines():
        if raw.startswith("SF:"):
            path = Path(raw[3:]).resolve()
            current = path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else str(path)
        elif raw.startswith("DA:") and current:
            number, count = raw[3:].split(",")[:2]
            key = int(number)
            lines[current][key] = max(lines[current].get(key, 0), int(count))
        elif raw.startswith("BRDA:") and current:
            number, block, name, count = raw[5:].split(",", 3)
            key = (int(number), block, name)
            hits = 0 if count == "-" else int(count)
            branches[current][key] = max(branches[current].get(key, 0), hits)
    return lines, branches


def read_plan():
    """Collect the plan's cover points, split into those that must be hit and those that cannot be.

    A point is a double-quoted literal starting with c_. Points named in the section titled
    UNREACHABLE_HEADING are the ones that cannot be hit, each with its reason in that table.
    """
    required = []
    unreachable = []
    if not PLAN.exists():
        return required, unreachable, [f"no test plan at {PLAN.relative_to(ROOT)}"]
    lines = PLAN.read_text().splitlines()
    section = ""
    for number, line in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and HEADING_RULE.match(following) and len(following.strip()) >= len(line.strip()):
            section = line.strip()
            continue
        for name in POINT.findall(line):
            target = unreachable if section == UNREACHABLE_HEADING else required
            if name not in target:
                target.append(name)
    problems = [f"{name} is listed both as a point to hit and as one that cannot be hit"
                for name in required if name in unreachable]
    if not required:
        problems.append(f"{PLAN.relative_to(ROOT)} names no cover point")
    return required, unreachable, problems


def cover_labels():
    """Labels of the cover points in the bound cover modules, with the file of each."""
    labels = {}
    problems = []
    for source in sorted(COVER_SOURCES.glob(COVER_GLOB)):
        for line in source.read_text().splitlines():
            match = LABEL.match(line)
            if not match:
                continue
            name = match.group(1)
            relative = source.relative_to(ROOT).as_posix()
            if name in labels:
                problems.append(f"cover point {name} is defined in {labels[name]} and {relative}")
            labels[name] = relative
    return labels, problems


def read_user_points(data_file):
    """Sum the hits of every cover property in a Verilator coverage data file by its label."""
    hits = {}
    for raw in data_file.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        key, _, count = raw[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            name, _, value = item.partition("\x02")
            if name:
                fields[name] = value
        if fields.get("t") != "user" or not fields.get("o", "").startswith("c_"):
            continue
        if not fields.get("f", "").endswith("_cov.sv"):
            continue
        hits[fields["o"]] = hits.get(fields["o"], 0) + int(count)
    return hits


def check_plan(merged):
    """Report every plan point with its hits and return the failures."""
    failures = []
    required, unreachable, problems = read_plan()
    failures += problems
    labels, problems = cover_labels()
    failures += problems
    planned = set(required) | set(unreachable)
    for name, source in sorted(labels.items()):
        if name not in planned:
            failures.append(f"cover point {name} in {source} is not in the test plan")
    hits = read_user_points(merged) if merged.exists() else {}

    report = ["Cover point                              Hits  Status"]
    for name in required + unreachable:
        if name not in labels:
            status = "no cover point"
            failures.append(f"plan point {name} has no cover point in {COVER_SOURCES.relative_to(ROOT)}")
        elif name not in hits:
            status = "not in the data"
            failures.append(f"plan point {name} is not in the coverage data")
        elif name in unreachable:
            status = "cannot be hit" if hits[name] == 0 else "HIT, listed as unreachable"
            if hits[name]:
                failures.append(f"plan point {name} is listed as unreachable but was hit {hits[name]} times")
        else:
            status = "hit" if hits[name] else "NOT HIT"
            if not hits[name]:
                failures.append(f"plan point {name} is not hit by any test")
        report.append(f"{name:40} {hits.get(name, 0):5}  {status}")
    hit = sum(1 for name in required if hits.get(name, 0))
    report.append(f"{hit} of {len(required)} plan points hit, {len(unreachable)} listed as unreachable")
    text = "\n".join(report)
    print(text)
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / "cover_points.txt").write_text(text + "\n")
    return failures


def excluded(exclusions, path, number, branch=None):
    for entry in exclusions:
        if entry["whole"] or entry["path"] != path or number not in entry["lines"]:
            continue
        if entry["branch"] and entry["branch"] != branch:
            continue
        entry["used"] = True
        return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def check_block(block, tier):
    """Merge one block's data, report its figures and plan points, and return its failures."""
    failures = []
    entries = [e for e in SUITE if e.get("kind") != "pytest" and e["block"] == block]
    if tier == "ci":
        entries = [e for e in entries if e.get("tier", "ci") == "ci"]

    # Gather the data files
    data_files = []
    for entry in entries:
        data = DATA / entry["name"] / "coverage.dat"
        if data.exists():
            data_files.append(data)
        else:
            failures.append(f"no coverage data from {entry['name']}")
    if not data_files:
        return failures + ["no coverage data"]

    # Merge and convert
    REPORT.mkdir(parents=True, exist_ok=True)
    merged = REPORT / "merged.dat"
    info = REPORT / "merged.info"
    print(f"coverage: merging {len(data_files)} data files", flush=True)
    for command in (["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                    ["verilator_coverage", "--write-info", str(info), str(merged)]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            failures.append(f"{command[0]} {command[1]} exited {result.returncode}")
    if not info.exists():
        return failures + ["no merged data"]

    lines, branches = read_info(info)
    exclusions, problems = read_exclusions()
    failures += problems
    files = rtl_files()

    # Count points per file after exclusions
    rows = []
    units = defaultdict(lambda: [0, 0, 0, 0])
    totals = [0, 0, 0, 0]
    skipped = 0
    for path in files:
        line_points = {n: c for n, c in lines.get(path, {}).items()}
        branch_points = dict(branches.get(path, {}))
        for number in list(line_points):
            if excluded(exclusions, path, number):
                del line_points[number]
                skipped += 1
        for key in list(branch_points):
            if excluded(exclusions, path, key[0], key[2]):
                del branch_points[key]
                skipped += 1
        counts = [sum(1 for c in line_points.values() if c), len(line_points),
                  sum(1 for c in branch_points.values() if c), len(branch_points)]
        if path not in lines and path not in branches:
            unbuilt = [e for e in exclusions if e["whole"] and e["path"] == path]
            for entry in unbuilt:
                entry["used"] = True
                print(f"coverage: {path} not measured: {entry['reason']}")
            if not unbuilt and PROCEDURAL.search((ROOT / path).read_text()):
                failures.append(f"{path} has procedural code but no coverage points")
        unit = unit_of(path)
        for index in range(4):
            units[unit][index] += counts[index]
            totals[index] += counts[index]
        rows.append((path, counts))

    # Report per file, per unit and in total
    report = ["File                                   Lines               Branches"]
    for path, (line_hit, line_all, branch_hit, branch_all) in rows:
        if line_all or branch_all:
            report.append(f"{path:38} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f} %  "
                          f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f} %")
    report.append("")
    report.append("Unit                                   Lines               Branches")
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()):
        if line_all or branch_all:
            report.append(f"{unit:38} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f} %  "
                          f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f} %")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':38} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f} %  "
                  f"{totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f} %")
    report.append(f"{skipped} points excluded by {EXCLUSIONS.relative_to(ROOT)}")
    text = "\n".join(report)
    print(text)
    (REPORT / "report.txt").write_text(text + "\n")

    # Check the test plan's cover points
    print("coverage: checking the test plan's cover points", flush=True)
    failures += check_plan(merged)

    # Check the figures and the exclusions of the files measured here
    for entry in exclusions:
        if not entry["used"] and entry["path"] in files:
            failures.append(f"an exclusion of {entry['path']} matches no coverage point")
    if line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f} % is under {TARGET:.0f} %")
    if branch_percent < TARGET:
        failures.append(f"branch coverage {branch_percent:.1f} % is under {TARGET:.0f} %")
    return failures



def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tier", default="ci", help="suite tier to run (ci or all)")
    parser.add_argument("--jobs", type=int, default=job_count(), help="entries run at once (default: cores)")
    parser.add_argument("--block", nargs="+", default=["bnn"], choices=sorted(BLOCKS),
                        help="blocks whose RTL, exclusions, plan and cover points are checked")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data of the last run without running the suite")
    args = parser.parse_args()

    # Run the suites of every selected block in one pool, so that no block waits on another's last entry
    suite_failures = []
    if not args.report_only:
        print(f"coverage: running the suites of {', '.join(args.block)} on Verilator", flush=True)
        code = subprocess.run([sys.executable, str(ROOT / "dv" / "regress.py"), "--sim", "verilator",
                               "--coverage", "--tier", args.tier, "--jobs", str(args.jobs),
                               "--block", ",".join(args.block)],
                              cwd=ROOT).returncode
        if code != 0:
            suite_failures.append(f"the suite failed on Verilator (exit {code})")

    # Check each block on its own
    failed = []
    for block in args.block:
        print(f"coverage: block {block}", flush=True)
        select_block(block)
        failures = suite_failures + check_block(block, args.tier)
        for failure in failures:
            print(f"coverage: FAIL {block}: {failure}")
        if failures:
            failed.append(block)
    print(f"{len(args.block) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
