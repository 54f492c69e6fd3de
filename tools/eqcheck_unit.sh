#!/usr/bin/env bash
# Equivalence of one routed design unit to its RTL
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
unit=${1:?usage: eqcheck_unit.sh UNIT [RESULTS_DIR]}
results=$(realpath "${2:-$root/build/pnr/results/asap7/sqb_${unit}_flat/base}")
top=sqb_${unit}_flat
netlist=$results/6_final.v
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Keep the inputs one folder below the working folder, because eqcheck refuses them beside it
work=$(realpath -m "${EQCHECK_DIR:-$root/build/eqcheck}/$unit")
rm -rf "$work"
mkdir -p "$work/in"
cd "$work"
echo "eqcheck: $unit, netlist $netlist"

# Write the reference from the unit's sources, with the macros as library cells. An HDR or
# encoder unit takes its block's list without the block's top, as the layout config does.
sources=()
block=${unit%%_*}
if [[ $block == hdr || $block == enc ]]; then
  while read -r line; do
    [[ -n "$line" && $line != */sqb_${block}_top.sv ]] && sources+=("$line")
  done < <(python3 "$root/dv/flist.py" "$root/rtl/sqb_${block}_default.f")
else
  while read -r line; do
    [[ -n "$line" ]] && sources+=("$root/$line")
  done < <(cat "$root/rtl/common.f" "$root"/rtl/"$unit"/*.f)
fi
sources+=("$root/syn/$top.sv")
macros=("$lib_dir/fakeram7_64x256.lib" "$lib_dir/fakeram7_2048x39.lib" "$lib_dir/fakeregfile_64x64.lib")
[[ $block == hdr || $block == enc ]] && macros+=("$lib_dir/fakeram7_256x256.lib")
macro_options=()
for macro in "${macros[@]}"; do
  macro_options+=(--lib "$macro")
done
echo "eqcheck: writing the reference from ${#sources[@]} sources"
gatesyn ref --top "$top" "${macro_options[@]}" --findings in/ref.found -o in/ref.v "${sources[@]}" \
  > ref.log 2>&1 || { tail -20 ref.log; exit 1; }
if grep -qE '^(z|latch|stop) ' in/ref.found; then
  echo "eqcheck: the reference cannot be proved as written:"
  grep -E '^(z|latch|stop) ' in/ref.found
  exit 1
fi

# Copy the netlist and the slow-corner libraries in
cp "$netlist" in/net.v
libraries=()
for group in AO INVBUF OA SIMPLE; do
  zcat "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz > "in/${group}.lib"
  libraries+=("in/${group}.lib")
done
cp "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib in/SEQ.lib
libraries+=(in/SEQ.lib)
for macro in "${macros[@]}"; do
  cp "$macro" in/
  libraries+=("in/$(basename "$macro")")
done

# Rebuild the unit's synthesis stages as hints for the search, if they give the routed design's netlist
stage_home=$work/synth
mkdir -p "$stage_home"/{results,reports,logs}/asap7/"$top"/base
hints=""
if make --no-print-directory -C "$stage_home" -f "$FLOW_HOME/Makefile" WORK_HOME="$stage_home" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" DESIGN_NAME="$top" PNR_TOOL=laypnr \
    SYNTH_GATESYN_STAGES="$work/in/st" --eval="eqcheck-stages: ; gatesyn --orfs -o $stage_home/$top.v" \
    eqcheck-stages > synth.log 2>&1 && cmp -s "$stage_home/$top.v" "$results/1_2_yosys.v"; then
  hints=in/st
  echo "eqcheck: synthesis stages rebuilt as hints"
else
  echo "eqcheck: no hints, because synthesis no longer gives the routed design's netlist"
fi

# Drop tap and fill cells, which have no function, if the netlist holds any
physical=$(grep -oE '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*' in/net.v | sort -u | tr -d ' ' | paste -sd, || true)

# Write the job for one treatment of the reference's x values
write_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v']"
    echo "  - ['in/net.v']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(printf "'%s', " "${libraries[@]}" | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: $1"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    [[ -n "$physical" ]] && echo "ignored_cells: [${physical}]"
    [[ -n "$hints" ]] && echo "hints: ['$hints']"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: $2"
    echo "threads: ${EQCHECK_THREADS:-4}"
  } > job.yaml
}

# Prove with every x of the reference free; only exit 0 is a pass
prove() {
  write_job "$1" "$2"
  echo "eqcheck: proving the netlist against the reference (golden_x: $1)"
  start=$(date +%s)
  status=0
  eqcheck --config job.yaml > run.log 2>&1 || status=$?
  grep -h "Verdict" run.log || tail -5 run.log
  echo "eqcheck: $unit exit $status after $(($(date +%s) - start)) s"
}

# Name the x values of the reference (a select without a match, an index out of range). They stay
# free: the netlist must agree whatever each one holds, so a pass shows that none reaches a compared
# point. dont_care, which would let an x take whichever value serves, is never used.
x_findings=$(grep -E '^(x|undriven|full_case|parallel_case) ' in/ref.found || true)
if [[ -n "$x_findings" ]]; then
  echo "eqcheck: the reference holds x values, proved with each one free:"
  echo "$x_findings" | sed 's/^/  /'
fi
prove free "${EQCHECK_BUDGET_S:-1800}"
exit "$status"
