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

    localparam INDEX_W = `HLD_INDEX_W;
    localparam THRESH_W = `HLD_CFR_THRESH_W;
    localparam TAP_W = `HLD_PULSE_ADDR_W;
    localparam ENTRY_W = `HLD_PULSE_ENTRY_W;
    localparam COEF_W = `HLD_PULSE_COEF_W;
    localparam FREQ_W = `HLD_CAR_FREQ_W;
    localparam BUDGET_W = `HLD_CAR_WEIGHT_W;
    localparam PROTO_W = `HLD_PROTO_W;
    localparam PROTO_LEN = `HLD_PROTO_LEN;
    localparam PROTO_SEL_W = 6;
    localparam TRIG_W = 16;
    localparam TABLE_W = 8;
    localparam WEIGHT_W = 32;
    localparam DENOM_W = 34;
    localparam PRODUCT_W = 48;
    localparam DIVIDEND_W = BUDGET_W + WEIGHT_W;

    localparam [PROTO_SEL_W-1:0] CARRIER1_PROTO = PROTO_LEN;
    localparam [TAP_W-1:0] CENTRE_TAP = `HLD_PULSE_CENTRE;
    localparam [TAP_W-1:0] LAST_TAP = `HLD_PULSE_LEN - 1;
    localparam [ENTRY_W-1:0] CENTRE_ENTRY = {{COEF_W{1'b0}}, `HLD_PULSE_ONE};
    localparam [INDEX_W-1:0] SWITCH_DELAY = `HLD_CFR_SWITCH_DELAY;

    // build states
    localparam [2:0] BUILD_IDLE = 3'd0;
    localparam [2:0] BUILD_WAIT = 3'd1;
    localparam [2:0] BUILD_DENOM = 3'd2;
    localparam [2:0] BUILD_SUM = 3'd3;
    localparam [2:0] BUILD_CHECK = 3'd4;
    localparam [2:0] BUILD_DIVIDE = 3'd5;
    localparam [2:0] BUILD_TAPS = 3'd6;
    localparam [2:0] BUILD_DRAIN = 3'd7;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg                 active_bank_reg;
    reg                 active_bank_next;
    reg                 build_bank_reg;
    reg                 build_bank_next;
    reg                 cfr_active_reg;
    reg                 cfr_active_next;
    reg                 pending_reg;
    reg                 pending_next;
    reg                 ev_switch_reg;
    reg                 ev_switch_next;
    reg  [ INDEX_W-1:0] switch_index_reg;
    reg  [ INDEX_W-1:0] switch_index_next;
    reg  [         1:0] null_reg;
    reg  [         1:0] null_next;
    reg  [THRESH_W-1:0] thresh1_bank0_reg;
    reg  [THRESH_W-1:0] thresh1_bank0_next;
    reg  [THRESH_W-1:0] thresh1_bank1_reg;
    reg  [THRESH_W-1:0] thresh1_bank1_next;
    reg  [THRESH_W-1:0] thresh2_bank0_reg;
    reg  [THRESH_W-1:0] thresh2_bank0_next;
    reg  [THRESH_W-1:0] thresh2_bank1_reg;
    reg  [THRESH_W-1:0] thresh2_bank1_next;
    reg  [         2:0] state_reg;
    reg  [         2:0] state_next;
    reg  [   TAP_W-1:0] tap_reg;
    reg  [   TAP_W-1:0] tap_next;
    reg                 carrier_reg;
    reg                 carrier_next;
    reg                 quadrature_reg;
    reg                 quadrature_next;
    reg                 first_item_reg;
    reg                 first_item_next;
    reg  [  FREQ_W-1:0] phase0_reg;
    reg  [  FREQ_W-1:0] phase0_next;
    reg  [  FREQ_W-1:0] phase1_reg;
    reg  [  FREQ_W-1:0] phase1_next;
    reg  [ DENOM_W-1:0] denom_reg;
    reg  [ DENOM_W-1:0] denom_next;

    // ------------------------------------------------------------------------
    // Switch sample and bank tag
    // ------------------------------------------------------------------------

    // The bank switches in the advance that takes sample s_sw - 1, so the
    // commit stops pending as SAMPLE_INDEX reaches s_sw and the switch sample
    // itself is tagged with the new active bank.
    wire [ INDEX_W-1:0] switch_lead = sample_index - switch_index_reg + 1'b1;
    wire                last_old = pending_reg & ~switch_lead[INDEX_W-1];
    wire                switching = last_old & adv & ~clear;
    wire                inactive_bank = ~active_bank_reg;

    // The path never reaches the switch sample during a build, but the target
    // is still taken at the build start and held, so an early switch cannot
    // spread the entries over both banks. The target stays null until its
    // last entry is written.
    wire                building = (state_reg != BUILD_IDLE) & (state_reg != BUILD_WAIT);
    wire                build_bank = building ? build_bank_reg : inactive_bank;

    assign sample_bank = active_bank_reg;

    // ------------------------------------------------------------------------
    // Shadow fields
    // ------------------------------------------------------------------------

    wire [  FREQ_W-1:0] freq0 = shadow_car_freq[0+:FREQ_W];
    wire [  FREQ_W-1:0] freq1 = shadow_car_freq[FREQ_W+:FREQ_W];
    wire [BUDGET_W-1:0] budget0 = shadow_car_weight[0+:BUDGET_W];
    wire [BUDGET_W-1:0] budget1 = shadow_car_weight[BUDGET_W+:BUDGET_W];

    // phase of tap 0 is -24 * F
    wire [  FREQ_W-1:0] freq0_times24 = {freq0[FREQ_W-5:0], 4'b0} + {freq0[FREQ_W-4:0], 3'b0};
    wire [  FREQ_W-1:0] freq1_times24 = {freq1[FREQ_W-5:0], 4'b0} + {freq1[FREQ_W-4:0], 3'b0};
    wire                first_carrier = ~shadow_car_enable[0];
    wire                last_carrier = shadow_car_enable[1];

    // ------------------------------------------------------------------------
    // Weights
    // ------------------------------------------------------------------------

    wire                divide_start;
    wire                divide_done0;
    wire                divide_done1;
    wire [WEIGHT_W-1:0] weight0;
    wire [WEIGHT_W-1:0] weight1;

    // The weight saturates exactly where the quotient leaves 32 bits, so the
    // divider saturation gives min(2^32 - 1, floor(b * 2^32 / D)).
    hld_seq_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (DENOM_W),
        .QUOTIENT_W(WEIGHT_W)
    ) u_divider0 (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (divide_start),
        .dividend({budget0, {WEIGHT_W{1'b0}}}),
        .divisor (denom_reg),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy    (),
        // verilator lint_on PINCONNECTEMPTY
        .done    (divide_done0),
        .quotient(weight0)
    );

    hld_seq_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (DENOM_W),
        .QUOTIENT_W(WEIGHT_W)
    ) u_divider1 (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (divide_start),
        .dividend({budget1, {WEIGHT_W{1'b0}}}),
        .divisor (denom_reg),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy    (),
        // verilator lint_on PINCONNECTEMPTY
        .done    (divide_done1),
        .quotient(weight1)
    );

    // ------------------------------------------------------------------------
    // Item issue
    // ------------------------------------------------------------------------

    wire build_start = (state_reg == BUILD_WAIT) & ~bank_in_use[build_bank] & ~clear;
    wire denominator = (state_reg != BUILD_TAPS);
    wire issue_valid = build_start | (state_reg == BUILD_DENOM) | (state_reg == BUILD_TAPS);
    wire issue_carrier = denominator ? (state_reg == BUILD_DENOM) : carrier_reg;
    wire last_item = quadrature_reg & (carrier_reg == last_carrier);
    wire issue_last = denominator ? issue_carrier : last_item;

    // prototype entry |k - 24|
    wire [TAP_W-1:0] offset_early = CENTRE_TAP - tap_reg;
    wire [TAP_W-1:0] offset_late = tap_reg - CENTRE_TAP;
    wire [TAP_W-1:0] offset = (tap_reg < CENTRE_TAP) ? offset_early : offset_late;
    wire [PROTO_SEL_W-1:0] proto_entry = denominator ? {PROTO_SEL_W{1'b0}} : offset;
    wire [PROTO_SEL_W-1:0] proto_base = issue_carrier ? CARRIER1_PROTO : {PROTO_SEL_W{1'b0}};
    wire [PROTO_SEL_W-1:0] proto_select = proto_base + proto_entry;
    wire [PROTO_W-1:0] issue_proto = shadow_car_proto[proto_select*PROTO_W+:PROTO_W];

    wire [BUDGET_W-1:0] issue_budget = issue_carrier ? budget1 : budget0;
    wire issue_enable = shadow_car_enable[issue_carrier];
    wire [BUDGET_W-1:0] enabled_budget = issue_enable ? issue_budget : {BUDGET_W{1'b0}};
    wire [WEIGHT_W-1:0] budget_weight = {{(WEIGHT_W - BUDGET_W) {1'b0}}, enabled_budget};
    wire [WEIGHT_W-1:0] carrier_weight = carrier_reg ? weight1 : weight0;
    wire [WEIGHT_W-1:0] issue_weight = denominator ? budget_weight : carrier_weight;

    // table index ((ph + 128) >> 8) mod 256
    wire [FREQ_W-1:0] phase = carrier_reg ? phase1_reg : phase0_reg;
    wire [TABLE_W-1:0] table_coarse = phase[FREQ_W-1:FREQ_W-TABLE_W];
    wire [TABLE_W-1:0] table_round = {{(TABLE_W - 1) {1'b0}}, phase[FREQ_W-TABLE_W-1]};
    wire [TABLE_W-1:0] table_index = table_coarse + table_round;
    wire signed [TRIG_W-1:0] cos_value;
    wire signed [TRIG_W-1:0] sin_value;

    hld_nco_table u_table (
        .index    (table_index),
        .cos_value(cos_value),
        .sin_value(sin_value)
    );

    // ------------------------------------------------------------------------
    // Tap arithmetic
    // ------------------------------------------------------------------------

    wire                 product_valid;
    wire                 product_last;
    // verilator lint_off UNUSEDSIGNAL
    // the denominator products fit in DENOM_W bits
    wire [PRODUCT_W-1:0] product;
    // verilator lint_on UNUSEDSIGNAL
    wire                 entry_valid;
    wire [    TAP_W-1:0] entry_tap;
    wire [  ENTRY_W-1:0] entry;

    // The first item of a tap is marked by a flag and not by comparing the
    // carrier with the shadow enable, so the column sums restart even if the
    // shadow changes during a build.
    hld_pulse_tap_pipe u_pipe (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (clear),
        .s_valid        (issue_valid),
        .s_denominator  (denominator),
        .s_quadrature   (quadrature_reg),
        .s_first        (first_item_reg),
        .s_last         (issue_last),
        .s_tap          (tap_reg),
        .s_weight       (issue_weight),
        .s_proto        (issue_proto),
        .s_trig         (quadrature_reg ? sin_value : cos_value),
        .m_product_valid(product_valid),
        .m_product_last (product_last),
        .m_product      (product),
        .m_entry_valid  (entry_valid),
        .m_entry_tap    (entry_tap),
        .m_entry        (entry)
    );

    // ------------------------------------------------------------------------
    // Build sequence
    // ------------------------------------------------------------------------

    wire denom_positive = ~denom_reg[DENOM_W-1] & (|denom_reg);
    wire build_done = (state_reg == BUILD_DRAIN) & entry_valid & (entry_tap == LAST_TAP);
    wire null_done = (state_reg == BUILD_CHECK) & ~denom_positive;
    wire thresh_write = (build_done | null_done) & ~clear;

    assign divide_start = (state_reg == BUILD_CHECK) & denom_positive & ~clear;

    always @* begin
        state_next      = state_reg;
        tap_next        = tap_reg;
        carrier_next    = carrier_reg;
        quadrature_next = quadrature_reg;
        first_item_next = first_item_reg;
        phase0_next     = phase0_reg;
        phase1_next     = phase1_reg;
        denom_next      = denom_reg;

        if (product_valid) begin
            denom_next = denom_reg + product[DENOM_W-1:0];
        end

        case (state_reg)
            BUILD_IDLE: begin
                if (commit) begin
                    state_next = BUILD_WAIT;
                end
            end
            BUILD_WAIT: begin
                if (build_start) begin
                    state_next = BUILD_DENOM;
                    denom_next = {DENOM_W{1'b0}};
                end
            end
            BUILD_DENOM: begin
                state_next = BUILD_SUM;
            end
            BUILD_SUM: begin
                if (product_valid && product_last) begin
                    state_next = BUILD_CHECK;
                end
            end
            BUILD_CHECK: begin
                phase0_next = {FREQ_W{1'b0}} - freq0_times24;
                phase1_next = {FREQ_W{1'b0}} - freq1_times24;
                state_next  = denom_positive ? BUILD_DIVIDE : BUILD_IDLE;
            end
            BUILD_DIVIDE: begin
                tap_next        = {TAP_W{1'b0}};
                carrier_next    = first_carrier;
                quadrature_next = 1'b0;
                first_item_next = 1'b1;
                if (divide_done0 && divide_done1) begin
                    state_next = BUILD_TAPS;
                end
            end
            BUILD_TAPS: begin
                quadrature_next = ~quadrature_reg;
                if (quadrature_reg && !last_item) begin
                    carrier_next    = 1'b1;
                    first_item_next = 1'b0;
                end
                if (last_item) begin
                    carrier_next    = first_carrier;
                    first_item_next = 1'b1;
                    tap_next        = tap_reg + 1'b1;
                    phase0_next     = phase0_reg + freq0;
                    phase1_next     = phase1_reg + freq1;
                    if (tap_reg == LAST_TAP) begin
                        state_next = BUILD_DRAIN;
                    end
                end
            end
            BUILD_DRAIN: begin
                if (build_done) begin
                    state_next = BUILD_IDLE;
                end
            end
        endcase

        if (clear) begin
            state_next = BUILD_IDLE;
        end
    end

    // ------------------------------------------------------------------------
    // Commit, switch and bank flags
    // ------------------------------------------------------------------------

    always @* begin
        active_bank_next   = active_bank_reg;
        build_bank_next    = build_bank_reg;
        cfr_active_next    = cfr_active_reg;
        pending_next       = pending_reg;
        ev_switch_next     = switching;
        switch_index_next  = switch_index_reg;
        null_next          = null_reg;
        thresh1_bank0_next = thresh1_bank0_reg;
        thresh1_bank1_next = thresh1_bank1_reg;
        thresh2_bank0_next = thresh2_bank0_reg;
        thresh2_bank1_next = thresh2_bank1_reg;

        if (commit) begin
            pending_next      = 1'b1;
            switch_index_next = sample_index + SWITCH_DELAY;
        end

        if (switching) begin
            pending_next     = 1'b0;
            active_bank_next = inactive_bank;
            cfr_active_next  = ~null_reg[inactive_bank];
        end

        // the target reads as null until its last entry is written
        if (build_start) begin
            build_bank_next       = build_bank;
            null_next[build_bank] = 1'b1;
        end

        if (build_done) begin
            null_next[build_bank] = 1'b0;
        end

        if (thresh_write && !build_bank) begin
            thresh1_bank0_next = shadow_thresh1;
            thresh2_bank0_next = shadow_thresh2;
        end

        if (thresh_write && build_bank) begin
            thresh1_bank1_next = shadow_thresh1;
            thresh2_bank1_next = shadow_thresh2;
        end

        // A path reset cancels the commit. A commit in the same clock is
        // taken and cancelled at once.
        if (clear) begin
            pending_next = 1'b0;
            if (pending_reg || commit) begin
                null_next[inactive_bank] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            active_bank_reg   <= 1'b0;
            build_bank_reg    <= 1'b1;
            cfr_active_reg    <= 1'b0;
            pending_reg       <= 1'b0;
            ev_switch_reg     <= 1'b0;
            switch_index_reg  <= {INDEX_W{1'b0}};
            null_reg          <= 2'b11;
            thresh1_bank0_reg <= {THRESH_W{1'b0}};
            thresh1_bank1_reg <= {THRESH_W{1'b0}};
            thresh2_bank0_reg <= {THRESH_W{1'b0}};
            thresh2_bank1_reg <= {THRESH_W{1'b0}};
            state_reg         <= BUILD_IDLE;
            tap_reg           <= {TAP_W{1'b0}};
            carrier_reg       <= 1'b0;
            quadrature_reg    <= 1'b0;
            first_item_reg    <= 1'b1;
        end else begin
            active_bank_reg   <= active_bank_next;
            build_bank_reg    <= build_bank_next;
            cfr_active_reg    <= cfr_active_next;
            pending_reg       <= pending_next;
            ev_switch_reg     <= ev_switch_next;
            switch_index_reg  <= switch_index_next;
            null_reg          <= null_next;
            thresh1_bank0_reg <= thresh1_bank0_next;
            thresh1_bank1_reg <= thresh1_bank1_next;
            thresh2_bank0_reg <= thresh2_bank0_next;
            thresh2_bank1_reg <= thresh2_bank1_next;
            state_reg         <= state_next;
            tap_reg           <= tap_next;
            carrier_reg       <= carrier_next;
            quadrature_reg    <= quadrature_next;
            first_item_reg    <= first_item_next;
        end
    end

    always @(posedge clk) begin
        phase0_reg <= phase0_next;
        phase1_reg <= phase1_next;
        denom_reg  <= denom_next;
    end

    // ------------------------------------------------------------------------
    // Pulse entries
    // ------------------------------------------------------------------------

    wire [ENTRY_W-1:0] entry_data = (entry_tap == CENTRE_TAP) ? CENTRE_ENTRY : entry;

    genvar k;
    generate
        for (k = 0; k < `HLD_PULSE_LEN; k = k + 1) begin : g_entry
            localparam [TAP_W-1:0] TAP = k;

            reg  [ENTRY_W-1:0] pulse0_reg;
            reg  [ENTRY_W-1:0] pulse1_reg;
            wire               entry_write = entry_valid & (entry_tap == TAP);

            always @(posedge clk) begin
                if (entry_write && !build_bank) begin
                    pulse0_reg <= entry_data;
                end
                if (entry_write && build_bank) begin
                    pulse1_reg <= entry_data;
                end
            end

            assign pulse_bank0[k*ENTRY_W+:ENTRY_W] = pulse0_reg;
            assign pulse_bank1[k*ENTRY_W+:ENTRY_W] = pulse1_reg;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------

    assign thresh1_bank0  = thresh1_bank0_reg;
    assign thresh1_bank1  = thresh1_bank1_reg;
    assign thresh2_bank0  = thresh2_bank0_reg;
    assign thresh2_bank1  = thresh2_bank1_reg;
    assign null_bank0     = null_reg[0];
    assign null_bank1     = null_reg[1];
    assign commit_pending = pending_reg;
    assign switch_index   = switch_index_reg;
    assign cfr_bank       = active_bank_reg;
    assign cfr_active     = cfr_active_reg;
    assign ev_switch      = ev_switch_reg;

endmodule
