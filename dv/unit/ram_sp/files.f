rtl/common/hld_ram_sp.v
