// ============================================================================
// hld_eng_align_filter.v : eight-tap fractional-delay filter
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_filter (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // fraction in 1/32 sample, held for a whole pass
    input wire [`HLD_FRAC_W-1:0] frac,

    // one observed sample per shift; the transmit sample rides along
    input wire                 shift,
    input wire                 tap_valid,
    input wire [`HLD_IQ_W-1:0] obs_sample,
    input wire [`HLD_IQ_W-1:0] tx_sample,

    // aligned observation with its transmit sample
    output wire                 out_valid,
    output wire [`HLD_IQ_W-1:0] out_aligned,
    output wire [`HLD_IQ_W-1:0] out_tx
);

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_TAPS = 8;
    localparam FILTER_LAT = 4;
    localparam COEF_W = 17;
    localparam PROD_W = COEF_W + SAMPLE_W;
    localparam SUM_W = PROD_W + 3;
    localparam ROUND_SHIFT = 15;
    localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (ROUND_SHIFT - 1);
    localparam signed [SUM_W-1:0] SAMPLE_MAX = 32767;
    localparam signed [SUM_W-1:0] SAMPLE_MIN = -32768;

    // ------------------------------------------------------------------------
    // Taps
    // ------------------------------------------------------------------------

    wire [NUM_TAPS*COEF_W-1:0] taps;
    reg  [NUM_TAPS*COEF_W-1:0] taps_reg;

    hld_fd_table u_fd_table (
        .frac(frac),
        .taps(taps)
    );

    always @(posedge clk) begin
        taps_reg <= taps;
    end

    // ------------------------------------------------------------------------
    // Sample window
    // ------------------------------------------------------------------------

    reg     [ `HLD_IQ_W-1:0] window_reg[  0:NUM_TAPS-1];
    reg     [ `HLD_IQ_W-1:0] tx_reg    [0:FILTER_LAT-1];
    reg     [FILTER_LAT-1:0] valid_reg;

    integer                  index;
    always @(posedge clk) begin
        if (shift) begin
            for (index = 0; index < NUM_TAPS - 1; index = index + 1) begin
                window_reg[index] <= window_reg[index+1];
            end
            window_reg[NUM_TAPS-1] <= obs_sample;
        end
        tx_reg[0] <= tx_sample;
        for (index = 1; index < FILTER_LAT; index = index + 1) begin
            tx_reg[index] <= tx_reg[index-1];
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            valid_reg <= {FILTER_LAT{1'b0}};
        end else begin
            valid_reg <= {valid_reg[FILTER_LAT-2:0], shift & tap_valid};
        end
    end

    // ------------------------------------------------------------------------
    // Products
    // ------------------------------------------------------------------------

    reg signed [PROD_W-1:0] prod_i_reg[0:NUM_TAPS-1];
    reg signed [PROD_W-1:0] prod_q_reg[0:NUM_TAPS-1];

    genvar tap;
    generate
        for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin : g_tap
            wire signed [  COEF_W-1:0] coef = taps_reg[tap*COEF_W+:COEF_W];
            wire signed [SAMPLE_W-1:0] sample_i = window_reg[tap][SAMPLE_W-1:0];
            wire signed [SAMPLE_W-1:0] sample_q = window_reg[tap][2*SAMPLE_W-1:SAMPLE_W];

            always @(posedge clk) begin
                prod_i_reg[tap] <= coef * sample_i;
                prod_q_reg[tap] <= coef * sample_q;
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Adder tree
    // ------------------------------------------------------------------------

    function signed [SUM_W-1:0] widen;
        input signed [PROD_W-1:0] value;
        begin
            widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
        end
    endfunction

    reg signed [SUM_W-1:0] half_i_reg[0:1];
    reg signed [SUM_W-1:0] half_q_reg[0:1];

    always @(posedge clk) begin
        half_i_reg[0] <= (widen(
            prod_i_reg[0]
        ) + widen(
            prod_i_reg[1]
        )) + (widen(
            prod_i_reg[2]
        ) + widen(
            prod_i_reg[3]
        ));
        half_i_reg[1] <= (widen(
            prod_i_reg[4]
        ) + widen(
            prod_i_reg[5]
        )) + (widen(
            prod_i_reg[6]
        ) + widen(
            prod_i_reg[7]
        ));
        half_q_reg[0] <= (widen(
            prod_q_reg[0]
        ) + widen(
            prod_q_reg[1]
        )) + (widen(
            prod_q_reg[2]
        ) + widen(
            prod_q_reg[3]
        ));
        half_q_reg[1] <= (widen(
            prod_q_reg[4]
        ) + widen(
            prod_q_reg[5]
        )) + (widen(
            prod_q_reg[6]
        ) + widen(
            prod_q_reg[7]
        ));
    end

    // ------------------------------------------------------------------------
    // Rounding and saturation
    // ------------------------------------------------------------------------

    function [SAMPLE_W-1:0] round_sat;
        input signed [SUM_W-1:0] value;
        reg signed [SUM_W-1:0] shifted;
        begin
            shifted = (value + ROUND_HALF) >>> ROUND_SHIFT;
            if (shifted > SAMPLE_MAX) begin
                round_sat = SAMPLE_MAX[SAMPLE_W-1:0];
            end else if (shifted < SAMPLE_MIN) begin
                round_sat = SAMPLE_MIN[SAMPLE_W-1:0];
            end else begin
                round_sat = shifted[SAMPLE_W-1:0];
            end
        end
    endfunction

    reg [`HLD_IQ_W-1:0] aligned_reg;

    always @(posedge clk) begin
        aligned_reg <= {
            round_sat(half_q_reg[0] + half_q_reg[1]), round_sat(half_i_reg[0] + half_i_reg[1])
        };
    end

    assign out_valid   = valid_reg[FILTER_LAT-1];
    assign out_aligned = aligned_reg;
    assign out_tx      = tx_reg[FILTER_LAT-1];

endmodule
