#!/usr/bin/env bash
# usage: tools/verilator_run.sh FILELIST TOP SEED [ARGS...]
# Runs one test on the Verilator build of FILELIST in VERILATOR_WORK (make loop64 SIM=verilator
# builds it), with assertions on. ARGS are plusargs of the run. A define or parameter is refused,
# because it would need a build of its own.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST TOP SEED [ARGS...]" >&2
  exit 2
fi

filelist=$1
top=$2
seed=$3
shift 3

sim=${VERILATOR_WORK:-build/verilator}/$(basename "$filelist" .f)/sim
if [ ! -x "$sim" ]; then
  echo "$0: no build $sim" >&2
  exit 2
fi
if ! grep -q -- "--top-module $top " "${sim%/sim}.log"; then
  echo "$0: $sim is not a build of $top" >&2
  exit 2
fi

for arg in "$@"; do
  case $arg in
    +define+* | +incdir+* | -G* | random-start=*)
      echo "$0: $arg needs a build of its own" >&2
      exit 2
      ;;
  esac
done

exec "$sim" "+verilator+seed+$seed" +verilator+error+limit+100 +verilator+quiet "$@"
