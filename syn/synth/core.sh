#!/bin/sh
# Port budgets of every unit and whole-core timing at the slow corner
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SCRIPTS=$ROOT/syn/synth
SYNTH=${SYNTH_OUT:-$ROOT/build/synth}
OUT=${OUT:-$ROOT/build/sta_core}
STEPS=${*:-boundary core}
CORE_MEMORY=${CORE_MEMORY:-16000000000}
CORE_ENGINES=${CORE_ENGINES:-8}
CORE_BOXES=${CORE_BOXES:-}
UNITS="wp_ctrl wp_metrics wp_cond wp_interp wp_agc wp_timing_loop wp_eq wp_frame wp_sched wp_sbuf
  wp_sova wp_det wp_ldpc_dec wp_release wp_wenc wp_ldpc_enc wp_wout"

fail() {
  echo "sta-core: FAILED, $*"
  exit 1
}

# Use the libraries and unit netlists of make synth
WP_CELL_LIBS=""
for lib in SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122; do
  WP_CELL_LIBS="$WP_CELL_LIBS $SYNTH/lib/$lib.lib"
done
WP_SEQ_LIB=$SYNTH/lib/SEQ_RVT_SS_nldm_220123.lib
WP_MACRO_LIBS=$(echo $(ls "$SYNTH"/lib/fake*.lib 2>/dev/null))
[ -n "$WP_MACRO_LIBS" ] && [ -s "$WP_SEQ_LIB" ] || fail "no libraries in $SYNTH/lib, run make synth first"
for unit in $UNITS; do
  [ -s "$SYNTH/$unit/$unit.v" ] || fail "no netlist $SYNTH/$unit/$unit.v, run make synth first"
done
WP_ROOT=$ROOT
export WP_CELL_LIBS WP_SEQ_LIB WP_MACRO_LIBS WP_ROOT
mkdir -p "$OUT"

# Check every unit output against the budget that its neighbour assumes
if echo "$STEPS" | grep -qw boundary; then
  : >"$OUT/boundary.txt"
  for unit in $UNITS; do
    # Keep a finished report that is newer than its netlist and the constraints
    log=$OUT/boundary_$unit.log
    if [ "$log" -nt "$SYNTH/$unit/$unit.v" ] && [ "$log" -nt "$SCRIPTS/wp_unit.sdc" ] &&
      [ "$log" -nt "$SCRIPTS/boundary.tcl" ] && grep -q "^boundary: done" "$log"; then
      echo "sta-core: $unit output arrival, report kept"
    else
      echo "sta-core: $unit output arrival"
      WP_TOP=$unit WP_OUT=$SYNTH/$unit sta -no_init -no_splash -exit "$SCRIPTS/boundary.tcl" >"$log" 2>&1
    fi
    grep -q "^boundary: done" "$OUT/boundary_$unit.log" || fail "$unit, see $OUT/boundary_$unit.log"
    if grep -v -E "^REG2OUT \S+ -?[0-9.]+ \S+ [0-9.]+$|^IN2OUT \S+ -?[0-9.]+ \S+ -?[0-9.]+ [0-9.]+$|^boundary: done$" "$OUT/boundary_$unit.log" |
      grep -q -E "^(REG2OUT|IN2OUT)"; then
      fail "unparsed line in $OUT/boundary_$unit.log"
    fi
    grep -E "^(REG2OUT|IN2OUT)" "$OUT/boundary_$unit.log" | sed "s/^/$unit /" >>"$OUT/boundary.txt"
  done
  awk '
    $2 == "REG2OUT" && $4 > $6 { late++; printf "sta-core: %s %s from a flop at %.1f ps, budget %.1f ps\n", $1, $3, $4, $6 }
    $2 == "IN2OUT" && $4 > $7 { late++; printf "sta-core: %s %s from input %s at %.1f ps, budget %.1f ps\n", $1, $3, $5, $4, $7 }
    $2 == "IN2OUT" { through++ }
    END { printf "sta-core: %d outputs later than their budget, %d input-to-output paths\n", late, through }' \
    "$OUT/boundary.txt" | tee "$OUT/boundary_summary.txt"
fi

# Time the linked core
if echo "$STEPS" | grep -qw core; then
  echo "sta-core: glue logic of wp_top"
  WP_OUT=$OUT WP_UNITS="$UNITS" yosys -q -l "$OUT/glue.log" -c "$SCRIPTS/core_glue.tcl" >"$OUT/glue.out" 2>&1 ||
    fail "glue synthesis, see $OUT/glue.log"
  # Drop the parameters of the unit instances, which the netlist reader refuses
  perl -0pi -e 's/ #\(\n.*?\n  \) (u_\w+) \(/ $1 (/gs' "$OUT/wp_top.v" || fail "glue parameters"
  python3 "$SCRIPTS/core_det.py" "$SYNTH/wp_det/wp_det.v" "$OUT/wp_det.v" "$CORE_ENGINES" ||
    fail "detector array wrapper"
  WP_NETLISTS="$OUT/wp_top.v $OUT/wp_det.v"
  for unit in $UNITS; do
    [ "$unit" = wp_det ] && continue
    # Leave the units of CORE_BOXES empty, for a partial run on less memory
    if echo " $CORE_BOXES " | grep -q " $unit "; then
      python3 "$SCRIPTS/core_box.py" "$SYNTH/$unit/$unit.v" "$OUT/box_$unit.v" || fail "empty $unit"
      WP_NETLISTS="$WP_NETLISTS $OUT/box_$unit.v"
    else
      WP_NETLISTS="$WP_NETLISTS $SYNTH/$unit/$unit.v"
    fi
  done
  echo "sta-core: timing the linked core with $CORE_ENGINES of 8 engines and ${CORE_BOXES:-no unit} left empty" \
    "(memory limit $CORE_MEMORY bytes)"
  WP_TOP=wp_top WP_OUT=$OUT WP_NETLISTS="$WP_NETLISTS" /usr/bin/time -v -o "$OUT/core_time.txt" \
    prlimit --as="$CORE_MEMORY" sta -no_init -no_splash -exit "$SCRIPTS/core_sta.tcl" >"$OUT/core.log" 2>&1
  rc=$?
  memory=$(awk -F: '/Maximum resident set size/ {printf "%.0f", $2 / 1024}' "$OUT/core_time.txt")
  seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$OUT/core_time.txt")
  echo "sta-core: OpenSTA exit $rc, peak memory ${memory:-?} MB, wall clock ${seconds:-?}"
  [ $rc -eq 0 ] && grep -q "^sta-core: done" "$OUT/core.log" || fail "core timing, see $OUT/core.log"
  wns=$(awk '/^worst slack max/ {print $NF}' "$OUT/core.log")
  tns=$(awk '/^tns max/ {print $NF}' "$OUT/core.log")
  worst=$(awk '$1 == "WORST" {print $2, $3, $4}' "$OUT/core.log")
  cross=$(awk '$1 == "CROSSPATH" {print $2, $3, $4, $5, $6}' "$OUT/core.log")
  [ -n "$wns" ] && [ -n "$tns" ] && [ -n "$worst" ] && [ -n "$cross" ] || fail "missing report in $OUT/core.log"
  grep -q "^CROSS " "$OUT/core.log" || fail "no crossing report in $OUT/core.log"
  if grep -E "^(WORST|CROSS|CROSSPATH) " "$OUT/core.log" |
    grep -v -q -E "^WORST -?[0-9.]+ \S+ \S+$|^CROSS \S+ \S+ -?[0-9.]+ \S+ \S+$|^CROSSPATH -?[0-9.]+ \S+ \S+ \S+ \S+$"; then
    fail "unparsed line in $OUT/core.log"
  fi
  grep "^CROSS " "$OUT/core.log" | sort -k4 -g >"$OUT/crossing.txt"
  head -20 "$OUT/crossing.txt"
  echo "sta-core: worst slack $wns ps, tns $tns ps, worst path (slack, start, end): $worst"
  echo "sta-core: worst crossing path (slack, from unit, to unit, start, end): $cross"
fi
