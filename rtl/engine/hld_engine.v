// ============================================================================
// hld_engine.v : shared adaptation engine
// ============================================================================

`include "hld_defs.vh"

module hld_engine (
    input wire clk,
    input wire rst_n,
    input wire engine_reset,

    // transmit taps and path state
    input wire [             `HLD_NUM_PATHS-1:0] tap_adv,
    input wire [             `HLD_NUM_PATHS-1:0] tap_real,
    input wire [ `HLD_NUM_PATHS*`HLD_BEAT_W-1:0] tap_data,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] tap_index,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_write_blocked,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_bank,
    input wire [             `HLD_NUM_PATHS-1:0] ev_swap_done,

    // software swap requests in, swap requests to the paths out
    input  wire [`HLD_NUM_PATHS-1:0] sw_swap_req,
    output wire [`HLD_NUM_PATHS-1:0] path_swap_req,

    // engine load ports, used by a path while engine_owns is set
    output wire [                 `HLD_NUM_PATHS-1:0] engine_owns,
    output wire [                 `HLD_NUM_PATHS-1:0] eng_term_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_term_sel,
    output wire [ `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] eng_term_wdata,
    output wire [                 `HLD_NUM_PATHS-1:0] eng_lut_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_lut_term,
    output wire [ `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] eng_lut_idx,
    output wire [`HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] eng_lut_wdata,

    // observation receiver
    input  wire                       s_axis_obs_tvalid,
    output wire                       s_axis_obs_tready,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // register bus
    input  wire                        reg_wr,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [`HLD_AXIL_DATA_W-1:0] reg_wr_data,
    output wire                        reg_wr_error,
    input  wire                        reg_rd,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_rd_addr,
    output wire                        reg_rd_valid,
    output wire [`HLD_AXIL_DATA_W-1:0] reg_rd_data,
    output wire                        reg_rd_error,

    // mode status and events
    output wire [`HLD_NUM_PATHS*2-1:0] mode_req,
    output wire [`HLD_NUM_PATHS*2-1:0] mode,
    output wire [  `HLD_NUM_PATHS-1:0] ev_job_fault,
    output wire [  `HLD_NUM_PATHS-1:0] ev_quarantine,
    output wire [  `HLD_NUM_PATHS-1:0] ev_deadline_miss
);

endmodule
