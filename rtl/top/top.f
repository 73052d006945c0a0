rtl/top/hld_dfe_top_write_select.v
rtl/top/hld_dfe_top.v
