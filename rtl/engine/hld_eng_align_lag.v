// ============================================================================
// hld_eng_align_lag.v : lag group correlator and window energies
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_lag #(
    parameter NUM_LAGS = `HLD_ALIGN_GROUP_LAGS,
    parameter ACC_W    = 43,
    parameter ENERGY_W = 42
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job start, clears the accumulators and energies
    input wire restart,

    // one observed sample per shift, transmit sample of the lowest lag
    input wire                 shift,
    input wire [`HLD_IQ_W-1:0] obs_sample,
    input wire [`HLD_IQ_W-1:0] tx_sample,
    input wire                 accumulate,
    input wire                 tx_energy,
    input wire                 obs_energy,

    // accumulators leave lowest lag first
    input  wire                    unload,
    output wire signed [ACC_W-1:0] lag_re,
    output wire signed [ACC_W-1:0] lag_im,

    output wire [ENERGY_W-1:0] tx_energy_sum,
    output wire [ENERGY_W-1:0] obs_energy_sum
);

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam PROD_W = 2 * SAMPLE_W;
    localparam SQUARE_W = 2 * SAMPLE_W - 1;

    // ------------------------------------------------------------------------
    // Observed window and aligned transmit sample
    // ------------------------------------------------------------------------

    reg     [`HLD_IQ_W-1:0] window_reg     [0:NUM_LAGS-1];
    reg     [`HLD_IQ_W-1:0] tx_reg;
    reg                     acc_reg;
    reg                     tx_energy_reg;
    reg                     obs_energy_reg;

    integer                 index;
    always @(posedge clk) begin
        if (shift) begin
            for (index = 0; index < NUM_LAGS - 1; index = index + 1) begin
                window_reg[index] <= window_reg[index+1];
            end
            window_reg[NUM_LAGS-1] <= obs_sample;
            tx_reg                 <= tx_sample;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            acc_reg        <= 1'b0;
            tx_energy_reg  <= 1'b0;
            obs_energy_reg <= 1'b0;
        end else begin
            acc_reg        <= shift & accumulate;
            tx_energy_reg  <= shift & tx_energy;
            obs_energy_reg <= shift & obs_energy;
        end
    end

    wire signed [SAMPLE_W-1:0] tx_i = tx_reg[SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] tx_q = tx_reg[2*SAMPLE_W-1:SAMPLE_W];

    // ------------------------------------------------------------------------
    // Complex multiply-accumulate per lag
    // ------------------------------------------------------------------------

    reg                        prod_valid_reg;
    reg signed  [   ACC_W-1:0] acc_re_reg                           [0:NUM_LAGS-1];
    reg signed  [   ACC_W-1:0] acc_im_reg                           [0:NUM_LAGS-1];

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            prod_valid_reg <= 1'b0;
        end else begin
            prod_valid_reg <= acc_reg;
        end
    end

    genvar lag;
    generate
        for (lag = 0; lag < NUM_LAGS; lag = lag + 1) begin : g_lag
            wire signed [SAMPLE_W-1:0] obs_i = window_reg[lag][SAMPLE_W-1:0];
            wire signed [SAMPLE_W-1:0] obs_q = window_reg[lag][2*SAMPLE_W-1:SAMPLE_W];

            // u * conj(y)
            reg signed  [  PROD_W-1:0] ii_reg;
            reg signed  [  PROD_W-1:0] qq_reg;
            reg signed  [  PROD_W-1:0] qi_reg;
            reg signed  [  PROD_W-1:0] iq_reg;

            always @(posedge clk) begin
                ii_reg <= tx_i * obs_i;
                qq_reg <= tx_q * obs_q;
                qi_reg <= tx_q * obs_i;
                iq_reg <= tx_i * obs_q;
            end

            wire signed [ACC_W-1:0] sum_re = {{(ACC_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg} +
                {{(ACC_W - PROD_W) {qq_reg[PROD_W-1]}}, qq_reg};
            wire signed [ACC_W-1:0] sum_im = {{(ACC_W - PROD_W) {qi_reg[PROD_W-1]}}, qi_reg} -
                {{(ACC_W - PROD_W) {iq_reg[PROD_W-1]}}, iq_reg};

            // The unload shifts every accumulator one lag down and leaves zeros
            // behind, so the next group starts from cleared sums.
            always @(posedge clk) begin
                if (restart) begin
                    acc_re_reg[lag] <= {ACC_W{1'b0}};
                    acc_im_reg[lag] <= {ACC_W{1'b0}};
                end else if (unload) begin
                    if (lag == NUM_LAGS - 1) begin
                        acc_re_reg[lag] <= {ACC_W{1'b0}};
                        acc_im_reg[lag] <= {ACC_W{1'b0}};
                    end else begin
                        acc_re_reg[lag] <= acc_re_reg[(lag+1)%NUM_LAGS];
                        acc_im_reg[lag] <= acc_im_reg[(lag+1)%NUM_LAGS];
                    end
                end else if (prod_valid_reg) begin
                    acc_re_reg[lag] <= acc_re_reg[lag] + sum_re;
                    acc_im_reg[lag] <= acc_im_reg[lag] + sum_im;
                end
            end
        end
    endgenerate

    assign lag_re = acc_re_reg[0];
    assign lag_im = acc_im_reg[0];

    // ------------------------------------------------------------------------
    // Energies
    // ------------------------------------------------------------------------

    // One squarer pair serves both sums, because the transmit energy is taken
    // in the first lag group and the observed energy in a later one.
    wire        [`HLD_IQ_W-1:0] square_in = obs_energy_reg ? window_reg[0] : tx_reg;
    wire signed [ SAMPLE_W-1:0] square_i = square_in[SAMPLE_W-1:0];
    wire signed [ SAMPLE_W-1:0] square_q = square_in[2*SAMPLE_W-1:SAMPLE_W];

    reg         [ SQUARE_W-1:0] square_i_reg;
    reg         [ SQUARE_W-1:0] square_q_reg;
    reg                         tx_square_reg;
    reg                         obs_square_reg;
    reg         [ ENERGY_W-1:0] tx_sum_reg;
    reg         [ ENERGY_W-1:0] obs_sum_reg;

    wire signed [   PROD_W-1:0] square_i_full = square_i * square_i;
    wire signed [   PROD_W-1:0] square_q_full = square_q * square_q;

    always @(posedge clk) begin
        square_i_reg <= square_i_full[SQUARE_W-1:0];
        square_q_reg <= square_q_full[SQUARE_W-1:0];
    end

    wire [ENERGY_W-1:0] square_sum = {{(ENERGY_W - SQUARE_W) {1'b0}}, square_i_reg} +
        {{(ENERGY_W - SQUARE_W) {1'b0}}, square_q_reg};

    always @(posedge clk) begin
        if (!rst_n || clear || restart) begin
            tx_square_reg  <= 1'b0;
            obs_square_reg <= 1'b0;
            tx_sum_reg     <= {ENERGY_W{1'b0}};
            obs_sum_reg    <= {ENERGY_W{1'b0}};
        end else begin
            tx_square_reg  <= tx_energy_reg;
            obs_square_reg <= obs_energy_reg;
            if (tx_square_reg) begin
                tx_sum_reg <= tx_sum_reg + square_sum;
            end
            if (obs_square_reg) begin
                obs_sum_reg <= obs_sum_reg + square_sum;
            end
        end
    end

    assign tx_energy_sum  = tx_sum_reg;
    assign obs_energy_sum = obs_sum_reg;

    // The sign bit of a square is always zero
    // verilator lint_off UNUSEDSIGNAL
    wire unused_square = ^{square_i_full[PROD_W-1], square_q_full[PROD_W-1]};
    // verilator lint_on UNUSEDSIGNAL

endmodule
