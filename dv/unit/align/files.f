+incdir+rtl/include
rtl/common/hld_ram_sp.v
rtl/common/hld_seq_divider.v
rtl/engine/hld_fd_table.v
rtl/engine/hld_log_table.v
rtl/engine/hld_eng_align_mul.v
rtl/engine/hld_eng_align_lag.v
rtl/engine/hld_eng_align_peak.v
rtl/engine/hld_eng_align_hold.v
rtl/engine/hld_eng_align_filter.v
rtl/engine/hld_eng_align_error.v
rtl/engine/hld_eng_align_gain.v
rtl/engine/hld_eng_align_log.v
rtl/engine/hld_eng_align_seq.v
rtl/engine/hld_eng_align_buffer.v
rtl/engine/hld_eng_align.v
dv/checkers/hld_align_chk.sv
dv/unit/align/hld_align_tb_top.v
