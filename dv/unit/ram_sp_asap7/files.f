+incdir+rtl/include
+define+HLD_ASAP7_MACROS
dv/models/fakeram7_2048x39.v
rtl/common/hld_ram_sp.v
