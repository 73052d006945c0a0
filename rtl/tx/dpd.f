rtl/tx/hld_dpd_isqrt.v
rtl/tx/hld_dpd_cmul.v
rtl/tx/hld_dpd_sum.v
rtl/tx/hld_dpd_actuator.v
