rtl/tx/hld_pulse_builder.v
rtl/tx/hld_pulse_tap_pipe.v
rtl/tx/hld_nco_table.v
