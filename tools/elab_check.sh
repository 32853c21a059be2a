#!/usr/bin/env bash
# usage: tools/elab_check.sh FILELIST NUM_CHAINS
# The synthesis lint of one build, as make elab runs it: no latch, combinational loop,
# undriven or multiply driven net, and a design that elaborates at all.
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 FILELIST NUM_CHAINS" >&2
  exit 2
fi

args=()
for model in rtl/sim/*.v; do
  args+=(--ours "$model")
done
for macro in rtl/sim/fake*.v; do
  args+=(--blackbox "$(basename "$macro" .v)")
done

exec "${GATESYN:-gatesyn}" lint --top gd_top --rules chip --no-latches "${args[@]}" \
  "+define+GD_NUM_CHAINS=$2" -f "$1"
