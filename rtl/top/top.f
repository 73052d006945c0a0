rtl/top/hld_dfe_top.v
