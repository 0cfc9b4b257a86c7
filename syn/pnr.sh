#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/pnr}
mkdir -p "$build"
build=$(cd "$build" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is a long path.
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

# The layout runs at the small size, because the default build is past the cell count that
# routes here in a working day.
make -C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/flow" \
  NUM_CORES="${NUM_CORES:-4}" PRG_ACCOUNTS=4 PRG_INSTRUMENTS=256 PRG_OPEN_ORDERS=512 finish
