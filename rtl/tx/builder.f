rtl/tx/hld_pulse_builder.v
