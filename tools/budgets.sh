#!/usr/bin/env bash
# Port budgets of the layout units: the engine synthesized with its units kept, timed at their ports
# Usage: tools/budgets.sh BUILD_DIR [OUT]   (writes OUT, syn/pnr/budgets.tcl by default)
# NUM_CORES sets the threads of synthesis.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
out="$(realpath -m "${2:-$root/syn/pnr/budgets.tcl}")"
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
gatesyn tools/budgets.tcl gft_toe rtl/gft_toe.f syn/gft_toe.sdc syn/pnr/units.txt "$build" "$cores" \
  '*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*' "${libs[@]}" > "$build/synth.log" 2>&1

echo "times at the unit ports, log in $build/times.log"
BUDGET_NETLIST="$build/gft_toe.v" BUDGET_TOP=gft_toe BUDGET_SDC=syn/gft_toe.sdc \
  BUDGET_UNITS=syn/pnr/units.txt BUDGET_LIBS="${libs[*]}" BUDGET_OUT="$build/port_times.txt" \
  sta -no_splash -exit syn/pnr/port_times.tcl > "$build/times.log" 2>&1

python3 syn/pnr/budgets.py "$build/port_times.txt" "$out"
