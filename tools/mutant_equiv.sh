#!/usr/bin/env bash
# usage: [RESET=NAME [RESET_CYCLES=N]] tools/mutant_equiv.sh WORK TOP GOLDEN.f MUTANT.f
# Exits 0 only when the mutated RTL of MUTANT.f is proved equal to GOLDEN.f at the ports of TOP.
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 WORK TOP GOLDEN.f MUTANT.f" >&2
  exit 2
fi

work=$(realpath "$1")
top=$2
golden=$(realpath "$3")
mutant=$(realpath "$4")

gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
lib_dir=${ASAP7_LIB_DIR:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

# the RAM wrapper's macros come last, because the first file sets the time unit
models=$(cd "$(dirname "$0")/../rtl/sim" && pwd)
for model in "$models"/fake*.v; do
  libs+=("$lib_dir/$(basename "$model" .v).lib")
done

# the checker takes its inputs from a folder below the one it runs in
mkdir -p "$work/in"
cd "$work"
rm -rf in/ref.v in/ref.v.boxes in/net.v in/stages

lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done

"$gatesyn" ref --top "$top" "${lib_args[@]}" -o in/ref.v --findings in/ref.findings -f "$golden"
"$gatesyn" --top "$top" "${lib_args[@]}" --threads "${THREADS:-2}" --same-polarity \
  --stages in/stages -o in/net.v -f "$mutant"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]::${#libs[@]}-1}"
  printf "'%s']\n" "${libs[-1]}"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  if [ -n "${RESET:-}" ]; then
    echo "reset: {$RESET: 0}"
    echo "reset_cycles: ${RESET_CYCLES:-1}"
  fi
  echo "budget_wall_s: ${BUDGET_SECONDS:-1800}"
} > job.yaml

exec "$eqcheck" --config job.yaml
