#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/pnr}
size=${2:-small}
target=${3:-finish}
mkdir -p "$build"
build=$(cd "$build" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# The flow's own makefile has rules that only hold when it runs one step at a time (the floorplan
# SDC is made as a side product of the floorplan database), so it must not join the jobserver of
# a parallel make that lays out several units at once.
unset MAKEFLAGS MFLAGS

# Yosys's abc hangs when TERM is unset or dumb or TMPDIR is a long path.
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

# SIZES
# The layout runs at the small size, one unit at a time (PRG_UNIT among the extra arguments),
# because even the small build is past the cell count that routes in 23 GB. The default build
# is taken through placement only.
case $size in
  small) sizes=(PRG_ACCOUNTS=4 PRG_INSTRUMENTS=256 PRG_OPEN_ORDERS=512) ;;
  default)
    # The floorplan's timing repair works on wire-load estimates, in which the ledger's
    # address and strobe nets (384 macros each, not yet buffered) miss by 4.5 ns. It made no
    # progress in 40 minutes there, so the default build skips it and leaves buffering to
    # the placement stage.
    sizes=(PRG_ACCOUNTS=16 PRG_INSTRUMENTS=1024 PRG_OPEN_ORDERS=4096
      MACRO_PLACEMENT_TCL="$root/syn/macro_grid.tcl" REMOVE_ABC_BUFFERS=1)
    ;;
  *)
    echo "unknown size $size, expected small or default"
    exit 1
    ;;
esac

make -C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/flow" \
  NUM_CORES="${NUM_CORES:-4}" "${sizes[@]}" "$target" "${@:4}"
