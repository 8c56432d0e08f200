#!/usr/bin/env bash
# Layout flow of each unit of a block: synthesis, place and route, equivalence of the routed netlist
# Usage: tools/pnr.sh BLOCK BUILD_DIR [UNIT ..]   (BLOCK gft_toe or gft_feed; all units of
# syn/pnr/BLOCK.units by default). NUM_CORES sets the threads of each step, SYNTH_THREADS those of
# synthesis alone.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
block="$1"
build="$(mkdir -p "$2" && cd "$2" && pwd)"
shift 2
units_file="$root/syn/pnr/$block.units"
budgets_file="$root/syn/pnr/${block}_budgets.tcl"
[[ -f "$units_file" && -f "$root/rtl/$block.f" ]] || { echo "unknown block $block"; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts}"
cores="${NUM_CORES:-$(nproc)}"
synth_threads="${SYNTH_THREADS:-$cores}"
platform="$FLOW_HOME/platforms/asap7"
lib_dir="$platform/lib/NLDM"

cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macros=(fakeram7_256x256 fakeregfile_128x64)
# Macros last, because the first library sets the time unit
slow_libs=("${cell_libs[@]}")
for macro in "${macros[@]}"; do slow_libs+=("$lib_dir/$macro.lib"); done
fast_libs=()
for lib in "${cell_libs[@]}"; do fast_libs+=("${lib/_SS_/_FF_}"); done
for macro in "${macros[@]}"; do fast_libs+=("$lib_dir/$macro.lib"); done
dont_use=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

# Each line of the unit list names a unit, then its module (module=, the name by default), its
# instance in the block (instance=, for a module used more than once), parameters of the unit's
# synthesis (-GNAME=VALUE) and flow variables of its own (VAR=value)
declare -A unit_module unit_params unit_settings
all_units=()
while read -r name words; do
  all_units+=("$name")
  unit_module[$name]="$name"
  unit_params[$name]=""
  unit_settings[$name]=""
  for word in $words; do
    case "$word" in
      module=*) unit_module[$name]="${word#module=}" ;;
      instance=*) ;;
      -G*) unit_params[$name]+=" $word" ;;
      *=*) unit_settings[$name]+=" $word" ;;
      *) echo "$units_file: unit $name: unknown word $word"; exit 1 ;;
    esac
  done
done < <(sed -e 's/#.*//' -e '/^\s*$/d' "$units_file")
if (($#)); then
  units=("$@")
  for unit in "${units[@]}"; do
    [[ -n "${unit_module[$unit]:-}" ]] || { echo "$unit is no unit of $units_file"; exit 1; }
  done
else
  units=("${all_units[@]}")
fi
mapfile -t sources < <(python3 -c "import sys; sys.path.insert(0, sys.argv[1]); import run_tests; print(\"\\n\".join(run_tests.read_file_list(sys.argv[2])))" "$root/dv" "$root/rtl/$block.f")

lib_args=()
for lib in "${slow_libs[@]}"; do lib_args+=(--lib "$lib"); done
# The reference keeps the macros as black boxes, their ports read from our models
box_args=()
for macro in "${macros[@]}"; do box_args+=(--blackbox "$macro"); done
macro_models=()
for macro in "${macros[@]}"; do macro_models+=("$root/rtl/common/models/$macro.sv"); done
dont_use_args=()
for pattern in "${dont_use[@]}"; do dont_use_args+=(--dont-use "$pattern"); done

for unit in "${units[@]}"; do
  module="${unit_module[$unit]}"
  read -r -a params <<< "${unit_params[$unit]}"
  work="$build/$unit"
  rm -rf "$work"
  mkdir -p "$work/eq/in"
  echo "== $unit"
  started=$SECONDS

  # Synthesis at the slow corner
  if ! PNR_UNIT="$unit" PNR_BUDGETS="$budgets_file" gatesyn --top "$module" "${params[@]}" "${lib_args[@]}" --threads "$synth_threads" "${dont_use_args[@]}" \
    --sdc "$root/syn/pnr/unit.sdc" --same-polarity -o "$work/$unit.v" "${sources[@]}" \
    > "$work/synth.log" 2>&1; then
    echo "synthesis failed" > "$work/flow.status"
    echo "no routed netlist" > "$work/eq/status"
    continue
  fi

  # Place and route through the stock flow
  read -r -a settings <<< "${unit_settings[$unit]:-}"
  set +e
  make -f "$FLOW_HOME/Makefile" "${settings[@]}" DESIGN_CONFIG="$root/syn/pnr/config.mk" UNIT="$unit" \
    PNR_MODULE="$module" PNR_BUDGETS="$budgets_file" PNR_ROOT="$root" \
    PNR_NETLIST="$work/$unit.v" PNR_SDC="$root/syn/pnr/unit.sdc" WORK_HOME="$work/flow" \
    NUM_CORES="$cores" OPENROAD_EXE=/usr/local/bin/laypnr > "$work/flow.log" 2>&1
  echo "$?" > "$work/flow.status"
  set -e

  # Worst setup and hold slack at each corner of the final database
  results="$work/flow/results/asap7/$unit/base"
  if [[ -f "$results/6_final.odb" ]]; then
    set +e
    CORNER_DB="$results/6_final.odb" CORNER_SDC="$results/6_final.sdc" CORNER_SPEF="$results/6_final.spef" \
      WC_LIBS="${slow_libs[*]}" BC_LIBS="${fast_libs[*]}" CORNER_OUT="$work/corners.txt" \
      /usr/local/bin/laypnr -exit -no_init -threads "$cores" -no_splash "$root/syn/pnr/corner_slacks.tcl" \
      > "$work/corners.log" 2>&1
    set -e
  fi

  # Routed netlist against the RTL
  routed="$work/flow/results/asap7/$unit/base/6_final.v"
  if [[ -f "$routed" ]]; then
    cp "$routed" "$work/eq/in/net.v"
    set +e
    gatesyn ref --top "$module" "${params[@]}" "${box_args[@]}" -o "$work/eq/in/ref.v" "${sources[@]}" "${macro_models[@]}" \
      > "$work/eq/ref.log" 2>&1
    ref_status=$?
    set -e
    # Cell libraries only: the macros are the reference's black boxes
    python3 - "$work/eq/job.yaml" "$module" "${cell_libs[@]}" <<'PY'
import sys
path, top, libs = sys.argv[1], sys.argv[2], sys.argv[3:]
quoted = ", ".join(f"'{lib}'" for lib in libs)
with open(path, "w") as job:
    job.write("input_paths:\n"
              "  - ['in/ref.v', 'in/ref.v.boxes']\n"
              "  - ['in/net.v', 'in/ref.v.boxes']\n"
              f"verilog_design1_top: {top}\n"
              f"verilog_design2_top: {top}\n"
              f"liberty_files: [{quoted}]\n"
              "mode: replace\n"
              "golden_x: free\n"
              "coarse_cells: true\n"
              "clock: ['clk']\n"
              "budget_wall_s: 1200\n"
              "report_json: 'report.json'\n")
PY
    if ((ref_status)); then
      echo "reference exit $ref_status" > "$work/eq/status"
    else
      set +e
      (cd "$work/eq" && eqcheck --config job.yaml > eqcheck.log 2>&1)
      echo "$?" > "$work/eq/status"
      set -e
    fi
  else
    echo "no routed netlist" > "$work/eq/status"
  fi
  echo "$((SECONDS - started))" > "$work/wall_s"
done

python3 "$root/syn/pnr/check_layout.py" "$build" "${units[@]}"
