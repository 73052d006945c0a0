// ============================================================================
// hld_tx_path.v : one transmit path, input to DAC
// ============================================================================

`include "hld_defs.vh"

module hld_tx_path (
    input wire clk,
    input wire rst_n,
    input wire path_reset,

    // input stream
    input  wire                 s_axis_tx_tvalid,
    output wire                 s_axis_tx_tready,
    input  wire [`HLD_IQ_W-1:0] s_axis_tx_tdata,

    // DAC stream
    output wire                   m_axis_dac_tvalid,
    input  wire                   m_axis_dac_tready,
    output wire [`HLD_BEAT_W-1:0] m_axis_dac_tdata,

    // crest reduction shadow settings and commit
    input wire [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh1,
    input wire [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh2,
    input wire [                            `HLD_NUM_CARRIERS-1:0] car_enable,
    input wire [            `HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] car_freq,
    input wire [          `HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] car_weight,
    input wire [`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] car_proto,
    input wire                                                     cfr_commit,

    // predistortion control and inactive bank writes
    input  wire                                          swap_req,
    input  wire [                   `HLD_BOUNDARY_W-1:0] boundary_period,
    input  wire [                   `HLD_BOUNDARY_W-1:0] boundary_offset,
    input  wire                                          boundary_restart,
    input  wire                                          dpd_term_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] dpd_term_sel,
    input  wire [                   `HLD_TERM_CFG_W-1:0] dpd_term_wdata,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] dpd_term_rdata,
    input  wire                                          dpd_lut_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] dpd_lut_term,
    input  wire [                   `HLD_LUT_ADDR_W-1:0] dpd_lut_idx,
    input  wire [                  `HLD_LUT_ENTRY_W-1:0] dpd_lut_wdata,

    // status
    output wire                    commit_pending,
    output wire                    cfr_bank,
    output wire                    cfr_active,
    output wire                    dpd_bank,
    output wire                    dpd_valid,
    output wire                    swap_armed,
    output wire                    dpd_write_blocked,
    output wire [`HLD_INDEX_W-1:0] sample_index,
    output wire [`HLD_INDEX_W-1:0] swap_index,
    output wire [`HLD_INDEX_W-1:0] switch_index,

    // events, one clock each
    output wire ev_underflow,
    output wire ev_pulse1,
    output wire ev_clip1,
    output wire ev_pulse2,
    output wire ev_clip2,
    output wire ev_swap_done,
    output wire ev_cfr_switch,

    // capture tap at the actuator input
    output wire                    tap_adv,
    output wire                    tap_real,
    output wire [ `HLD_BEAT_W-1:0] tap_data,
    output wire [`HLD_INDEX_W-1:0] tap_index
);

    // ------------------------------------------------------------------------
    // Declarations
    // ------------------------------------------------------------------------
    localparam IQ_W = `HLD_IQ_W;
    localparam BEAT_W = `HLD_BEAT_W;
    localparam INDEX_W = `HLD_INDEX_W;

    wire                         adv;
    wire                         out_ready;
    wire                         in_push_valid;
    wire                         in_slice_ready;
    wire                         in_slice_valid;
    wire [             IQ_W-1:0] in_slice_data;
    wire                         out_slice_valid;
    wire                         out_push;

    wire [          INDEX_W-1:0] index_reg;
    wire [          INDEX_W-1:0] dpd_index_reg;

    wire                         in_reg_real;
    wire [             IQ_W-1:0] in_reg_data;
    wire                         in_reg_bank;

    wire                         sample_bank;
    wire [`HLD_PULSE_BANK_W-1:0] pulse_bank0;
    wire [`HLD_PULSE_BANK_W-1:0] pulse_bank1;
    wire [`HLD_CFR_THRESH_W-1:0] thresh1_bank0;
    wire [`HLD_CFR_THRESH_W-1:0] thresh1_bank1;
    wire [`HLD_CFR_THRESH_W-1:0] thresh2_bank0;
    wire [`HLD_CFR_THRESH_W-1:0] thresh2_bank1;
    wire                         null_bank0;
    wire                         null_bank1;
    wire [                  1:0] bank_in_use1;
    wire [                  1:0] bank_in_use2;
    wire [                  1:0] bank_in_use;

    wire                         cfr1_real;
    wire [             IQ_W-1:0] cfr1_data;
    wire                         cfr1_bank;
    wire                         cfr2_real;
    wire [             IQ_W-1:0] cfr2_data;
    // The bank tag ends at stage 2, the interpolator has no banks
    /* verilator lint_off UNUSEDSIGNAL */
    wire                         cfr2_bank;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                         hb_real;
    wire [           BEAT_W-1:0] hb_data;
    wire                         dpd_real;
    wire [           BEAT_W-1:0] dpd_data;

    wire [           BEAT_W-1:0] out_reg_data;

    // ------------------------------------------------------------------------
    // Advance, sample index and stage registers
    // ------------------------------------------------------------------------
    hld_tx_path_control u_control (
        .clk              (clk),
        .rst_n            (rst_n),
        .path_reset       (path_reset),
        .s_axis_tx_tvalid (s_axis_tx_tvalid),
        .s_axis_tx_tready (s_axis_tx_tready),
        .in_push_valid    (in_push_valid),
        .in_slice_ready   (in_slice_ready),
        .in_slice_valid   (in_slice_valid),
        .in_slice_data    (in_slice_data),
        .out_ready        (out_ready),
        .out_push         (out_push),
        .out_slice_valid  (out_slice_valid),
        .m_axis_dac_tvalid(m_axis_dac_tvalid),
        .adv              (adv),
        .ev_underflow     (ev_underflow),
        .sample_index     (index_reg),
        .dpd_index        (dpd_index_reg),
        .sample_bank      (sample_bank),
        .in_real          (in_reg_real),
        .in_data          (in_reg_data),
        .in_bank          (in_reg_bank),
        .bank_in_use1     (bank_in_use1),
        .bank_in_use2     (bank_in_use2),
        .bank_in_use      (bank_in_use),
        .dpd_real         (dpd_real),
        .dpd_data         (dpd_data),
        .out_data         (out_reg_data)
    );

    assign sample_index = index_reg;

    // ------------------------------------------------------------------------
    // Input slice
    // ------------------------------------------------------------------------
    hld_stream_fifo2 #(
        .WIDTH(IQ_W)
    ) u_in_slice (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (path_reset),
        .s_tvalid(in_push_valid),
        .s_tready(in_slice_ready),
        .s_tdata (s_axis_tx_tdata),
        .m_tvalid(in_slice_valid),
        .m_tready(adv),
        .m_tdata (in_slice_data)
    );

    // ------------------------------------------------------------------------
    // Pulse banks
    // ------------------------------------------------------------------------
    hld_pulse_builder u_builder (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (path_reset),
        .adv              (adv),
        .sample_index     (index_reg),
        .shadow_thresh1   (cfr_thresh1),
        .shadow_thresh2   (cfr_thresh2),
        .shadow_car_enable(car_enable),
        .shadow_car_freq  (car_freq),
        .shadow_car_weight(car_weight),
        .shadow_car_proto (car_proto),
        .commit           (cfr_commit),
        .bank_in_use      (bank_in_use),
        .pulse_bank0      (pulse_bank0),
        .pulse_bank1      (pulse_bank1),
        .thresh1_bank0    (thresh1_bank0),
        .thresh1_bank1    (thresh1_bank1),
        .thresh2_bank0    (thresh2_bank0),
        .thresh2_bank1    (thresh2_bank1),
        .null_bank0       (null_bank0),
        .null_bank1       (null_bank1),
        .sample_bank      (sample_bank),
        .commit_pending   (commit_pending),
        .switch_index     (switch_index),
        .cfr_bank         (cfr_bank),
        .cfr_active       (cfr_active),
        .ev_switch        (ev_cfr_switch)
    );

    // ------------------------------------------------------------------------
    // Crest reduction
    // ------------------------------------------------------------------------
    hld_cfr_stage u_cfr1 (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (path_reset),
        .adv         (adv),
        .in_real     (in_reg_real),
        .in_data     (in_reg_data),
        .in_bank     (in_reg_bank),
        .out_real    (cfr1_real),
        .out_data    (cfr1_data),
        .out_bank    (cfr1_bank),
        .pulse_bank0 (pulse_bank0),
        .pulse_bank1 (pulse_bank1),
        .thresh_bank0(thresh1_bank0),
        .thresh_bank1(thresh1_bank1),
        .null_bank0  (null_bank0),
        .null_bank1  (null_bank1),
        .bank_in_use (bank_in_use1),
        .ev_pulse    (ev_pulse1),
        .ev_clip     (ev_clip1)
    );

    hld_cfr_stage u_cfr2 (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (path_reset),
        .adv         (adv),
        .in_real     (cfr1_real),
        .in_data     (cfr1_data),
        .in_bank     (cfr1_bank),
        .out_real    (cfr2_real),
        .out_data    (cfr2_data),
        .out_bank    (cfr2_bank),
        .pulse_bank0 (pulse_bank0),
        .pulse_bank1 (pulse_bank1),
        .thresh_bank0(thresh2_bank0),
        .thresh_bank1(thresh2_bank1),
        .null_bank0  (null_bank0),
        .null_bank1  (null_bank1),
        .bank_in_use (bank_in_use2),
        .ev_pulse    (ev_pulse2),
        .ev_clip     (ev_clip2)
    );

    // ------------------------------------------------------------------------
    // Interpolator
    // ------------------------------------------------------------------------
    hld_halfband u_halfband (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (path_reset),
        .adv     (adv),
        .in_real (cfr2_real),
        .in_data (cfr2_data),
        .out_real(hb_real),
        .out_data(hb_data)
    );

    // ------------------------------------------------------------------------
    // Predistortion
    // ------------------------------------------------------------------------
    hld_dpd_actuator u_dpd (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (path_reset),
        .adv             (adv),
        .in_real         (hb_real),
        .in_data         (hb_data),
        .in_index        (dpd_index_reg),
        .out_real        (dpd_real),
        .out_data        (dpd_data),
        .swap_req        (swap_req),
        .boundary_period (boundary_period),
        .boundary_offset (boundary_offset),
        .boundary_restart(boundary_restart),
        .term_wr         (dpd_term_wr),
        .term_sel        (dpd_term_sel),
        .term_wdata      (dpd_term_wdata),
        .term_rdata      (dpd_term_rdata),
        .lut_wr          (dpd_lut_wr),
        .lut_term        (dpd_lut_term),
        .lut_idx         (dpd_lut_idx),
        .lut_wdata       (dpd_lut_wdata),
        .bank            (dpd_bank),
        .bank_valid      (dpd_valid),
        .swap_armed      (swap_armed),
        .write_blocked   (dpd_write_blocked),
        .swap_index      (swap_index),
        .ev_swap_done    (ev_swap_done)
    );

    assign tap_adv   = adv;
    assign tap_real  = hb_real;
    assign tap_data  = hb_data;
    assign tap_index = dpd_index_reg;

    // ------------------------------------------------------------------------
    // Output slice
    // ------------------------------------------------------------------------
    hld_stream_fifo2 #(
        .WIDTH(BEAT_W)
    ) u_out_slice (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (path_reset),
        .s_tvalid(out_push),
        .s_tready(out_ready),
        .s_tdata (out_reg_data),
        .m_tvalid(out_slice_valid),
        .m_tready(m_axis_dac_tready),
        .m_tdata (m_axis_dac_tdata)
    );

endmodule
