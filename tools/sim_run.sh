#!/usr/bin/env bash
# usage: tools/sim_run.sh FILELIST TOP SEED [ARGS...]
# Compiles and runs one test in the simulator with assertions on. ARGS are passed on
# (plusargs, +define+NAME=VALUE, -GNAME=VALUE), except random-start=MODULE, which starts
# every instance of MODULE from a random state drawn from the seed.
# SIM_THREADS (1 unless set) caps the threads of the build and of the run. Poppy takes about
# four by default, which costs more CPU time than it saves once the pools fill every core.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST TOP SEED [ARGS...]" >&2
  exit 2
fi

filelist=$1
top=$2
seed=$3
shift 3

args=()
for arg in "$@"; do
  case $arg in
    random-start=*) args+=("--two-state=random:$seed" --two-state-module "${arg#random-start=}") ;;
    *) args+=("$arg") ;;
  esac
done

threads=${SIM_THREADS:-1}
exec "${POPPY:-poppy}" sim -f "$filelist" --top "$top" --seed "$seed" --threads "$threads" \
  --build-threads "$threads" "${args[@]}"
