#!/usr/bin/env bash
# usage: tools/sim_run.sh FILELIST TOP SEED [ARGS...]
# Compiles and runs one test in the simulator with assertions on. ARGS are passed on
# (plusargs, +define+NAME=VALUE, -GNAME=VALUE), except random-start=MODULE, which starts
# every instance of MODULE from a random state drawn from the seed.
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

exec "${POPPY:-poppy}" sim -f "$filelist" --top "$top" --seed "$seed" "${args[@]}"
