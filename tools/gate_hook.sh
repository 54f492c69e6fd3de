#!/usr/bin/env bash
# Gate-level run of one top-level test on Poppy
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
netlist=$(realpath -m "${GATE_NETLIST:-$root/build/synth/sqb_top.v}")
tests=$(realpath "${GATE_TESTS:-$root/dv/tests/top/test_host.py}")
cases=${GATE_CASES:-'\.(register_reset_values|bad_descriptors)$'}
seed=${GATE_SEED:-1}
build_dir=${GATE_BUILD_DIR:-$root/build/gate}
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

if [[ ! -f "$netlist" ]]; then
  echo "gate: no netlist at $netlist (run make synth first)"
  exit 1
fi
newer=$(find "$root/rtl" -name '*.sv' -newer "$netlist" | head -3)
if [[ -n "$newer" ]]; then
  echo "gate: the netlist is older than the RTL (run make synth first):"
  echo "$newer"
  exit 1
fi

# List the netlist, the cell models and the macro models
rm -rf "$build_dir"
mkdir -p "$build_dir"
{
  echo "$netlist"
  ls "$cell_dir"/*RVT*.v "$cell_dir"/empty.v
  ls "$root"/rtl/common/macro_models/*.sv
} > "$build_dir/sources.f"
echo "gate: $(basename "$netlist") with $(($(wc -l < "$build_dir/sources.f") - 1)) model files"

# Set up cocotb for the test module
module=$(basename "$tests" .py)
export PYTHONPATH="$(dirname "$tests"):$root/dv:$root/dv/model:$root/dv/tb${PYTHONPATH:+:$PYTHONPATH}"
export COCOTB_TEST_MODULES="$module"
export COCOTB_TOPLEVEL=sqb_top
export COCOTB_TEST_FILTER="$cases"
export COCOTB_RANDOM_SEED="$seed"
export COCOTB_RESULTS_FILE="$build_dir/results.xml"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
vpi_lib=$(cocotb-config --lib-name-path vpi icarus)

# Run from X with zero-delay cells, because no delays are annotated
echo "gate: running $module ($cases), log in $build_dir/sim.log"
start=$(date +%s)
cd "$build_dir"
status=0
poppy sim --timescale 1ns/1ps -nospecify -vpi "$vpi_lib" -f "$build_dir/sources.f" \
  --top sqb_top --seed "$seed" > "$build_dir/sim.log" 2>&1 || status=$?
echo "gate: simulator exited $status after $(($(date +%s) - start)) s"

# Read the results, since a failed cocotb test still exits 0
python3 - "$build_dir/results.xml" "$status" <<'EOF'
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

results, status = Path(sys.argv[1]), int(sys.argv[2])
if not results.exists():
    print("gate: no results file")
    sys.exit(1)
passed = failed = 0
for case in ElementTree.parse(results).iter("testcase"):
    if case.find("skipped") is not None:
        continue
    bad = case.find("failure") is not None or case.find("error") is not None
    print(f"  {'FAIL' if bad else 'pass'} {case.get('name')} ({float(case.get('time', 0)):.0f} s)")
    failed += bad
    passed += not bad
if status != 0 and failed == 0:
    failed = 1
print(f"gate: {passed} passed, {failed} failed")
sys.exit(1 if failed or passed == 0 else 0)
EOF
