// ============================================================================
// hld_cfr_cordic.v : pipelined CORDIC excess of a crest peak
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_cordic (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    input wire [                      `HLD_IQ_W-1:0] sample_start,
    input wire [`HLD_CFR_THRESH_W+`HLD_SAMPLE_W-1:0] scaled_thresh,
    input wire [                      `HLD_IQ_W-1:0] sample_end,

    // {Q, I} at scale 4
    output wire [2*`HLD_EXCESS_W-1:0] excess
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam SCALED_W = `HLD_CFR_THRESH_W + `HLD_SAMPLE_W;
    localparam EXCESS_W = `HLD_EXCESS_W;
    localparam XY_W = EXCESS_W + 1;
    localparam UV_W = EXCESS_W;
    localparam NUM_STEPS = `HLD_CORDIC_ITER / 2;
    localparam ROUND_SHIFT = 14;
    localparam [SCALED_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg signed [XY_W-1:0] x_reg[0:NUM_STEPS];
    reg signed [XY_W-1:0] y_reg[0:NUM_STEPS];
    reg signed [UV_W-1:0] u_reg[0:NUM_STEPS];
    reg signed [UV_W-1:0] v_reg[0:NUM_STEPS];
    reg [NUM_STEPS:0] neg_reg;
    reg [NUM_STEPS:0] neg_next;
    reg signed [EXCESS_W-1:0] excess_i_reg;
    reg signed [EXCESS_W-1:0] excess_i_next;
    reg signed [EXCESS_W-1:0] excess_q_reg;
    reg signed [EXCESS_W-1:0] excess_q_next;

    // ------------------------------------------------------------------------
    // Start vector
    // ------------------------------------------------------------------------

    wire signed [SAMPLE_W-1:0] start_i = sample_start[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] start_q = sample_start[2*SAMPLE_W-1:SAMPLE_W];
    wire signed [XY_W-1:0] start_x = {
        {(XY_W - SAMPLE_W - 2) {start_i[SAMPLE_W-1]}}, start_i, 2'b00
    };
    wire signed [XY_W-1:0] start_y = {
        {(XY_W - SAMPLE_W - 2) {start_q[SAMPLE_W-1]}}, start_q, 2'b00
    };
    wire start_neg = start_i[SAMPLE_W-1];
    // verilator lint_off UNUSEDSIGNAL
    // The bits below ROUND_SHIFT are rounded away
    wire [SCALED_W-1:0] start_rounded = scaled_thresh + ROUND_HALF;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [UV_W-1:0] start_u = {
        {(UV_W - SCALED_W + ROUND_SHIFT) {1'b0}}, start_rounded[SCALED_W-1:ROUND_SHIFT]
    };

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            x_reg[0] <= {XY_W{1'b0}};
            y_reg[0] <= {XY_W{1'b0}};
            u_reg[0] <= {UV_W{1'b0}};
            v_reg[0] <= {UV_W{1'b0}};
        end else if (adv) begin
            x_reg[0] <= start_neg ? -start_x : start_x;
            y_reg[0] <= start_neg ? -start_y : start_y;
            u_reg[0] <= start_u;
            v_reg[0] <= {UV_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Iterations, two per advance
    // ------------------------------------------------------------------------

    // The direction of each iteration comes from the sign of Y before it and
    // rotates (U, V) the opposite way to (X, Y).
    genvar step;
    generate
        for (step = 0; step < NUM_STEPS; step = step + 1) begin : g_step
            localparam FIRST = 2 * step;
            localparam SECOND = 2 * step + 1;

            wire signed [XY_W-1:0] x_in = x_reg[step];
            wire signed [XY_W-1:0] y_in = y_reg[step];
            wire signed [UV_W-1:0] u_in = u_reg[step];
            wire signed [UV_W-1:0] v_in = v_reg[step];

            // first iteration
            wire down_first = y_in[XY_W-1];
            wire signed [XY_W-1:0] x_mid = down_first ? x_in - (y_in >>> FIRST) : x_in + (y_in >>> FIRST);
            wire signed [XY_W-1:0] y_mid = down_first ? y_in + (x_in >>> FIRST) : y_in - (x_in >>> FIRST);
            wire signed [UV_W-1:0] u_mid = down_first ? u_in + (v_in >>> FIRST) : u_in - (v_in >>> FIRST);
            wire signed [UV_W-1:0] v_mid = down_first ? v_in - (u_in >>> FIRST) : v_in + (u_in >>> FIRST);

            // second iteration
            wire down_second = y_mid[XY_W-1];
            wire signed [XY_W-1:0] x_out = down_second ? x_mid - (y_mid >>> SECOND) : x_mid + (y_mid >>> SECOND);
            wire signed [XY_W-1:0] y_out = down_second ? y_mid + (x_mid >>> SECOND) : y_mid - (x_mid >>> SECOND);
            wire signed [UV_W-1:0] u_out = down_second ? u_mid + (v_mid >>> SECOND) : u_mid - (v_mid >>> SECOND);
            wire signed [UV_W-1:0] v_out = down_second ? v_mid - (u_mid >>> SECOND) : v_mid + (u_mid >>> SECOND);

            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    x_reg[step+1] <= {XY_W{1'b0}};
                    y_reg[step+1] <= {XY_W{1'b0}};
                    u_reg[step+1] <= {UV_W{1'b0}};
                    v_reg[step+1] <= {UV_W{1'b0}};
                end else if (adv) begin
                    x_reg[step+1] <= x_out;
                    y_reg[step+1] <= y_out;
                    u_reg[step+1] <= u_out;
                    v_reg[step+1] <= v_out;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Excess
    // ------------------------------------------------------------------------

    // sample_end must be the sample of sample_start nine advances later. Both
    // come from the stage's data line, so no copy of x travels in here.

    wire signed [SAMPLE_W-1:0] end_i = sample_end[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] end_q = sample_end[2*SAMPLE_W-1:SAMPLE_W];
    wire signed [EXCESS_W-1:0] end_x = {
        {(EXCESS_W - SAMPLE_W - 2) {end_i[SAMPLE_W-1]}}, end_i, 2'b00
    };
    wire signed [EXCESS_W-1:0] end_y = {
        {(EXCESS_W - SAMPLE_W - 2) {end_q[SAMPLE_W-1]}}, end_q, 2'b00
    };
    wire signed [UV_W-1:0] last_u = u_reg[NUM_STEPS];
    wire signed [UV_W-1:0] last_v = v_reg[NUM_STEPS];

    always @* begin
        neg_next      = {neg_reg[NUM_STEPS-1:0], start_neg};
        excess_i_next = neg_reg[NUM_STEPS] ? end_x + last_u : end_x - last_u;
        excess_q_next = neg_reg[NUM_STEPS] ? end_y + last_v : end_y - last_v;
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            neg_reg      <= {(NUM_STEPS + 1) {1'b0}};
            excess_i_reg <= {EXCESS_W{1'b0}};
            excess_q_reg <= {EXCESS_W{1'b0}};
        end else if (adv) begin
            neg_reg      <= neg_next;
            excess_i_reg <= excess_i_next;
            excess_q_reg <= excess_q_next;
        end
    end

    assign excess = {excess_q_reg, excess_i_reg};

    // X and Y of the last step only steer the rotation
    // verilator lint_off UNUSEDSIGNAL
    wire unused_last = ^{x_reg[NUM_STEPS], y_reg[NUM_STEPS]};
    // verilator lint_on UNUSEDSIGNAL

endmodule
