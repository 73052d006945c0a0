// ============================================================================
// hld_defs.vh : Headland-DFE shared widths and parameters
// ============================================================================

`ifndef HLD_DEFS_VH
`define HLD_DEFS_VH

// The sizes in `ifndef guards (generators, terms, basis entries, lags,
// multiply-accumulators) may be defined on the command line for a reduced
// layout of one unit (syn/pnr_units.mk). A width derived from a size is
// guarded too and must be defined with it: the terms select width is
// clog2 of the terms, the vector width 48 bits per basis entry.

// ----------------------------------------------------------------------------
// Block shape
// ----------------------------------------------------------------------------
`define HLD_NUM_PATHS        4
`define HLD_PATH_SEL_W       2
`define HLD_SAMPLE_W         16
`define HLD_IQ_W             32
`define HLD_BEAT_W           64
`define HLD_INDEX_W          32
`define HLD_VERSION          32'h0001_0000
`define HLD_ID               32'h484C_4446

// ----------------------------------------------------------------------------
// AXI4-Lite
// ----------------------------------------------------------------------------
`define HLD_AXIL_ADDR_W      16
`define HLD_AXIL_DATA_W      32
`define HLD_RESP_OKAY        2'b00
`define HLD_RESP_SLVERR      2'b10

// ----------------------------------------------------------------------------
// Path latency in advances (sample s at unit input)
// ----------------------------------------------------------------------------
`define HLD_LAT_IN_REG       1
`define HLD_LAT_CFR_STAGE    45
`define HLD_LAT_HALFBAND     12
`define HLD_LAT_DPD          16
`define HLD_LAT_OUT_REG      1
`define HLD_LAT_PIPE         120
`define HLD_LAT_TOTAL        122
`define HLD_DPD_INDEX_OFFSET 103

// ----------------------------------------------------------------------------
// Crest reduction
// ----------------------------------------------------------------------------
`define HLD_CFR_THRESH_W     15
`ifndef HLD_CFR_NUM_GEN
`define HLD_CFR_NUM_GEN      8
`endif
`ifndef HLD_CFR_GEN_W
`define HLD_CFR_GEN_W        3
`endif
`define HLD_PULSE_LEN        48
`define HLD_PULSE_CENTRE     24
`define HLD_PULSE_ADDR_W     6
`define HLD_PULSE_COEF_W     18
`define HLD_PULSE_ENTRY_W    36
`define HLD_PULSE_BANK_W     1728
`define HLD_PULSE_ONE        18'sd65536
`define HLD_CORDIC_ITER      16
`define HLD_CORDIC_KINV      39797
`define HLD_EXCESS_W         20
`define HLD_NUM_CARRIERS     2
`define HLD_PROTO_LEN        25
`define HLD_PROTO_W          16
`define HLD_CAR_FREQ_W       16
`define HLD_CAR_WEIGHT_W     16
`define HLD_CFR_SWITCH_DELAY 512
`define HLD_NCO_TABLE_LEN    256

// ----------------------------------------------------------------------------
// Half-band interpolator taps (scale 2^17)
// ----------------------------------------------------------------------------
`define HLD_HB_C0            18'sd82377
`define HLD_HB_C1            -18'sd24393
`define HLD_HB_C2            18'sd11479
`define HLD_HB_C3            -18'sd5541
`define HLD_HB_C4            18'sd2387
`define HLD_HB_C5            -18'sd773

// ----------------------------------------------------------------------------
// Predistortion actuator
// ----------------------------------------------------------------------------
`ifndef HLD_DPD_NUM_TERMS
`define HLD_DPD_NUM_TERMS    8
`endif
`ifndef HLD_DPD_TERM_W
`define HLD_DPD_TERM_W       3
`endif
`define HLD_LUT_DEPTH        64
`define HLD_LUT_ADDR_W       6
`define HLD_LUT_COEF_W       18
`define HLD_LUT_ENTRY_W      36
`define HLD_DPD_DELAY_W      2
`define HLD_TERM_CFG_W       5
`define HLD_BOUNDARY_W       24
`define HLD_DPD_DRAIN        16

// ----------------------------------------------------------------------------
// Adaptation engine
// ----------------------------------------------------------------------------
`define HLD_CAPTURE_BEATS    2048
`define HLD_CAPTURE_ADDR_W   11
`ifndef HLD_MAX_BASIS
`define HLD_MAX_BASIS        32
`endif
`define HLD_SEGMENT_SAMPLES  512
`define HLD_SLOT_LEN_DEFAULT 180000
`define HLD_OUTCOME_W        4
`define HLD_BUF_ADDR_W       11
`define HLD_BUF_DATA_W       39
`define HLD_BASIS_CFG_W      6
`define HLD_ENG_TERM_CFG_W   4
`define HLD_COEF_W           24
`ifndef HLD_VEC_W
`define HLD_VEC_W            1536
`endif
`ifndef HLD_NE_ENTRIES
`define HLD_NE_ENTRIES       560
`endif
`ifndef HLD_NE_ADDR_W
`define HLD_NE_ADDR_W        10
`endif
`define HLD_NE_DATA_W        72
`define HLD_NMSE_W           16
`define HLD_ALIGN_LEN        3968
`ifndef HLD_CORR_LAGS
`define HLD_CORR_LAGS        65
`endif
// Lags in flight in the alignment's correlator. The alignment sets its
// own 16, so the size reduces only the correlator laid out on its own.
`ifndef HLD_ALIGN_GROUP_LAGS
`define HLD_ALIGN_GROUP_LAGS 16
`endif
`define HLD_CORR_LEN         1024

// Alignment, capture, accumulator and solver fields
`define HLD_MODE_W           2
`define HLD_FRAC_W           5
`ifndef HLD_LAG_W
`define HLD_LAG_W            7
`endif
`define HLD_DELAY_HELD_BIT   16
`define HLD_OBS_OFFSET_W     12
`define HLD_BUF_SLOTS        4
`define HLD_BASIS_POWER_W    3
`define HLD_HIST_DEPTH       4
`define HLD_RPOW_POWERS      8
`define HLD_RPOW_W           17
`define HLD_TARGET_W         19
`define HLD_ACC_W            48
`define HLD_CORR_TAG_W       4
`ifndef HLD_CORR_MACS
`define HLD_CORR_MACS        16
`endif
`ifndef HLD_CORR_MAC_COUNT_W
`define HLD_CORR_MAC_COUNT_W 5
`endif
`define HLD_CORR_PASS_W      6
`define HLD_SOLVER_EXP_W     9
`define HLD_SOLVER_SHIFT_W   11
`define HLD_SOLVER_EB_W      10
`define HLD_SOLVER_OPA_W     40
`define HLD_SOLVER_OPB_W     48
`define HLD_NE_MANT_W        32
`define HLD_NE_EXP_W         8
`define HLD_REGFILE_ADDR_W   7
`define HLD_REGFILE_DATA_W   64

// Engine configuration and status fields
`define HLD_SLOT_LEN_W       20
`ifndef HLD_SLOT_LEN_MIN
`define HLD_SLOT_LEN_MIN     64
`endif
`define HLD_SLOT_INDEX_W     32
`define HLD_SETTLE_W         12
`ifndef HLD_NUM_BASIS_W
`define HLD_NUM_BASIS_W      6
`endif
`ifndef HLD_BASIS_INDEX_W
`define HLD_BASIS_INDEX_W    5
`endif
`define HLD_MU_W             16
`define HLD_LAMBDA_W         16
`define HLD_FAULT_LIMIT_W    8
`define HLD_CONSEC_W         8
`define HLD_NMSE_LIMIT_W     16
`define HLD_POWER_MIN_W      16
`define HLD_SAT_LIMIT_W      10
`define HLD_CORR_MIN_W       16
`define HLD_GAIN_W           16
`define HLD_JOB_SLOTS_W      8
`define HLD_SLACK_W          8
`define HLD_JOB_STATUS_W     16
`define HLD_ENG_STATUS_W     16
`define HLD_STORE_ADDR_W     11
`define HLD_REG_DATA_W       32
`define HLD_COUNTER_W        32
`define HLD_DELAY_W          11
`define HLD_RAM_WORD_W       39
`define HLD_RAM_ADDR_W       11

// Engine scheduler fields
`define HLD_OBS_OFFSET_W     12
`define HLD_MODE_W           2
`define HLD_JOB_KIND_W       2
`define HLD_SLOT_LEFT_W      10

// Job outcome codes
`define HLD_OUT_NONE         4'd0
`define HLD_OUT_COMMITTED    4'd1
`define HLD_OUT_ROLLED_BACK  4'd2
`define HLD_OUT_CAPTURE_GAP  4'd3
`define HLD_OUT_FEEDBACK     4'd4
`define HLD_OUT_SATURATION   4'd5
`define HLD_OUT_ALIGNMENT    4'd6
`define HLD_OUT_SOLVER       4'd7
`define HLD_OUT_CONVERSION   4'd8
`define HLD_OUT_OVERRUN      4'd9
`define HLD_OUT_NO_SIGNAL    4'd10
`define HLD_OUT_DROPPED      4'd11

`endif
