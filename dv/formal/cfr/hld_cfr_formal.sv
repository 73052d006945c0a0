// ============================================================================
// hld_cfr_formal.sv : formal wrapper of the crest reduction pulse pool
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_formal #(
    parameter DATA_W   = 5,
    parameter THRESH_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic adv,

    input logic                     in_real,
    input logic signed [DATA_W-1:0] in_i,
    input logic signed [DATA_W-1:0] in_q,
    input logic                     in_bank,

    input logic [THRESH_W-1:0] thresh0,
    input logic [THRESH_W-1:0] thresh1,
    input logic                null0,
    input logic                null1
);

    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_GEN = `HLD_CFR_NUM_GEN;
    localparam PULSE_LEN = `HLD_PULSE_LEN;
    localparam POWER_W = 2 * DATA_W + 1;
    localparam LIMIT_W = 2 * THRESH_W;
    localparam CHECK_W = 32;
    localparam COUNT_W = 6;
    localparam [COUNT_W-1:0] BUSY_LOAD = PULSE_LEN - 1;

    // Peak of sample n is known when n+1 enters and due when n+15 enters
    localparam DUE_DELAY = 14;

    // ------------------------------------------------------------------------
    // Stage under proof
    // ------------------------------------------------------------------------
    logic [SAMPLE_W-1:0] wide_i;
    logic [SAMPLE_W-1:0] wide_q;
    logic                ev_pulse;
    logic                ev_clip;
    logic [         1:0] bank_in_use;

    assign wide_i = {{(SAMPLE_W - DATA_W) {in_i[DATA_W-1]}}, in_i};
    assign wide_q = {{(SAMPLE_W - DATA_W) {in_q[DATA_W-1]}}, in_q};

    hld_cfr_stage dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .adv         (adv),
        .in_real     (in_real),
        .in_data     ({wide_q, wide_i}),
        .in_bank     (in_bank),
        .out_real    (),
        .out_data    (),
        .out_bank    (),
        .pulse_bank0 ('0),
        .pulse_bank1 ('0),
        .thresh_bank0({{(`HLD_CFR_THRESH_W - THRESH_W) {1'b0}}, thresh0}),
        .thresh_bank1({{(`HLD_CFR_THRESH_W - THRESH_W) {1'b0}}, thresh1}),
        .null_bank0  (null0),
        .null_bank1  (null1),
        .bank_in_use (bank_in_use),
        .ev_pulse    (ev_pulse),
        .ev_clip     (ev_clip)
    );

    // ------------------------------------------------------------------------
    // Peak detection after the specification
    // ------------------------------------------------------------------------
    logic                        started = 1'b0;
    logic                        step;
    logic signed [   DATA_W-1:0] entry_i;
    logic signed [   DATA_W-1:0] entry_q;
    logic        [ THRESH_W-1:0] entry_thresh;
    logic        [  POWER_W-1:0] entry_power;
    logic        [  LIMIT_W-1:0] entry_limit;

    // index k holds the sample that entered k advances before the newest
    logic        [  POWER_W-1:0] power_line     [5];
    logic        [  LIMIT_W-1:0] limit_line     [5];
    logic        [ THRESH_W-1:0] thresh_line    [2];
    logic        [ 2*DATA_W-2:0] square_i_line;
    logic        [ 2*DATA_W-2:0] square_q_line;
    logic signed [   DATA_W-1:0] newest_i;
    logic signed [   DATA_W-1:0] newest_q;
    logic        [  DUE_DELAY:0] bank_line;
    logic        [  DUE_DELAY:0] real_line;

    logic                        peak_new;
    logic        [DUE_DELAY-1:0] peak_line;
    logic                        peak_due;

    assign step = rst_n && !clear && adv;
    assign entry_i = in_real ? in_i : '0;
    assign entry_q = in_real ? in_q : '0;
    assign entry_thresh = !in_real ? '0 : in_bank ? (null1 ? '0 : thresh1) : (null0 ? '0 : thresh0);
    assign entry_power = POWER_W'(entry_i * entry_i) + POWER_W'(entry_q * entry_q);
    assign entry_limit = LIMIT_W'(entry_thresh * entry_thresh);

    // p(n) > A*A with A nonzero, p(n) >= p(n-1), p(n) > p(n+1)
    assign peak_new = (limit_line[0] != '0) && (power_line[0] > {1'b0, limit_line[0]})
        && (power_line[0] >= power_line[1]) && (power_line[0] > entry_power);
    assign peak_due = peak_line[DUE_DELAY-1];

    always @(posedge clk) begin
        started <= 1'b1;
        if (!rst_n || clear) begin
            for (int k = 0; k < 5; k++) begin
                power_line[k] <= '0;
                limit_line[k] <= '0;
            end
            thresh_line[0] <= '0;
            thresh_line[1] <= '0;
            square_i_line  <= '0;
            square_q_line  <= '0;
            newest_i       <= '0;
            newest_q       <= '0;
            bank_line      <= '0;
            real_line      <= '0;
            peak_line      <= '0;
        end else if (step) begin
            power_line[0] <= entry_power;
            limit_line[0] <= entry_limit;
            for (int k = 1; k < 5; k++) begin
                power_line[k] <= power_line[k-1];
                limit_line[k] <= limit_line[k-1];
            end
            thresh_line[0] <= entry_thresh;
            thresh_line[1] <= thresh_line[0];
            square_i_line  <= (2 * DATA_W - 1)'(newest_i * newest_i);
            square_q_line  <= (2 * DATA_W - 1)'(newest_q * newest_q);
            newest_i       <= entry_i;
            newest_q       <= entry_q;
            bank_line      <= {bank_line[DUE_DELAY-1:0], in_bank};
            real_line      <= {real_line[DUE_DELAY-1:0], in_real};
            peak_line      <= {peak_line[DUE_DELAY-2:0], peak_new};
        end
    end

    // ------------------------------------------------------------------------
    // Pulse pool after the specification
    // ------------------------------------------------------------------------
    logic [COUNT_W-1:0] busy_count [NUM_GEN];
    logic [NUM_GEN-1:0] pool_busy;
    logic [NUM_GEN-1:0] pool_grant;
    logic               pool_full;
    logic [NUM_GEN-1:0] pool_bank;

    always @* begin
        pool_grant = '0;
        for (int g = NUM_GEN - 1; g >= 0; g--) begin
            pool_busy[g] = busy_count[g] != '0;
            if (!pool_busy[g]) pool_grant = NUM_GEN'(1) << g;
        end
        pool_full = &pool_busy;
        if (!step || !peak_due) pool_grant = '0;
    end

    always @(posedge clk) begin
        for (int g = 0; g < NUM_GEN; g++) begin
            if (!rst_n || clear) begin
                busy_count[g] <= '0;
            end else if (step) begin
                if (pool_grant[g]) begin
                    busy_count[g] <= BUSY_LOAD;
                    pool_bank[g]  <= bank_line[DUE_DELAY];
                end else if (busy_count[g] != '0) begin
                    busy_count[g] <= busy_count[g] - 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    logic                thresh_held;
    logic [THRESH_W-1:0] thresh0_last;
    logic [THRESH_W-1:0] thresh1_last;
    logic                null0_last;
    logic                null1_last;

    always @(posedge clk) begin
        thresh0_last <= thresh0;
        thresh1_last <= thresh1;
        null0_last   <= null0;
        null1_last   <= null1;
    end

    assign thresh_held = thresh0 == thresh0_last && thresh1 == thresh1_last
        && null0 == null0_last && null1 == null1_last;

    always @* begin
        if (!started) assume (!rst_n);
        if (started) assume (thresh_held);
    end

`ifdef HLD_FORMAL_COVER
    // A peak on every other sample, so the cover search stays short
    logic train;

    always @(posedge clk) train <= rst_n && !train;

    always @* begin
        if (started) assume (rst_n && !clear && adv && in_real && !null0 && !null1);
        assume (in_q == '0 && in_i == (train ? DATA_W'(15) : '0));
        assume (thresh0 == THRESH_W'(1) && thresh1 == THRESH_W'(1));
    end
`endif

    logic [NUM_GEN-1:0] gen_start;
    logic [NUM_GEN-1:0] gen_busy;
    logic [NUM_GEN-1:0] gen_active;
    logic [NUM_GEN-1:0] gen_bank;

    assign gen_start  = dut.gen_start;
    assign gen_busy   = dut.gen_busy;
    assign gen_active = dut.gen_active;
    assign gen_bank   = dut.gen_bank;

    always @(posedge clk) begin
        if (started && rst_n) begin
            // every due peak is either given a generator or clipped, once
            assert (!(ev_pulse && ev_clip));
            assert ((ev_pulse || ev_clip) == (step && peak_due));
            assert (ev_clip == (step && peak_due && pool_full));

            // lowest free generator, never one that is busy
            assert (gen_start == pool_grant);
            assert ((gen_start & gen_busy) == '0);

            // a generator is back in the pool 48 peaks after its start
            assert (gen_busy == pool_busy);
            for (int g = 0; g < NUM_GEN; g++) begin
                if (gen_active[g]) assert (gen_bank[g] == pool_bank[g]);
            end
        end
    end

`ifndef HLD_FORMAL_COVER
    // The cover build leaves these out, they only shorten the induction
    always @(posedge clk) begin
        if (started && rst_n) begin
            assert (power_line[0] == POWER_W'($signed(
                newest_i
            ) * $signed(
                newest_i
            )) + POWER_W'($signed(
                newest_q
            ) * $signed(
                newest_q
            )));
            assert (power_line[1] == POWER_W'(square_i_line) + POWER_W'(square_q_line));
            assert (limit_line[0] == LIMIT_W'(thresh_line[0] * thresh_line[0]));
            assert (limit_line[1] == LIMIT_W'(thresh_line[1] * thresh_line[1]));
            for (int k = 0; k < 3; k++) begin
                assert (peak_line[k] == ((limit_line[k+1] != '0)
                    && (power_line[k+1] > {1'b0, limit_line[k+1]})
                    && (power_line[k+1] >= power_line[k+2]) && (power_line[k+1] > power_line[k])));
            end
            assert (thresh_line[0] == (!real_line[0] ? '0 : bank_line[0] ?
                (null1 ? '0 : thresh1) : (null0 ? '0 : thresh0)));
            assert (dut.peak_reg == peak_line[DUE_DELAY-1:DUE_DELAY-11]);
            assert (dut.power_s4_reg == CHECK_W'(power_line[3]));
            assert (dut.power_s3_reg == CHECK_W'(power_line[2]));
            assert (dut.limit_reg == LIMIT_W'(limit_line[2]));
            assert (dut.thresh_reg == `HLD_CFR_THRESH_W'(thresh_line[1]));
            assert (dut.above_reg == (limit_line[3] != '0 && power_line[3] > {1'b0, limit_line[3]}));
            if (dut.above_reg) assert (dut.rising_reg == (power_line[3] >= power_line[4]));
            assert (dut.square_i_reg == (2 * SAMPLE_W - 1)'(square_i_line));
            assert (dut.square_q_reg == (2 * SAMPLE_W - 1)'(square_q_line));
            assert (dut.head_i == SAMPLE_W'($signed(newest_i)));
            assert (dut.head_q == SAMPLE_W'($signed(newest_q)));
            assert (dut.real_reg[DUE_DELAY+1:1] == real_line);
            assert (dut.tag_reg[DUE_DELAY+1:1] == bank_line);
        end
    end

    for (genvar g = 0; g < NUM_GEN; g++) begin : g_tap
        logic [PULSE_LEN-1:0] tap;

        assign tap = dut.g_gen[g].u_gen.tap_reg;

        always @(posedge clk) begin
            if (started && rst_n) begin
                if (busy_count[g] != '0) begin
                    assert (tap == PULSE_LEN'(1) << (BUSY_LOAD - busy_count[g]));
                end else begin
                    assert (tap == '0 || tap == PULSE_LEN'(1) << BUSY_LOAD);
                end
            end
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    logic clipped;

    always @(posedge clk) begin
        if (!rst_n) clipped <= 1'b0;
        else if (ev_clip) clipped <= 1'b1;
    end

    always @(posedge clk) begin
        if (started && rst_n) begin
            cover (ev_pulse);
            cover (ev_pulse && gen_start[NUM_GEN-1]);
            cover (ev_clip);
            cover (ev_pulse && in_bank && gen_start[0] && dut.tag_reg[DUE_DELAY+1]);
            cover (step && busy_count[0] == 6'd1 && !gen_start[0]);
            cover (gen_start[0] && clipped);
        end
    end

endmodule
