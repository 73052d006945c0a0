// ============================================================================
// hld_eng_capture_seg.v : capture segment power and saturation check
// ============================================================================

`include "hld_defs.vh"

// The verdict of a segment is registered five clocks after the clock in which
// its last beat is presented.
module hld_eng_capture_seg #(
    parameter CHECK_SAT = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                   beat_en,
    input wire                   seg_first,
    input wire                   seg_last,
    input wire [`HLD_BEAT_W-1:0] beat_data,

    input wire [`HLD_POWER_MIN_W-1:0] power_min,
    input wire [`HLD_SAT_LIMIT_W-1:0] sat_limit,

    output wire low_power,
    output wire saturated
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_COMP = 4;
    localparam NUM_LANES = 2;
    localparam PROD_W = 2 * SAMPLE_W;
    localparam SQUARE_W = PROD_W - 1;
    localparam LANE_W = SQUARE_W + 1;
    localparam BEAT_W = LANE_W + 1;
    localparam SUM_W = BEAT_W + 8;
    localparam POWER_SHIFT = 25;
    localparam SAT_W = `HLD_SAT_LIMIT_W;
    localparam SAT_BEAT_W = 2;
    localparam STAGES = 3;

    localparam signed [SAMPLE_W-1:0] FULL_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    localparam signed [SAMPLE_W-1:0] FULL_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

    // ------------------------------------------------------------------------
    // Flag pipeline
    // ------------------------------------------------------------------------
    reg [STAGES:1] en_reg;
    reg [STAGES:1] en_next;
    reg [STAGES:1] first_reg;
    reg [STAGES:1] first_next;
    reg [STAGES:1] last_reg;
    reg [STAGES:1] last_next;

    always @* begin
        en_next    = {en_reg[STAGES-1:1], beat_en};
        first_next = {first_reg[STAGES-1:1], seg_first};
        last_next  = {last_reg[STAGES-1:1], seg_last};
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            en_reg    <= {STAGES{1'b0}};
            first_reg <= {STAGES{1'b0}};
            last_reg  <= {STAGES{1'b0}};
        end else begin
            en_reg    <= en_next;
            first_reg <= first_next;
            last_reg  <= last_next;
        end
    end

    // ------------------------------------------------------------------------
    // Squares and saturated samples
    // ------------------------------------------------------------------------
    reg  [NUM_COMP*SQUARE_W-1:0] square_reg;
    wire [NUM_COMP*SQUARE_W-1:0] square_next;
    reg  [        NUM_LANES-1:0] sat_sample_reg;
    wire [        NUM_LANES-1:0] sat_sample_next;
    wire [         NUM_COMP-1:0] full_scale;

    genvar comp;
    generate
        for (comp = 0; comp < NUM_COMP; comp = comp + 1) begin : g_comp
            wire signed [SAMPLE_W-1:0] value;
            // The square is never negative, so its sign bit is dropped
            /* verilator lint_off UNUSEDSIGNAL */
            wire signed [  PROD_W-1:0] product;
            /* verilator lint_on UNUSEDSIGNAL */

            assign value = beat_data[comp*SAMPLE_W+:SAMPLE_W];
            assign product = value * value;
            assign square_next[comp*SQUARE_W+:SQUARE_W] = product[SQUARE_W-1:0];
            assign full_scale[comp] = (value == FULL_POS) || (value == FULL_NEG);
        end
    endgenerate

    assign sat_sample_next[0] = full_scale[0] | full_scale[1];
    assign sat_sample_next[1] = full_scale[2] | full_scale[3];

    always @(posedge clk) begin
        square_reg     <= square_next;
        sat_sample_reg <= sat_sample_next;
    end

    // ------------------------------------------------------------------------
    // Lane and beat sums
    // ------------------------------------------------------------------------
    reg  [NUM_LANES*LANE_W-1:0] lane_power_reg;
    wire [NUM_LANES*LANE_W-1:0] lane_power_next;
    reg  [      SAT_BEAT_W-1:0] sat_beat_reg;
    wire [      SAT_BEAT_W-1:0] sat_beat_next;
    reg  [      SAT_BEAT_W-1:0] sat_beat_late_reg;
    reg  [          BEAT_W-1:0] beat_power_reg;
    wire [          BEAT_W-1:0] beat_power_next;

    assign lane_power_next[0+:LANE_W] = {1'b0, square_reg[0+:SQUARE_W]} +
        {1'b0, square_reg[SQUARE_W+:SQUARE_W]};
    assign lane_power_next[LANE_W+:LANE_W] = {1'b0, square_reg[2*SQUARE_W+:SQUARE_W]} +
        {1'b0, square_reg[3*SQUARE_W+:SQUARE_W]};
    assign sat_beat_next = {1'b0, sat_sample_reg[0]} + {1'b0, sat_sample_reg[1]};
    assign beat_power_next = {1'b0, lane_power_reg[0+:LANE_W]} +
        {1'b0, lane_power_reg[LANE_W+:LANE_W]};

    always @(posedge clk) begin
        lane_power_reg    <= lane_power_next;
        sat_beat_reg      <= sat_beat_next;
        beat_power_reg    <= beat_power_next;
        sat_beat_late_reg <= sat_beat_reg;
    end

    // ------------------------------------------------------------------------
    // Segment sums
    // ------------------------------------------------------------------------
    // Stage 3 holds the beat sums. A first beat restarts both sums.
    reg  [SUM_W-1:0] power_sum_reg;
    reg  [SUM_W-1:0] power_sum_next;
    reg  [SAT_W-1:0] sat_count_reg;
    reg  [SAT_W-1:0] sat_count_next;
    reg              seg_end_reg;
    wire             seg_end_next;

    always @* begin
        power_sum_next = power_sum_reg;
        sat_count_next = sat_count_reg;
        if (en_reg[3]) begin
            if (first_reg[3]) begin
                power_sum_next = {{(SUM_W - BEAT_W) {1'b0}}, beat_power_reg};
                sat_count_next = {{(SAT_W - SAT_BEAT_W) {1'b0}}, sat_beat_late_reg};
            end else begin
                power_sum_next = power_sum_reg + {{(SUM_W - BEAT_W) {1'b0}}, beat_power_reg};
                sat_count_next = sat_count_reg + {{(SAT_W - SAT_BEAT_W) {1'b0}}, sat_beat_late_reg};
            end
        end
    end

    assign seg_end_next = en_reg[3] & last_reg[3];

    always @(posedge clk) begin
        power_sum_reg <= power_sum_next;
        sat_count_reg <= sat_count_next;
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            seg_end_reg <= 1'b0;
        end else begin
            seg_end_reg <= seg_end_next;
        end
    end

    // ------------------------------------------------------------------------
    // Verdicts
    // ------------------------------------------------------------------------
    reg  low_power_reg;
    wire low_power_next;
    reg  saturated_reg;
    wire saturated_next;

    assign low_power_next = seg_end_reg && (power_sum_reg[SUM_W-1:POWER_SHIFT] < power_min);

    generate
        if (CHECK_SAT != 0) begin : g_sat
            assign saturated_next = seg_end_reg && (sat_count_reg > sat_limit);
        end else begin : g_no_sat
            // A transmit window has no saturation limit
            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_sat;
            /* verilator lint_on UNUSEDSIGNAL */
            assign unused_sat     = ^{sat_count_reg, sat_limit};
            assign saturated_next = 1'b0;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            low_power_reg <= 1'b0;
            saturated_reg <= 1'b0;
        end else begin
            low_power_reg <= low_power_next;
            saturated_reg <= saturated_next;
        end
    end

    assign low_power = low_power_reg;
    assign saturated = saturated_reg;

endmodule
