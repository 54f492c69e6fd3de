#!/usr/bin/env python3
"""Build and run one cocotb test module on the default simulator or on Verilator."""

import argparse
import fcntl
import hashlib
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HOOK = ROOT / "tools" / "sim_hook.sh"


def flatten(list_file, items, seen):
    """Expand a file list, following nested -f lists, into sources and defines."""
    path = Path(list_file)
    if not path.is_absolute():
        path = ROOT / path
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] in ("-f", "-F"):
            flatten(words[1], items, seen)
        elif line.startswith("+define+"):
            for definition in line[len("+define+"):].split("+"):
                items["defines"].append(definition)
        elif line.startswith("+incdir+"):
            items["includes"].append(str(ROOT / line[len("+incdir+"):]))
        else:
            source = str((ROOT / line).resolve())
            if source not in seen:
                seen.add(source)
                items["sources"].append(source)


def collect(args):
    items = {"sources": [], "defines": [], "includes": []}
    seen = set()
    for list_file in args.filelist:
        flatten(list_file, items, seen)
    for source in args.sources:
        resolved = str((ROOT / source).resolve())
        if resolved not in seen:
            seen.add(resolved)
            items["sources"].append(resolved)
    items["defines"].extend(args.define)
    return items


def read_results(results_file):
    """Count passed and failed test cases in a cocotb results file."""
    if not results_file.exists():
        return None
    tree = ElementTree.parse(results_file)
    passed = 0
    failed = 0
    names = []
    for case in tree.iter("testcase"):
        bad = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        if skipped:
            continue
        names.append((case.get("name"), bad))
        if bad:
            failed += 1
        else:
            passed += 1
    return passed, failed, names


def environment(args, test_dir):
    env = dict(os.environ)
    paths = [str(test_dir), str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tb"),
             str(ROOT / "dv" / "tests" / "hdr")]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    if args.testcase:
        env["COCOTB_TEST_FILTER"] = args.testcase
    for item in args.env:
        key, _, value = item.partition("=")
        env[key] = value
    return env


def run_default(args, items, build_dir, test_dir, module):
    sources_file = build_dir / "sources.f"
    lines = [f"+define+{d}" for d in items["defines"]]
    lines += [f"+incdir+{i}" for i in items["includes"]]
    lines += items["sources"]
    sources_file.write_text("\n".join(lines) + "\n")
    env = environment(args, test_dir)
    env.update({
        "SIM_BUILD_DIR": str(build_dir),
        "SIM_TOP": args.top,
        "SIM_MODULE": module,
        "SIM_SOURCES": str(sources_file),
        "SIM_SEED": str(args.seed),
        "SIM_RANDOM_INIT": args.random_init or "",
    })
    log_file = build_dir / "sim.log"
    with open(log_file, "w") as log:
        result = subprocess.run(["bash", str(HOOK)], env=env, stdout=log, stderr=subprocess.STDOUT,
                                timeout=args.timeout)
    return result.returncode, log_file


def shared_build(build_dir, top, sources, defines, build_args):
    """Folder of the Verilator model that every entry with the same sources and options shares."""
    identity = "\n".join([top, *sources, *(f"{key}={value}" for key, value in defines.items()), *build_args])
    digest = hashlib.sha1(identity.encode()).hexdigest()[:12]
    return build_dir.parent / "models" / f"{top}_{digest}"


def run_verilator(args, items, build_dir, test_dir, module):
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--timing",
                  "-O2", "--x-assign", "unique", "--x-initial", "unique"]
    build_args += [f"-I{i}" for i in items["includes"]]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    defines = {}
    for definition in items["defines"]:
        key, _, value = definition.partition("=")
        defines[key] = value if value else 1
    model_dir = shared_build(build_dir, args.top, items["sources"], defines, build_args)
    model_dir.mkdir(parents=True, exist_ok=True)
    log_file = build_dir / "sim.log"
    env = environment(args, test_dir)

    # Compile through ccache where it is installed, so that the Verilator runtime, which every model
    # compiles again, is compiled once per run
    if shutil.which("ccache"):
        env.update({
            "OBJCACHE": "ccache",
            "CCACHE_DIR": str(ROOT / "build" / "ccache"),
            "CCACHE_BASEDIR": str(ROOT),
            "CCACHE_SLOPPINESS": "pch_defines,time_macros",
        })

    # The runner hands its own sys.path to the simulator as PYTHONPATH, so the
    # testbench and model folders go on sys.path too
    sys.path[:0] = env["PYTHONPATH"].split(os.pathsep)
    saved = dict(os.environ)
    os.environ.clear()
    os.environ.update(env)
    try:
        # Build the shared model once; Verilator skips a build whose inputs have not changed
        with open(model_dir.with_suffix(".lock"), "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            print(f"run: building {model_dir.relative_to(ROOT)}", flush=True)
            runner.build(sources=items["sources"], hdl_toplevel=args.top, build_dir=model_dir,
                         defines=defines, build_args=build_args, always=True, log_file=log_file)
        plusargs = [f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"]
        if args.coverage:
            plusargs.append(f"+verilator+coverage+file+{build_dir / 'coverage.dat'}")
        runner.test(test_module=module, hdl_toplevel=args.top, build_dir=model_dir,
                    test_dir=test_dir, results_xml=str(build_dir / "results.xml"),
                    plusargs=plusargs, log_file=build_dir / "test.log")
        code = 0
    except SystemExit as error:
        code = error.code or 0
    except Exception as error:  # noqa: BLE001
        print(f"run: {error}")
        code = 1
    finally:
        os.environ.clear()
        os.environ.update(saved)
    return code, build_dir / "test.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", required=True, help="cocotb test file (Python)")
    parser.add_argument("--top", required=True, help="HDL top level")
    parser.add_argument("-f", "--filelist", action="append", default=[], help="file list")
    parser.add_argument("--sources", nargs="*", default=[], help="more HDL sources")
    parser.add_argument("--define", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--sim", choices=["default", "verilator"], default=os.environ.get("SIM", "default"))
    parser.add_argument("--name", help="build folder name (default: test file stem)")
    parser.add_argument("--testcase", help="regular expression selecting test functions")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-init", help="module whose state starts random")
    parser.add_argument("--env", action="append", default=[], help="NAME=VALUE for the tests")
    parser.add_argument("--coverage", action="store_true", help="Verilator line and user coverage")
    parser.add_argument("--timeout", type=int, default=3000, help="wall-clock limit in seconds")
    args = parser.parse_args()

    if args.coverage and args.sim != "verilator":
        print("run: coverage is measured on Verilator only (--sim verilator)")
        return 1
    test_file = (ROOT / args.tests).resolve() if not Path(args.tests).is_absolute() else Path(args.tests)
    if not test_file.exists():
        print(f"run: no such test file {args.tests}")
        return 1
    module = test_file.stem
    name = args.name or module
    build_dir = ROOT / "build" / "sim" / args.sim / name
    if args.coverage:
        build_dir = ROOT / "build" / "coverage" / name
    if build_dir.exists() and args.sim == "default":
        shutil.rmtree(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    results_file = build_dir / "results.xml"
    if results_file.exists():
        results_file.unlink()
    coverage_file = build_dir / "coverage.dat"
    if coverage_file.exists():
        coverage_file.unlink()

    items = collect(args)
    print(f"run: {module} on {args.top} with the {args.sim} simulator ({len(items['sources'])} sources)",
          flush=True)
    try:
        if args.sim == "default":
            code, log_file = run_default(args, items, build_dir, test_file.parent, module)
        else:
            code, log_file = run_verilator(args, items, build_dir, test_file.parent, module)
    except subprocess.TimeoutExpired:
        print(f"run: {module} exceeded {args.timeout} s")
        print("0 passed, 1 failed")
        return 1

    counts = read_results(results_file)
    if counts is None:
        print(f"run: no results from {module} (exit {code}); see {log_file}")
        if log_file.exists():
            print("\n".join(log_file.read_text(errors="replace").splitlines()[-30:]))
        print("0 passed, 1 failed")
        return 1
    passed, failed, names = counts
    for case_name, bad in names:
        print(f"  {'FAIL' if bad else 'pass'} {module}.{case_name}")
    if code != 0 and failed == 0:
        print(f"run: the simulator exited {code}; see {log_file}")
        failed += 1
    if passed + failed == 0:
        print(f"run: {module} ran no test")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
