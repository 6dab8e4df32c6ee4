#!/bin/sh
# ACS slice synthesis and timing at the ASAP7 slow corner
set -e

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TOP=${TOP:-wp_acs_slice}
OUT=${OUT:-$ROOT/build/det/acs}/$TOP
LIB_DIR=${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow directory}/platforms/asap7/lib/NLDM

mkdir -p "$OUT"

# Unpack the RVT slow-corner libraries
echo "acs: unpacking liberty files"
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$LIB_DIR/asap7sc7p5t_$lib.lib.gz" >"$OUT/$lib.lib"
done
cp "$LIB_DIR/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$OUT/SEQ_RVT_SS_nldm_220123.lib"

# Synthesize
echo "acs: synthesizing $TOP"
cd "$OUT"
yosys -q -l yosys.log -p "
  read_verilog -sv -I$ROOT/rtl $ROOT/rtl/wp_acs.v $ROOT/rtl/wp_sova_pm.v $ROOT/syn/acs/$TOP.v
  synth -flatten -top $TOP
  dfflibmap -liberty SEQ_RVT_SS_nldm_220123.lib
  abc -D 1667 -constr $ROOT/syn/acs/abc.constr -liberty SIMPLE_RVT_SS_nldm_211120.lib -liberty AO_RVT_SS_nldm_211120.lib \
    -liberty OA_RVT_SS_nldm_211120.lib -liberty INVBUF_RVT_SS_nldm_220122.lib \
    -dont_use *x1p*_ASAP7*
  opt_clean -purge
  stat -liberty SIMPLE_RVT_SS_nldm_211120.lib -liberty AO_RVT_SS_nldm_211120.lib \
    -liberty OA_RVT_SS_nldm_211120.lib -liberty INVBUF_RVT_SS_nldm_220122.lib \
    -liberty SEQ_RVT_SS_nldm_220123.lib
  write_verilog -noattr acs_slice_net.v
"
grep -A3 "Chip area" yosys.log || true

# Time it
echo "acs: timing with OpenSTA at 1667 ps"
TOP=$TOP sta -no_init -exit "$ROOT/syn/acs/acs.tcl" >sta.log 2>&1
cat sta.log

# Compare the worst slack with zero
worst=$(sed -n 's/^worst slack \(max \)\{0,1\}\(-\{0,1\}[0-9][0-9.]*\)$/\2/p' sta.log | tail -n 1)
if [ -z "$worst" ]; then
  echo "acs: no worst slack in the timing report"
  exit 1
fi
if ! awk -v slack="$worst" 'BEGIN { exit !(slack >= 0) }'; then
  echo "acs: worst slack $worst ps, FAILED"
  exit 1
fi
echo "acs: worst slack $worst ps, met"
