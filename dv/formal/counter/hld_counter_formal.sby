# ============================================================================
# hld_counter_formal.sby : saturating event counter proof
# ============================================================================

# prove runs the design width. cover reaches saturation at 3 bits, which
# 32 bits cannot do in a bounded run.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_verilog hld_event_counter.v
read_verilog -formal -sv hld_event_counter_formal.sv
cover: chparam -set COUNT_W 3 hld_event_counter_formal
prep -top hld_event_counter_formal

[files]
rtl/regs/hld_event_counter.v
dv/formal/counter/hld_event_counter_formal.sv
