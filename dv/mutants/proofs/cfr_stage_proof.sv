// ============================================================================
// cfr_stage_proof.sv : crest stage invariants behind mutants m11, m14, m15
// ============================================================================

`include "hld_defs.vh"

// ----------------------------------------------------------------------------
// CORDIC ranges
// ----------------------------------------------------------------------------

// Bounds of |U| and |V| after each step, from U0 <= 79592 and V0 = 0 with
// |U'| <= |U| + ceil(|V| / 2^s) per iteration. The excess bound adds the
// largest |4x| of 131072 and stays below 2^19.
module cfr_cordic_proof (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed [`HLD_EXCESS_W-1:0] u       [0:8],
    input logic signed [`HLD_EXCESS_W-1:0] v       [0:8],
    input logic signed [`HLD_EXCESS_W-1:0] excess_i,
    input logic signed [`HLD_EXCESS_W-1:0] excess_q
);

    localparam int BOUND[0:8] = '{79592, 119388, 167890, 183959, 188294,
                                  189400, 189678, 189749, 189767};
    localparam int EXCESS_MAX = 320839;

    logic started = 1'b0;
    always_ff @(posedge clk) started <= 1'b1;

    genvar step;
    for (step = 0; step <= 8; step++) begin : g_step
        always_comb begin
            if (started) begin
                assert (u[step] <= BOUND[step] && u[step] >= -BOUND[step]);
                assert (v[step] <= BOUND[step] && v[step] >= -BOUND[step]);
            end
        end
    end

    always_comb begin
        if (started) begin
            assert (u[0] >= 0 && v[0] == 0);
            assert (excess_i <= EXCESS_MAX && excess_i >= -EXCESS_MAX);
            assert (excess_q <= EXCESS_MAX && excess_q >= -EXCESS_MAX);
        end
    end

endmodule

// ----------------------------------------------------------------------------
// Generator products (m15)
// ----------------------------------------------------------------------------

module cfr_gen_proof (
    input logic                          clk,
    input logic [2*`HLD_EXCESS_W-1:0]    excess,
    input logic signed [`HLD_EXCESS_W+`HLD_PULSE_COEF_W-1:0] prod_iq
);

    localparam int EXCESS_MAX = 320839;
    localparam int PROD_W = `HLD_EXCESS_W + `HLD_PULSE_COEF_W;

    logic started = 1'b0;
    always_ff @(posedge clk) started <= 1'b1;

    logic signed [`HLD_EXCESS_W-1:0] excess_i;
    logic signed [`HLD_EXCESS_W-1:0] excess_q;
    assign excess_i = excess[`HLD_EXCESS_W-1:0];
    assign excess_q = excess[2*`HLD_EXCESS_W-1:`HLD_EXCESS_W];

    always_comb begin
        if (started) begin
            assert (excess_i <= EXCESS_MAX && excess_i >= -EXCESS_MAX);
            assert (excess_q <= EXCESS_MAX && excess_q >= -EXCESS_MAX);
            assert (prod_iq[PROD_W-1] == prod_iq[PROD_W-2]);
        end
    end

endmodule

// ----------------------------------------------------------------------------
// Stage sums (m11) and the mutant's pair reset value (m14)
// ----------------------------------------------------------------------------

module cfr_stage_proof (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   clear,
    input logic                                   adv,
    input logic [`HLD_CFR_THRESH_W+`HLD_SAMPLE_W-1:0] scaled_thresh,
    input logic [2*`HLD_EXCESS_W-1:0]              excess_line [14:16],
    input logic signed [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+2:0] pair_q [0:3],
    input logic signed [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+4:0] sum_q,
    input logic [2*`HLD_EXCESS_W-1:0]              wide_before_sum,
    input logic [2*`HLD_EXCESS_W-1:0]              wide_sum,
    input logic signed [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+6:0] scaled_q,
    input logic signed [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+6:0] round_q
);

    localparam int EXCESS_MAX = 320839;
    localparam int SUM_W = `HLD_EXCESS_W + `HLD_PULSE_COEF_W + 5;
    localparam int ROUND_W = SUM_W + 2;
    localparam int OUT_SHIFT = 18;
    localparam logic signed [SUM_W-3:0] PAIR_MAX = (64'sd1 <<< 39) - 4;
    localparam logic signed [SUM_W-3:0] PAIR_MIN = -(64'sd1 <<< 39);
    localparam logic signed [ROUND_W-1:0] ROUND_HALF = 1 <<< (OUT_SHIFT - 1);
    localparam logic signed [ROUND_W-1:0] MUTANT_SUM = -4;

    logic started = 1'b0;
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

`ifdef PROVE_PRODUCT
    // scaled threshold of a 15-bit threshold
    always_comb if (started) assert (scaled_thresh <= 32767 * `HLD_CORDIC_KINV);

    genvar pos;
    for (pos = 14; pos <= 16; pos++) begin : g_excess
        logic signed [`HLD_EXCESS_W-1:0] excess_i;
        logic signed [`HLD_EXCESS_W-1:0] excess_q;
        assign excess_i = excess_line[pos][`HLD_EXCESS_W-1:0];
        assign excess_q = excess_line[pos][2*`HLD_EXCESS_W-1:`HLD_EXCESS_W];
        always_comb begin
            if (started) begin
                assert (excess_i <= EXCESS_MAX && excess_i >= -EXCESS_MAX);
                assert (excess_q <= EXCESS_MAX && excess_q >= -EXCESS_MAX);
            end
        end
    end

`endif

`ifdef PROVE_SUMS
    // m11: four pairs of four 38-bit products never set bit 42 apart from 41
    genvar pair;
    for (pair = 0; pair < 4; pair++) begin : g_pair
        always_comb if (started) assert (pair_q[pair] >= PAIR_MIN && pair_q[pair] <= PAIR_MAX);
    end
    always_comb if (started) assert (sum_q[SUM_W-1] == sum_q[SUM_W-2]);

    // m14: the mutant resets every pair to -1. Its pairs differ from these
    // until the next advance, and its sum is -4 for one advance after that.
    logic pair_differs = 1'b0;
    logic sum_differs = 1'b0;
    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            pair_differs <= 1'b1;
            sum_differs  <= 1'b0;
        end else if (adv) begin
            pair_differs <= 1'b0;
            sum_differs  <= pair_differs;
        end
    end

    logic signed [ROUND_W-1:0] mutant_round;
    assign mutant_round = scaled_q + ROUND_HALF - MUTANT_SUM;

    always_comb begin
        if (started && pair_differs) begin
            assert (!sum_differs && sum_q == 0 && wide_before_sum == 0 && wide_sum == 0);
            assert (pair_q[0] == 0 && pair_q[1] == 0 && pair_q[2] == 0 && pair_q[3] == 0);
        end
        if (started && sum_differs) begin
            assert (sum_q == 0 && wide_sum == 0);
            assert (mutant_round[ROUND_W-1:OUT_SHIFT] == round_q[ROUND_W-1:OUT_SHIFT]);
        end
    end
`endif

endmodule

`ifdef PROVE_PRODUCT
bind hld_cfr_cordic cfr_cordic_proof u_cordic_proof (
    .clk     (clk),
    .rst_n   (rst_n),
    .u       (u_reg),
    .v       (v_reg),
    .excess_i(excess_i_reg),
    .excess_q(excess_q_reg)
);

bind hld_cfr_gen cfr_gen_proof u_gen_proof (
    .clk    (clk),
    .excess (excess_reg),
    .prod_iq(prod_iq_reg)
);

`endif

bind hld_cfr_stage cfr_stage_proof u_stage_proof (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .adv            (adv),
    .scaled_thresh  (scaled_reg),
    .excess_line    (excess_reg),
    .pair_q         (u_pool.pair_q_reg),
    .sum_q          (u_pool.sum_q_reg),
    .wide_before_sum(wide_reg[43]),
    .wide_sum       (wide_reg[44]),
    .scaled_q       (scaled_q),
    .round_q        (round_q)
);
