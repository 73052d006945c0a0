+incdir+rtl/include
rtl/common/hld_ram_sp.v
rtl/regs/hld_event_counter.v
rtl/engine/hld_eng_regs_window.v
rtl/engine/hld_eng_regs_job.v
rtl/engine/hld_eng_regs.v
rtl/engine/hld_eng_sched_release.v
rtl/engine/hld_eng_sched_path.v
rtl/engine/hld_eng_sched_store.v
rtl/engine/hld_eng_sched.v
dv/unit/sched/hld_sched_tb_top.v
dv/checkers/hld_sched_chk.sv
dv/checkers/hld_engine_chk.sv
