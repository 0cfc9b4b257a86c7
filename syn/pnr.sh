#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/pnr}
size=${2:-small}
target=${3:-finish}
mkdir -p "$build"
build=$(cd "$build" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is a long path.
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

# SIZES
# The full layout runs at the small size, because the default build is past the cell count
# that routes here in a working day. The default build is taken through placement only.
case $size in
  small) sizes=(PRG_ACCOUNTS=4 PRG_INSTRUMENTS=256 PRG_OPEN_ORDERS=512) ;;
  default)
    sizes=(PRG_ACCOUNTS=16 PRG_INSTRUMENTS=1024 PRG_OPEN_ORDERS=4096
      MACRO_PLACEMENT_TCL="$root/syn/macro_grid.tcl")
    ;;
  *)
    echo "unknown size $size, expected small or default"
    exit 1
    ;;
esac

make -C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/flow" \
  NUM_CORES="${NUM_CORES:-4}" "${sizes[@]}" "$target" "${@:4}"
