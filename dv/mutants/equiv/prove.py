#!/usr/bin/env python3
"""Prove a mutant of a table equivalent to the design on the outputs that matter."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE.parent))
from run import TABLE, read_table  # noqa: E402


def setup_folder(table):
    """Each table keeps its rows' proof setups in an equiv folder beside it."""
    return Path(table).resolve().parent / "equiv"


def referenced_files(config):
    """Give the names of the SystemVerilog files that a proof configuration reads."""
    text = "\n".join(line for line in config.read_text().splitlines() if not line.lstrip().startswith("#"))
    return sorted({Path(name).name for name in re.findall(r"[\w./-]+\.sv\b", text)})


def design_source(name):
    """Find a design file by name under rtl/; every name there is unique."""
    matches = sorted((ROOT / "rtl").rglob(name))
    if len(matches) != 1:
        raise SystemExit(f"equiv: {name} is not one file under rtl/ ({len(matches)} found)")
    return matches[0]


def make_copy(row, work):
    """Write the mutated module under the design's name for eqy and under its own for the miter."""
    module = Path(row["file"]).stem
    text = (ROOT / row["file"]).read_text()
    lines = text.split("\n")
    index = int(row["line"]) - 1
    if not 0 <= index < len(lines) or row["old"] not in lines[index]:
        matches = [i for i, line in enumerate(lines) if line.strip().startswith(row["old"])]
        if len(matches) != 1:
            raise SystemExit(f"{row['id']}: line not found in {row['file']}")
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    text = "\n".join(lines)
    renamed, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", text, count=1, flags=re.M)
    if count != 1:
        raise SystemExit(f"{row['id']}: no module {module} in {row['file']}")
    (work / f"{module}_gate.sv").write_text(text)
    (work / f"{module}_mutant.sv").write_text(renamed)
    return module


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
    parser.add_argument("id", help="mutant id of a row with a proof setup")
    parser.add_argument("--table", default=str(TABLE), help="mutant table that holds the row")
    parser.add_argument("--eqy", action="store_true",
                        help="also run the .eqy configuration of a row proved by its miter or script")
    args = parser.parse_args()

    _, rows = read_table(args.table)
    row = next((item for item in rows if item["id"] == args.id), None)
    if row is None:
        raise SystemExit(f"{args.id}: no such row in {args.table}")
    setups = setup_folder(args.table)
    miter = setups / f"{args.id}.sby"
    script = setups / f"{args.id}.ys"
    flow = setups / f"{args.id}.eqy"
    configs = [config for config in (miter, script, flow) if config.exists()]
    if not configs:
        raise SystemExit(f"{args.id}: no proof setup {args.id}.sby, {args.id}.ys or {args.id}.eqy in "
                         f"{setups.relative_to(ROOT)}")

    # Prove by the miter or the equivalence script where the row has one, and by the equivalence flow
    # otherwise or if asked
    if flow in configs and len(configs) > 1 and not args.eqy:
        configs.remove(flow)
    if args.eqy and not flow.exists():
        raise SystemExit(f"{args.id}: no proof setup {flow.relative_to(ROOT)}")
    if script in configs and "equiv_status -assert" not in script.read_text():
        raise SystemExit(f"{args.id}: {script.name} must end its proof with equiv_status -assert")

    # Gather the design, the mutated copy and the harnesses in one folder
    work = ROOT / "build" / "mutants" / "equiv" / args.id
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    module = make_copy(row, work)
    generated = {f"{module}_gate.sv", f"{module}_mutant.sv"}
    for config in configs:
        shutil.copy(config, work)
    names = {name for config in configs for name in referenced_files(config)}
    for name in sorted(names - generated):
        source = setups / name if (setups / name).exists() else design_source(name)
        shutil.copy(source, work)

    # Run the proofs
    results = {}
    for config in configs:
        if config.suffix == ".sby":
            code = run(["sby", "-f", config.name], work, "sby.log")
            results["miter"] = "pass" if code == 0 else "fail"
        elif config.suffix == ".ys":
            code = run(["yosys", "-q", "-l", "yosys.log", config.name], work, "yosys_run.log")
            results["equiv"] = "pass" if code == 0 else "fail"
        else:
            code = run(["eqy", "-f", config.name], work, "eqy.log")
            results["eqy"] = "pass" if code == 0 else "fail"
    for name, result in results.items():
        print(f"equiv: {args.id} {name} {result}")
    failed = sum(1 for result in results.values() if result != "pass")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
