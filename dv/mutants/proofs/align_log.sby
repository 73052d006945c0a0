# ============================================================================
# align_log.sby : proof that mutant m38 is equivalent
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top hld_eng_align -I . hld_defs.vh hld_seq_divider.v hld_log_table.v hld_fd_table.v hld_eng_align_mul.v hld_eng_align_lag.v hld_eng_align_peak.v hld_eng_align_filter.v hld_eng_align_gain.v hld_eng_align_error.v hld_eng_align_log.v hld_eng_align_hold.v hld_eng_align_seq.v hld_eng_align_buffer.v hld_eng_align.v align_log_proof.sv
prep -top hld_eng_align

[files]
../../../rtl/include/hld_defs.vh
../../../rtl/common/hld_seq_divider.v
../../../rtl/engine/hld_log_table.v
../../../rtl/engine/hld_fd_table.v
../../../rtl/engine/hld_eng_align_mul.v
../../../rtl/engine/hld_eng_align_lag.v
../../../rtl/engine/hld_eng_align_peak.v
../../../rtl/engine/hld_eng_align_filter.v
../../../rtl/engine/hld_eng_align_gain.v
../../../rtl/engine/hld_eng_align_error.v
../../../rtl/engine/hld_eng_align_log.v
../../../rtl/engine/hld_eng_align_hold.v
../../../rtl/engine/hld_eng_align_seq.v
../../../rtl/engine/hld_eng_align_buffer.v
../../../rtl/engine/hld_eng_align.v
align_log_proof.sv
