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

    integer                 k;

    // ------------------------------------------------------------------------
    // Adder tree
    // ------------------------------------------------------------------------
    reg signed [PAIR_W-1:0] pair_reg[0:NUM_TERMS/2-1];
    reg signed [QUAD_W-1:0] quad_reg[0:NUM_TERMS/4-1];
    reg signed [ SUM_W-1:0] sum_reg;

    always @(posedge clk) begin
        if (en) begin
            for (k = 0; k < NUM_TERMS / 2; k = k + 1) begin
                pair_reg[k] <= $signed(terms[2*k*TERM_W+:TERM_W]) +
                    $signed(terms[(2*k+1)*TERM_W+:TERM_W]);
            end
            for (k = 0; k < NUM_TERMS / 4; k = k + 1) begin
                quad_reg[k] <= pair_reg[2*k] + pair_reg[2*k+1];
            end
            sum_reg <= quad_reg[0] + quad_reg[1];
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
