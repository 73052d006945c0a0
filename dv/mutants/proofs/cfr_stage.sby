# ============================================================================
# cfr_stage.sby : proof that mutants m11, m14 and m15 are equivalent
# ============================================================================

[tasks]
sums
product

[options]
mode prove
depth 2

[engines]
sums: smtbmc yices
product: smtbmc bitwuzla

[script]
sums: read_slang --top hld_cfr_stage -D PROVE_SUMS -I . hld_defs.vh hld_cfr_cordic.v hld_cfr_gen.v hld_cfr_pool.v hld_cfr_stage.v cfr_stage_proof.sv
product: read_slang --top hld_cfr_stage -D PROVE_PRODUCT -I . hld_defs.vh hld_cfr_cordic.v hld_cfr_gen.v hld_cfr_pool.v hld_cfr_stage.v cfr_stage_proof.sv
prep -top hld_cfr_stage

[files]
../../../rtl/include/hld_defs.vh
../../../rtl/tx/hld_cfr_cordic.v
../../../rtl/tx/hld_cfr_gen.v
../../../rtl/tx/hld_cfr_pool.v
../../../rtl/tx/hld_cfr_stage.v
cfr_stage_proof.sv
