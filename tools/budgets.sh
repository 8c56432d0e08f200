#!/usr/bin/env bash
# Port budgets of the layout units: a block synthesized with its units kept, timed at their ports
# Usage: tools/budgets.sh BLOCK BUILD_DIR [OUT]   (BLOCK gft_toe or gft_feed; writes OUT,
# syn/pnr/BLOCK_budgets.tcl by default). NUM_CORES sets the threads of synthesis.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
block="$1"
build="$(mkdir -p "$2" && cd "$2" && pwd)"
out="$(realpath -m "${3:-$root/syn/pnr/${block}_budgets.tcl}")"
units="syn/pnr/$block.units"
sdc="syn/$block.sdc"
[[ -f "$root/$units" && -f "$root/$sdc" ]] || { echo "unknown block $block"; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}"
cores="${NUM_CORES:-$(nproc)}"
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"

# Macros last, because the first library sets the time unit
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_256x256.lib"
  "$lib_dir/fakeregfile_128x64.lib"
)

cd "$root"
echo "synthesis with the units kept, log in $build/synth.log"
gatesyn tools/budgets.tcl "$block" "rtl/$block.f" "$sdc" "$units" "$build" "$cores" \
  '*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*' "${libs[@]}" > "$build/synth.log" 2>&1

echo "times at the unit ports, log in $build/times.log"
BUDGET_NETLIST="$build/$block.v" BUDGET_TOP="$block" BUDGET_SDC="$sdc" \
  BUDGET_UNITS="$units" BUDGET_LIBS="${libs[*]}" BUDGET_OUT="$build/port_times.txt" \
  sta -no_splash -exit syn/pnr/port_times.tcl > "$build/times.log" 2>&1

python3 syn/pnr/budgets.py "$build/port_times.txt" "$out" "$block"
