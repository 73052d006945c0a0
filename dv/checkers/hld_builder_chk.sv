// ============================================================================
// hld_builder_chk.sv : pulse builder commit and bank assertions
// ============================================================================

`include "hld_defs.vh"

module hld_builder_chk (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     clear,
    input logic                                                     adv,
    input logic [                                 `HLD_INDEX_W-1:0] sample_index,
    input logic                                                     commit,
    input logic [                                              1:0] bank_in_use,
    input logic [                            `HLD_PULSE_BANK_W-1:0] pulse_bank0,
    input logic [                            `HLD_PULSE_BANK_W-1:0] pulse_bank1,
    input logic [                            `HLD_CFR_THRESH_W-1:0] thresh1_bank0,
    input logic [                            `HLD_CFR_THRESH_W-1:0] thresh1_bank1,
    input logic [                            `HLD_CFR_THRESH_W-1:0] thresh2_bank0,
    input logic [                            `HLD_CFR_THRESH_W-1:0] thresh2_bank1,
    input logic                                                     null_bank0,
    input logic                                                     null_bank1,
    input logic                                                     sample_bank,
    input logic                                                     commit_pending,
    input logic [                                 `HLD_INDEX_W-1:0] switch_index,
    input logic                                                     cfr_bank,
    input logic                                                     cfr_active,
    input logic                                                     ev_switch,
    input logic [                            `HLD_CAR_WEIGHT_W-1:0] budget0,
    input logic [                            `HLD_CAR_WEIGHT_W-1:0] budget1,
    input logic [                            `HLD_NUM_CARRIERS-1:0] car_enable,
    input logic [                            `HLD_CFR_THRESH_W-1:0] shadow_thresh1,
    input logic [                            `HLD_CFR_THRESH_W-1:0] shadow_thresh2,
    input logic [            `HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] shadow_car_freq,
    input logic [          `HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] shadow_car_weight,
    input logic [`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] shadow_car_proto,
    input logic [                                              2:0] build_state,
    input logic                                                     build_bank,
    input logic                                                     build_start,
    input logic                                                     divide_start,
    input logic                                                     divide_done,
    input logic [                                             33:0] divisor,
    input logic [                                             31:0] weight0,
    input logic [                                             31:0] weight1
);

    localparam int ENTRY_W = `HLD_PULSE_ENTRY_W;
    localparam int CENTRE = `HLD_PULSE_CENTRE;
    localparam logic [ENTRY_W-1:0] CENTRE_ENTRY = {18'd0, 18'd65536};
    localparam logic [2:0] BUILD_IDLE = 3'd0;
    localparam logic [2:0] BUILD_WAIT = 3'd1;
    localparam logic [2:0] BUILD_CHECK = 3'd4;
    localparam logic [31:0] WEIGHT_MAX = 32'hFFFF_FFFF;
    localparam int BANK_ALL = `HLD_PULSE_BANK_W + 2 * `HLD_CFR_THRESH_W + 1;
    localparam int SHADOW_W = 2 * `HLD_CFR_THRESH_W + `HLD_NUM_CARRIERS *
        (1 + `HLD_CAR_FREQ_W + `HLD_CAR_WEIGHT_W + `HLD_PROTO_LEN * `HLD_PROTO_W);

    wire                       build_busy = (build_state != BUILD_IDLE);
    wire signed [        31:0] lead = sample_index - switch_index + 1;
    wire                       reached = (lead >= 0);
    wire                       switch_now = commit_pending && adv && !clear && reached;
    wire        [        31:0] commit_switch = sample_index + `HLD_CFR_SWITCH_DELAY;
    wire        [BANK_ALL-1:0] bank0 = {pulse_bank0, thresh1_bank0, thresh2_bank0, null_bank0};
    wire        [BANK_ALL-1:0] bank1 = {pulse_bank1, thresh1_bank1, thresh2_bank1, null_bank1};
    wire        [ ENTRY_W-1:0] centre0 = pulse_bank0[CENTRE*ENTRY_W+:ENTRY_W];
    wire        [ ENTRY_W-1:0] centre1 = pulse_bank1[CENTRE*ENTRY_W+:ENTRY_W];
    wire                       active_null = cfr_bank ? null_bank1 : null_bank0;
    wire        [SHADOW_W-1:0] shadow = {
        shadow_thresh1, shadow_thresh2, car_enable, shadow_car_freq, shadow_car_weight, shadow_car_proto
    };

    // ------------------------------------------------------------------------
    // Previous clock
    // ------------------------------------------------------------------------

    logic                      clear_q;
    logic                      pending_q;
    logic                      switch_q;
    logic                      cfr_bank_q;
    logic       [         1:0] in_use_q;
    logic       [        31:0] commit_switch_q;
    logic       [BANK_ALL-1:0] bank0_q;
    logic       [BANK_ALL-1:0] bank1_q;

    // A reset of one clock leaves the next clock comparing with the clock
    // before it, so the reset is taken here as a path reset that left the
    // builder idle with bank 0 active.
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            clear_q    <= 1'b1;
            pending_q  <= 1'b0;
            switch_q   <= 1'b0;
            cfr_bank_q <= 1'b0;
        end else begin
            clear_q    <= clear;
            pending_q  <= commit_pending;
            switch_q   <= switch_now;
            cfr_bank_q <= cfr_bank;
        end
        in_use_q        <= bank_in_use;
        commit_switch_q <= commit_switch;
        bank0_q         <= bank0;
        bank1_q         <= bank1;
    end

    wire bank0_changed = !clear_q && (bank0 != bank0_q);
    wire bank1_changed = !clear_q && (bank1 != bank1_q);

    // ------------------------------------------------------------------------
    // Commit and switch
    // ------------------------------------------------------------------------

    a_commit_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n) commit |-> !commit_pending)
    else $error("hld_builder_chk: commit while a commit is pending");

    a_commit_switch_index :
    assert property (@(posedge clk) disable iff (!rst_n) commit |=> switch_index == commit_switch_q)
    else $error("hld_builder_chk: switch index is not the commit index plus the delay");

    a_commit_pending :
    assert property (@(posedge clk) disable iff (!rst_n) commit && !clear |=> commit_pending)
    else $error("hld_builder_chk: accepted commit is not pending");

    a_tag_active :
    assert property (@(posedge clk) disable iff (!rst_n) sample_bank == cfr_bank)
    else $error("hld_builder_chk: sample tagged with a bank that is not active");

    a_commit_in_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit && clear |=> !commit_pending && (cfr_bank ? null_bank0 : null_bank1))
    else $error("hld_builder_chk: commit in a path reset not cancelled at once");

    a_switch_at_sample :
    assert property (@(posedge clk) disable iff (!rst_n) switch_now |=> cfr_bank != $past(
        cfr_bank
    ) && !commit_pending)
    else $error("hld_builder_chk: bank not switched as SAMPLE_INDEX reaches the switch sample");

    a_switch_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        switch_q |-> ev_switch && !commit_pending && cfr_bank != cfr_bank_q)
    else $error("hld_builder_chk: switch did not move the active bank");

    a_event_only_at_switch :
    assert property (@(posedge clk) disable iff (!rst_n) ev_switch |-> switch_q)
    else $error("hld_builder_chk: switch event without a switch sample");

    a_pending_falls :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q && !commit_pending |-> ev_switch || clear_q)
    else $error("hld_builder_chk: pending fell without switch or path reset");

    a_active_bank_steady :
    assert property (@(posedge clk) disable iff (!rst_n) !switch_q |-> cfr_bank == cfr_bank_q)
    else $error("hld_builder_chk: active bank changed outside a switch");

    a_cfr_active :
    assert property (@(posedge clk) disable iff (!rst_n) cfr_active == !active_null)
    else $error("hld_builder_chk: CFR_ACTIVE does not follow the active bank");

    // ------------------------------------------------------------------------
    // Build
    // ------------------------------------------------------------------------

    a_build_only_pending :
    assert property (@(posedge clk) disable iff (!rst_n) build_busy |-> commit_pending)
    else $error("hld_builder_chk: build running without a pending commit");

    a_build_target :
    assert property (@(posedge clk) disable iff (!rst_n) build_busy |-> build_bank != cfr_bank)
    else $error("hld_builder_chk: build targets the active bank");

    a_build_start_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        build_start |-> build_state == BUILD_WAIT && !bank_in_use[build_bank])
    else $error("hld_builder_chk: build started while its bank is in use");

    a_build_before_switch :
    assert property (@(posedge clk) disable iff (!rst_n) switch_now |-> !build_busy)
    else $error("hld_builder_chk: switch sample reached before the build finished");

    // Shadow writes are refused while a commit is pending, so the bank being
    // built sees the settings of its commit clock throughout.
    a_build_shadow_stable :
    assert property (@(posedge clk) disable iff (!rst_n) build_busy |-> $stable(shadow))
    else $error("hld_builder_chk: shadow settings changed while the bank is built");

    a_built_bank_not_tagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        adv && build_busy |-> sample_bank != build_bank)
    else $error("hld_builder_chk: sample tagged with the bank being built");

    a_bank0_held_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank0_changed |-> !in_use_q[0] && cfr_bank_q)
    else $error("hld_builder_chk: bank 0 written while active or in use");

    a_bank1_held_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank1_changed |-> !in_use_q[1] && !cfr_bank_q)
    else $error("hld_builder_chk: bank 1 written while active or in use");

    a_centre_bank0 :
    assert property (@(posedge clk) disable iff (!rst_n) !null_bank0 |-> centre0 == CENTRE_ENTRY)
    else $error("hld_builder_chk: P[24] of bank 0 is not (65536, 0)");

    a_centre_bank1 :
    assert property (@(posedge clk) disable iff (!rst_n) !null_bank1 |-> centre1 == CENTRE_ENTRY)
    else $error("hld_builder_chk: P[24] of bank 1 is not (65536, 0)");

    // ------------------------------------------------------------------------
    // Weights against floor division
    // ------------------------------------------------------------------------

    logic [33:0] divisor_held;
    logic [15:0] budget0_held;
    logic [15:0] budget1_held;

    always_ff @(posedge clk) begin
        if (divide_start) begin
            divisor_held <= divisor;
            budget0_held <= budget0;
            budget1_held <= budget1;
        end
    end

    function automatic logic weight_ok(logic [15:0] budget, logic [33:0] denom,
                                       logic [31:0] weight);
        logic [95:0] dividend;
        logic [95:0] low;
        logic [95:0] high;
        dividend = {48'd0, budget, 32'd0};
        low      = 96'(weight) * 96'(denom);
        high     = low + 96'(denom);
        if (96'(budget) >= 96'(denom)) return weight == WEIGHT_MAX;
        return low <= dividend && dividend < high;
    endfunction

    wire weight0_ok = weight_ok(budget0_held, divisor_held, weight0);
    wire weight1_ok = weight_ok(budget1_held, divisor_held, weight1);

    a_weight0 :
    assert property (@(posedge clk) disable iff (!rst_n) divide_done |-> weight0_ok)
    else $error("hld_builder_chk: carrier 0 weight is not the saturated quotient");

    a_weight1 :
    assert property (@(posedge clk) disable iff (!rst_n) divide_done |-> weight1_ok)
    else $error("hld_builder_chk: carrier 1 weight is not the saturated quotient");

    // Null bank causes
    wire null_built = (build_state == BUILD_CHECK) && !divide_start && !clear;
    wire weighted   = (car_enable[0] && budget0 != '0) || (car_enable[1] && budget1 != '0);

    c_null_no_carrier :
    cover property (@(posedge clk) disable iff (!rst_n) null_built && car_enable == '0);

    c_null_zero_weight :
    cover property (@(posedge clk) disable iff (!rst_n) null_built && car_enable != '0 && !weighted);

    c_null_denominator :
    cover property (@(posedge clk) disable iff (!rst_n) null_built && weighted);

endmodule

bind hld_pulse_builder hld_builder_chk u_builder_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (clear),
    .adv              (adv),
    .sample_index     (sample_index),
    .commit           (commit),
    .bank_in_use      (bank_in_use),
    .pulse_bank0      (pulse_bank0),
    .pulse_bank1      (pulse_bank1),
    .thresh1_bank0    (thresh1_bank0),
    .thresh1_bank1    (thresh1_bank1),
    .thresh2_bank0    (thresh2_bank0),
    .thresh2_bank1    (thresh2_bank1),
    .null_bank0       (null_bank0),
    .null_bank1       (null_bank1),
    .sample_bank      (sample_bank),
    .commit_pending   (commit_pending),
    .switch_index     (switch_index),
    .cfr_bank         (cfr_bank),
    .cfr_active       (cfr_active),
    .ev_switch        (ev_switch),
    .budget0          (budget0),
    .budget1          (budget1),
    .car_enable       (shadow_car_enable),
    .shadow_thresh1   (shadow_thresh1),
    .shadow_thresh2   (shadow_thresh2),
    .shadow_car_freq  (shadow_car_freq),
    .shadow_car_weight(shadow_car_weight),
    .shadow_car_proto (shadow_car_proto),
    .build_state      (state_reg),
    .build_bank       (build_bank),
    .build_start      (build_start),
    .divide_start     (divide_start),
    .divide_done      (divide_done0),
    .divisor          (denom_reg),
    .weight0          (weight0),
    .weight1          (weight1)
);
