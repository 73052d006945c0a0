rtl/regs/hld_regfile.v
