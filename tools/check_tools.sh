#!/usr/bin/env bash
# usage: tools/check_tools.sh
# Fails on the first tool of the flow that is not on PATH, because a step whose tool is
# missing must fail rather than be skipped.
set -euo pipefail

for tool in make poppy gatesyn eqcheck verilator verilator_coverage slang sby yosys \
  verible-verilog-format; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done
