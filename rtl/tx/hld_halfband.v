// ============================================================================
// hld_halfband.v : 2x polyphase half-band interpolator
// ============================================================================

`include "hld_defs.vh"

module hld_halfband (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    input wire                 in_real,
    input wire [`HLD_IQ_W-1:0] in_data,

    // {Q1, I1, Q0, I0}, HLD_LAT_HALFBAND advances later
    output wire                   out_real,
    output wire [`HLD_BEAT_W-1:0] out_data
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_COMP = 2;
    localparam NUM_TAPS = 6;
    localparam HIST_LEN = 2 * NUM_TAPS;
    localparam CENTRE = NUM_TAPS;
    localparam NUM_PARTS = NUM_TAPS / 2;
    localparam COEF_W = 18;
    localparam PAIR_W = SAMPLE_W + 1;
    localparam PROD_W = PAIR_W + COEF_W;
    localparam ACC_W = PROD_W + 1;
    localparam SHIFT = 17;
    localparam SHIFTED_W = ACC_W - SHIFT;

    localparam [COEF_W*NUM_TAPS-1:0] COEFS = {
        `HLD_HB_C5, `HLD_HB_C4, `HLD_HB_C3, `HLD_HB_C2, `HLD_HB_C1, `HLD_HB_C0
    };
    localparam signed [ACC_W-1:0] ROUND = 1 <<< (SHIFT - 1);
    localparam signed [SAMPLE_W-1:0] SAT_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    localparam signed [SAMPLE_W-1:0] SAT_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

    // ------------------------------------------------------------------------
    // Real flag history
    // ------------------------------------------------------------------------
    // Index 0 holds the newest sample. The flag of sample a sits at index 10
    // while its lane 1 is rounded and at index 11 while its beat is out.
    reg [HIST_LEN-1:0] real_hist_reg;
    reg [HIST_LEN-1:0] real_hist_next;

    always @* begin
        real_hist_next = {real_hist_reg[HIST_LEN-2:0], in_real};
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            real_hist_reg <= {HIST_LEN{1'b0}};
        end else if (adv) begin
            real_hist_reg <= real_hist_next;
        end
    end

    assign out_real = real_hist_reg[HIST_LEN-1];

    // ------------------------------------------------------------------------
    // One filter per component
    // ------------------------------------------------------------------------
    genvar comp;
    genvar tap;
    genvar part;

    generate
        for (comp = 0; comp < NUM_COMP; comp = comp + 1) begin : g_comp

            wire        [         SAMPLE_W-1:0] in_sample;
            reg         [SAMPLE_W*HIST_LEN-1:0] hist_reg;
            reg         [SAMPLE_W*HIST_LEN-1:0] hist_next;
            wire        [  PAIR_W*NUM_TAPS-1:0] pair_next;
            reg         [  PAIR_W*NUM_TAPS-1:0] pair_reg;
            wire        [  PROD_W*NUM_TAPS-1:0] prod_next;
            reg         [  PROD_W*NUM_TAPS-1:0] prod_reg;
            wire        [  ACC_W*NUM_PARTS-1:0] part_next;
            reg         [  ACC_W*NUM_PARTS-1:0] part_reg;
            wire signed [            ACC_W-1:0] part0;
            wire signed [            ACC_W-1:0] part1;
            wire signed [            ACC_W-1:0] part2;
            // Bits below the rounding point only carry into the kept bits
            /* verilator lint_off UNUSEDSIGNAL */
            wire signed [            ACC_W-1:0] total_next;
            /* verilator lint_on UNUSEDSIGNAL */
            reg signed  [        SHIFTED_W-1:0] total_reg;
            reg         [         SAMPLE_W-1:0] lane1_next;
            reg         [         SAMPLE_W-1:0] lane1_reg;

            // Sample history, empty samples enter as zero
            assign in_sample = in_real ? in_data[comp*SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};

            always @* begin
                hist_next = {hist_reg[SAMPLE_W*(HIST_LEN-1)-1:0], in_sample};
            end

            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    hist_reg <= {(SAMPLE_W * HIST_LEN) {1'b0}};
                end else if (adv) begin
                    hist_reg <= hist_next;
                end
            end

            // Symmetric pairs x(a-j) + x(a+1+j), then one multiplier per pair
            for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin : g_tap
                wire signed [SAMPLE_W-1:0] early;
                wire signed [SAMPLE_W-1:0] late;
                wire signed [  PAIR_W-1:0] pair;
                wire signed [  COEF_W-1:0] coef;

                assign early = hist_reg[(CENTRE-1-tap)*SAMPLE_W+:SAMPLE_W];
                assign late = hist_reg[(CENTRE+tap)*SAMPLE_W+:SAMPLE_W];
                assign pair_next[tap*PAIR_W+:PAIR_W] = {early[SAMPLE_W-1], early} +
                    {late[SAMPLE_W-1], late};

                assign pair = pair_reg[tap*PAIR_W+:PAIR_W];
                assign coef = COEFS[tap*COEF_W+:COEF_W];
                assign prod_next[tap*PROD_W+:PROD_W] = pair * coef;
            end

            always @(posedge clk) begin
                if (adv) begin
                    pair_reg <= pair_next;
                    prod_reg <= prod_next;
                end
            end

            // Adder tree, rounding constant folded into the last pair
            for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_part
                wire signed [PROD_W-1:0] first;
                wire signed [PROD_W-1:0] second;
                wire signed [ ACC_W-1:0] round_in;

                assign first = prod_reg[(2*part)*PROD_W+:PROD_W];
                assign second = prod_reg[(2*part+1)*PROD_W+:PROD_W];
                assign round_in = (part == NUM_PARTS - 1) ? ROUND : {ACC_W{1'b0}};
                assign part_next[part*ACC_W+:ACC_W] = first + second + round_in;
            end

            assign part0      = part_reg[0*ACC_W+:ACC_W];
            assign part1      = part_reg[1*ACC_W+:ACC_W];
            assign part2      = part_reg[2*ACC_W+:ACC_W];
            assign total_next = part0 + part1 + part2;

            always @(posedge clk) begin
                if (adv) begin
                    part_reg  <= part_next;
                    total_reg <= total_next[ACC_W-1:SHIFT];
                end
            end

            // Saturate, zero for an empty sample
            always @* begin
                if (!real_hist_reg[HIST_LEN-2]) begin
                    lane1_next = {SAMPLE_W{1'b0}};
                end else if (total_reg > $signed({{(SHIFTED_W - SAMPLE_W) {1'b0}}, SAT_MAX})) begin
                    lane1_next = SAT_MAX;
                end else if (total_reg < $signed({{(SHIFTED_W - SAMPLE_W) {1'b1}}, SAT_MIN})) begin
                    lane1_next = SAT_MIN;
                end else begin
                    lane1_next = total_reg[SAMPLE_W-1:0];
                end
            end

            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    lane1_reg <= {SAMPLE_W{1'b0}};
                end else if (adv) begin
                    lane1_reg <= lane1_next;
                end
            end

            // Lane 0 is the oldest history entry
            assign out_data[comp*SAMPLE_W+:SAMPLE_W] = hist_reg[(HIST_LEN-1)*SAMPLE_W+:SAMPLE_W];
            assign out_data[(NUM_COMP+comp)*SAMPLE_W+:SAMPLE_W] = lane1_reg;
        end
    endgenerate

endmodule
