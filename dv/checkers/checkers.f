dv/checkers/hld_stream_chk.sv
dv/checkers/hld_axil_chk.sv
dv/checkers/hld_cfr_chk.sv
dv/checkers/hld_builder_chk.sv
dv/checkers/hld_dpd_chk.sv
