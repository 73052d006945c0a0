// ============================================================================
// hld_eng_capture.v : observation select, settling and capture
// ============================================================================

`include "hld_defs.vh"

// Buffer slot order in the buf_* buses: 0 transmit lane 0, 1 transmit lane 1,
// 2 observed lane 0, 3 observed lane 1.
module hld_eng_capture (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    input  wire                       abort,
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    output wire [   `HLD_INDEX_W-1:0] capture_index,
    output wire [ `HLD_NUM_PATHS-1:0] holding,

    // configuration
    input wire [11:0] settle,
    input wire [11:0] obs_offset,
    input wire [15:0] tx_power_min,
    input wire [15:0] obs_power_min,
    input wire [ 9:0] sat_limit,

    // transmit taps and swap state of every path
    input wire [             `HLD_NUM_PATHS-1:0] tap_adv,
    input wire [             `HLD_NUM_PATHS-1:0] tap_real,
    input wire [ `HLD_NUM_PATHS*`HLD_BEAT_W-1:0] tap_data,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] tap_index,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,

    // observation stream
    input  wire                       s_axis_obs_tvalid,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                  3:0] buf_en,
    output wire [                  3:0] buf_wr,
    output wire [4*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [4*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [4*`HLD_BUF_DATA_W-1:0] buf_rdata
);

endmodule
