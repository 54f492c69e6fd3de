#!/usr/bin/env python3
"""Prove a mutant of the write engine equivalent to the design on the outputs that matter."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE.parent))
from run import TABLE, read_table  # noqa: E402

SOURCES = ["rtl/common/sqb_pkg.sv", "rtl/common/sqb_dma_wr_if.sv", "rtl/common/sqb_fifo.sv",
           "rtl/dma/sqb_dma_wr.sv"]
MODULE = "sqb_dma_wr"


def make_copy(row, work):
    """Write the mutated module under the design's name for eqy and under its own for the miter."""
    text = (ROOT / row["file"]).read_text()
    lines = text.split("\n")
    index = int(row["line"]) - 1
    if row["old"] not in lines[index]:
        matches = [i for i, line in enumerate(lines) if line.strip().startswith(row["old"])]
        if len(matches) != 1:
            raise SystemExit(f"{row['id']}: line not found in {row['file']}")
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    text = "\n".join(lines)
    (work / f"{MODULE}_gate.sv").write_text(text)
    (work / f"{MODULE}_mutant.sv").write_text(text.replace(f"module {MODULE}\n", f"module {MODULE}_mutant\n", 1))


def run(command, work, log_name):
    print(f"equiv: {' '.join(command)}", flush=True)
    with open(work / log_name, "w") as log:
        code = subprocess.call(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
    tail = (work / log_name).read_text().strip().splitlines()[-3:]
    for line in tail:
        print(f"  {line}")
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id of a row on rtl/dma/sqb_dma_wr.sv")
    parser.add_argument("--eqy", action="store_true", help="also run the .eqy configuration")
    args = parser.parse_args()

    _, rows = read_table(TABLE)
    row = next((item for item in rows if item["id"] == args.id), None)
    if row is None or row["file"] != f"rtl/dma/{MODULE}.sv":
        raise SystemExit(f"{args.id}: no row on rtl/dma/{MODULE}.sv")

    # Gather the design, the mutated copy and the harnesses in one folder
    work = ROOT / "build" / "mutants" / "equiv" / args.id
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for source in SOURCES:
        shutil.copy(ROOT / source, work)
    make_copy(row, work)
    for name in ("sqb_dma_wr_miter.sv", "sqb_dma_wr_equiv.sv", "m26.sby", "m26.eqy"):
        shutil.copy(HERE / name, work)

    # Run the miter proof, then the equivalence flow if asked
    results = {}
    code = run(["sby", "-f", "m26.sby"], work, "sby.log")
    results["miter"] = "pass" if code == 0 else "fail"
    if args.eqy:
        code = run(["eqy", "-f", "m26.eqy"], work, "eqy.log")
        results["eqy"] = "pass" if code == 0 else "fail"
    for name, result in results.items():
        print(f"equiv: {args.id} {name} {result}")
    failed = sum(1 for result in results.values() if result != "pass")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
