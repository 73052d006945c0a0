+incdir+rtl/include
rtl/common/hld_ram_1r1w.v
rtl/tx/hld_dpd_isqrt.v
rtl/tx/hld_dpd_cmul.v
rtl/tx/hld_dpd_sum.v
rtl/tx/hld_dpd_actuator.v
dv/checkers/hld_dpd_chk.sv
