+incdir+rtl/include
rtl/common/hld_ram_sp.v
rtl/tx/hld_dpd_isqrt.v
rtl/engine/hld_rpow_table.v
rtl/engine/hld_eng_corr_stream.v
rtl/engine/hld_eng_corr_gen.v
rtl/engine/hld_eng_corr_mac.v
rtl/engine/hld_eng_corr_target.v
rtl/engine/hld_eng_corr_ne.v
rtl/engine/hld_eng_corr_control.v
rtl/engine/hld_eng_corr.v
dv/checkers/hld_corr_chk.sv
dv/unit/corr/hld_corr_tb_top.v
