# ============================================================================
# hld_axil_formal.sby : AXI4-Lite slave proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top hld_axil_formal hld_axil_slave.v hld_axil_formal.sv
prep -top hld_axil_formal

[files]
rtl/include/hld_defs.vh
rtl/regs/hld_axil_slave.v
dv/formal/axil/hld_axil_formal.sv
