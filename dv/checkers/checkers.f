dv/checkers/hld_stream_chk.sv
dv/checkers/hld_axil_chk.sv
dv/checkers/hld_cfr_chk.sv
dv/checkers/hld_builder_chk.sv
dv/checkers/hld_dpd_chk.sv
dv/checkers/hld_engine_chk.sv
dv/checkers/hld_align_chk.sv
dv/checkers/hld_corr_chk.sv
dv/checkers/hld_solver_chk.sv
dv/checkers/hld_sched_chk.sv
dv/checkers/hld_regs_chk.sv
