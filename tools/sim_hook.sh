#!/usr/bin/env bash
# Default simulator hook for dv/run.py
set -euo pipefail

cd "$SIM_BUILD_DIR"
vpi_lib=$(cocotb-config --lib-name-path vpi icarus)
export COCOTB_TEST_MODULES="$SIM_MODULE"
export COCOTB_TOPLEVEL="$SIM_TOP"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export COCOTB_RESULTS_FILE="$SIM_BUILD_DIR/results.xml"

options=(sim --timescale 1ns/1ps -vpi "$vpi_lib" -f "$SIM_SOURCES" --top "$SIM_TOP" --seed "$SIM_SEED")
if [[ -n "${SIM_RANDOM_INIT:-}" ]]; then
  options+=(--two-state=random:"$SIM_SEED" --two-state-module "$SIM_RANDOM_INIT")
fi

# Run the simulation; a failed cocotb test still exits 0, so dv/run.py reads results.xml
set +e
poppy "${options[@]}" 2>&1 | tee "$SIM_BUILD_DIR/poppy.log"
status=${PIPESTATUS[0]}
set -e

# Fail the run on a concurrent assertion, which Poppy only logs as ProcAssertFail
failures=$(grep -c "\[ProcAssertFail\]" "$SIM_BUILD_DIR/poppy.log" || true)
if [[ "$failures" != "0" ]]; then
  echo "sim_hook: $failures concurrent assertion failures"

  # Name each failing assertion once, so that a script can compare two runs
  grep -A1 "\[ProcAssertFail\]" "$SIM_BUILD_DIR/poppy.log" |
    sed -n 's/.*Scope: *\([^ ]*\).*/sim_hook: assertion failed: \1/p' | sort -u
  exit 1
fi
exit "$status"
