+incdir+rtl/include
-f rtl/tx/cfr.f
dv/checkers/hld_cfr_chk.sv
