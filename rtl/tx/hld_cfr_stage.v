// ============================================================================
// hld_cfr_stage.v : peak-cancellation crest reduction stage
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_stage (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // stage input, one sample per advance
    input wire                 in_real,
    input wire [`HLD_IQ_W-1:0] in_data,
    input wire                 in_bank,

    // stage output, HLD_LAT_CFR_STAGE advances later
    output wire                 out_real,
    output wire [`HLD_IQ_W-1:0] out_data,
    output wire                 out_bank,

    // pulse banks, entry k at [36k+35:36k] as {Q, I}
    input  wire [`HLD_PULSE_BANK_W-1:0] pulse_bank0,
    input  wire [`HLD_PULSE_BANK_W-1:0] pulse_bank1,
    input  wire [`HLD_CFR_THRESH_W-1:0] thresh_bank0,
    input  wire [`HLD_CFR_THRESH_W-1:0] thresh_bank1,
    input  wire                         null_bank0,
    input  wire                         null_bank1,
    output wire [                  1:0] bank_in_use,

    // one pulse per allocation or clip
    output wire ev_pulse,
    output wire ev_clip
);

endmodule
