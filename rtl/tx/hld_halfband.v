// ============================================================================
// hld_halfband.v : 2x polyphase half-band interpolator
// ============================================================================

`include "hld_defs.vh"

module hld_halfband (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    input wire                 in_real,
    input wire [`HLD_IQ_W-1:0] in_data,

    // {Q1, I1, Q0, I0}, HLD_LAT_HALFBAND advances later
    output wire                   out_real,
    output wire [`HLD_BEAT_W-1:0] out_data
);

endmodule
