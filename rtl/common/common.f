rtl/common/hld_stream_fifo2.v
rtl/common/hld_ram_1r1w.v
rtl/common/hld_ram_sp.v
rtl/common/hld_seq_divider.v
