// ============================================================================
// hld_eng_align_error.v : gain correlation, error and energies
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_error #(
    parameter CORR_W   = 44,
    parameter ENERGY_W = 43,
    parameter ERROR_W  = 18,
    parameter EE_W     = 48,
    parameter GAIN_W   = 18
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job start, clears every sum
    input wire restart,

    // aligned observation and transmit sample of one n
    input wire                 in_valid,
    input wire [`HLD_IQ_W-1:0] in_aligned,
    input wire [`HLD_IQ_W-1:0] in_tx,

    // 0 gathers the gain sums, 1 forms the error
    input wire                     error_pass,
    input wire signed [GAIN_W-1:0] gain_re,
    input wire signed [GAIN_W-1:0] gain_im,

    // gain sums
    output wire signed [  CORR_W-1:0] corr_re,
    output wire signed [  CORR_W-1:0] corr_im,
    output wire        [ENERGY_W-1:0] aligned_energy,
    output wire        [ENERGY_W-1:0] tx_energy,

    // error of one n, {Q, I}
    output wire                 error_valid,
    output wire [2*ERROR_W-1:0] error_value,
    output wire [     EE_W-1:0] error_energy
);

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam PROD_W = 2 * SAMPLE_W;
    localparam SQUARE_W = 2 * SAMPLE_W - 1;
    localparam GPROD_W = GAIN_W + SAMPLE_W;
    localparam GSUM_W = GPROD_W + 1;
    localparam ROUND_SHIFT = 15;
    localparam ERROR_LAT = 3;
    localparam signed [GSUM_W-1:0] ROUND_HALF = 1 <<< (ROUND_SHIFT - 1);
    localparam SHIFTED_W = GSUM_W - ROUND_SHIFT;
    localparam ESQ_W = 2 * ERROR_W - 1;

    wire signed [SAMPLE_W-1:0] aligned_i = in_aligned[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] aligned_q = in_aligned[2*SAMPLE_W-1:SAMPLE_W];
    wire signed [SAMPLE_W-1:0] tx_i = in_tx[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] tx_q = in_tx[2*SAMPLE_W-1:SAMPLE_W];

    // ------------------------------------------------------------------------
    // Gain sums
    // ------------------------------------------------------------------------

    reg                        gather_reg;
    reg signed  [  PROD_W-1:0] ii_reg;
    reg signed  [  PROD_W-1:0] qq_reg;
    reg signed  [  PROD_W-1:0] qi_reg;
    reg signed  [  PROD_W-1:0] iq_reg;
    reg         [SQUARE_W-1:0] aligned_sq_i_reg;
    reg         [SQUARE_W-1:0] aligned_sq_q_reg;
    reg         [SQUARE_W-1:0] tx_sq_i_reg;
    reg         [SQUARE_W-1:0] tx_sq_q_reg;
    reg signed  [  CORR_W-1:0] corr_re_reg;
    reg signed  [  CORR_W-1:0] corr_im_reg;
    reg         [ENERGY_W-1:0] aligned_energy_reg;
    reg         [ENERGY_W-1:0] tx_energy_reg;

    wire signed [  PROD_W-1:0] aligned_sq_i = aligned_i * aligned_i;
    wire signed [  PROD_W-1:0] aligned_sq_q = aligned_q * aligned_q;
    wire signed [  PROD_W-1:0] tx_sq_i = tx_i * tx_i;
    wire signed [  PROD_W-1:0] tx_sq_q = tx_q * tx_q;

    always @(posedge clk) begin
        ii_reg           <= tx_i * aligned_i;
        qq_reg           <= tx_q * aligned_q;
        qi_reg           <= tx_q * aligned_i;
        iq_reg           <= tx_i * aligned_q;
        aligned_sq_i_reg <= aligned_sq_i[SQUARE_W-1:0];
        aligned_sq_q_reg <= aligned_sq_q[SQUARE_W-1:0];
        tx_sq_i_reg      <= tx_sq_i[SQUARE_W-1:0];
        tx_sq_q_reg      <= tx_sq_q[SQUARE_W-1:0];
    end

    function signed [CORR_W-1:0] widen_corr;
        input signed [PROD_W-1:0] value;
        begin
            widen_corr = {{(CORR_W - PROD_W) {value[PROD_W-1]}}, value};
        end
    endfunction

    function [ENERGY_W-1:0] widen_energy;
        input [SQUARE_W-1:0] value;
        begin
            widen_energy = {{(ENERGY_W - SQUARE_W) {1'b0}}, value};
        end
    endfunction

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            gather_reg <= 1'b0;
        end else begin
            gather_reg <= in_valid & ~error_pass;
        end
    end

    always @(posedge clk) begin
        if (restart) begin
            corr_re_reg        <= {CORR_W{1'b0}};
            corr_im_reg        <= {CORR_W{1'b0}};
            aligned_energy_reg <= {ENERGY_W{1'b0}};
            tx_energy_reg      <= {ENERGY_W{1'b0}};
        end else if (gather_reg) begin
            corr_re_reg <= corr_re_reg + (widen_corr(ii_reg) + widen_corr(qq_reg));
            corr_im_reg <= corr_im_reg + (widen_corr(qi_reg) - widen_corr(iq_reg));
            aligned_energy_reg <= aligned_energy_reg + (widen_energy(
                aligned_sq_i_reg
            ) + widen_energy(
                aligned_sq_q_reg
            ));
            tx_energy_reg <= tx_energy_reg + (widen_energy(
                tx_sq_i_reg
            ) + widen_energy(
                tx_sq_q_reg
            ));
        end
    end

    // ------------------------------------------------------------------------
    // Error
    // ------------------------------------------------------------------------

    reg        [ERROR_LAT-1:0] error_stage_reg;
    reg signed [  GPROD_W-1:0] g_ii_reg;
    reg signed [  GPROD_W-1:0] g_qq_reg;
    reg signed [  GPROD_W-1:0] g_iq_reg;
    reg signed [  GPROD_W-1:0] g_qi_reg;
    reg        [`HLD_IQ_W-1:0] tx_delay_reg    [0:1];
    reg signed [SHIFTED_W-1:0] rotated_i_reg;
    reg signed [SHIFTED_W-1:0] rotated_q_reg;
    reg signed [  ERROR_W-1:0] error_i_reg;
    reg signed [  ERROR_W-1:0] error_q_reg;

    function signed [GSUM_W-1:0] widen_gain;
        input signed [GPROD_W-1:0] value;
        begin
            widen_gain = {value[GPROD_W-1], value};
        end
    endfunction

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            error_stage_reg <= {ERROR_LAT{1'b0}};
        end else begin
            error_stage_reg <= {error_stage_reg[ERROR_LAT-2:0], in_valid & error_pass};
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire signed [GSUM_W-1:0] rotated_i = widen_gain(g_ii_reg) - widen_gain(g_qq_reg) + ROUND_HALF;
    wire signed [GSUM_W-1:0] rotated_q = widen_gain(g_iq_reg) + widen_gain(g_qi_reg) + ROUND_HALF;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        g_ii_reg        <= gain_re * aligned_i;
        g_qq_reg        <= gain_im * aligned_q;
        g_iq_reg        <= gain_re * aligned_q;
        g_qi_reg        <= gain_im * aligned_i;
        tx_delay_reg[0] <= in_tx;
        tx_delay_reg[1] <= tx_delay_reg[0];
        rotated_i_reg   <= rotated_i[GSUM_W-1:ROUND_SHIFT];
        rotated_q_reg   <= rotated_q[GSUM_W-1:ROUND_SHIFT];
    end

    // The error stays within +/-2^17 because |g| is at most about 2^16, so
    // the top bits of the shifted sums only carry the sign.
    // verilator lint_off UNUSEDSIGNAL
    wire signed [SHIFTED_W-1:0] shifted_i = rotated_i_reg;
    wire signed [SHIFTED_W-1:0] shifted_q = rotated_q_reg;
    wire signed [SHIFTED_W-1:0] delayed_i = {
        {(SHIFTED_W - SAMPLE_W) {tx_delay_reg[1][SAMPLE_W-1]}}, tx_delay_reg[1][SAMPLE_W-1:0]
    };
    wire signed [SHIFTED_W-1:0] delayed_q = {
        {(SHIFTED_W - SAMPLE_W) {tx_delay_reg[1][2*SAMPLE_W-1]}},
        tx_delay_reg[1][2*SAMPLE_W-1:SAMPLE_W]
    };
    wire signed [SHIFTED_W-1:0] difference_i = shifted_i - delayed_i;
    wire signed [SHIFTED_W-1:0] difference_q = shifted_q - delayed_q;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        error_i_reg <= difference_i[ERROR_W-1:0];
        error_q_reg <= difference_q[ERROR_W-1:0];
    end

    // ------------------------------------------------------------------------
    // Error energy
    // ------------------------------------------------------------------------

    reg                         error_square_reg;
    reg         [    ESQ_W-1:0] error_sq_i_reg;
    reg         [    ESQ_W-1:0] error_sq_q_reg;
    reg         [     EE_W-1:0] error_energy_reg;

    // verilator lint_off UNUSEDSIGNAL
    wire signed [2*ERROR_W-1:0] error_sq_i = error_i_reg * error_i_reg;
    wire signed [2*ERROR_W-1:0] error_sq_q = error_q_reg * error_q_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        error_sq_i_reg <= error_sq_i[ESQ_W-1:0];
        error_sq_q_reg <= error_sq_q[ESQ_W-1:0];
    end

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            error_square_reg <= 1'b0;
        end else begin
            error_square_reg <= error_stage_reg[ERROR_LAT-1];
        end
    end

    always @(posedge clk) begin
        if (restart) begin
            error_energy_reg <= {EE_W{1'b0}};
        end else if (error_square_reg) begin
            error_energy_reg <= error_energy_reg + ({{(EE_W - ESQ_W) {1'b0}}, error_sq_i_reg} +
                {{(EE_W - ESQ_W) {1'b0}}, error_sq_q_reg});
        end
    end

    assign corr_re        = corr_re_reg;
    assign corr_im        = corr_im_reg;
    assign aligned_energy = aligned_energy_reg;
    assign tx_energy      = tx_energy_reg;
    assign error_valid    = error_stage_reg[ERROR_LAT-1];
    assign error_value    = {error_q_reg, error_i_reg};
    assign error_energy   = error_energy_reg;

    // The sign bit of a square is always zero
    // verilator lint_off UNUSEDSIGNAL
    wire unused_square = ^{aligned_sq_i[PROD_W-1], aligned_sq_q[PROD_W-1], tx_sq_i[PROD_W-1],
        tx_sq_q[PROD_W-1]};
    // verilator lint_on UNUSEDSIGNAL

endmodule
