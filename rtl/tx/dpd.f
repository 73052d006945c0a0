rtl/tx/hld_dpd_actuator.v
