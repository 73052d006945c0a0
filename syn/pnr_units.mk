# ============================================================================
# pnr_units.mk : the units laid out by make pnr
# ============================================================================
#
# For each unit: PNR_TOP_<unit> its module, PNR_DEFINES_<unit> the size
# macros of a reduced configuration (rtl/include/hld_defs.vh) and
# PNR_VARS_<unit> flow settings of its own. A unit above 40,000 cells is
# laid out at a reduced size that keeps its structure and its worst path
# before placement.

PNR_ALL_UNITS := halfband capture builder sched regfile eng_regs actuator \
                 cfr_gen cfr_cordic cfr_pool cfr_stage \
                 corr_target corr_mac corr_gen corr_stream corr_ne \
                 solver_front solver_conv solver_control solver_reader \
                 solver_datapath \
                 align_lag align_filter align_error align_peak align_gain \
                 align_seq align_mul align_hold align_log \
                 align_divider align_buffer \
                 corr_control engine_control solver_select ram \
                 path_control slice_in slice_out write_select

# Half-band interpolator, full size (17,783 cells)
PNR_TOP_halfband     := hld_halfband
PNR_DEFINES_halfband :=

# Capture, full size (18,092 cells)
PNR_TOP_capture      := hld_eng_capture
PNR_DEFINES_capture  :=

# Pulse builder, full size (31,070 cells)
PNR_TOP_builder      := hld_pulse_builder
PNR_DEFINES_builder  :=
# Its 4,490 port bits do not fit along the edge of a 45 % core (pin
# placement fails), so the core is sized for 30 %.
PNR_VARS_builder     := HLD_CORE_UTILIZATION=30

# Scheduler with health monitor and coefficient store, full size (38,144)
PNR_TOP_sched        := hld_eng_sched
PNR_DEFINES_sched    :=
# The coefficient store holds a RAM macro 166.6 um tall. A square core
# sized for it (25 %) gave a clock insertion delay of about 450 ps at WC,
# and the hold padding of its 3,381 input-loaded flops stopped at the
# resizer's buffer cap 300 ps short. The core is therefore tall enough for
# the macro at 40 % (aspect ratio 1.6), and the cap is raised
# (syn/hold_buffers.tcl).
PNR_VARS_sched        = HLD_CORE_UTILIZATION=40 HLD_CORE_ASPECT_RATIO=1.6 \
                        PRE_CTS_TCL=$(PNR_WORK)/$(PNR_UNIT)/src/syn/hold_buffers.tcl \
                        HLD_MAX_BUFFER_PERCENT=40

# Register file with the engine registers: 42,632 cells together, with no
# module holding both but the whole design (one is in the top, the other in
# the engine), so each is laid out on its own at full size.
PNR_TOP_regfile      := hld_regfile
PNR_DEFINES_regfile  :=
# Its 4,873 port bits do not fit along the edge of a 45 % core, so the core
# is sized for 30 %.
PNR_VARS_regfile     := HLD_CORE_UTILIZATION=30
PNR_TOP_eng_regs     := hld_eng_regs
PNR_DEFINES_eng_regs :=

# Predistortion actuator, reduced to 1 of its 8 terms (2 complex
# multipliers and 2 table macros), 32,993 cells (51,881 at 2 terms). The
# macros are placed with the platform's macro settings. The term sum keeps
# its three levels, the missing terms reading zero.
PNR_TOP_actuator     := hld_dpd_actuator
PNR_DEFINES_actuator := -D HLD_DPD_NUM_TERMS=1 -D HLD_DPD_TERM_W=1

# Crest-reduction stage: 142,158 cells. With 2 of its 8 generators it holds
# 58,995 and with 1 still 41,124 (CORDIC 15,651, generator 12,771), so its
# generator, its CORDIC and its pulse pool are laid out at full size.
PNR_TOP_cfr_gen      := hld_cfr_gen
PNR_DEFINES_cfr_gen  :=
# Its 3,657 ports do not fit along the edge of a 45 % core (pin placement
# fails), so the core is sized for 20 %.
PNR_VARS_cfr_gen     := HLD_CORE_UTILIZATION=20
PNR_TOP_cfr_cordic   := hld_cfr_cordic
PNR_DEFINES_cfr_cordic :=
# Pulse pool (allocation and contribution sum of all 8 generators), 7,166
# cells.
PNR_TOP_cfr_pool     := hld_cfr_pool
PNR_DEFINES_cfr_pool :=
# The rest of the stage (sample delay, detection, clip and rounding) is laid
# out in the stage reduced to 1 generator, 41,124 cells, above 40,000
# because the CORDIC, the generator and the sample delay do not shrink.
PNR_TOP_cfr_stage    := hld_cfr_stage
PNR_DEFINES_cfr_stage := -D HLD_CFR_NUM_GEN=1 -D HLD_CFR_GEN_W=1

# Correlation accumulator: 126,200 cells with 4 of its 16
# multiply-accumulators, and at 2, the fewest that elaborate, its two lanes
# (a multiply-accumulator and two basis generators, 19,568 cells each) and
# the stream already hold 51,695. Its modules are laid out on their own at
# full size instead, with the cells they have inside the accumulator: target
# unit 29,966, multiply-accumulator 10,062, basis generator 4,753, stream
# 12,559.
PNR_TOP_corr_target  := hld_eng_corr_target
PNR_DEFINES_corr_target :=
PNR_TOP_corr_mac     := hld_eng_corr_mac
PNR_DEFINES_corr_mac :=
PNR_TOP_corr_gen     := hld_eng_corr_gen
PNR_DEFINES_corr_gen :=
PNR_TOP_corr_stream  := hld_eng_corr_stream
PNR_DEFINES_corr_stream :=
# The normal-equation store, 5,425 cells as its own top, holds the
# accumulator's RAM macro.
PNR_TOP_corr_ne      := hld_eng_corr_ne
PNR_DEFINES_corr_ne  :=
# Its macro is 166.6 um tall, so the square core is sized for the macro
# rather than for the cells. Over 2,000 of its flops take a port directly,
# and hold repair to the 10 ps margin reaches the buffer limit of the
# resizer (RSZ-0060), so hold is repaired to zero here.
PNR_VARS_corr_ne     := HLD_CORE_UTILIZATION=12 HOLD_SLACK_MARGIN=0

# Solver: 105,619 cells. Its control does not elaborate with fewer basis
# entries, so its modules are laid out on their own, with the cells they
# have inside the solver: front end 15,962 (the worst path of the design
# before placement), conversion 13,497, control 943, normal-equation
# reader 634. The datapath (74,542) is reduced to 2 of the 32 basis entries
# (39,633 cells as its own top; 46,471 at 8): each entry adds about 1,150
# cells of inverse and cache registers, while its two multipliers, root and
# divider do not shrink.
PNR_TOP_solver_front := hld_eng_solver_front
PNR_DEFINES_solver_front :=
PNR_TOP_solver_conv  := hld_eng_solver_conv
PNR_DEFINES_solver_conv :=
PNR_TOP_solver_control := hld_eng_solver_control
PNR_DEFINES_solver_control :=
PNR_TOP_solver_reader := hld_eng_solver_reader
PNR_DEFINES_solver_reader :=
PNR_TOP_solver_datapath := hld_eng_solver_datapath
PNR_DEFINES_solver_datapath := -D HLD_MAX_BASIS=2 -D HLD_VEC_W=96 \
                               -D HLD_NUM_BASIS_W=2 -D HLD_BASIS_INDEX_W=1

# Alignment lag correlator, reduced to 2 of the 16 lags it works on at a
# time (21,845 cells; 138,536 at full size). Each lag keeps its complex
# multiply, its accumulators and its place in the unload shift, and the
# energies do not change.
PNR_TOP_align_lag    := hld_eng_align_lag
PNR_DEFINES_align_lag := -D HLD_ALIGN_GROUP_LAGS=2

# The rest of the alignment holds 87,455 cells (225,991 with the correlator
# at full size) and has no size of its own, so its modules are laid out on
# their own at full size, with the cells they have inside the alignment:
# filter 34,329, error 29,118, peak search 7,109, gain 6,312, sequencer
# 5,012, multiplier 1,606, hold 488, logarithm 330, divider 1,501. The
# widths of the divider's instance in the alignment are passed as top
# parameters, which did not reach synthesis in the runs so far (the run
# took the default widths).
PNR_TOP_align_filter := hld_eng_align_filter
PNR_DEFINES_align_filter :=
PNR_TOP_align_error  := hld_eng_align_error
PNR_DEFINES_align_error :=
PNR_TOP_align_peak   := hld_eng_align_peak
PNR_DEFINES_align_peak :=
PNR_TOP_align_gain   := hld_eng_align_gain
PNR_DEFINES_align_gain :=
PNR_TOP_align_seq    := hld_eng_align_seq
PNR_DEFINES_align_seq :=
PNR_TOP_align_mul    := hld_eng_align_mul
PNR_DEFINES_align_mul :=
PNR_TOP_align_hold   := hld_eng_align_hold
PNR_DEFINES_align_hold :=
PNR_TOP_align_log    := hld_eng_align_log
PNR_DEFINES_align_log :=
PNR_TOP_align_divider := hld_seq_divider
PNR_DEFINES_align_divider :=
# Its operand inputs load flops directly, and their hold padding takes more
# buffers than the resizer's default cap (syn/hold_buffers.tcl).
PNR_VARS_align_divider = VERILOG_TOP_PARAMS="DIVIDEND_W 58 DIVISOR_W 55 QUOTIENT_W 5" \
                         PRE_CTS_TCL=$(PNR_WORK)/$(PNR_UNIT)/src/syn/hold_buffers.tcl \
                         HLD_MAX_BUFFER_PERCENT=40

# Logic of the structural parents. The alignment, the accumulator, the
# engine, the solver, the transmit path and the top hold only unit
# instances and wiring, and their own logic sits in these modules, each
# laid out at full size.
# Most of these have far more port bits than cells, so their cores are
# sized for the pins (about 9.4 pin positions per um of core edge) rather
# than for the cells. Many inputs of the alignment buffer and the
# accumulator control load flops directly (syn/hold_buffers.tcl).
PNR_TOP_align_buffer := hld_eng_align_buffer
PNR_DEFINES_align_buffer :=
PNR_VARS_align_buffer = PRE_CTS_TCL=$(PNR_WORK)/$(PNR_UNIT)/src/syn/hold_buffers.tcl \
                        HLD_MAX_BUFFER_PERCENT=100
PNR_TOP_corr_control := hld_eng_corr_control
PNR_DEFINES_corr_control :=
PNR_VARS_corr_control = HLD_CORE_UTILIZATION=15 \
                        PRE_CTS_TCL=$(PNR_WORK)/$(PNR_UNIT)/src/syn/hold_buffers.tcl \
                        HLD_MAX_BUFFER_PERCENT=40
PNR_TOP_engine_control := hld_engine_control
PNR_DEFINES_engine_control :=
PNR_VARS_engine_control := HLD_CORE_UTILIZATION=12
PNR_TOP_solver_select := hld_eng_solver_select
PNR_DEFINES_solver_select :=
PNR_VARS_solver_select := HLD_CORE_UTILIZATION=20
PNR_TOP_path_control := hld_tx_path_control
PNR_DEFINES_path_control :=
PNR_TOP_write_select := hld_dfe_top_write_select
PNR_DEFINES_write_select :=
PNR_VARS_write_select := HLD_CORE_UTILIZATION=12

# The RAM wrapper as the four capture buffers and the solver's working RAM
# use it (2,048 words of 39 bits, one macro). The core is sized for the
# 166.6 um tall macro rather than for the cells. The macro's data and
# address pins take input ports directly, and their hold padding takes
# more buffers than the resizer's default cap (syn/hold_buffers.tcl).
PNR_TOP_ram          := hld_ram_sp
PNR_DEFINES_ram      :=
PNR_VARS_ram          = HLD_CORE_UTILIZATION=10 \
                        PRE_CTS_TCL=$(PNR_WORK)/$(PNR_UNIT)/src/syn/hold_buffers.tcl \
                        HLD_MAX_BUFFER_PERCENT=60

# Input and output slices of a transmit path
PNR_TOP_slice_in     := hld_stream_fifo2
PNR_DEFINES_slice_in :=
PNR_VARS_slice_in    := VERILOG_TOP_PARAMS="WIDTH 32"
PNR_TOP_slice_out    := hld_stream_fifo2
PNR_DEFINES_slice_out :=
PNR_VARS_slice_out   := VERILOG_TOP_PARAMS="WIDTH 64"
