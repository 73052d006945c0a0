// ============================================================================
// hld_eng_corr_gen.v : basis value generator
// ============================================================================

`include "hld_defs.vh"

// phi = (u(n - sig_delay) * R[idx(n - env_delay)][power] + 2^14) >>> 15,
// three clocks after the history. R never exceeds 2^15, so phi keeps the
// 16-bit range of u.
module hld_eng_corr_gen (
    input wire clk,

    input wire [  `HLD_DPD_DELAY_W-1:0] sig_delay,
    input wire [  `HLD_DPD_DELAY_W-1:0] env_delay,
    input wire [`HLD_BASIS_POWER_W-1:0] power,

    input  wire [                   `HLD_HIST_DEPTH*`HLD_IQ_W-1:0] u_hist,
    input  wire [`HLD_HIST_DEPTH*`HLD_RPOW_POWERS*`HLD_RPOW_W-1:0] r_hist,
    output wire [                                   `HLD_IQ_W-1:0] phi
);

    localparam IQ_W = `HLD_IQ_W;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam R_W = `HLD_RPOW_W;
    localparam PROD_W = SAMPLE_W + R_W + 1;
    localparam FRAC_W = 15;
    localparam [PROD_W-1:0] HALF = 1 << (FRAC_W - 1);

    // ------------------------------------------------------------------------
    // Operand select
    // ------------------------------------------------------------------------
    reg [IQ_W-1:0] u_sel_reg;
    reg [ R_W-1:0] r_sel_reg;

    always @(posedge clk) begin
        u_sel_reg <= u_hist[IQ_W*sig_delay+:IQ_W];
        r_sel_reg <= r_hist[R_W*{env_delay, power}+:R_W];
    end

    // ------------------------------------------------------------------------
    // Products
    // ------------------------------------------------------------------------
    wire signed [SAMPLE_W-1:0] u_re = u_sel_reg[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] u_im = u_sel_reg[IQ_W-1:SAMPLE_W];
    wire signed [       R_W:0] r_value = {1'b0, r_sel_reg};

    reg signed  [  PROD_W-1:0] prod_re_reg;
    reg signed  [  PROD_W-1:0] prod_im_reg;

    always @(posedge clk) begin
        prod_re_reg <= u_re * r_value;
        prod_im_reg <= u_im * r_value;
    end

    // ------------------------------------------------------------------------
    // Rounding
    // ------------------------------------------------------------------------
    // Only bits 30:15 of the rounded products carry the result.
    // verilator lint_off UNUSEDSIGNAL
    wire [PROD_W-1:0] round_re = prod_re_reg + HALF;
    wire [PROD_W-1:0] round_im = prod_im_reg + HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg  [  IQ_W-1:0] phi_reg;

    always @(posedge clk) begin
        phi_reg <= {round_im[FRAC_W+SAMPLE_W-1:FRAC_W], round_re[FRAC_W+SAMPLE_W-1:FRAC_W]};
    end

    assign phi = phi_reg;

endmodule
