+incdir+rtl/include
rtl/common/hld_ram_sp.v
