// ============================================================================
// hld_dpd_sum.v : predistortion term sum, rounding and saturation
// ============================================================================

`include "hld_defs.vh"

// Four advances: three adder tree levels and the rounding add. The clamp
// after the last register is combinational.
module hld_dpd_sum (
    input  wire                                                            clk,
    input  wire                                                            en,
    input  wire [`HLD_DPD_NUM_TERMS*(`HLD_SAMPLE_W+`HLD_LUT_COEF_W+1)-1:0] terms,
    output wire [                                       `HLD_SAMPLE_W-1:0] value
);

    localparam NUM_TERMS = `HLD_DPD_NUM_TERMS;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam TERM_W = `HLD_SAMPLE_W + `HLD_LUT_COEF_W + 1;
    localparam PAIR_W = TERM_W + 1;
    localparam QUAD_W = TERM_W + 2;
    localparam SUM_W = TERM_W + 3;
    localparam ROUND_SHIFT = 16;
    localparam ROUND_W = SUM_W - ROUND_SHIFT;
    localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
    localparam signed [ROUND_W-1:0] SAT_MAX = 32767;
    localparam signed [ROUND_W-1:0] SAT_MIN = -32768;

    // A reduced layout may have 1, 2 or 4 terms. The missing inputs of the
    // tree read zero, so the three levels and the latency stay.
    localparam NUM_PAIRS = (NUM_TERMS + 1) / 2;
    localparam NUM_QUADS = (NUM_PAIRS + 1) / 2;

    integer                 k;

    // ------------------------------------------------------------------------
    // Adder tree
    // ------------------------------------------------------------------------
    wire signed [TERM_W-1:0] term_in [0:2*NUM_PAIRS-1];
    wire signed [PAIR_W-1:0] pair_in [0:2*NUM_QUADS-1];
    wire signed [QUAD_W-1:0] quad_in [0:1];

    reg signed  [PAIR_W-1:0] pair_reg[0:NUM_PAIRS-1];
    reg signed  [QUAD_W-1:0] quad_reg[0:NUM_QUADS-1];
    reg signed  [ SUM_W-1:0] sum_reg;

    genvar g;
    generate
        for (g = 0; g < 2 * NUM_PAIRS; g = g + 1) begin : g_term_in
            if (g < NUM_TERMS) begin : g_term
                assign term_in[g] = terms[g*TERM_W+:TERM_W];
            end else begin : g_zero
                assign term_in[g] = {TERM_W{1'b0}};
            end
        end
        for (g = 0; g < 2 * NUM_QUADS; g = g + 1) begin : g_pair_in
            if (g < NUM_PAIRS) begin : g_pair
                assign pair_in[g] = pair_reg[g];
            end else begin : g_zero
                assign pair_in[g] = {PAIR_W{1'b0}};
            end
        end
        for (g = 0; g < 2; g = g + 1) begin : g_quad_in
            if (g < NUM_QUADS) begin : g_quad
                assign quad_in[g] = quad_reg[g];
            end else begin : g_zero
                assign quad_in[g] = {QUAD_W{1'b0}};
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (en) begin
            for (k = 0; k < NUM_PAIRS; k = k + 1) begin
                pair_reg[k] <= term_in[2*k] + term_in[2*k+1];
            end
            for (k = 0; k < NUM_QUADS; k = k + 1) begin
                quad_reg[k] <= pair_in[2*k] + pair_in[2*k+1];
            end
            sum_reg <= quad_in[0] + quad_in[1];
        end
    end

    // ------------------------------------------------------------------------
    // Rounding and clamp
    // ------------------------------------------------------------------------
    // The fraction bits below the rounding point are dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire signed [  SUM_W-1:0] rounded = sum_reg + ROUND_HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg signed  [ROUND_W-1:0] round_reg;

    always @(posedge clk) begin
        if (en) begin
            round_reg <= $signed(rounded[SUM_W-1:ROUND_SHIFT]);
        end
    end

    assign value = (round_reg > SAT_MAX) ? SAT_MAX[SAMPLE_W-1:0] :
        (round_reg < SAT_MIN) ? SAT_MIN[SAMPLE_W-1:0] : round_reg[SAMPLE_W-1:0];

endmodule
