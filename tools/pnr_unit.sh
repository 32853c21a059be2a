#!/usr/bin/env bash
# usage: tools/pnr_unit.sh WORK UNIT FILELIST STEP..
# Steps: synth (gatesyn, with stages for the checker), layout (the stock flow on laypnr from
# that netlist), report (the flow's final report stage again, on a routed unit), abstract (the
# flow's LEF and timing models of the routed unit), equiv (eqcheck of the routed netlist
# against the RTL). Run from the top of the sources;
# NUM_CHAINS, CORES, SYNTH_LIBS, SYNTH_DONT_USE, PARAMS, BLOCKS, SHARED_BLOCKS, BASE_VARIANT
# and KEEP_CHECKPOINTS come from tools/pnr.mk. The units of BLOCKS stay black boxes and are
# placed from their abstracts under WORK, those of SHARED_BLOCKS from the abstracts of the build
# BASE_VARIANT beside it.
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 WORK UNIT FILELIST STEP.." >&2
  exit 2
fi

work=$(realpath -m "$1")
unit=$2
filelist=$3
shift 3

sources=$(pwd)
gatesyn=${GATESYN:-gatesyn}
laypnr=${LAYPNR:-$(command -v laypnr)}
eqcheck=${EQCHECK:-eqcheck}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
variant=$(basename "$work")
chains=${NUM_CHAINS:-4}
cores=${CORES:-2}
read -r -a libs <<< "${SYNTH_LIBS:?SYNTH_LIBS is not set}"
read -r -a dont_use <<< "${SYNTH_DONT_USE:-}"
read -r -a params <<< "${PARAMS:-}"
read -r -a blocks <<< "${BLOCKS:-}"
read -r -a shared <<< "${SHARED_BLOCKS:-}"
base_variant=${BASE_VARIANT:-$variant}
# the flow's own BLOCKS would build the blocks again
unset BLOCKS

unit_dir=$work/$unit
netlist=$unit_dir/synth/$unit.v
results=$unit_dir/flow/results/asap7/$unit/$variant

block_result() {
  local from=$variant
  if [[ " ${shared[*]} " == *" $1 "* ]]; then from=$base_variant; fi
  echo "$(dirname "$work")/$from/$1/flow/results/asap7/$1/$from/$2"
}

lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
design_args=(--top "$unit" -D "GD_NUM_CHAINS=$chains" -f "$filelist")
for param in "${params[@]}"; do design_args+=(-G "$param"); done
for block in "${blocks[@]}"; do design_args+=(--blackbox "$block"); done

# timing models of the blocks, last because the first library sets the time unit
block_lib_args=()
for block in "${blocks[@]}"; do
  block_lib_args+=(--lib "$(block_result "$block" "${block}_WC.lib")")
done

run_synth() {
  local dir=$unit_dir/synth
  rm -rf "$dir"
  mkdir -p "$dir"
  local use_args=()
  for pattern in "${dont_use[@]}"; do use_args+=(--dont-use "$pattern"); done
  local block
  for block in "${blocks[@]}"; do
    for view in "$block.lef" "${block}_WC.lib" "${block}_BC.lib" 6_final.gds; do
      if [ ! -f "$(block_result "$block" "$view")" ]; then
        echo "$0: $unit: no $view of block $block" >&2
        return 1
      fi
    done
  done
  TMPDIR=/tmp "$gatesyn" "${design_args[@]}" "${lib_args[@]}" "${block_lib_args[@]}" \
    "${use_args[@]}" --sdc syn/gd_top.sdc --same-polarity --threads "$cores" \
    --stages "$dir/stages" --stat "$dir/$unit.stat" -o "$netlist" > "$dir/$unit.log" 2>&1

  # A block was laid out with the parameters it has here, so its instances drop them, which
  # the layout reads as cells. An escaped instance name ends in a space of its own.
  for block in "${blocks[@]}"; do
    sed -i -E "s/^( *)$block #\(.*\) ([^ ]+ +\()$/\1$block \2/" "$netlist"
    if grep -qE "^ *$block #\(" "$netlist"; then
      echo "$0: $unit: parameters left on an instance of $block" >&2
      return 1
    fi
  done
}

# the stock flow on the unit's folder, the settings of syn/config.mk
flow_make() {
  local log=$1
  shift
  make -C "$unit_dir/flow" -f "$flow_home/Makefile" DESIGN_CONFIG="$sources/syn/config.mk" \
    FLOW_HOME="$flow_home" WORK_HOME="$unit_dir/flow" GD_UNIT="$unit" GD_VARIANT="$variant" \
    GD_NETLIST="$netlist" GD_BLOCKS="${blocks[*]}" GD_BLOCK_WORK="$(dirname "$work")" \
    GD_SHARED_BLOCKS="${shared[*]}" GD_BASE_VARIANT="$base_variant" \
    OPENROAD_EXE="$laypnr" NUM_CORES="$cores" \
    POST_FINAL_REPORT_TCL="$sources/tools/pnr_figures.tcl" "$@" > "$log" 2>&1
}

# The flow starts from the netlist: 1_2_yosys.v and its SDC are put in place by hand and
# named to make with -o, so that no stage before floorplan runs again.
run_layout() {
  rm -rf "$unit_dir/flow"
  mkdir -p "$results"
  cp "$netlist" "$results/1_2_yosys.v"
  cp syn/gd_layout.sdc "$results/1_2_yosys.sdc"
  flow_make "$unit_dir/flow.log" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish
}

# The final report stage alone, so that the figures follow a change of pnr_figures.tcl. The
# stage reads the fill checkpoint, which is rebuilt from 6_final where it was deleted (the
# stage only adds global connections and writes 6_final again).
run_report() {
  if [ ! -f "$results/6_1_fill.odb" ]; then
    cp "$results/6_final.odb" "$results/6_1_fill.odb"
    cp "$results/6_final.sdc" "$results/6_1_fill.sdc"
  fi
  flow_make "$unit_dir/report.log" do-6_report
}

run_abstract() {
  flow_make "$unit_dir/abstract.log" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" -o "$results/6_final.gds" \
    -o "$results/6_final.def" -o "$results/6_final.v" -o "$results/6_final.sdc" \
    generate_abstract

  # The supply pins of a part's abstract carry its whole grid, vias included. The power grid
  # step of the part above stopped on them with an internal error where it walked their
  # geometry, and was killed at 13 GB where it did not, so only the top stripes are kept.
  if [ -n "${SUPPLY_PIN_LAYER:-}" ]; then
    "${PYTHON:-python3}" syn/abstract_supply_pins.py "$results/$unit.lef" "$SUPPLY_PIN_LAYER" \
      >> "$unit_dir/abstract.log" 2>&1
  fi
}

# the checker takes its inputs from a folder below the one it runs in, and no links
run_equiv() {
  local dir=$unit_dir/equiv
  rm -rf "$dir"
  mkdir -p "$dir/in"
  "$gatesyn" ref "${design_args[@]}" "${lib_args[@]}" -o "$dir/in/ref.v" \
    --findings "$dir/in/ref.findings" > "$dir/ref.log" 2>&1
  cp "$results/6_final.v" "$dir/in/net.v"
  cp -r "$unit_dir/synth/stages" "$dir/in/stages"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    printf "'%s', " "${libs[@]::${#libs[@]}-1}"
    printf "'%s']\n" "${libs[-1]}"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "threads: $cores"
    echo "budget_wall_s: ${EQUIV_SECONDS:-1800}"
    echo "report_json: 'report.json'"
  } > "$dir/job.yaml"
  local status=0
  (cd "$dir" && "$eqcheck" --config job.yaml > equiv.log 2>&1) || status=$?
  echo "$status" > "$dir/exit"
  return "$status"
}

# Each step runs in a subshell that stops at its first failing command. Called on the left of
# || it would run with errexit off and pass whenever its last command does.
for step in "$@"; do
  start=$(date +%s)
  status=0
  case $step in
    synth | layout | report | abstract | equiv)
      set +e
      (
        set -e
        "run_$step"
      )
      status=$?
      set -e
      ;;
    *)
      echo "$0: unknown step $step" >&2
      exit 2
      ;;
  esac
  printf '%-6s %-10s %-6s %6d s  %s\n' "$variant" "$unit" "$step" $(($(date +%s) - start)) \
    "$([ $status -eq 0 ] && echo ok || echo "FAILED ($status)")"
  [ $status -eq 0 ] || exit 1
done

# Checkpoints that no later step reads take most of the disk of a layout. They go once every
# step and the figures of the unit pass, and stay for diagnosis otherwise.
if [ "${KEEP_CHECKPOINTS:-0}" != 1 ] && [ -d "$results" ] &&
  "${PYTHON:-python3}" syn/layout_report.py "$unit_dir/flow" > "$unit_dir/figures.log" 2>&1; then
  rm -f "$results"/[1-5]_*.odb "$results"/6_1_fill.odb "$results"/6_1_merged.gds \
    "$results"/route.guide
fi
