rtl/tx/hld_halfband.v
rtl/tx/hld_tx_path_control.v
rtl/tx/hld_tx_path.v
