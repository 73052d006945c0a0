// ============================================================================
// hld_pulse_builder.v : composite cancellation pulse builder
// ============================================================================

`include "hld_defs.vh"

module hld_pulse_builder (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    clear,
    input wire                    adv,
    input wire [`HLD_INDEX_W-1:0] sample_index,

    // shadow settings, carrier c at slice c
    input wire [                            `HLD_CFR_THRESH_W-1:0] shadow_thresh1,
    input wire [                            `HLD_CFR_THRESH_W-1:0] shadow_thresh2,
    input wire [                            `HLD_NUM_CARRIERS-1:0] shadow_car_enable,
    input wire [            `HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] shadow_car_freq,
    input wire [          `HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] shadow_car_weight,
    input wire [`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] shadow_car_proto,
    input wire                                                     commit,

    // drain state from both stages
    input wire [1:0] bank_in_use,

    // banks
    output wire [`HLD_PULSE_BANK_W-1:0] pulse_bank0,
    output wire [`HLD_PULSE_BANK_W-1:0] pulse_bank1,
    output wire [`HLD_CFR_THRESH_W-1:0] thresh1_bank0,
    output wire [`HLD_CFR_THRESH_W-1:0] thresh1_bank1,
    output wire [`HLD_CFR_THRESH_W-1:0] thresh2_bank0,
    output wire [`HLD_CFR_THRESH_W-1:0] thresh2_bank1,
    output wire                         null_bank0,
    output wire                         null_bank1,

    // bank tag of the sample taken in this advance
    output wire sample_bank,

    // status and events
    output wire                    commit_pending,
    output wire [`HLD_INDEX_W-1:0] switch_index,
    output wire                    cfr_bank,
    output wire                    cfr_active,
    output wire                    ev_switch
);

endmodule
