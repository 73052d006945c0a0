// ============================================================================
// hld_eng_corr.v : correlation accumulator and normal equations
// ============================================================================

`include "hld_defs.vh"

// NE entry data is {exponent[7:0], im[31:0], re[31:0]}. Read port a serves
// the solver and port b the register window. A read is held until its ack.
module hld_eng_corr (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    input  wire                       abort,
    output wire                       busy,
    output wire                       done,
    output wire [`HLD_LUT_ADDR_W-1:0] highest_bin,

    // configuration
    input wire [                                       5:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                                      15:0] mu,

    // applied set, basis j at [48j+47:48j] as {im, re}
    input wire [     `HLD_VEC_W-1:0] applied_vec,
    input wire [`HLD_LUT_ADDR_W-1:0] applied_bin,

    // normal equation reads
    input  wire                      ne_a_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_a_addr,
    output wire                      ne_a_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_a_data,
    input  wire                      ne_b_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_b_addr,
    output wire                      ne_b_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_b_data,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                  3:0] buf_en,
    output wire [                  3:0] buf_wr,
    output wire [4*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [4*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [4*`HLD_BUF_DATA_W-1:0] buf_rdata
);

endmodule
