#!/bin/sh
# Unit layout through the OpenROAD flow
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
OUT_BASE=${OUT:-$ROOT/build/pnr}
NUM_CORES=${NUM_CORES:-4}
TARGET=${PNR_TARGET:-finish}

UNITS=$*
[ -n "$UNITS" ] || { echo "pnr: no units given"; exit 1; }
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow directory}"

# Give abc a plain terminal and the system temporary folder
case ${TERM:-dumb} in dumb) TERM=xterm ;; esac
export TERM TMPDIR=/tmp

failed=0
for unit in $UNITS; do
  config=$ROOT/syn/pnr/$unit/config.mk
  work=$OUT_BASE/$unit
  if [ ! -f "$config" ]; then
    echo "pnr: $unit has no config.mk"
    failed=1
    continue
  fi

  # Run the whole flow from a clean folder
  echo "pnr: $unit flow to $TARGET, log in $work/flow.log"
  rm -rf "$work"
  mkdir -p "$work"
  start=$(date +%s)
  make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" NUM_CORES="$NUM_CORES" "$TARGET" \
    >"$work/flow.log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$work/flow.status"
  if [ $rc -ne 0 ]; then
    echo "pnr: $unit flow FAILED (exit $rc)"
    tail -5 "$work/flow.log" | sed 's/^/  /'
    failed=1
  else
    echo "pnr: $unit flow done in $(($(date +%s) - start)) s"
  fi
done
exit $failed
