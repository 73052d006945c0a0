+incdir+rtl/include
rtl/engine/hld_eng_capture_seg.v
rtl/engine/hld_eng_capture.v
dv/checkers/hld_engine_chk.sv
