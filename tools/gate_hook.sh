#!/usr/bin/env bash
# Gate-level tests on Poppy
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
netlist=$(realpath -m "${GATE_NETLIST:-$root/build/synth/sqb_top.v}")
top=${GATE_TOP:-sqb_top}
test_dir=$root/${GATE_TEST_DIR:-dv/tests/top}
default_cases='test_host.register_reset_values test_host.bad_descriptors test_gate.network_end_to_end'
cases=${GATE_CASES:-$default_cases}
seed=${GATE_SEED:-1}
limit=${GATE_TIMEOUT:-3600}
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
echo "gate: $(basename "$netlist") (top $top) with $(($(wc -l < "$build_dir/sources.f") - 1)) model files"

# Select the modules and cases, all in one simulator run
modules=$(for case in $cases; do echo "${case%%.*}"; done | awk '!seen[$0]++' | paste -sd, -)
filter="^($(echo $cases | sed 's/\./\\./g; s/ /|/g'))\$"
echo "$cases" | tr ' ' '\n' > "$build_dir/expected.txt"

# Set up cocotb
export PYTHONPATH="$test_dir:$root/dv:$root/dv/model:$root/dv/tb:$root/dv/tests/hdr${PYTHONPATH:+:$PYTHONPATH}"
export COCOTB_TEST_MODULES="$modules"
export COCOTB_TOPLEVEL=$top
export COCOTB_TEST_FILTER="$filter"
export COCOTB_RANDOM_SEED="$seed"
export COCOTB_RESULTS_FILE="$build_dir/results.xml"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
vpi_lib=$(cocotb-config --lib-name-path vpi icarus)

# Echo the testbench and regression lines of the log as they arrive
progress() {
  local line level
  local pattern='^ *([0-9.]+ns) +(INFO|WARNING|ERROR) +cocotb\.(tb|regression) +([^* ].*)$'
  while IFS= read -r line; do
    if [[ $line =~ $pattern ]]; then
      level=${BASH_REMATCH[2]}
      [[ $level == INFO ]] && level="" || level="$level "
      printf 'gate: %12s  %s%s\n' "${BASH_REMATCH[1]}" "$level" "${BASH_REMATCH[4]}"
    fi
  done
}

# Run from X with zero-delay cells, because no delays are annotated, and echo the test progress
echo "gate: running $(wc -l < "$build_dir/expected.txt") cases from $modules, log in $build_dir/sim.log"
start=$(date +%s)
cd "$build_dir"
set +e
timeout "$limit" poppy sim --timescale 1ns/1ps -nospecify -vpi "$vpi_lib" -f "$build_dir/sources.f" \
  --top "$top" --seed "$seed" 2>&1 | tee "$build_dir/sim.log" | progress
status=${PIPESTATUS[0]}
set -e
if [[ $status -eq 124 ]]; then
  echo "gate: the simulator ran past $limit s and was stopped"
fi
echo "gate: simulator exited $status after $(($(date +%s) - start)) s"

# Read the results, since a failed cocotb test still exits 0
python3 - "$build_dir/results.xml" "$build_dir/expected.txt" "$status" <<'EOF'
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

results, expected, status = Path(sys.argv[1]), Path(sys.argv[2]), int(sys.argv[3])
wanted = expected.read_text().split()
seen = {}
if results.exists():
    for case in ElementTree.parse(results).iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        seen[name] = ("FAIL" if bad else "pass", float(case.get("time", 0)))
else:
    print("gate: no results file")
passed = 0
for name in wanted:
    verdict, seconds = seen.get(name, ("MISSING", 0.0))
    print(f"  {verdict} {name} ({seconds:.0f} s)")
    passed += verdict == "pass"
extra = sorted(set(seen) - set(wanted))
for name in extra:
    print(f"  UNEXPECTED {name}")
print(f"gate: {passed} of {len(wanted)} cases passed, simulator status {status}")
sys.exit(0 if passed == len(wanted) and not extra and status == 0 else 1)
EOF
