#!/usr/bin/env bash
set -u

cd "$(dirname "$0")/../.."
export TMPDIR=${TMPDIR:-/tmp}
failures=0

for tool in verilator slang yosys; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool is not on PATH"
    failures=$((failures + 1))
  fi
done
[ "$failures" -eq 0 ] || exit 1

# Each tool elaborates a block's top with one override, or none for the default build.
# Yosys runs without -q because -q also hides the diagnostics of read_slang.
elaborate() {
  local tool=$1 list=$2 top=$3 override=$4
  case $tool in
    verilator)
      verilator --lint-only -Wall -Irtl -f "$list" --top-module "$top" ${override:+-G$override}
      ;;
    slang)
      slang --quiet --top "$top" -f "$list" ${override:+-G $override}
      ;;
    yosys)
      yosys -p "read_slang -D SYNTHESIS -f $list --top $top ${override:+-G $override}"
      ;;
  esac
}

# One block: its file list, its top and its bad sizes with the expected message
check_block() {
  local list=$1 top=$2
  shift 2
  local tool output entry override message

  for tool in verilator slang yosys; do
    if output=$(elaborate "$tool" "$list" "$top" "" 2>&1); then
      echo "PASS: $tool accepts the default build of $top"
    else
      echo "FAIL: $tool rejects the default build of $top"
      echo "$output" | grep -iE "error|fatal" | head -20
      failures=$((failures + 1))
    fi
  done

  for entry in "$@"; do
    override=${entry%%|*}
    message=${entry#*|}
    for tool in verilator slang yosys; do
      if output=$(elaborate "$tool" "$list" "$top" "$override" 2>&1); then
        echo "FAIL: $tool accepts $override for $top"
        failures=$((failures + 1))
      elif ! grep -qF "$message" <<<"$output"; then
        echo "FAIL: $tool rejects $override for $top without the expected message"
        echo "$output" | grep -iE "error|fatal" | head -20
        failures=$((failures + 1))
      else
        echo "PASS: $tool rejects $override for $top"
      fi
    done
  done
}

# BAD SIZES
check_block rtl/prg.f prg_top \
  "ACCOUNTS=3|ACCOUNTS is 3 but must be a power of two from 4 to 64" \
  "ACCOUNTS=128|ACCOUNTS is 128 but must be a power of two from 4 to 64" \
  "INSTRUMENTS=8192|INSTRUMENTS is 8192 but must be a power of two from 256 to 4096" \
  "OPEN_ORDERS=1000|OPEN_ORDERS is 1000 but must be a power of two from 512 to 8192"

check_block rtl/prg_oe.f prg_oe_top \
  "CONNECTIONS=2|CONNECTIONS is 2 but must be a power of two from 4 to 32" \
  "CONNECTIONS=12|CONNECTIONS is 12 but must be a power of two from 4 to 32" \
  "SEND_BUFFER=1024|SEND_BUFFER is 1024 but must be a power of two from 2048 to 16384" \
  "SEND_BUFFER=32768|SEND_BUFFER is 32768 but must be a power of two from 2048 to 16384"

if [ "$failures" -ne 0 ]; then
  echo "$failures parameter check(s) failed"
  exit 1
fi
