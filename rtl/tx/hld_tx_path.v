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

endmodule
