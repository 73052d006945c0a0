// ============================================================================
// hld_dfe_top_write_select.v : inactive bank write ports by owner
// ============================================================================

`include "hld_defs.vh"

module hld_dfe_top_write_select (
    input wire [`HLD_NUM_PATHS-1:0] engine_owns,

    // register file writes, path p at slice p
    input wire [                 `HLD_NUM_PATHS-1:0] dpd_term_wr,
    input wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_term_sel,
    input wire [ `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] dpd_term_wdata,
    input wire [                 `HLD_NUM_PATHS-1:0] dpd_lut_wr,
    input wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_lut_term,
    input wire [ `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] dpd_lut_idx,
    input wire [`HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] dpd_lut_wdata,

    // engine writes
    input wire [                 `HLD_NUM_PATHS-1:0] eng_term_wr,
    input wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_term_sel,
    input wire [ `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] eng_term_wdata,
    input wire [                 `HLD_NUM_PATHS-1:0] eng_lut_wr,
    input wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_lut_term,
    input wire [ `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] eng_lut_idx,
    input wire [`HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] eng_lut_wdata,

    // actuator writes
    output wire [                 `HLD_NUM_PATHS-1:0] term_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] term_sel,
    output wire [ `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] term_wdata,
    output wire [                 `HLD_NUM_PATHS-1:0] lut_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] lut_term,
    output wire [ `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] lut_idx,
    output wire [`HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] lut_wdata
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam TERM_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_TERM_CFG_W;
    localparam LUT_ADDR_W = `HLD_LUT_ADDR_W;
    localparam LUT_ENTRY_W = `HLD_LUT_ENTRY_W;

    // ------------------------------------------------------------------------
    // Owner select
    // ------------------------------------------------------------------------
    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_path
            // Inactive bank writes from the owner of the bank
            assign term_wr[path] = engine_owns[path] ? eng_term_wr[path] : dpd_term_wr[path];
            assign term_sel[path*TERM_W+:TERM_W] = engine_owns[path] ?
                eng_term_sel[path*TERM_W+:TERM_W] : dpd_term_sel[path*TERM_W+:TERM_W];
            assign term_wdata[path*TERM_CFG_W+:TERM_CFG_W] = engine_owns[path] ?
                eng_term_wdata[path*TERM_CFG_W+:TERM_CFG_W] :
                dpd_term_wdata[path*TERM_CFG_W+:TERM_CFG_W];
            assign lut_wr[path] = engine_owns[path] ? eng_lut_wr[path] : dpd_lut_wr[path];
            assign lut_term[path*TERM_W+:TERM_W] = engine_owns[path] ?
                eng_lut_term[path*TERM_W+:TERM_W] : dpd_lut_term[path*TERM_W+:TERM_W];
            assign lut_idx[path*LUT_ADDR_W+:LUT_ADDR_W] = engine_owns[path] ?
                eng_lut_idx[path*LUT_ADDR_W+:LUT_ADDR_W] : dpd_lut_idx[path*LUT_ADDR_W+:LUT_ADDR_W];
            assign lut_wdata[path*LUT_ENTRY_W+:LUT_ENTRY_W] = engine_owns[path] ?
                eng_lut_wdata[path*LUT_ENTRY_W+:LUT_ENTRY_W] :
                dpd_lut_wdata[path*LUT_ENTRY_W+:LUT_ENTRY_W];
        end
    endgenerate

endmodule
