rtl/regs/hld_event_counter.v
rtl/regs/hld_path_regs.v
rtl/regs/hld_axil_slave.v
rtl/regs/hld_regfile.v
