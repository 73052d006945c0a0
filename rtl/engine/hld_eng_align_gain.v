// ============================================================================
// hld_eng_align_gain.v : loop gain from the gain correlation
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_gain #(
    parameter CORR_W   = 44,
    parameter ENERGY_W = 43,
    parameter GAIN_W   = 18
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                          start,
    input wire signed [     CORR_W-1:0] corr_re,
    input wire signed [     CORR_W-1:0] corr_im,
    input wire        [   ENERGY_W-1:0] aligned_energy,
    input wire        [`HLD_GAIN_W-1:0] gain_ref,
    input wire                          gain_latch,

    output wire                          done,
    output wire signed [     GAIN_W-1:0] gain_re,
    output wire signed [     GAIN_W-1:0] gain_im,
    output wire        [`HLD_GAIN_W-1:0] gain_used
);

    localparam FIT_W = 18;
    localparam SHIFT_W = 5;
    localparam XY_W = 21;
    localparam UV_W = 20;
    localparam ITER_W = 4;
    localparam XM_W = 19;
    localparam GAIN_REF_W = `HLD_GAIN_W;
    localparam KINV_W = 16;
    localparam [KINV_W-1:0] KINV = `HLD_CORDIC_KINV;
    localparam SEED_W = GAIN_REF_W + KINV_W;
    localparam SEED_SHIFT = 16;
    localparam SEED_U_W = SEED_W - SEED_SHIFT;
    localparam [SEED_W-1:0] SEED_HALF = 1 << (SEED_SHIFT - 1);
    localparam MUL_A_W = GAIN_REF_W;
    localparam MUL_B_W = XM_W;
    localparam PRODUCT_W = MUL_A_W + MUL_B_W;
    localparam DIVIDEND_W = 61;
    localparam DIVISOR_W = ENERGY_W + 1;
    localparam QUOTIENT_W = GAIN_REF_W;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_SCALE = 3'd1;
    localparam [STATE_W-1:0] ST_SEED = 3'd2;
    localparam [STATE_W-1:0] ST_ROTATE = 3'd3;
    localparam [STATE_W-1:0] ST_MULTIPLY = 3'd4;
    localparam [STATE_W-1:0] ST_DIVIDE = 3'd5;
    localparam [STATE_W-1:0] ST_FINISH = 3'd6;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg [STATE_W-1:0] state_reg;
    reg [STATE_W-1:0] state_next;
    reg done_reg;
    reg done_next;
    reg latched_reg;
    reg latched_next;
    reg [SHIFT_W-1:0] shift_reg;
    reg [SHIFT_W-1:0] shift_next;
    reg [ITER_W-1:0] iter_reg;
    reg [ITER_W-1:0] iter_next;
    reg seed_wait_reg;
    reg seed_wait_next;

    reg signed [CORR_W-1:0] scaled_re_reg;
    reg signed [CORR_W-1:0] scaled_re_next;
    reg signed [CORR_W-1:0] scaled_im_reg;
    reg signed [CORR_W-1:0] scaled_im_next;
    reg signed [XY_W-1:0] x_reg;
    reg signed [XY_W-1:0] x_next;
    reg signed [XY_W-1:0] y_reg;
    reg signed [XY_W-1:0] y_next;
    reg signed [UV_W-1:0] u_reg;
    reg signed [UV_W-1:0] u_next;
    reg signed [UV_W-1:0] v_reg;
    reg signed [UV_W-1:0] v_next;
    reg negate_reg;
    reg negate_next;
    reg [GAIN_REF_W-1:0] gain_used_reg;
    reg [GAIN_REF_W-1:0] gain_used_next;
    reg [SEED_W-1:0] seed_product_reg;
    reg signed [GAIN_W-1:0] gain_re_reg;
    reg signed [GAIN_W-1:0] gain_re_next;
    reg signed [GAIN_W-1:0] gain_im_reg;
    reg signed [GAIN_W-1:0] gain_im_next;

    reg mul_start;
    reg div_start;
    wire mul_done;
    wire [PRODUCT_W-1:0] mul_product;
    wire div_done;
    wire [QUOTIENT_W-1:0] div_quotient;

    // ------------------------------------------------------------------------
    // Scaling test
    // ------------------------------------------------------------------------

    wire re_top_zero = (scaled_re_reg[CORR_W-1:FIT_W-1] == {(CORR_W - FIT_W + 1) {1'b0}});
    wire re_top_ones = (scaled_re_reg[CORR_W-1:FIT_W-1] == {(CORR_W - FIT_W + 1) {1'b1}});
    wire im_top_zero = (scaled_im_reg[CORR_W-1:FIT_W-1] == {(CORR_W - FIT_W + 1) {1'b0}});
    wire im_top_ones = (scaled_im_reg[CORR_W-1:FIT_W-1] == {(CORR_W - FIT_W + 1) {1'b1}});
    wire fits = (re_top_zero | re_top_ones) & (im_top_zero | im_top_ones);

    wire signed [XY_W-1:0] start_x = {
        {(XY_W - FIT_W) {scaled_re_reg[FIT_W-1]}}, scaled_re_reg[FIT_W-1:0]
    };
    wire signed [XY_W-1:0] start_y = {
        {(XY_W - FIT_W) {scaled_im_reg[FIT_W-1]}}, scaled_im_reg[FIT_W-1:0]
    };
    wire start_negative = scaled_re_reg[FIT_W-1];

    // ------------------------------------------------------------------------
    // Seed of U, (G * 39797 + 2^15) >> 16
    // ------------------------------------------------------------------------

    wire [KINV_W-1:0] kinv = KINV;
    // the low half is rounded away
    // verilator lint_off UNUSEDSIGNAL
    wire [SEED_W-1:0] seed_rounded = seed_product_reg + SEED_HALF;
    // verilator lint_on UNUSEDSIGNAL
    wire [SEED_U_W-1:0] seed_u = seed_rounded[SEED_W-1:SEED_SHIFT];

    always @(posedge clk) begin
        seed_product_reg <= gain_used_reg * kinv;
    end

    // ------------------------------------------------------------------------
    // Rotation step
    // ------------------------------------------------------------------------

    wire signed [XY_W-1:0] y_step = y_reg >>> iter_reg;
    wire signed [XY_W-1:0] x_step = x_reg >>> iter_reg;
    wire signed [UV_W-1:0] v_step = v_reg >>> iter_reg;
    wire signed [UV_W-1:0] u_step = u_reg >>> iter_reg;
    wire down = y_reg[XY_W-1];

    // ------------------------------------------------------------------------
    // Latched gain, floor(Xm * 39797 * 2^s / (2 * Eya))
    // ------------------------------------------------------------------------

    // The final X is never negative, so its sign bit is dropped
    // verilator lint_off UNUSEDSIGNAL
    wire [XY_W-1:0] x_final = x_reg;
    // verilator lint_on UNUSEDSIGNAL

    wire [DIVIDEND_W-1:0] dividend = {{(DIVIDEND_W - PRODUCT_W) {1'b0}}, mul_product} << shift_reg;
    wire [DIVISOR_W-1:0] divisor = {aligned_energy, 1'b0};

    hld_eng_align_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mul (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (mul_start),
        .a      (kinv),
        .b      (x_final[XM_W-1:0]),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy   (),
        // verilator lint_on PINCONNECTEMPTY
        .done   (mul_done),
        .product(mul_product)
    );

    hld_seq_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (DIVISOR_W),
        .QUOTIENT_W(QUOTIENT_W)
    ) u_divider (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (div_start),
        .dividend(dividend),
        .divisor (divisor),
        // verilator lint_off PINCONNECTEMPTY
        // completion is taken from done
        .busy    (),
        // verilator lint_on PINCONNECTEMPTY
        .done    (div_done),
        .quotient(div_quotient)
    );

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------

    always @* begin
        state_next     = state_reg;
        done_next      = 1'b0;
        latched_next   = latched_reg;
        shift_next     = shift_reg;
        iter_next      = iter_reg;
        seed_wait_next = seed_wait_reg;
        scaled_re_next = scaled_re_reg;
        scaled_im_next = scaled_im_reg;
        x_next         = x_reg;
        y_next         = y_reg;
        u_next         = u_reg;
        v_next         = v_reg;
        negate_next    = negate_reg;
        gain_used_next = gain_used_reg;
        gain_re_next   = gain_re_reg;
        gain_im_next   = gain_im_reg;
        mul_start      = 1'b0;
        div_start      = 1'b0;

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    scaled_re_next = corr_re;
                    scaled_im_next = corr_im;
                    shift_next     = {SHIFT_W{1'b0}};
                    latched_next   = 1'b0;
                    gain_used_next = gain_ref;
                    state_next     = ST_SCALE;
                end
            end

            ST_SCALE: begin
                if (fits) begin
                    seed_wait_next = 1'b1;
                    state_next     = ST_SEED;
                end else begin
                    scaled_re_next = scaled_re_reg >>> 1;
                    scaled_im_next = scaled_im_reg >>> 1;
                    shift_next     = shift_reg + 1'b1;
                end
            end

            // one clock for the seed product to settle
            ST_SEED: begin
                seed_wait_next = 1'b0;
                if (!seed_wait_reg) begin
                    x_next      = start_negative ? -start_x : start_x;
                    y_next      = start_negative ? -start_y : start_y;
                    u_next      = {{(UV_W - SEED_U_W) {1'b0}}, seed_u};
                    v_next      = {UV_W{1'b0}};
                    negate_next = start_negative;
                    iter_next   = {ITER_W{1'b0}};
                    state_next  = ST_ROTATE;
                end
            end

            ST_ROTATE: begin
                if (down) begin
                    x_next = x_reg - y_step;
                    y_next = y_reg + x_step;
                    u_next = u_reg + v_step;
                    v_next = v_reg - u_step;
                end else begin
                    x_next = x_reg + y_step;
                    y_next = y_reg - x_step;
                    u_next = u_reg - v_step;
                    v_next = v_reg + u_step;
                end
                iter_next = iter_reg + 1'b1;
                if (iter_reg == {ITER_W{1'b1}}) begin
                    if (gain_latch && !latched_reg) begin
                        state_next = ST_MULTIPLY;
                    end else begin
                        state_next = ST_FINISH;
                    end
                end
            end

            ST_MULTIPLY: begin
                if (!seed_wait_reg) begin
                    mul_start      = 1'b1;
                    seed_wait_next = 1'b1;
                end else if (mul_done) begin
                    div_start      = 1'b1;
                    seed_wait_next = 1'b0;
                    state_next     = ST_DIVIDE;
                end
            end

            ST_DIVIDE: begin
                if (div_done) begin
                    gain_used_next = div_quotient;
                    latched_next   = 1'b1;
                    seed_wait_next = 1'b1;
                    state_next     = ST_SEED;
                end
            end

            ST_FINISH: begin
                gain_re_next = negate_reg ? -u_reg[GAIN_W-1:0] : u_reg[GAIN_W-1:0];
                gain_im_next = negate_reg ? -v_reg[GAIN_W-1:0] : v_reg[GAIN_W-1:0];
                done_next    = 1'b1;
                state_next   = ST_IDLE;
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            state_reg     <= ST_IDLE;
            done_reg      <= 1'b0;
            latched_reg   <= 1'b0;
            seed_wait_reg <= 1'b0;
            iter_reg      <= {ITER_W{1'b0}};
            shift_reg     <= {SHIFT_W{1'b0}};
            gain_used_reg <= {GAIN_REF_W{1'b0}};
        end else begin
            state_reg     <= state_next;
            done_reg      <= done_next;
            latched_reg   <= latched_next;
            seed_wait_reg <= seed_wait_next;
            iter_reg      <= iter_next;
            shift_reg     <= shift_next;
            gain_used_reg <= gain_used_next;
        end
    end

    always @(posedge clk) begin
        scaled_re_reg <= scaled_re_next;
        scaled_im_reg <= scaled_im_next;
        x_reg         <= x_next;
        y_reg         <= y_next;
        u_reg         <= u_next;
        v_reg         <= v_next;
        negate_reg    <= negate_next;
        gain_re_reg   <= gain_re_next;
        gain_im_reg   <= gain_im_next;
    end

    assign done      = done_reg;
    assign gain_re   = gain_re_reg;
    assign gain_im   = gain_im_reg;
    assign gain_used = gain_used_reg;

endmodule
