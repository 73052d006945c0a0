// ============================================================================
// hld_dpd_cmul.v : predistortion term complex product
// ============================================================================

`include "hld_defs.vh"

// Two advances: the four partial products, then their sum and difference.
// term_en belongs to the beat in the first register.
module hld_dpd_cmul (
    input  wire                                   clk,
    input  wire                                   en,
    input  wire                                   term_en,
    input  wire [                  `HLD_IQ_W-1:0] sample,
    input  wire [           `HLD_LUT_ENTRY_W-1:0] entry,
    output wire [`HLD_SAMPLE_W+`HLD_LUT_COEF_W:0] re,
    output wire [`HLD_SAMPLE_W+`HLD_LUT_COEF_W:0] im
);

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam COEF_W = `HLD_LUT_COEF_W;
    localparam PROD_W = SAMPLE_W + COEF_W;
    localparam TERM_W = PROD_W + 1;
    localparam IQ_W = `HLD_IQ_W;
    localparam EXT_W = COEF_W - SAMPLE_W;

    // samples widened to the coefficient width
    wire signed [COEF_W-1:0] sample_i = $signed({{EXT_W{sample[SAMPLE_W-1]}}, sample[0+:SAMPLE_W]});
    wire signed [COEF_W-1:0] sample_q = $signed(
        {{EXT_W{sample[IQ_W-1]}}, sample[SAMPLE_W+:SAMPLE_W]}
    );
    wire signed [COEF_W-1:0] coef_i = $signed(entry[0+:COEF_W]);
    wire signed [COEF_W-1:0] coef_q = $signed(entry[COEF_W+:COEF_W]);

    // ------------------------------------------------------------------------
    // Partial products
    // ------------------------------------------------------------------------
    reg signed [PROD_W-1:0] prod_ii_reg;
    reg signed [PROD_W-1:0] prod_qq_reg;
    reg signed [PROD_W-1:0] prod_iq_reg;
    reg signed [PROD_W-1:0] prod_qi_reg;

    always @(posedge clk) begin
        if (en) begin
            prod_ii_reg <= sample_i * coef_i;
            prod_qq_reg <= sample_q * coef_q;
            prod_iq_reg <= sample_i * coef_q;
            prod_qi_reg <= sample_q * coef_i;
        end
    end

    // ------------------------------------------------------------------------
    // Real and imaginary parts
    // ------------------------------------------------------------------------
    reg signed [TERM_W-1:0] re_reg;
    reg signed [TERM_W-1:0] im_reg;

    always @(posedge clk) begin
        if (en) begin
            if (term_en) begin
                re_reg <= $signed(
                    {prod_ii_reg[PROD_W-1], prod_ii_reg}
                ) - $signed(
                    {prod_qq_reg[PROD_W-1], prod_qq_reg}
                );
                im_reg <= $signed(
                    {prod_iq_reg[PROD_W-1], prod_iq_reg}
                ) + $signed(
                    {prod_qi_reg[PROD_W-1], prod_qi_reg}
                );
            end else begin
                re_reg <= {TERM_W{1'b0}};
                im_reg <= {TERM_W{1'b0}};
            end
        end
    end

    assign re = $unsigned(re_reg);
    assign im = $unsigned(im_reg);

endmodule
