rtl/tx/hld_cfr_cordic.v
rtl/tx/hld_cfr_gen.v
rtl/tx/hld_cfr_pool.v
rtl/tx/hld_cfr_stage.v
