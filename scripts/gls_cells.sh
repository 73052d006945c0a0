#!/usr/bin/env bash
# ============================================================================
# gls_cells.sh : ASAP7 cell views from the Liberty functions
# ============================================================================
set -euo pipefail

out=${1:?usage: gls_cells.sh OUT.v}
libs=${FLOW_HOME:?}/platforms/asap7/lib/NLDM

reads=""
for lib in asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
           asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
           asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz; do
    [[ -f $libs/$lib ]] || { echo "gls_cells.sh: no Liberty file $libs/$lib" >&2; exit 1; }
    reads+="read_liberty -ignore_miss_func $libs/$lib; "
done

yosys -q -l "$out.log" -p "$reads write_verilog -noattr $out" > /dev/null
grep -q '^module DFFHQx4_ASAP7_75t_R' "$out" || { echo "gls_cells.sh: no flip-flop view in $out" >&2; exit 1; }
