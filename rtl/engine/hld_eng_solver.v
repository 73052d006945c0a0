// ============================================================================
// hld_eng_solver.v : Cholesky solver and LUT conversion
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control, mode 0 solves the normal equations, 1 converts vector_in
    input  wire                       start,
    input  wire                       mode,
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    input  wire [`HLD_LUT_ADDR_W-1:0] highest_bin,
    input  wire                       abort,
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    output wire [`HLD_LUT_ADDR_W-1:0] result_bin,

    // configuration
    input wire [                                       5:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                                      15:0] lambda,

    // starting vector, basis j at [48j+47:48j] as {im, re}
    input wire [`HLD_VEC_W-1:0] vector_in,

    // solved vector, one basis entry per valid
    output wire                     vector_valid,
    output wire [              4:0] vector_index,
    output wire [2*`HLD_COEF_W-1:0] vector_data,

    // normal equation reads
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data,

    // load port of the path being served
    input  wire                        write_blocked,
    output wire                        term_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] term_sel,
    output wire [ `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire                        lut_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] lut_term,
    output wire [ `HLD_LUT_ADDR_W-1:0] lut_idx,
    output wire [`HLD_LUT_ENTRY_W-1:0] lut_wdata
);

endmodule
