# ============================================================================
# hld_stream_formal.sby : slice and path port proofs
# ============================================================================

[tasks]
slice_prove: slice prove
slice_cover: slice cover
path_prove: path prove
path_cover: path cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
slice:
read_slang hld_stream_fifo2.v hld_stream_formal.sv --top hld_stream_formal
prep -top hld_stream_formal
--
path:
read_slang -I . --top hld_stream_path_formal hld_stream_path_formal.sv -f path.f --blackboxed-module hld_pulse_builder --blackboxed-module hld_cfr_stage --blackboxed-module hld_halfband --blackboxed-module hld_dpd_actuator
cutpoint -blackbox
prep -top hld_stream_path_formal
--

[files]
rtl/include/hld_defs.vh
rtl/tx/hld_halfband.v
rtl/tx/hld_tx_path_control.v
rtl/tx/hld_tx_path.v
rtl/tx/hld_cfr_cordic.v
rtl/tx/hld_cfr_gen.v
rtl/tx/hld_cfr_pool.v
rtl/tx/hld_cfr_stage.v
rtl/tx/hld_dpd_isqrt.v
rtl/tx/hld_dpd_cmul.v
rtl/tx/hld_dpd_sum.v
rtl/tx/hld_dpd_actuator.v
rtl/tx/hld_pulse_builder.v
rtl/tx/hld_pulse_tap_pipe.v
rtl/tx/hld_nco_table.v
rtl/common/hld_stream_fifo2.v
rtl/common/hld_ram_1r1w.v
rtl/common/hld_ram_sp.v
rtl/common/hld_seq_divider.v
dv/formal/stream/hld_stream_formal.sv
dv/formal/stream/hld_stream_path_formal.sv

[file path.f]
hld_halfband.v
hld_tx_path_control.v
hld_tx_path.v
hld_cfr_cordic.v
hld_cfr_gen.v
hld_cfr_pool.v
hld_cfr_stage.v
hld_dpd_isqrt.v
hld_dpd_cmul.v
hld_dpd_sum.v
hld_dpd_actuator.v
hld_pulse_builder.v
hld_pulse_tap_pipe.v
hld_nco_table.v
hld_stream_fifo2.v
hld_ram_1r1w.v
hld_ram_sp.v
hld_seq_divider.v
