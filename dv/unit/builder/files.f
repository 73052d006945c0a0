+incdir+rtl/include
rtl/common/hld_seq_divider.v
-f rtl/tx/builder.f
dv/checkers/hld_builder_chk.sv
