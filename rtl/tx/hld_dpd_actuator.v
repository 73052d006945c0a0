// ============================================================================
// hld_dpd_actuator.v : LUT-based GMP predistortion actuator
// ============================================================================

`include "hld_defs.vh"

module hld_dpd_actuator (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // beat at the actuator input and its sample index
    input wire                    in_real,
    input wire [ `HLD_BEAT_W-1:0] in_data,
    input wire [`HLD_INDEX_W-1:0] in_index,

    // HLD_LAT_DPD advances later
    output wire                   out_real,
    output wire [`HLD_BEAT_W-1:0] out_data,

    // swap control
    input wire                       swap_req,
    input wire [`HLD_BOUNDARY_W-1:0] boundary_period,
    input wire [`HLD_BOUNDARY_W-1:0] boundary_offset,
    input wire                       boundary_restart,

    // inactive bank writes
    input  wire                                          term_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] term_sel,
    input  wire [                   `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] term_rdata,
    input  wire                                          lut_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] lut_term,
    input  wire [                   `HLD_LUT_ADDR_W-1:0] lut_idx,
    input  wire [                  `HLD_LUT_ENTRY_W-1:0] lut_wdata,

    // status and events
    output wire                    bank,
    output wire                    bank_valid,
    output wire                    swap_armed,
    output wire                    write_blocked,
    output wire [`HLD_INDEX_W-1:0] swap_index,
    output wire                    ev_swap_done
);

endmodule
