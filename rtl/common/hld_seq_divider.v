// ============================================================================
// hld_seq_divider.v : sequential unsigned restoring divider
// ============================================================================

// One quotient bit per clock. quotient = floor(dividend / divisor), valid
// with done. A zero divisor gives an all-ones quotient.
module hld_seq_divider #(
    parameter DIVIDEND_W = 48,
    parameter DIVISOR_W  = 34,
    parameter QUOTIENT_W = 33
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  busy,
    output wire                  done,
    output wire [QUOTIENT_W-1:0] quotient
);

endmodule
