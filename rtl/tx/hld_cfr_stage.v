// ============================================================================
// hld_cfr_stage.v : peak-cancellation crest reduction stage
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_stage (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // stage input, one sample per advance
    input wire                 in_real,
    input wire [`HLD_IQ_W-1:0] in_data,
    input wire                 in_bank,

    // stage output, HLD_LAT_CFR_STAGE advances later
    output wire                 out_real,
    output wire [`HLD_IQ_W-1:0] out_data,
    output wire                 out_bank,

    // pulse banks, entry k at [36k+35:36k] as {Q, I}
    input  wire [`HLD_PULSE_BANK_W-1:0] pulse_bank0,
    input  wire [`HLD_PULSE_BANK_W-1:0] pulse_bank1,
    input  wire [`HLD_CFR_THRESH_W-1:0] thresh_bank0,
    input  wire [`HLD_CFR_THRESH_W-1:0] thresh_bank1,
    input  wire                         null_bank0,
    input  wire                         null_bank1,
    output wire [                  1:0] bank_in_use,

    // one pulse per allocation or clip
    output wire ev_pulse,
    output wire ev_clip
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam WIDE_W = `HLD_EXCESS_W;
    localparam SQUARE_W = 2 * SAMPLE_W - 1;
    localparam POWER_W = 2 * SAMPLE_W;
    localparam THRESH_W = `HLD_CFR_THRESH_W;
    localparam LIMIT_W = 2 * THRESH_W;
    localparam SCALED_W = THRESH_W + SAMPLE_W;
    localparam NUM_GEN = `HLD_CFR_NUM_GEN;
    localparam PROD_W = WIDE_W + `HLD_PULSE_COEF_W;
    localparam SUM_W = PROD_W + 5;
    localparam ROUND_W = SUM_W + 2;
    localparam OUT_SHIFT = 18;
    localparam WIDE_SHIFT = 16;
    localparam LATENCY = `HLD_LAT_CFR_STAGE;

    localparam [SAMPLE_W-1:0] KINV = `HLD_CORDIC_KINV;
    localparam signed [ROUND_W-1:0] ROUND_HALF = 1 << (OUT_SHIFT - 1);
    localparam signed [SAMPLE_W-1:0] SAT_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    localparam signed [SAMPLE_W-1:0] SAT_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

    // ------------------------------------------------------------------------
    // Pipeline positions, advances after the stage input
    // ------------------------------------------------------------------------

    localparam POS_CORDIC = 3;
    localparam POS_PEAK = 5;
    localparam POS_CORDIC_END = 12;
    localparam POS_EXCESS = 13;
    localparam POS_ALLOC = 15;
    localparam POS_WIDE = 16;
    localparam POS_SUM = 44;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    // data line: x up to the allocation, then 4x less any clip excess
    reg [          IQ_W-1:0] narrow_reg    [          1:POS_ALLOC];
    reg [      2*WIDE_W-1:0] wide_reg      [     POS_WIDE:POS_SUM];
    reg [      2*WIDE_W-1:0] wide_next;
    reg [       LATENCY-1:1] real_reg;
    reg [       LATENCY-1:1] tag_reg;

    // detection
    reg [      SQUARE_W-1:0] square_i_reg;
    reg [      SQUARE_W-1:0] square_q_reg;
    reg [      THRESH_W-1:0] thresh_reg;
    reg [      THRESH_W-1:0] thresh_next;
    reg [       POWER_W-1:0] power_s3_reg;
    reg [       LIMIT_W-1:0] limit_reg;
    reg [      SCALED_W-1:0] scaled_reg;
    reg [       POWER_W-1:0] power_s4_reg;
    reg                      above_reg;
    reg                      rising_reg;
    reg [POS_ALLOC:POS_PEAK] peak_reg;
    reg [      2*WIDE_W-1:0] excess_reg    [POS_EXCESS+1:POS_WIDE];

    // output
    reg [          IQ_W-1:0] out_data_reg;
    reg [          IQ_W-1:0] out_data_next;
    reg                      out_real_reg;
    reg                      out_bank_reg;

    // ------------------------------------------------------------------------
    // Data line
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            real_reg <= {(LATENCY - 1) {1'b0}};
            tag_reg  <= {(LATENCY - 1) {1'b0}};
        end else if (adv) begin
            real_reg <= {real_reg[LATENCY-2:1], in_real};
            tag_reg  <= {tag_reg[LATENCY-2:1], in_bank};
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            narrow_reg[1] <= {IQ_W{1'b0}};
        end else if (adv) begin
            narrow_reg[1] <= in_real ? in_data : {IQ_W{1'b0}};
        end
    end

    genvar pos;
    generate
        for (pos = 2; pos <= POS_ALLOC; pos = pos + 1) begin : g_narrow
            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    narrow_reg[pos] <= {IQ_W{1'b0}};
                end else if (adv) begin
                    narrow_reg[pos] <= narrow_reg[pos-1];
                end
            end
        end

        for (pos = POS_WIDE + 1; pos <= POS_SUM; pos = pos + 1) begin : g_wide
            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    wide_reg[pos] <= {(2 * WIDE_W) {1'b0}};
                end else if (adv) begin
                    wide_reg[pos] <= wide_reg[pos-1];
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Power and threshold
    // ------------------------------------------------------------------------

    wire signed [SAMPLE_W-1:0] head_i = narrow_reg[1][SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] head_q = narrow_reg[1][IQ_W-1:SAMPLE_W];

    // verilator lint_off UNUSEDSIGNAL
    // A square never reaches bit 31
    wire signed [ POWER_W-1:0] square_i_full = head_i * head_i;
    wire signed [ POWER_W-1:0] square_q_full = head_q * head_q;
    // verilator lint_on UNUSEDSIGNAL

    // Empty samples read no bank, so their threshold is forced to zero.
    always @* begin
        if (!real_reg[1]) begin
            thresh_next = {THRESH_W{1'b0}};
        end else if (tag_reg[1]) begin
            thresh_next = null_bank1 ? {THRESH_W{1'b0}} : thresh_bank1;
        end else begin
            thresh_next = null_bank0 ? {THRESH_W{1'b0}} : thresh_bank0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            square_i_reg <= {SQUARE_W{1'b0}};
            square_q_reg <= {SQUARE_W{1'b0}};
            thresh_reg   <= {THRESH_W{1'b0}};
            power_s3_reg <= {POWER_W{1'b0}};
            limit_reg    <= {LIMIT_W{1'b0}};
            scaled_reg   <= {SCALED_W{1'b0}};
        end else if (adv) begin
            square_i_reg <= square_i_full[SQUARE_W-1:0];
            square_q_reg <= square_q_full[SQUARE_W-1:0];
            thresh_reg   <= thresh_next;
            power_s3_reg <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
            limit_reg    <= thresh_reg * thresh_reg;
            scaled_reg   <= thresh_reg * KINV;
        end
    end

    // ------------------------------------------------------------------------
    // Local maximum
    // ------------------------------------------------------------------------

    // power_s4_reg holds p(n) while power_s3_reg holds p(n+1). A zero
    // threshold never detects, because A*A = 0 would pass every sample.
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            power_s4_reg <= {POWER_W{1'b0}};
            above_reg    <= 1'b0;
            rising_reg   <= 1'b0;
            peak_reg     <= {(POS_ALLOC - POS_PEAK + 1) {1'b0}};
        end else if (adv) begin
            power_s4_reg <= power_s3_reg;
            above_reg <= (limit_reg != {LIMIT_W{1'b0}}) && (power_s3_reg > {2'b00, limit_reg});
            rising_reg <= power_s3_reg >= power_s4_reg;
            peak_reg <= {
                peak_reg[POS_ALLOC-1:POS_PEAK],
                above_reg & rising_reg & (power_s4_reg > power_s3_reg)
            };
        end
    end

    // ------------------------------------------------------------------------
    // Excess
    // ------------------------------------------------------------------------

    wire [2*WIDE_W-1:0] cordic_excess;

    hld_cfr_cordic u_cordic (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .adv          (adv),
        .sample_start (narrow_reg[POS_CORDIC]),
        .scaled_thresh(scaled_reg),
        .sample_end   (narrow_reg[POS_CORDIC_END]),
        .excess       (cordic_excess)
    );

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            excess_reg[POS_EXCESS+1] <= {(2 * WIDE_W) {1'b0}};
        end else if (adv) begin
            excess_reg[POS_EXCESS+1] <= cordic_excess;
        end
    end

    generate
        for (pos = POS_EXCESS + 2; pos <= POS_WIDE; pos = pos + 1) begin : g_excess
            always @(posedge clk) begin
                if (!rst_n || clear) begin
                    excess_reg[pos] <= {(2 * WIDE_W) {1'b0}};
                end else if (adv) begin
                    excess_reg[pos] <= excess_reg[pos-1];
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Generator pool
    // ------------------------------------------------------------------------

    wire [       NUM_GEN-1:0] gen_busy;
    wire [       NUM_GEN-1:0] gen_active;
    wire [       NUM_GEN-1:0] gen_bank;
    wire [       NUM_GEN-1:0] gen_start;
    wire                      any_free;
    wire                      alloc;
    wire                      clip;
    wire                      peak_due = peak_reg[POS_ALLOC];

    wire [NUM_GEN*PROD_W-1:0] gen_prod_ii;
    wire [NUM_GEN*PROD_W-1:0] gen_prod_qq;
    wire [NUM_GEN*PROD_W-1:0] gen_prod_iq;
    wire [NUM_GEN*PROD_W-1:0] gen_prod_qi;
    wire [         SUM_W-1:0] pool_sum_i;
    wire [         SUM_W-1:0] pool_sum_q;

    genvar gen;
    generate
        for (gen = 0; gen < NUM_GEN; gen = gen + 1) begin : g_gen
            hld_cfr_gen u_gen (
                .clk        (clk),
                .rst_n      (rst_n),
                .clear      (clear),
                .adv        (adv),
                .start      (gen_start[gen]),
                .start_bank (tag_reg[POS_ALLOC]),
                .excess     (excess_reg[POS_WIDE]),
                .pulse_bank0(pulse_bank0),
                .pulse_bank1(pulse_bank1),
                .busy       (gen_busy[gen]),
                .active     (gen_active[gen]),
                .bank       (gen_bank[gen]),
                .prod_ii    (gen_prod_ii[gen*PROD_W+:PROD_W]),
                .prod_qq    (gen_prod_qq[gen*PROD_W+:PROD_W]),
                .prod_iq    (gen_prod_iq[gen*PROD_W+:PROD_W]),
                .prod_qi    (gen_prod_qi[gen*PROD_W+:PROD_W])
            );
        end
    endgenerate

    hld_cfr_pool u_pool (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .adv      (adv),
        .peak_due (peak_due),
        .gen_busy (gen_busy),
        .gen_start(gen_start),
        .any_free (any_free),
        .alloc    (alloc),
        .clip     (clip),
        .prod_ii  (gen_prod_ii),
        .prod_qq  (gen_prod_qq),
        .prod_iq  (gen_prod_iq),
        .prod_qi  (gen_prod_qi),
        .sum_i    (pool_sum_i),
        .sum_q    (pool_sum_q)
    );

    // ------------------------------------------------------------------------
    // Clip
    // ------------------------------------------------------------------------

    // A clipped peak loses cmul(e, (65536, 0)) = e << 16. The data line then
    // carries 4x - e at scale 2^16 so no excess has to travel beside it.
    wire signed [SAMPLE_W-1:0] alloc_i = narrow_reg[POS_ALLOC][SAMPLE_W-1:0];
    wire signed [SAMPLE_W-1:0] alloc_q = narrow_reg[POS_ALLOC][IQ_W-1:SAMPLE_W];
    wire signed [WIDE_W-1:0] four_i = {
        {(WIDE_W - SAMPLE_W - 2) {alloc_i[SAMPLE_W-1]}}, alloc_i, 2'b00
    };
    wire signed [WIDE_W-1:0] four_q = {
        {(WIDE_W - SAMPLE_W - 2) {alloc_q[SAMPLE_W-1]}}, alloc_q, 2'b00
    };
    wire signed [WIDE_W-1:0] clip_i = excess_reg[POS_ALLOC][WIDE_W-1:0];
    wire signed [WIDE_W-1:0] clip_q = excess_reg[POS_ALLOC][2*WIDE_W-1:WIDE_W];

    always @* begin
        if (peak_due && !any_free) begin
            wide_next = {four_q - clip_q, four_i - clip_i};
        end else begin
            wide_next = {four_q, four_i};
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            wide_reg[POS_WIDE] <= {(2 * WIDE_W) {1'b0}};
        end else if (adv) begin
            wide_reg[POS_WIDE] <= wide_next;
        end
    end

    // ------------------------------------------------------------------------
    // Output rounding and saturation
    // ------------------------------------------------------------------------

    wire signed [WIDE_W-1:0] last_i = wide_reg[POS_SUM][WIDE_W-1:0];
    wire signed [WIDE_W-1:0] last_q = wide_reg[POS_SUM][2*WIDE_W-1:WIDE_W];
    wire signed [ROUND_W-1:0] scaled_i = {
        {(ROUND_W - WIDE_W - WIDE_SHIFT) {last_i[WIDE_W-1]}}, last_i, {WIDE_SHIFT{1'b0}}
    };
    wire signed [ROUND_W-1:0] scaled_q = {
        {(ROUND_W - WIDE_W - WIDE_SHIFT) {last_q[WIDE_W-1]}}, last_q, {WIDE_SHIFT{1'b0}}
    };

    wire signed [ROUND_W-1:0] sum_i = {{(ROUND_W - SUM_W) {pool_sum_i[SUM_W-1]}}, pool_sum_i};
    wire signed [ROUND_W-1:0] sum_q = {{(ROUND_W - SUM_W) {pool_sum_q[SUM_W-1]}}, pool_sum_q};

    // verilator lint_off UNUSEDSIGNAL
    // The rounding bits below OUT_SHIFT are dropped
    wire signed [ROUND_W-1:0] round_i = scaled_i + ROUND_HALF - sum_i;
    wire signed [ROUND_W-1:0] round_q = scaled_q + ROUND_HALF - sum_q;
    // verilator lint_on UNUSEDSIGNAL

    wire [ROUND_W-1:OUT_SHIFT+SAMPLE_W-1] top_i = round_i[ROUND_W-1:OUT_SHIFT+SAMPLE_W-1];
    wire [ROUND_W-1:OUT_SHIFT+SAMPLE_W-1] top_q = round_q[ROUND_W-1:OUT_SHIFT+SAMPLE_W-1];
    wire fits_i = (&top_i) | ~(|top_i);
    wire fits_q = (&top_q) | ~(|top_q);
    wire [SAMPLE_W-1:0] sat_i = fits_i ? round_i[OUT_SHIFT+SAMPLE_W-1:OUT_SHIFT]
        : (round_i[ROUND_W-1] ? SAT_MIN : SAT_MAX);
    wire [SAMPLE_W-1:0] sat_q = fits_q ? round_q[OUT_SHIFT+SAMPLE_W-1:OUT_SHIFT]
        : (round_q[ROUND_W-1] ? SAT_MIN : SAT_MAX);

    always @* begin
        out_data_next = real_reg[LATENCY-1] ? {sat_q, sat_i} : {IQ_W{1'b0}};
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            out_data_reg <= {IQ_W{1'b0}};
            out_real_reg <= 1'b0;
            out_bank_reg <= 1'b0;
        end else if (adv) begin
            out_data_reg <= out_data_next;
            out_real_reg <= real_reg[LATENCY-1];
            out_bank_reg <= tag_reg[LATENCY-1];
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------

    wire [LATENCY:1] real_line = {out_real_reg, real_reg};
    wire [LATENCY:1] tag_line = {out_bank_reg, tag_reg};

    assign bank_in_use[0] = (|(real_line & ~tag_line)) | (|(gen_active & ~gen_bank));
    assign bank_in_use[1] = (|(real_line & tag_line)) | (|(gen_active & gen_bank));

    assign out_real       = out_real_reg;
    assign out_data       = out_data_reg;
    assign out_bank       = out_bank_reg;
    assign ev_pulse       = alloc;
    assign ev_clip        = clip;

endmodule
