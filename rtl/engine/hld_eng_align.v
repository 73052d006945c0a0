// ============================================================================
// hld_eng_align.v : delay, gain and error of a capture
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                      start,
    input  wire                      abort,
    output wire                      busy,
    output wire                      done,
    output wire [`HLD_OUTCOME_W-1:0] result,

    // configuration and gain reference
    input  wire [           15:0] corr_min,
    input  wire [           15:0] gain_ref,
    input  wire                   gain_latch,
    output wire [           15:0] gain_out,
    output wire [`HLD_NMSE_W-1:0] nmse,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                  3:0] buf_en,
    output wire [                  3:0] buf_wr,
    output wire [4*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [4*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [4*`HLD_BUF_DATA_W-1:0] buf_rdata
);

endmodule
