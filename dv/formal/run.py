#!/usr/bin/env python3
"""Run every proof of the selected blocks and fail on anything short of a full pass."""

import argparse
import os
import re
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from jobs import job_count, run_measured  # noqa: E402

BUILD = ROOT / "build" / "formal"
HDR_HERE = ROOT / "dv" / "tests" / "hdr" / "formal"
HDR_BUILD = ROOT / "build" / "formal_hdr"
ENC_HERE = ROOT / "dv" / "tests" / "enc" / "formal"
ENC_BUILD = ROOT / "build" / "formal_enc"

# Proof file, task, and what a pass means
PROOFS = [
    ("sqb_seq.sby", "bank", "proved"),
    ("sqb_seq.sby", "start_bmc", "bounded"),
    ("sqb_seq.sby", "cover", "covered"),
    ("sqb_event.sby", "slots", "proved"),
    ("sqb_event.sby", "order_bmc", "bounded"),
    ("sqb_event.sby", "cover", "covered"),
]

HDR_PROOFS = [
    ("sqb_hdr_ctrl.sby", "order", "proved"),
    ("sqb_hdr_ctrl.sby", "cover", "covered"),
    ("sqb_hdr_order.sby", "reads", "proved"),
    ("sqb_hdr_order.sby", "writes", "proved"),
    ("sqb_hdr_order.sby", "cover", "covered"),
    ("sqb_hdr_dma_wr.sby", "bursts", "proved"),
    ("sqb_hdr_dma_wr.sby", "frame", "proved"),
    ("sqb_hdr_dma_wr.sby", "cover", "covered"),
    ("sqb_hdr_stats.sby", "bin", "proved"),
    ("sqb_hdr_stats.sby", "sum_bmc", "bounded"),
    ("sqb_hdr_stats.sby", "cover", "covered"),
    ("sqb_hdr_host.sby", "bank", "proved"),
    ("sqb_hdr_host.sby", "cover", "covered"),
    ("sqb_hdr_ctrl_rules.sby", "prove", "proved"),
    ("sqb_hdr_ctrl_rules.sby", "cover", "covered"),
    ("sqb_hdr_stats_read.sby", "read", "proved"),
    ("sqb_hdr_stats_read.sby", "cover", "covered"),
]

ENC_PROOFS = [
    ("sqb_enc_stream.sby", "bytes", "proved"),
    ("sqb_enc_stream.sby", "cover", "covered"),
    ("sqb_enc_cavlc.sby", "once", "proved"),
    ("sqb_enc_cavlc.sby", "order_bmc", "bounded"),
    ("sqb_enc_cavlc.sby", "cover", "covered"),
    ("sqb_enc_dma_rd.sby", "reads", "proved"),
    ("sqb_enc_dma_rd.sby", "cover", "covered"),
    ("sqb_enc_dma_wr.sby", "bursts_bmc", "bounded"),
    ("sqb_enc_dma_wr.sby", "cover", "covered"),
    ("sqb_enc_order.sby", "order_bmc", "bounded"),
    ("sqb_enc_order.sby", "cover", "covered"),
]

# Proof folder, build folder and proofs of each block
BLOCKS = {
    "bnn": (HERE, BUILD, PROOFS),
    "hdr": (HDR_HERE, HDR_BUILD, HDR_PROOFS),
    "enc": (ENC_HERE, ENC_BUILD, ENC_PROOFS),
}


def depth_of(folder, sby_file, task):
    """Read the depth option that applies to a task."""
    depth = None
    for line in (folder / sby_file).read_text().splitlines():
        match = re.match(r"\s*(?:(\w+):\s*)?depth\s+(\d+)", line)
        if match and match.group(1) in (None, task):
            depth = int(match.group(2))
    return depth


def run_proof(folder, build, sby_file, task, meaning, timeout):
    name = f"{Path(sby_file).stem}_{task}"
    work = build / name
    log_path = build / f"{name}.log"
    start = time.time()
    with open(log_path, "w") as log:
        code, _, cpu = run_measured(["sby", "-f", "-d", str(work), sby_file, task], folder, log, timeout=timeout)
    text = log_path.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "NO RESULT"
    details = [line.split("summary:", 1)[1].strip() for line in text.splitlines()
               if "summary:" in line and ("failed" in line or "reached" in line or "trace:" in line)]
    passed = code == 0 and status == "PASS"
    if passed and meaning == "proved":
        result = "proved (unbounded)"
    elif passed and meaning == "bounded":
        result = f"no failure within depth {depth_of(folder, sby_file, task)} (bounded)"
    elif passed:
        result = f"every cover point reached within depth {depth_of(folder, sby_file, task)}"
    elif code == "timeout":
        result = f"undecided after {timeout} s"
    else:
        result = f"{status} (exit {code})"
    return name, passed, result, details, time.time() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=job_count(), help="proofs run at once (default: cores)")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof")
    parser.add_argument("--only", help="run proofs whose name contains this text")
    parser.add_argument("--block", default=os.environ.get("BLOCK", "all"), choices=["all", *BLOCKS])
    args = parser.parse_args()

    # Gather the proofs of every selected block into one pool
    blocks = list(BLOCKS) if args.block == "all" else [args.block]
    work = []
    for block in blocks:
        folder, build, proofs = BLOCKS[block]
        build.mkdir(parents=True, exist_ok=True)
        work += [(block, folder, build, proof) for proof in proofs
                 if not args.only or args.only in f"{Path(proof[0]).stem}_{proof[1]}"]
    print(f"formal: {len(work)} proofs of {', '.join(blocks)}, {args.jobs} at a time", flush=True)

    # Proofs that fail on a known fault are listed with the test cases
    listed = {}
    for line in (ROOT / "dv" / "tests" / "known_failures.txt").read_text().splitlines():
        name, _, reason = line.strip().partition(" ")
        if name and not name.startswith("#"):
            listed[name] = reason.strip()

    passed = failed = 0
    start = time.time()
    cpu_total = 0.0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [(block, pool.submit(run_proof, folder, build, *proof, args.timeout))
                   for block, folder, build, proof in work]
        for block, future in futures:
            name, ok, result, details, seconds, cpu, log_path = future.result()
            cpu_total += cpu
            print(f"formal: {block} {name}: {result} ({seconds:.0f} s, CPU {cpu:.0f} s)", flush=True)
            for line in details:
                print(f"  {line}")
            if ok:
                passed += 1
            elif name in listed:
                print(f"  known failure: {listed[name]}")
            else:
                failed += 1
                print(f"  FAIL, see {log_path.relative_to(ROOT)}")
    print(f"formal: wall {time.time() - start:.0f} s, CPU {cpu_total:.0f} s over the proofs")
    if passed + failed == 0:
        print("formal: no proof ran")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
