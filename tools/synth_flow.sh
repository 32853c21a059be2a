#!/usr/bin/env bash
# usage: tools/synth_flow.sh FILELIST OUT_PREFIX MODULE..
# Each MODULE is synthesized alone once, laypnr writes a Liberty timing model of its netlist,
# and gd_top is synthesized with every MODULE as a black box of that model, so that the
# paths across their borders are timed through the arcs of the modules' netlists. Run from
# the top of the sources; NUM_CHAINS, JOBS, SYNTH_LIBS and SYNTH_DONT_USE come from
# tools/flow.mk. The log of gd_top goes to standard error, those of the modules to
# OUT_PREFIX.MODULE.log and OUT_PREFIX.MODULE.model.log.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST OUT_PREFIX MODULE.." >&2
  exit 2
fi

filelist=$1
out=$2
shift 2

gatesyn=${GATESYN:-gatesyn}
laypnr=${LAYPNR:-laypnr}
chains=${NUM_CHAINS:?NUM_CHAINS is not set}
threads=${JOBS:-2}
read -r -a libs <<< "${SYNTH_LIBS:?SYNTH_LIBS is not set}"
read -r -a dont_use <<< "${SYNTH_DONT_USE:-}"
export TMPDIR=/tmp

common=(-f "$filelist" -sdc syn/gd_top.sdc -threads "$threads" -define "GD_NUM_CHAINS=$chains")
for lib in "${libs[@]}"; do common+=(-lib "$lib"); done
for pattern in "${dont_use[@]}"; do common+=(-dont_use "$pattern"); done

# modules and their models
top_args=()
for module in "$@"; do
  if ! "$gatesyn" tools/synth.tcl -top "$module" -out "$out.$module" "${common[@]}" \
      > "$out.$module.log" 2>&1; then
    tail -20 "$out.$module.log" >&2
    exit 1
  fi
  if ! GD_MODEL_LIBS="${libs[*]}" GD_MODEL_NETLIST="$out.$module.v" GD_MODEL_TOP="$module" \
      GD_MODEL_SDC=syn/gd_top.sdc GD_MODEL_OUT="$out.$module.lib" \
      "$laypnr" -exit -no_init -no_splash -threads "$threads" tools/synth_model.tcl \
      > "$out.$module.model.log" 2>&1; then
    tail -20 "$out.$module.model.log" >&2
    exit 1
  fi
  if [ ! -s "$out.$module.lib" ]; then
    echo "synth_flow.sh: no model of $module" >&2
    exit 1
  fi
  top_args+=(-lib "$out.$module.lib" -blackbox "$module")
done

# top with the modules as black boxes
"$gatesyn" tools/synth.tcl -top gd_top -out "$out" "${common[@]}" "${top_args[@]}"
