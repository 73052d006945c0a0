# ============================================================================
# hld_dpd_formal.sby : predistortion bank and swap proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -I . --top hld_dpd_formal hld_dpd_formal.sv hld_dpd_actuator.v hld_dpd_isqrt.v hld_dpd_cmul.v hld_dpd_sum.v hld_ram_1r1w.v
prep -top hld_dpd_formal

[files]
rtl/include/hld_defs.vh
rtl/tx/hld_dpd_actuator.v
rtl/tx/hld_dpd_isqrt.v
rtl/tx/hld_dpd_cmul.v
rtl/tx/hld_dpd_sum.v
rtl/common/hld_ram_1r1w.v
dv/formal/dpd/hld_dpd_formal.sv
