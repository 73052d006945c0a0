// ============================================================================
// hld_eng_solver_front.v : normal equation read and equilibration
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_front (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // control
    input  wire                        start,
    input  wire [`HLD_NUM_BASIS_W-1:0] count,
    input  wire [  `HLD_NE_ADDR_W-1:0] na,
    output wire                        done,
    output wire                        fault,

    // regularization towards the applied vector, c of entry vec_idx
    input  wire [     `HLD_LAMBDA_W-1:0] lambda,
    output wire [`HLD_BASIS_INDEX_W-1:0] vec_idx,
    input  wire [       `HLD_COEF_W-1:0] vec_re,
    input  wire [       `HLD_COEF_W-1:0] vec_im,

    // exponents for the solver
    input  wire [`HLD_BASIS_INDEX_W-1:0] exp_idx,
    output wire [ `HLD_SOLVER_EXP_W-1:0] exp_value,
    output wire [  `HLD_SOLVER_EB_W-1:0] eb,

    // normal equation reads
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data,

    // working RAM writes, word 2k + 1 holds the imaginary part of entry k
    output reg                       ram_we,
    output reg [`HLD_RAM_ADDR_W-1:0] ram_addr,
    output reg [`HLD_RAM_WORD_W-1:0] ram_wdata
);

    localparam NB = `HLD_MAX_BASIS;
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam ADDR_PAD = NE_W - NUM_BASIS_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam EXP_W = `HLD_SOLVER_EXP_W;
    localparam SHIFT_W = `HLD_SOLVER_SHIFT_W;
    localparam EB_W = `HLD_SOLVER_EB_W;
    localparam MANT_W = `HLD_NE_MANT_W;
    localparam NE_EXP_W = `HLD_NE_EXP_W;
    localparam ABS_W = MANT_W + 1;
    localparam LEN_W = 6;
    localparam WIDE_W = MANT_W + WORD_W;
    localparam DIAG_BIAS = 29;
    localparam B_BITS = 30;
    localparam [LEN_W-1:0] LEN_ONE = 1;
    localparam [SHIFT_W-1:0] MANT_SHIFT_LIMIT = MANT_W;
    localparam [SHIFT_W-1:0] WORD_SHIFT_LIMIT = WORD_W - 1;
    localparam [EXP_W:0] EXP_BIAS = DIAG_BIAS;
    localparam [EB_W-1:0] B_LIMIT = B_BITS;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam COEF_W = `HLD_COEF_W;
    localparam TERM_PROD_W = LAMBDA_W + 1 + COEF_W;
    localparam TERM_SHIFT_W = SHIFT_W + 1;
    localparam TERM_W = WORD_W + 1;
    localparam TERM_WIDE_W = TERM_PROD_W + TERM_W;
    localparam SUM_W = TERM_W + 1;
    localparam [TERM_SHIFT_W-1:0] TERM_BIAS = 2;
    localparam [TERM_SHIFT_W-1:0] TERM_RIGHT_LIMIT = TERM_PROD_W;
    localparam [TERM_SHIFT_W-1:0] TERM_LEFT_LIMIT = TERM_W;

    // states
    localparam ST_W = 4;
    localparam [ST_W-1:0] ST_IDLE = 4'd0;
    localparam [ST_W-1:0] ST_DIAG_REQ = 4'd1;
    localparam [ST_W-1:0] ST_DIAG_PROC = 4'd2;
    localparam [ST_W-1:0] ST_BSCAN_REQ = 4'd3;
    localparam [ST_W-1:0] ST_BSCAN_AMT = 4'd4;
    localparam [ST_W-1:0] ST_BSCAN_PROC = 4'd5;
    localparam [ST_W-1:0] ST_FILL_REQ = 4'd6;
    localparam [ST_W-1:0] ST_FILL_AMT = 4'd7;
    localparam [ST_W-1:0] ST_FILL_SHIFT = 4'd8;
    localparam [ST_W-1:0] ST_FILL_RE = 4'd9;
    localparam [ST_W-1:0] ST_FILL_IM = 4'd10;
    localparam [ST_W-1:0] ST_TERM_MUL = 4'd11;
    localparam [ST_W-1:0] ST_TERM_SHIFT = 4'd12;
    localparam [ST_W-1:0] ST_FILL_ADD = 4'd13;

    // ------------------------------------------------------------------------
    // Exact shifts
    // ------------------------------------------------------------------------

    // bit length of an unsigned value
    function [LEN_W-1:0] bit_length;
        input [ABS_W-1:0] value;
        integer bit_pos;
        begin
            bit_length = {LEN_W{1'b0}};
            for (bit_pos = 0; bit_pos < ABS_W; bit_pos = bit_pos + 1) begin
                if (value[bit_pos]) begin
                    bit_length = bit_pos[LEN_W-1:0] + LEN_ONE;
                end
            end
        end
    endfunction

    function [ABS_W-1:0] abs_value;
        input [ABS_W-1:0] value;
        begin
            abs_value = value[ABS_W-1] ? (~value + 1'b1) : value;
        end
    endfunction

    // bit length of |floor(m * 2^q)|
    function [EB_W-1:0] scaled_length;
        input [MANT_W-1:0] mantissa;
        input [SHIFT_W-1:0] amount;
        reg [SHIFT_W-1:0] right;
        reg [  ABS_W-1:0] shifted;
        begin
            if (!amount[SHIFT_W-1]) begin
                scaled_length = {{(EB_W - LEN_W) {1'b0}}, bit_length(
                                 abs_value({mantissa[MANT_W-1], mantissa}))} + amount[EB_W-1:0];
            end else begin
                right = ~amount + 1'b1;
                if (right >= MANT_SHIFT_LIMIT) begin
                    shifted = {ABS_W{mantissa[MANT_W-1]}};
                end else begin
                    shifted = $signed({mantissa[MANT_W-1], mantissa}) >>> right;
                end
                scaled_length = {{(EB_W - LEN_W) {1'b0}}, bit_length(abs_value(shifted))};
            end
        end
    endfunction

    // floor(m * 2^n) in 39 bits, top bit flags an overflow
    function [WORD_W:0] scale_word;
        input [MANT_W-1:0] mantissa;
        input [SHIFT_W-1:0] amount;
        reg [SHIFT_W-1:0] right;
        reg [ WIDE_W-1:0] wide;
        begin
            if (amount[SHIFT_W-1]) begin
                right = ~amount + 1'b1;
                if (right >= MANT_SHIFT_LIMIT) begin
                    scale_word = {1'b0, {WORD_W{mantissa[MANT_W-1]}}};
                end else begin
                    wide       = $signed({{WORD_W{mantissa[MANT_W-1]}}, mantissa}) >>> right;
                    scale_word = {1'b0, wide[WORD_W-1:0]};
                end
            end else if (amount > WORD_SHIFT_LIMIT) begin
                scale_word = {(mantissa != {MANT_W{1'b0}}), {WORD_W{1'b0}}};
            end else begin
                wide = {{WORD_W{mantissa[MANT_W-1]}}, mantissa} << amount;
                scale_word = {
                    (wide[WIDE_W-1:WORD_W-1] != {(WIDE_W - WORD_W + 1) {1'b0}}) &&
                        (wide[WIDE_W-1:WORD_W-1] != {(WIDE_W - WORD_W + 1) {1'b1}}),
                    wide[WORD_W-1:0]
                };
            end
        end
    endfunction

    // (lambda * c) >> k in 40 bits, a negative k shifting left, top bit flags
    // a value outside them
    function [TERM_W:0] scale_term;
        input [TERM_PROD_W-1:0] product;
        input [TERM_SHIFT_W-1:0] amount;
        reg [TERM_SHIFT_W-1:0] left;
        reg [ TERM_WIDE_W-1:0] wide;
        begin
            left = ~amount + 1'b1;
            wide = {TERM_WIDE_W{1'b0}};
            if (!amount[TERM_SHIFT_W-1]) begin
                if (amount >= TERM_RIGHT_LIMIT) begin
                    scale_term = {1'b0, {TERM_W{product[TERM_PROD_W-1]}}};
                end else begin
                    wide       = $signed({{TERM_W{product[TERM_PROD_W-1]}}, product}) >>> amount;
                    scale_term = {1'b0, wide[TERM_W-1:0]};
                end
            end else begin
                if (left > TERM_LEFT_LIMIT) begin
                    scale_term = {(product != {TERM_PROD_W{1'b0}}), {TERM_W{1'b0}}};
                end else begin
                    wide = {{TERM_W{product[TERM_PROD_W-1]}}, product} << left;
                    scale_term = {
                        (wide[TERM_WIDE_W-1:TERM_W-1] != {(TERM_WIDE_W - TERM_W + 1) {1'b0}}) &&
                            (wide[TERM_WIDE_W-1:TERM_W-1] != {(TERM_WIDE_W - TERM_W + 1) {1'b1}}),
                        wide[TERM_W-1:0]
                    };
                end
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg [ST_W-1:0] state_reg;
    reg [ST_W-1:0] state_next;
    reg done_reg;
    reg done_next;
    reg fault_reg;
    reg fault_next;
    reg ne_req_reg;
    reg ne_req_next;
    reg [NE_W-1:0] ne_addr_reg;
    reg [NE_W-1:0] ne_addr_next;
    reg [`HLD_NE_DATA_W-1:0] ne_data_reg;
    reg [`HLD_NE_DATA_W-1:0] ne_data_next;
    reg [NUM_BASIS_W-1:0] row_reg;
    reg [NUM_BASIS_W-1:0] row_next;
    reg [NUM_BASIS_W-1:0] col_reg;
    reg [NUM_BASIS_W-1:0] col_next;
    reg is_b_reg;
    reg is_b_next;
    reg [NE_W-1:0] entry_reg;
    reg [NE_W-1:0] entry_next;
    reg [NE_W-1:0] diag_reg;
    reg [NE_W-1:0] diag_next;
    reg [EB_W-1:0] eb_reg;
    reg [EB_W-1:0] eb_next;
    reg [SHIFT_W-1:0] amount_reg;
    reg [SHIFT_W-1:0] amount_next;
    reg [WORD_W-1:0] word_re_reg;
    reg [WORD_W-1:0] word_re_next;
    reg [WORD_W-1:0] word_im_reg;
    reg [WORD_W-1:0] word_im_next;
    reg [EXP_W-1:0] exp_reg[0:NB-1];
    reg exp_wr;

    // regularization term of a B entry
    reg [TERM_SHIFT_W-1:0] term_amount_reg;
    reg [TERM_SHIFT_W-1:0] term_amount_next;
    reg signed [COEF_W-1:0] coef_re_reg;
    reg signed [COEF_W-1:0] coef_re_next;
    reg signed [COEF_W-1:0] coef_im_reg;
    reg signed [COEF_W-1:0] coef_im_next;
    reg signed [TERM_PROD_W-1:0] product_re_reg;
    reg signed [TERM_PROD_W-1:0] product_re_next;
    reg signed [TERM_PROD_W-1:0] product_im_reg;
    reg signed [TERM_PROD_W-1:0] product_im_next;
    reg [TERM_W:0] term_re_reg;
    reg [TERM_W:0] term_re_next;
    reg [TERM_W:0] term_im_reg;
    reg [TERM_W:0] term_im_next;

    // ------------------------------------------------------------------------
    // Entry fields and shifts
    // ------------------------------------------------------------------------
    wire [NUM_BASIS_W-1:0] last_index = count - 1'b1;
    wire signed [MANT_W-1:0] ne_re = ne_data_reg[MANT_W-1:0];
    wire signed [MANT_W-1:0] ne_im = ne_data_reg[2*MANT_W-1:MANT_W];
    wire [NE_EXP_W-1:0] ne_exp = ne_data_reg[2*MANT_W+NE_EXP_W-1:2*MANT_W];
    wire [EXP_W-1:0] exp_row = exp_reg[row_reg[INDEX_W-1:0]];
    wire [EXP_W-1:0] exp_col = exp_reg[col_reg[INDEX_W-1:0]];
    // e_i is floor((bit length - 29) / 2), so bit 0 of the sum is dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire [EXP_W:0] exp_sum = {{(EXP_W + 1 - LEN_W) {1'b0}}, bit_length(
        {1'b0, ne_re}
    )} + {{(EXP_W + 1 - NE_EXP_W) {1'b0}}, ne_exp} - EXP_BIAS;
    // verilator lint_on UNUSEDSIGNAL
    wire [WORD_W:0] fill_re = scale_word(ne_re, amount_reg);
    wire [WORD_W:0] fill_im = scale_word(ne_im, amount_reg);
    wire [EB_W-1:0] length_re = scaled_length(ne_re, amount_reg);
    wire [EB_W-1:0] length_im = scaled_length(ne_im, amount_reg);
    wire [SHIFT_W-1:0] ne_exp_wide = {{(SHIFT_W - NE_EXP_W) {1'b0}}, ne_exp};
    wire [SHIFT_W-1:0] exp_row_wide = {{(SHIFT_W - EXP_W) {exp_row[EXP_W-1]}}, exp_row};
    wire [SHIFT_W-1:0] exp_col_wide = {{(SHIFT_W - EXP_W) {exp_col[EXP_W-1]}}, exp_col};
    wire [SHIFT_W-1:0] eb_wide = {{(SHIFT_W - EB_W) {1'b0}}, eb_reg};

    // Bt = fill + (lambda * c) >> (eb + 2 - e_i), within [-2^38, 2^38)
    wire [TERM_SHIFT_W-1:0] term_amount = {{(TERM_SHIFT_W - EB_W) {1'b0}}, eb_reg} + TERM_BIAS -
        {{(TERM_SHIFT_W - EXP_W) {exp_row[EXP_W-1]}}, exp_row};
    wire [SUM_W-1:0] sum_re = {{(SUM_W - WORD_W) {word_re_reg[WORD_W-1]}}, word_re_reg} +
        {term_re_reg[TERM_W-1], term_re_reg[TERM_W-1:0]};
    wire [SUM_W-1:0] sum_im = {{(SUM_W - WORD_W) {word_im_reg[WORD_W-1]}}, word_im_reg} +
        {term_im_reg[TERM_W-1], term_im_reg[TERM_W-1:0]};
    wire sum_re_fits = (sum_re[SUM_W-1:WORD_W-1] == {(SUM_W - WORD_W + 1) {1'b0}}) ||
        (sum_re[SUM_W-1:WORD_W-1] == {(SUM_W - WORD_W + 1) {1'b1}});
    wire sum_im_fits = (sum_im[SUM_W-1:WORD_W-1] == {(SUM_W - WORD_W + 1) {1'b0}}) ||
        (sum_im[SUM_W-1:WORD_W-1] == {(SUM_W - WORD_W + 1) {1'b1}});
    wire term_fits = !term_re_reg[TERM_W] && !term_im_reg[TERM_W];
    wire [TERM_W:0] term_re_scaled = scale_term(product_re_reg, term_amount_reg);
    wire [TERM_W:0] term_im_scaled = scale_term(product_im_reg, term_amount_reg);

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next       = state_reg;
        done_next        = 1'b0;
        fault_next       = fault_reg;
        ne_req_next      = ne_req_reg;
        ne_addr_next     = ne_addr_reg;
        ne_data_next     = ne_data_reg;
        row_next         = row_reg;
        col_next         = col_reg;
        is_b_next        = is_b_reg;
        entry_next       = entry_reg;
        diag_next        = diag_reg;
        eb_next          = eb_reg;
        amount_next      = amount_reg;
        word_re_next     = word_re_reg;
        word_im_next     = word_im_reg;
        term_amount_next = term_amount_reg;
        coef_re_next     = coef_re_reg;
        coef_im_next     = coef_im_reg;
        product_re_next  = product_re_reg;
        product_im_next  = product_im_reg;
        term_re_next     = term_re_reg;
        term_im_next     = term_im_reg;
        exp_wr           = 1'b0;
        ram_we           = 1'b0;
        ram_addr         = {entry_reg, 1'b0};
        ram_wdata        = word_re_reg;

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    fault_next = 1'b0;
                    eb_next    = {EB_W{1'b0}};
                    row_next   = {NUM_BASIS_W{1'b0}};
                    col_next   = {NUM_BASIS_W{1'b0}};
                    diag_next  = {NE_W{1'b0}};
                    entry_next = {NE_W{1'b0}};
                    is_b_next  = 1'b0;
                    state_next = ST_DIAG_REQ;
                end
            end

            // pass 1, diagonal exponents
            ST_DIAG_REQ: begin
                if (!ne_req_reg) begin
                    ne_req_next  = 1'b1;
                    ne_addr_next = diag_reg;
                end else if (ne_ack) begin
                    ne_req_next  = 1'b0;
                    ne_data_next = ne_data;
                    state_next   = ST_DIAG_PROC;
                end
            end

            ST_DIAG_PROC: begin
                // a diagonal of zero, or below, has no exponent
                if (ne_re <= 0) begin
                    fault_next = 1'b1;
                    done_next  = 1'b1;
                    state_next = ST_IDLE;
                end else begin
                    exp_wr    = 1'b1;
                    diag_next = diag_reg + {{ADDR_PAD{1'b0}}, count - row_reg};
                    if (row_reg == last_index) begin
                        row_next   = {NUM_BASIS_W{1'b0}};
                        state_next = ST_BSCAN_REQ;
                    end else begin
                        row_next   = row_reg + 1'b1;
                        state_next = ST_DIAG_REQ;
                    end
                end
            end

            // pass 1, right-hand side exponent
            ST_BSCAN_REQ: begin
                if (!ne_req_reg) begin
                    ne_req_next  = 1'b1;
                    ne_addr_next = na + {{ADDR_PAD{1'b0}}, row_reg};
                end else if (ne_ack) begin
                    ne_req_next  = 1'b0;
                    ne_data_next = ne_data;
                    state_next   = ST_BSCAN_AMT;
                end
            end

            ST_BSCAN_AMT: begin
                amount_next = ne_exp_wide - exp_row_wide;
                state_next  = ST_BSCAN_PROC;
            end

            ST_BSCAN_PROC: begin
                if (length_re > eb_next + B_LIMIT) begin
                    eb_next = length_re - B_LIMIT;
                end
                if (length_im > eb_next + B_LIMIT) begin
                    eb_next = length_im - B_LIMIT;
                end
                if (row_reg == last_index) begin
                    row_next   = {NUM_BASIS_W{1'b0}};
                    col_next   = {NUM_BASIS_W{1'b0}};
                    state_next = ST_FILL_REQ;
                end else begin
                    row_next   = row_reg + 1'b1;
                    state_next = ST_BSCAN_REQ;
                end
            end

            // pass 2, equilibrated entries into the working RAM
            ST_FILL_REQ: begin
                if (!ne_req_reg) begin
                    ne_req_next  = 1'b1;
                    ne_addr_next = entry_reg;
                end else if (ne_ack) begin
                    ne_req_next  = 1'b0;
                    ne_data_next = ne_data;
                    state_next   = ST_FILL_AMT;
                end
            end

            ST_FILL_AMT: begin
                if (is_b_reg) begin
                    amount_next      = ne_exp_wide - exp_row_wide - eb_wide;
                    term_amount_next = term_amount;
                    coef_re_next     = vec_re;
                    coef_im_next     = vec_im;
                    state_next       = ST_TERM_MUL;
                end else begin
                    amount_next = ne_exp_wide - exp_row_wide - exp_col_wide;
                    state_next  = ST_FILL_SHIFT;
                end
            end

            // regularization term of a B entry
            ST_TERM_MUL: begin
                product_re_next = $signed({1'b0, lambda}) * coef_re_reg;
                product_im_next = $signed({1'b0, lambda}) * coef_im_reg;
                state_next      = ST_TERM_SHIFT;
            end

            ST_TERM_SHIFT: begin
                term_re_next = term_re_scaled;
                term_im_next = term_im_scaled;
                state_next   = ST_FILL_SHIFT;
            end

            ST_FILL_SHIFT: begin
                word_re_next = fill_re[WORD_W-1:0];
                word_im_next = fill_im[WORD_W-1:0];
                // An entry of 2^38 or more always ends in a solver fault, so it
                // is not stored. The diagonal imaginary part is never used.
                if (fill_re[WORD_W] || (fill_im[WORD_W] && (is_b_reg || row_reg != col_reg))) begin
                    fault_next = 1'b1;
                    done_next  = 1'b1;
                    state_next = ST_IDLE;
                end else begin
                    state_next = is_b_reg ? ST_FILL_ADD : ST_FILL_RE;
                end
            end

            ST_FILL_ADD: begin
                word_re_next = sum_re[WORD_W-1:0];
                word_im_next = sum_im[WORD_W-1:0];
                if (!term_fits || !sum_re_fits || !sum_im_fits) begin
                    fault_next = 1'b1;
                    done_next  = 1'b1;
                    state_next = ST_IDLE;
                end else begin
                    state_next = ST_FILL_RE;
                end
            end

            // The next entry is requested while this one is written.
            ST_FILL_RE: begin
                ram_we     = 1'b1;
                state_next = ST_FILL_IM;
                if (!is_b_reg || row_reg != last_index) begin
                    ne_req_next  = 1'b1;
                    ne_addr_next = entry_reg + 1'b1;
                end
            end

            ST_FILL_IM: begin
                ram_we     = 1'b1;
                ram_addr   = {entry_reg, 1'b1};
                ram_wdata  = word_im_reg;
                entry_next = entry_reg + 1'b1;
                state_next = ST_FILL_REQ;
                if (ne_req_reg && ne_ack) begin
                    ne_req_next  = 1'b0;
                    ne_data_next = ne_data;
                    state_next   = ST_FILL_AMT;
                end
                if (is_b_reg) begin
                    row_next = row_reg + 1'b1;
                    if (row_reg == last_index) begin
                        done_next  = 1'b1;
                        state_next = ST_IDLE;
                    end
                end else if (col_reg == last_index) begin
                    if (row_reg == last_index) begin
                        is_b_next = 1'b1;
                        row_next  = {NUM_BASIS_W{1'b0}};
                    end else begin
                        row_next = row_reg + 1'b1;
                        col_next = row_reg + 1'b1;
                    end
                end else begin
                    col_next = col_reg + 1'b1;
                end
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        if (clear) begin
            state_next  = ST_IDLE;
            ne_req_next = 1'b0;
            done_next   = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg   <= ST_IDLE;
            done_reg    <= 1'b0;
            fault_reg   <= 1'b0;
            ne_req_reg  <= 1'b0;
            ne_addr_reg <= {NE_W{1'b0}};
            row_reg     <= {NUM_BASIS_W{1'b0}};
            col_reg     <= {NUM_BASIS_W{1'b0}};
            is_b_reg    <= 1'b0;
            entry_reg   <= {NE_W{1'b0}};
            diag_reg    <= {NE_W{1'b0}};
            eb_reg      <= {EB_W{1'b0}};
            amount_reg  <= {SHIFT_W{1'b0}};
        end else begin
            state_reg   <= state_next;
            done_reg    <= done_next;
            fault_reg   <= fault_next;
            ne_req_reg  <= ne_req_next;
            ne_addr_reg <= ne_addr_next;
            row_reg     <= row_next;
            col_reg     <= col_next;
            is_b_reg    <= is_b_next;
            entry_reg   <= entry_next;
            diag_reg    <= diag_next;
            eb_reg      <= eb_next;
            amount_reg  <= amount_next;
        end
    end

    always @(posedge clk) begin
        ne_data_reg     <= ne_data_next;
        word_re_reg     <= word_re_next;
        word_im_reg     <= word_im_next;
        term_amount_reg <= term_amount_next;
        coef_re_reg     <= coef_re_next;
        coef_im_reg     <= coef_im_next;
        product_re_reg  <= product_re_next;
        product_im_reg  <= product_im_next;
        term_re_reg     <= term_re_next;
        term_im_reg     <= term_im_next;
        if (exp_wr) begin
            exp_reg[row_reg[INDEX_W-1:0]] <= exp_sum[EXP_W:1];
        end
    end

    assign done      = done_reg;
    assign fault     = fault_reg;
    assign exp_value = exp_reg[exp_idx];
    assign eb        = eb_reg;
    assign ne_req    = ne_req_reg;
    assign ne_addr   = ne_addr_reg;
    assign vec_idx   = row_reg[INDEX_W-1:0];

endmodule
