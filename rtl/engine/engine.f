rtl/engine/hld_engine.v
rtl/engine/hld_eng_regs.v
rtl/engine/hld_eng_sched.v
rtl/engine/hld_eng_capture.v
rtl/engine/hld_eng_align.v
rtl/engine/hld_eng_corr.v
rtl/engine/hld_eng_solver.v
