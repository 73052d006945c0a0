+incdir+rtl/include
-f rtl/common/common.f
-f rtl/tx/builder.f
-f rtl/tx/cfr.f
-f rtl/tx/dpd.f
-f rtl/tx/path.f
dv/checkers/hld_stream_chk.sv
dv/checkers/hld_builder_chk.sv
dv/checkers/hld_dpd_chk.sv
dv/checkers/hld_cfr_chk.sv
