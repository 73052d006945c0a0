rtl/tx/hld_cfr_stage.v
