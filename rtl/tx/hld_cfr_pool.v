// ============================================================================
// hld_cfr_pool.v : crest pulse allocation and contribution sum
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_pool (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // allocation
    input  wire                        peak_due,
    input  wire [`HLD_CFR_NUM_GEN-1:0] gen_busy,
    output wire [`HLD_CFR_NUM_GEN-1:0] gen_start,
    output wire                        any_free,
    output wire                        alloc,
    output wire                        clip,

    // generator products, generator k at [38k+37:38k]
    input wire [`HLD_CFR_NUM_GEN*(`HLD_EXCESS_W+`HLD_PULSE_COEF_W)-1:0] prod_ii,
    input wire [`HLD_CFR_NUM_GEN*(`HLD_EXCESS_W+`HLD_PULSE_COEF_W)-1:0] prod_qq,
    input wire [`HLD_CFR_NUM_GEN*(`HLD_EXCESS_W+`HLD_PULSE_COEF_W)-1:0] prod_iq,
    input wire [`HLD_CFR_NUM_GEN*(`HLD_EXCESS_W+`HLD_PULSE_COEF_W)-1:0] prod_qi,

    // contribution sum, one advance after the pairs
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+4:0] sum_i,
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W+4:0] sum_q
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------

    localparam NUM_GEN = `HLD_CFR_NUM_GEN;
    localparam NUM_PAIRS = (NUM_GEN + 1) / 2;
    localparam PROD_W = `HLD_EXCESS_W + `HLD_PULSE_COEF_W;
    localparam PAIR_W = PROD_W + 3;
    localparam SUM_W = PROD_W + 5;

    localparam [NUM_GEN-1:0] GEN_ONE = 1;

    // ------------------------------------------------------------------------
    // Allocation
    // ------------------------------------------------------------------------

    wire [NUM_GEN-1:0] gen_free = ~gen_busy;
    wire [NUM_GEN-1:0] gen_grant = gen_free & ~(gen_free - GEN_ONE);
    wire               take_peak = rst_n & ~clear & adv & peak_due;

    assign any_free  = |gen_free;
    assign alloc     = take_peak & any_free;
    assign clip      = take_peak & ~any_free;
    assign gen_start = gen_grant & {NUM_GEN{alloc}};

    // ------------------------------------------------------------------------
    // Contribution sum
    // ------------------------------------------------------------------------

    wire signed [PROD_W-1:0] gen_prod_ii[    0:NUM_GEN-1];
    wire signed [PROD_W-1:0] gen_prod_qq[    0:NUM_GEN-1];
    wire signed [PROD_W-1:0] gen_prod_iq[    0:NUM_GEN-1];
    wire signed [PROD_W-1:0] gen_prod_qi[    0:NUM_GEN-1];
    wire signed [PAIR_W-1:0] wide_ii    [0:2*NUM_PAIRS-1];
    wire signed [PAIR_W-1:0] wide_qq    [0:2*NUM_PAIRS-1];
    wire signed [PAIR_W-1:0] wide_iq    [0:2*NUM_PAIRS-1];
    wire signed [PAIR_W-1:0] wide_qi    [0:2*NUM_PAIRS-1];
    wire signed [ SUM_W-1:0] wide_pair_i[  0:NUM_PAIRS-1];
    wire signed [ SUM_W-1:0] wide_pair_q[  0:NUM_PAIRS-1];
    reg signed  [ SUM_W-1:0] pair_sum_i;
    reg signed  [ SUM_W-1:0] pair_sum_q;

    reg signed  [PAIR_W-1:0] pair_i_reg [  0:NUM_PAIRS-1];
    reg signed  [PAIR_W-1:0] pair_q_reg [  0:NUM_PAIRS-1];
    reg signed  [ SUM_W-1:0] sum_i_reg;
    reg signed  [ SUM_W-1:0] sum_q_reg;

    genvar gen;
    generate
        for (gen = 0; gen < NUM_GEN; gen = gen + 1) begin : g_extend
            assign gen_prod_ii[gen] = prod_ii[gen*PROD_W+:PROD_W];
            assign gen_prod_qq[gen] = prod_qq[gen*PROD_W+:PROD_W];
            assign gen_prod_iq[gen] = prod_iq[gen*PROD_W+:PROD_W];
            assign gen_prod_qi[gen] = prod_qi[gen*PROD_W+:PROD_W];

            assign wide_ii[gen] = {
                {(PAIR_W - PROD_W) {gen_prod_ii[gen][PROD_W-1]}}, gen_prod_ii[gen]
            };
            assign wide_qq[gen] = {
                {(PAIR_W - PROD_W) {gen_prod_qq[gen][PROD_W-1]}}, gen_prod_qq[gen]
            };
            assign wide_iq[gen] = {
                {(PAIR_W - PROD_W) {gen_prod_iq[gen][PROD_W-1]}}, gen_prod_iq[gen]
            };
            assign wide_qi[gen] = {
                {(PAIR_W - PROD_W) {gen_prod_qi[gen][PROD_W-1]}}, gen_prod_qi[gen]
            };
        end

        // odd pool, the last pair is completed with zero
        if (NUM_GEN < 2 * NUM_PAIRS) begin : g_odd
            assign wide_ii[NUM_GEN] = {PAIR_W{1'b0}};
            assign wide_qq[NUM_GEN] = {PAIR_W{1'b0}};
            assign wide_iq[NUM_GEN] = {PAIR_W{1'b0}};
            assign wide_qi[NUM_GEN] = {PAIR_W{1'b0}};
        end
    endgenerate

    genvar pair;
    integer pair_index;
    generate
        for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_pair
            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    pair_i_reg[pair] <= {PAIR_W{1'b0}};
                    pair_q_reg[pair] <= {PAIR_W{1'b0}};
                end else if (adv) begin
                    pair_i_reg[pair] <= wide_ii[2*pair] - wide_qq[2*pair]
                        + wide_ii[2*pair+1] - wide_qq[2*pair+1];
                    pair_q_reg[pair] <= wide_iq[2*pair] + wide_qi[2*pair]
                        + wide_iq[2*pair+1] + wide_qi[2*pair+1];
                end
            end

            assign wide_pair_i[pair] = {
                {(SUM_W - PAIR_W) {pair_i_reg[pair][PAIR_W-1]}}, pair_i_reg[pair]
            };
            assign wide_pair_q[pair] = {
                {(SUM_W - PAIR_W) {pair_q_reg[pair][PAIR_W-1]}}, pair_q_reg[pair]
            };
        end
    endgenerate

    always @* begin
        pair_sum_i = {SUM_W{1'b0}};
        pair_sum_q = {SUM_W{1'b0}};
        for (pair_index = 0; pair_index < NUM_PAIRS; pair_index = pair_index + 1) begin
            pair_sum_i = pair_sum_i + wide_pair_i[pair_index];
            pair_sum_q = pair_sum_q + wide_pair_q[pair_index];
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            sum_i_reg <= {SUM_W{1'b0}};
            sum_q_reg <= {SUM_W{1'b0}};
        end else if (adv) begin
            sum_i_reg <= pair_sum_i;
            sum_q_reg <= pair_sum_q;
        end
    end

    assign sum_i = sum_i_reg;
    assign sum_q = sum_q_reg;

endmodule
