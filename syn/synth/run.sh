#!/bin/sh
# Unit synthesis and timing at the ASAP7 slow corner
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SCRIPTS=$ROOT/syn/synth
OUT_BASE=${OUT:-$ROOT/build/synth}
LIB_DIR=${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow directory}/platforms/asap7/lib/NLDM
TIMEOUT_OVERRIDE=${UNIT_TIMEOUT:-}
MEM_LIMIT_KB=${MEM_LIMIT_KB:-12000000}
ALL_UNITS="wp_ctrl wp_metrics wp_cond wp_interp wp_agc wp_timing_loop wp_eq wp_frame wp_sched wp_sbuf
  wp_sova wp_det wp_ldpc_dec wp_release wp_wenc wp_ldpc_enc wp_wout"
UNITS=${*:-$ALL_UNITS}

mkdir -p "$OUT_BASE/lib"

# Unpack the RVT slow-corner libraries. Each file is renamed into place, so a
# second run started on the same folder never truncates a library that a
# running synthesis still reads.
echo "synth: unpacking liberty files"
CELL_LIBS=""
for lib in SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122; do
  gunzip -c "$LIB_DIR/asap7sc7p5t_$lib.lib.gz" >"$OUT_BASE/lib/$lib.lib.$$" &&
    mv "$OUT_BASE/lib/$lib.lib.$$" "$OUT_BASE/lib/$lib.lib" || exit 1
  CELL_LIBS="$CELL_LIBS $OUT_BASE/lib/$lib.lib"
done
cp "$LIB_DIR/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$OUT_BASE/lib/SEQ.lib.$$" &&
  mv "$OUT_BASE/lib/SEQ.lib.$$" "$OUT_BASE/lib/SEQ_RVT_SS_nldm_220123.lib" || exit 1
MACRO_LIBS=""
for macro in fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
  cp "$LIB_DIR/$macro.lib" "$OUT_BASE/lib/$macro.lib.$$" &&
    mv "$OUT_BASE/lib/$macro.lib.$$" "$OUT_BASE/lib/$macro.lib" || exit 1
  MACRO_LIBS="$MACRO_LIBS $OUT_BASE/lib/$macro.lib"
done
WP_CELL_LIBS=${CELL_LIBS# }
WP_SEQ_LIB=$OUT_BASE/lib/SEQ_RVT_SS_nldm_220123.lib
WP_MACRO_LIBS=${MACRO_LIBS# }
WP_ROOT=$ROOT
export WP_CELL_LIBS WP_SEQ_LIB WP_MACRO_LIBS WP_ROOT

# Give abc a plain terminal and the system temporary folder, because it hangs
# under TERM=dumb or a long TMPDIR
case ${TERM:-dumb} in dumb) TERM=xterm ;; esac
export TERM
unset TMPDIR

# Name the last commit of a unit's sources, marked when the tree differs from it
unit_revision() {
  files=$(sed -n 's/^  *\([A-Za-z0-9_]*\).*/rtl\/\1.v/p' "$1/modules.txt" 2>/dev/null | sort -u |
    while read -r file; do [ -f "$ROOT/$file" ] && echo "$file"; done)
  [ -n "$files" ] || { echo unknown; return; }
  files="$files rtl/wp_defs.vh"
  rev=$(cd "$ROOT" && git log -1 --format=%h -- $files 2>/dev/null)
  if [ -n "$(cd "$ROOT" && git status --porcelain -- $files 2>/dev/null)" ]; then
    rev="$rev+"
  fi
  echo "${rev:-unknown}"
}

failed=0
for unit in $UNITS; do
  out=$OUT_BASE/$unit
  # Keep the hierarchy for a per-module cell breakdown, without timing
  if [ -n "${SYNTH_HIER:-}" ]; then
    out=$OUT_BASE/$unit.hier
  fi
  WP_KEEP_HIERARCHY=${SYNTH_HIER:-}
  export WP_KEEP_HIERARCHY
  if [ "${SYNTH_STEP:-all}" != sta ]; then
    rm -rf "$out"
  fi
  mkdir -p "$out"

  # Synthesize the detector array with its engines as ports
  WP_BLACK_BOXES=""
  if [ "$unit" = wp_det ]; then
    WP_BLACK_BOXES=wp_sova
  fi
  export WP_BLACK_BOXES WP_TOP=$unit WP_OUT=$out

  # Give the decoder three hours unless UNIT_TIMEOUT is set, because its
  # synthesis alone runs past the one-hour default
  UNIT_TIMEOUT=${TIMEOUT_OVERRIDE:-3600}
  if [ "$unit" = wp_ldpc_dec ] && [ -z "$TIMEOUT_OVERRIDE" ]; then
    UNIT_TIMEOUT=10800
  fi

  start=$(date +%s)
  if [ "${SYNTH_STEP:-all}" != sta ]; then
    echo "synth: $unit synthesis"
    (ulimit -v "$MEM_LIMIT_KB" && timeout "$UNIT_TIMEOUT" yosys -q -l "$out/yosys.log" -c "$SCRIPTS/synth.tcl") \
      >"$out/yosys.out" 2>&1
    rc=$?
    product=$out/$unit.v
    if [ -n "${SYNTH_HIER:-}" ]; then
      product=$out/coarse_stat.txt
    fi
    if [ $rc -ne 0 ] || [ ! -s "$product" ]; then
      echo "synth: $unit FAILED in synthesis (exit $rc, see $out/yosys.log)"
      echo "$unit synth_failed $(($(date +%s) - start))" >"$out/result.txt"
      failed=1
      continue
    fi
    echo $(($(date +%s) - start)) >"$out/synth_seconds"
  fi

  if [ -n "${SYNTH_HIER:-}" ]; then
    echo "synth: $unit word-level cells by module in $out/coarse_stat.txt"
    awk '/^=== / {print} /[0-9] +(cells|\$[a-z_]+)$/ && $NF ~ /cells|mul|add|sub|alu|macc|dff|mux/ {print}' \
      "$out/coarse_stat.txt"
    continue
  fi

  echo "synth: $unit timing"
  (ulimit -v "$MEM_LIMIT_KB" && timeout "$UNIT_TIMEOUT" sta -no_init -no_splash -exit "$SCRIPTS/sta.tcl") \
    >"$out/sta.log" 2>&1
  rc=$?
  end=$(date +%s)
  # Count the synthesis once, also when only the timing is run again
  if [ "${SYNTH_STEP:-all}" = sta ]; then
    seconds=$(($(cat "$out/synth_seconds" 2>/dev/null || echo 0) + end - start))
  else
    seconds=$((end - start))
  fi
  if [ $rc -ne 0 ] || ! grep -q "^sta: done" "$out/sta.log"; then
    echo "synth: $unit FAILED in timing (exit $rc, see $out/sta.log)"
    echo "$unit sta_failed $seconds" >"$out/result.txt"
    failed=1
    continue
  fi

  # Summarize cells, area and worst slack
  cells=$(awk '/cells$/ && !done {print $1; done = 1}' "$out/stat.txt")
  area=$(awk '/Chip area for (top )?module/ {print $NF}' "$out/stat.txt" | tail -1)
  wns=$(awk '/^worst slack max/ {print $NF}' "$out/sta.log" | tail -1)
  tns=$(awk '/^tns max/ {print $NF}' "$out/sta.log" | tail -1)
  worst=$(awk '/^PATH/ {print $3 " -> " $4; exit}' "$out/sta.log" | sed -E 's/_[A-Za-z0-9]+_ASAP7_75t_R[^ ]*//g')
  memory=$(sed -n 's/.*MEM: \([0-9.]*\) MB peak.*/\1/p' "$out/yosys.log" | tail -1)
  revision=$(unit_revision "$out")
  echo "$unit ok $seconds ${cells:-?} ${area:-?} ${wns:-?} ${tns:-?} ${memory:-?} $revision $worst" >"$out/result.txt"
  echo "synth: $unit rtl $revision cells ${cells:-?} area ${area:-?} worst slack ${wns:-?} ps tns ${tns:-?} ps" \
    "($seconds s, ${memory:-?} MB)"
  if [ -s "$out/large_memories.txt" ]; then
    echo "synth: $unit FAILED, arrays over 4,096 bits are outside the RAM wrappers:"
    sed 's/^/  /' "$out/large_memories.txt"
    sed -i 's/^\([^ ]*\) ok /\1 large_memory /' "$out/result.txt"
    failed=1
  fi
  if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$wns" ] || [ -z "$memory" ]; then
    echo "synth: $unit FAILED, a report line could not be parsed"
    failed=1
  fi
done

# Collect the table
cat "$OUT_BASE"/*/result.txt >"$OUT_BASE/summary.txt" 2>/dev/null
echo "synth: summary in $OUT_BASE/summary.txt"
cat "$OUT_BASE/summary.txt"
exit $failed
