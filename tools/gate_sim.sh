#!/usr/bin/env bash
# usage: tools/gate_sim.sh WORK NETLIST TESTBENCH TOP SEED [ARGS...]
# Runs a testbench (a file list or one source) on a gate netlist of gd_top in the simulator from unknown values, with
# the ASAP7 cell models and the macro models of rtl/sim, timing checks and paths off.
# Run from the top of the sources; exits as the simulator does.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 WORK NETLIST TESTBENCH TOP SEED [ARGS...]" >&2
  exit 2
fi

work=$(realpath -m "$1")
netlist=$(realpath "$2")
testbench=$3
top=$4
seed=$5
shift 5

cells=${ASAP7_CELL_MODELS:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell}
chains=${NUM_CHAINS:-4}
observers=${NUM_OBS:-1}
mkdir -p "$work"

# The testbench sets the parameters of gd_top, which the netlist does not carry, so a copy
# of the netlist takes them back with the values of the build.
sed "0,/^module gd_top *(/s//module gd_top #(\n    parameter NUM_CHAINS = $chains,\n    parameter NUM_OBS = $observers\n) (/" \
  "$netlist" > "$work/gd_top_netlist.v"
grep -q "parameter NUM_CHAINS = $chains" "$work/gd_top_netlist.v" || {
  echo "$0: no module gd_top in $netlist" >&2
  exit 2
}

{
  echo "+incdir+rtl"
  echo "+define+GD_NUM_CHAINS=$chains"
  echo "+define+GD_NUM_OBS=$observers"
  ls "$cells"/asap7sc7p5t_*_RVT_*.v
  echo "-f rtl/sim/models.f"
  echo "$work/gd_top_netlist.v"
  case $testbench in
    *.f) echo "-f $testbench" ;;
    *) echo "$testbench" ;;
  esac
} > "$work/gate.f"

exec "${POPPY:-poppy}" sim -f "$work/gate.f" --top "$top" --seed "$seed" -nospecify "$@"
