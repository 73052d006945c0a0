+incdir+rtl/include
rtl/common/hld_ram_sp.v
rtl/common/hld_seq_divider.v
rtl/engine/hld_rpow_table.v
rtl/engine/hld_eng_solver_mul.v
rtl/engine/hld_eng_solver_isqrt.v
rtl/engine/hld_eng_solver_front.v
rtl/engine/hld_eng_solver_conv.v
rtl/engine/hld_eng_solver_datapath.v
rtl/engine/hld_eng_solver_reader.v
rtl/engine/hld_eng_solver_control.v
rtl/engine/hld_eng_solver_select.v
rtl/engine/hld_eng_solver.v
dv/checkers/hld_solver_chk.sv
