+incdir+rtl/include
rtl/tx/hld_halfband.v
dv/checkers/hld_stream_chk.sv
