#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/synth}
# The gate unless the caller names another top and its timing script in syn/
unit=${2:-prg_top}
sta_script=${3:-sta.tcl}
mkdir -p "$build"
build=$(cd "$build" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is a long path.
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

flow=(make -C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/flow" NUM_CORES=2
  PRG_UNIT="$unit")
"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/$sta_script" RUN_LOG_NAME_STEM=sta

reports=$build/flow/reports/asap7/$unit/base
echo
grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$|fake|DFF" "$reports/synth_stat.txt"
echo
cat "$reports/sta_summary.rpt"

if grep -q "no path found" "$reports/sta_summary.rpt"; then
  echo "a path class matched no path, so its register names have changed"
  exit 1
fi

worst=$(awk '/^worst slack max/ {print $4}' "$reports/sta_summary.rpt")
if awk -v slack="$worst" 'BEGIN {exit !(slack < 0)}'; then
  echo "setup slack is negative at the slow corner"
  exit 1
fi
