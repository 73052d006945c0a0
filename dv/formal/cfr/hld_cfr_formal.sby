# ============================================================================
# hld_cfr_formal.sby : crest reduction pulse pool proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top hld_cfr_formal hld_cfr_formal.sv hld_cfr_stage.v hld_cfr_pool.v hld_cfr_gen.v hld_cfr_cordic.v
cover: read_slang -D HLD_FORMAL_COVER -I . --top hld_cfr_formal hld_cfr_formal.sv hld_cfr_stage.v hld_cfr_pool.v hld_cfr_gen.v hld_cfr_cordic.v
prep -top hld_cfr_formal

[files]
rtl/include/hld_defs.vh
rtl/tx/hld_cfr_stage.v
rtl/tx/hld_cfr_gen.v
rtl/tx/hld_cfr_pool.v
rtl/tx/hld_cfr_cordic.v
dv/formal/cfr/hld_cfr_formal.sv
