// ============================================================================
// hld_dpd_actuator.v : LUT-based GMP predistortion actuator
// ============================================================================

`include "hld_defs.vh"

module hld_dpd_actuator (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // beat at the actuator input and its sample index
    input wire                    in_real,
    input wire [ `HLD_BEAT_W-1:0] in_data,
    input wire [`HLD_INDEX_W-1:0] in_index,

    // HLD_LAT_DPD advances later
    output wire                   out_real,
    output wire [`HLD_BEAT_W-1:0] out_data,

    // swap control
    input wire                       swap_req,
    input wire [`HLD_BOUNDARY_W-1:0] boundary_period,
    input wire [`HLD_BOUNDARY_W-1:0] boundary_offset,
    input wire                       boundary_restart,

    // inactive bank writes
    input  wire                                          term_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] term_sel,
    input  wire [                   `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] term_rdata,
    input  wire                                          lut_wr,
    input  wire [                   `HLD_DPD_TERM_W-1:0] lut_term,
    input  wire [                   `HLD_LUT_ADDR_W-1:0] lut_idx,
    input  wire [                  `HLD_LUT_ENTRY_W-1:0] lut_wdata,

    // status and events
    output wire                    bank,
    output wire                    bank_valid,
    output wire                    swap_armed,
    output wire                    write_blocked,
    output wire [`HLD_INDEX_W-1:0] swap_index,
    output wire                    ev_swap_done
);

    // ------------------------------------------------------------------------
    // Widths and fields
    // ------------------------------------------------------------------------
    localparam NUM_TERMS = `HLD_DPD_NUM_TERMS;
    localparam TERM_SEL_W = `HLD_DPD_TERM_W;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam BEAT_W = `HLD_BEAT_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam BOUND_W = `HLD_BOUNDARY_W;
    localparam COEF_W = `HLD_LUT_COEF_W;
    localparam ENTRY_W = `HLD_LUT_ENTRY_W;
    localparam LUT_ADDR_W = `HLD_LUT_ADDR_W;
    localparam RAM_ADDR_W = LUT_ADDR_W + 1;
    localparam CFG_W = `HLD_TERM_CFG_W;
    localparam DELAY_W = `HLD_DPD_DELAY_W;
    localparam CFG_INDEX_W = (NUM_TERMS > 1) ? TERM_SEL_W + 1 : 1;

    localparam CFG_EN = 0;
    localparam CFG_SIG_LSB = 1;
    localparam CFG_ENV_LSB = 3;

    localparam DRAIN_W = 5;
    localparam [DRAIN_W-1:0] DRAIN_ADVANCES = `HLD_DPD_DRAIN;

    localparam SQUARE_W = 2 * SAMPLE_W;
    localparam LEVEL_SHIFT = 18;
    localparam LEVEL_W = SQUARE_W - LEVEL_SHIFT;
    localparam PROD_W = SAMPLE_W + COEF_W;
    localparam TERM_W = PROD_W + 1;

    // ------------------------------------------------------------------------
    // Pipeline stages (register k holds a beat k advances after entry)
    // ------------------------------------------------------------------------
    localparam ST_ADDR = 6;
    localparam ST_SELECT = 7;
    localparam ST_ENABLE = 9;
    localparam ST_BYPASS = 14;
    localparam ST_OUT = `HLD_LAT_DPD;

    integer term;
    integer stage;

    // ------------------------------------------------------------------------
    // Advance, boundary and swap
    // ------------------------------------------------------------------------
    wire step = adv & ~clear;

    reg [BOUND_W-1:0] boundary_count_reg;
    reg [BOUND_W-1:0] boundary_count_next;
    reg swap_armed_reg;
    reg swap_armed_next;
    reg bank_sel_reg;
    reg bank_sel_next;
    reg [1:0] bank_valid_reg;
    reg [1:0] bank_valid_next;
    reg [DRAIN_W-1:0] drain_reg;
    reg [DRAIN_W-1:0] drain_next;
    reg [INDEX_W-1:0] swap_index_reg;
    reg [INDEX_W-1:0] swap_index_next;
    reg ev_swap_done_reg;

    wire [BOUND_W-1:0] period_last = (boundary_period == {BOUND_W{1'b0}}) ?
        {BOUND_W{1'b0}} : boundary_period - 1'b1;
    wire boundary_beat = (boundary_count_reg == boundary_offset);
    wire swap_take = step & swap_armed_reg & boundary_beat;
    wire entry_bank = bank_sel_reg ^ swap_take;
    wire entry_valid = swap_take | bank_valid_reg[bank_sel_reg];

    always @(*) begin
        boundary_count_next = boundary_count_reg;
        if (clear || boundary_restart) begin
            boundary_count_next = {BOUND_W{1'b0}};
        end else if (step) begin
            if (boundary_count_reg == period_last) begin
                boundary_count_next = {BOUND_W{1'b0}};
            end else begin
                boundary_count_next = boundary_count_reg + 1'b1;
            end
        end
    end

    // A request while armed is refused upstream and ignored here.
    always @(*) begin
        swap_armed_next = swap_armed_reg ? ~swap_take : swap_req;
        bank_sel_next   = entry_bank;
        bank_valid_next = bank_valid_reg;
        swap_index_next = swap_index_reg;
        if (swap_take) begin
            bank_valid_next[entry_bank] = 1'b1;
            swap_index_next             = in_index;
        end
    end

    always @(*) begin
        drain_next = drain_reg;
        if (clear) begin
            drain_next = {DRAIN_W{1'b0}};
        end else if (swap_take) begin
            drain_next = DRAIN_ADVANCES;
        end else if (step && drain_reg != {DRAIN_W{1'b0}}) begin
            drain_next = drain_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            boundary_count_reg <= {BOUND_W{1'b0}};
            swap_armed_reg     <= 1'b0;
            bank_sel_reg       <= 1'b0;
            bank_valid_reg     <= 2'b00;
            drain_reg          <= {DRAIN_W{1'b0}};
            swap_index_reg     <= {INDEX_W{1'b0}};
            ev_swap_done_reg   <= 1'b0;
        end else begin
            boundary_count_reg <= boundary_count_next;
            swap_armed_reg     <= swap_armed_next;
            bank_sel_reg       <= bank_sel_next;
            bank_valid_reg     <= bank_valid_next;
            drain_reg          <= drain_next;
            swap_index_reg     <= swap_index_next;
            ev_swap_done_reg   <= swap_take;
        end
    end

    assign bank          = bank_sel_reg;
    assign bank_valid    = bank_valid_reg[bank_sel_reg];
    assign swap_armed    = swap_armed_reg;
    assign write_blocked = swap_armed_reg | (drain_reg != {DRAIN_W{1'b0}});
    assign swap_index    = swap_index_reg;
    assign ev_swap_done  = ev_swap_done_reg;

    // ------------------------------------------------------------------------
    // Inactive bank writes
    // ------------------------------------------------------------------------
    wire                   write_bank = ~bank_sel_reg;
    wire                   term_write = term_wr & ~write_blocked;
    wire                   lut_write = lut_wr & ~write_blocked;
    wire [ RAM_ADDR_W-1:0] lut_write_addr = {write_bank, lut_idx};

    // index {bank, term}
    reg  [      CFG_W-1:0] term_cfg_reg                           [0:2*NUM_TERMS-1];
    wire [CFG_INDEX_W-1:0] cfg_write_index;
    wire                   cfg_write;

    // A single term has no term field in its index, so a write to any other
    // term is dropped as it would be past the end of the array.
    generate
        if (NUM_TERMS > 1) begin : g_cfg_index
            assign cfg_write_index = {write_bank, term_sel};
            assign cfg_write       = term_write;
        end else begin : g_cfg_bank
            assign cfg_write_index = write_bank;
            assign cfg_write       = term_write & (term_sel == {TERM_SEL_W{1'b0}});
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            for (term = 0; term < 2 * NUM_TERMS; term = term + 1) begin
                term_cfg_reg[term] <= {CFG_W{1'b0}};
            end
        end else if (cfg_write) begin
            term_cfg_reg[cfg_write_index] <= term_wdata;
        end
    end

    // ------------------------------------------------------------------------
    // Beat control and sample pipeline
    // ------------------------------------------------------------------------
    reg [   ST_OUT:1] beat_real_reg;
    reg [ST_ENABLE:1] beat_bank_reg;
    reg [ST_BYPASS:1] beat_valid_reg;
    reg [ BEAT_W-1:0] sample_reg     [1:ST_BYPASS];

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            beat_real_reg  <= {ST_OUT{1'b0}};
            beat_bank_reg  <= {ST_ENABLE{1'b0}};
            beat_valid_reg <= {ST_BYPASS{1'b0}};
            for (stage = 1; stage <= ST_BYPASS; stage = stage + 1) begin
                sample_reg[stage] <= {BEAT_W{1'b0}};
            end
        end else if (step) begin
            beat_real_reg  <= {beat_real_reg[ST_OUT-1:1], in_real};
            beat_bank_reg  <= {beat_bank_reg[ST_ENABLE-1:1], entry_bank};
            beat_valid_reg <= {beat_valid_reg[ST_BYPASS-1:1], entry_valid};
            sample_reg[1]  <= in_real ? in_data : {BEAT_W{1'b0}};
            for (stage = 2; stage <= ST_BYPASS; stage = stage + 1) begin
                sample_reg[stage] <= sample_reg[stage-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Envelope level, stages 2 and 3
    // ------------------------------------------------------------------------
    wire signed [SAMPLE_W-1:0] in_i0 = $signed(sample_reg[1][0+:SAMPLE_W]);
    wire signed [SAMPLE_W-1:0] in_q0 = $signed(sample_reg[1][SAMPLE_W+:SAMPLE_W]);
    wire signed [SAMPLE_W-1:0] in_i1 = $signed(sample_reg[1][IQ_W+:SAMPLE_W]);
    wire signed [SAMPLE_W-1:0] in_q1 = $signed(sample_reg[1][IQ_W+SAMPLE_W+:SAMPLE_W]);

    reg signed  [SQUARE_W-1:0] square_i0_reg;
    reg signed  [SQUARE_W-1:0] square_q0_reg;
    reg signed  [SQUARE_W-1:0] square_i1_reg;
    reg signed  [SQUARE_W-1:0] square_q1_reg;
    reg         [ LEVEL_W-1:0] level0_reg;
    reg         [ LEVEL_W-1:0] level1_reg;

    // Squares are never negative and their sum stays below 2^32. Bits below
    // the level shift are dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire        [SQUARE_W-1:0] power0 = $unsigned(square_i0_reg + square_q0_reg);
    wire        [SQUARE_W-1:0] power1 = $unsigned(square_i1_reg + square_q1_reg);
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            square_i0_reg <= {SQUARE_W{1'b0}};
            square_q0_reg <= {SQUARE_W{1'b0}};
            square_i1_reg <= {SQUARE_W{1'b0}};
            square_q1_reg <= {SQUARE_W{1'b0}};
            level0_reg    <= {LEVEL_W{1'b0}};
            level1_reg    <= {LEVEL_W{1'b0}};
        end else if (step) begin
            square_i0_reg <= in_i0 * in_i0;
            square_q0_reg <= in_q0 * in_q0;
            square_i1_reg <= in_i1 * in_i1;
            square_q1_reg <= in_q1 * in_q1;
            level0_reg    <= power0[SQUARE_W-1:LEVEL_SHIFT];
            level1_reg    <= power1[SQUARE_W-1:LEVEL_SHIFT];
        end
    end

    // ------------------------------------------------------------------------
    // LUT index, stages 4 to 6, and index history
    // ------------------------------------------------------------------------
    wire [LUT_ADDR_W-1:0] idx6_0;
    wire [LUT_ADDR_W-1:0] idx6_1;
    reg  [LUT_ADDR_W-1:0] idx7_0_reg;
    reg  [LUT_ADDR_W-1:0] idx7_1_reg;
    reg  [LUT_ADDR_W-1:0] idx8_1_reg;

    hld_dpd_isqrt #(
        .IN_W(LEVEL_W)
    ) u_isqrt0 (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .en   (step),
        .value(level0_reg),
        .root (idx6_0)
    );

    hld_dpd_isqrt #(
        .IN_W(LEVEL_W)
    ) u_isqrt1 (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .en   (step),
        .value(level1_reg),
        .root (idx6_1)
    );

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            idx7_0_reg <= {LUT_ADDR_W{1'b0}};
            idx7_1_reg <= {LUT_ADDR_W{1'b0}};
            idx8_1_reg <= {LUT_ADDR_W{1'b0}};
        end else if (step) begin
            idx7_0_reg <= idx6_0;
            idx7_1_reg <= idx6_1;
            idx8_1_reg <= idx7_1_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Terms, stages 7 to 10
    // ------------------------------------------------------------------------
    // DAC samples n-1 .. n-3 of either lane come from the two older beats
    // one and two stages further on.
    wire [NUM_TERMS*TERM_W-1:0] term_re0;
    wire [NUM_TERMS*TERM_W-1:0] term_im0;
    wire [NUM_TERMS*TERM_W-1:0] term_re1;
    wire [NUM_TERMS*TERM_W-1:0] term_im1;

    wire [          BEAT_W-1:0] sample7 = sample_reg[ST_SELECT];
    wire [          BEAT_W-1:0] sample8 = sample_reg[ST_SELECT+1];

    // Lane 0 of the oldest beat is never a delayed sample.
    // verilator lint_off UNUSEDSIGNAL
    wire [          BEAT_W-1:0] sample9 = sample_reg[ST_SELECT+2];
    // verilator lint_on UNUSEDSIGNAL

    genvar t;
    generate
        for (t = 0; t < NUM_TERMS; t = t + 1) begin : g_term
            wire [CFG_W-1:0] cfg_bank0 = term_cfg_reg[t];
            wire [CFG_W-1:0] cfg_bank1 = term_cfg_reg[NUM_TERMS+t];
            wire [DELAY_W-1:0] env_delay = beat_bank_reg[ST_ADDR] ?
                cfg_bank1[CFG_ENV_LSB+:DELAY_W] : cfg_bank0[CFG_ENV_LSB+:DELAY_W];
            wire [DELAY_W-1:0] sig_delay = beat_bank_reg[ST_SELECT] ?
                cfg_bank1[CFG_SIG_LSB+:DELAY_W] : cfg_bank0[CFG_SIG_LSB+:DELAY_W];
            wire term_en = beat_bank_reg[ST_ENABLE] ? cfg_bank1[CFG_EN] : cfg_bank0[CFG_EN];

            assign term_rdata[t*CFG_W+:CFG_W] = write_bank ? cfg_bank1 : cfg_bank0;

            // envelope window
            reg [LUT_ADDR_W-1:0] env_idx0;
            reg [LUT_ADDR_W-1:0] env_idx1;

            always @(*) begin
                case (env_delay)
                    2'd0:    env_idx0 = idx6_0;
                    2'd1:    env_idx0 = idx7_1_reg;
                    2'd2:    env_idx0 = idx7_0_reg;
                    default: env_idx0 = idx8_1_reg;
                endcase
                case (env_delay)
                    2'd0:    env_idx1 = idx6_1;
                    2'd1:    env_idx1 = idx6_0;
                    2'd2:    env_idx1 = idx7_1_reg;
                    default: env_idx1 = idx7_0_reg;
                endcase
            end

            // LUT copies, one per lane
            wire               lut_wr_term = lut_write & (lut_term == t[TERM_SEL_W-1:0]);
            wire [ENTRY_W-1:0] entry0;
            wire [ENTRY_W-1:0] entry1;

            hld_ram_1r1w #(
                .ADDR_W(RAM_ADDR_W),
                .DATA_W(ENTRY_W)
            ) u_lut0 (
                .clk    (clk),
                .wr_en  (lut_wr_term),
                .wr_addr(lut_write_addr),
                .wr_data(lut_wdata),
                .rd_en  (step),
                .rd_addr({beat_bank_reg[ST_ADDR], env_idx0}),
                .rd_data(entry0)
            );

            hld_ram_1r1w #(
                .ADDR_W(RAM_ADDR_W),
                .DATA_W(ENTRY_W)
            ) u_lut1 (
                .clk    (clk),
                .wr_en  (lut_wr_term),
                .wr_addr(lut_write_addr),
                .wr_data(lut_wdata),
                .rd_en  (step),
                .rd_addr({beat_bank_reg[ST_ADDR], env_idx1}),
                .rd_data(entry1)
            );

            // signal window
            reg [IQ_W-1:0] sig_sample0;
            reg [IQ_W-1:0] sig_sample1;

            always @(*) begin
                case (sig_delay)
                    2'd0:    sig_sample0 = sample7[0+:IQ_W];
                    2'd1:    sig_sample0 = sample8[IQ_W+:IQ_W];
                    2'd2:    sig_sample0 = sample8[0+:IQ_W];
                    default: sig_sample0 = sample9[IQ_W+:IQ_W];
                endcase
                case (sig_delay)
                    2'd0:    sig_sample1 = sample7[IQ_W+:IQ_W];
                    2'd1:    sig_sample1 = sample7[0+:IQ_W];
                    2'd2:    sig_sample1 = sample8[IQ_W+:IQ_W];
                    default: sig_sample1 = sample8[0+:IQ_W];
                endcase
            end

            reg [IQ_W-1:0] sig8_0_reg;
            reg [IQ_W-1:0] sig8_1_reg;

            always @(posedge clk) begin
                if (step) begin
                    sig8_0_reg <= sig_sample0;
                    sig8_1_reg <= sig_sample1;
                end
            end

            // complex product
            hld_dpd_cmul u_cmul0 (
                .clk    (clk),
                .en     (step),
                .term_en(term_en),
                .sample (sig8_0_reg),
                .entry  (entry0),
                .re     (term_re0[t*TERM_W+:TERM_W]),
                .im     (term_im0[t*TERM_W+:TERM_W])
            );

            hld_dpd_cmul u_cmul1 (
                .clk    (clk),
                .en     (step),
                .term_en(term_en),
                .sample (sig8_1_reg),
                .entry  (entry1),
                .re     (term_re1[t*TERM_W+:TERM_W]),
                .im     (term_im1[t*TERM_W+:TERM_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Term sums, rounding and saturation, stages 11 to 15
    // ------------------------------------------------------------------------
    wire [SAMPLE_W-1:0] v_i0;
    wire [SAMPLE_W-1:0] v_q0;
    wire [SAMPLE_W-1:0] v_i1;
    wire [SAMPLE_W-1:0] v_q1;

    hld_dpd_sum u_sum_i0 (
        .clk  (clk),
        .en   (step),
        .terms(term_re0),
        .value(v_i0)
    );

    hld_dpd_sum u_sum_q0 (
        .clk  (clk),
        .en   (step),
        .terms(term_im0),
        .value(v_q0)
    );

    hld_dpd_sum u_sum_i1 (
        .clk  (clk),
        .en   (step),
        .terms(term_re1),
        .value(v_i1)
    );

    hld_dpd_sum u_sum_q1 (
        .clk  (clk),
        .en   (step),
        .terms(term_im1),
        .value(v_q1)
    );

    // ------------------------------------------------------------------------
    // Bypass, empty beats and output, stages 15 and 16
    // ------------------------------------------------------------------------
    wire [BEAT_W-1:0] lut_beat = {v_q1, v_i1, v_q0, v_i0};

    reg  [BEAT_W-1:0] final_reg;
    reg  [BEAT_W-1:0] out_data_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            final_reg    <= {BEAT_W{1'b0}};
            out_data_reg <= {BEAT_W{1'b0}};
        end else if (step) begin
            if (!beat_real_reg[ST_BYPASS]) begin
                final_reg <= {BEAT_W{1'b0}};
            end else if (beat_valid_reg[ST_BYPASS]) begin
                final_reg <= lut_beat;
            end else begin
                final_reg <= sample_reg[ST_BYPASS];
            end
            out_data_reg <= final_reg;
        end
    end

    assign out_real = beat_real_reg[ST_OUT];
    assign out_data = out_data_reg;

endmodule
