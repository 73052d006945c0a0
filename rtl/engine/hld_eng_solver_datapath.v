// ============================================================================
// hld_eng_solver_datapath.v : Cholesky solver arithmetic and vector caches
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_datapath (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // loop position
    input wire [`HLD_BASIS_INDEX_W-1:0] row,
    input wire [`HLD_BASIS_INDEX_W-1:0] col,
    input wire                          phase_factor,
    input wire                          phase_forward,
    input wire                          phase_backward,

    // steps
    input wire row_setup,
    input wire scale_ready,
    input wire scale_step,
    input wire amount_load,
    input wire coef_step,
    input wire inverse_write,
    input wire root_start,
    input wire divide_start,
    input wire vector_load,
    input wire vector_send,

    // working RAM read data
    input wire                          read_dot,
    input wire                          read_extra,
    input wire                          read_cache,
    input wire                          read_comp,
    input wire [`HLD_BASIS_INDEX_W-1:0] read_slot,
    input wire [   `HLD_RAM_WORD_W-1:0] ram_rdata,

    // status
    output wire                       mul_busy,
    output wire                       product_valid,
    output wire                       pivot_fault,
    output wire                       num_fits,
    output wire                       result_fits,
    output wire                       coef_overflow,
    output wire                       root_done,
    output wire                       divide_done,
    output wire [`HLD_RAM_WORD_W-1:0] word_re,
    output wire [`HLD_RAM_WORD_W-1:0] word_im,

    // regularization and exponents
    input wire [    `HLD_LAMBDA_W-1:0] lambda,
    input wire [`HLD_SOLVER_EXP_W-1:0] front_exp,
    input wire [ `HLD_SOLVER_EB_W-1:0] front_eb,

    // applied or starting vector in, solved vector out
    input  wire [   `HLD_VEC_W-1:0] vector_in,
    output wire [2*`HLD_COEF_W-1:0] vector_data,

    // cache read by the front end and the conversion, {im, re} per entry
    output wire [`HLD_VEC_W-1:0] cache_vector
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam NB = `HLD_MAX_BASIS;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam EXP_W = `HLD_SOLVER_EXP_W;
    localparam SHIFT_W = `HLD_SOLVER_SHIFT_W;
    localparam ACC_W = 50;
    localparam NUM_W = 52;
    localparam OPA_W = `HLD_SOLVER_OPA_W;
    localparam OPB_W = `HLD_SOLVER_OPB_W;
    localparam PROD_W = OPA_W + OPB_W;
    localparam INV_W = 46;
    localparam ROOT_W = 31;
    localparam SCALE_SHIFT = 30;
    localparam LAMBDA_SHIFT = 14;
    localparam SCALED_W = PROD_W - SCALE_SHIFT;
    localparam WIDE_W = 64;
    localparam FACTOR_BITS = 31;
    localparam SOLVE_BITS = 38;
    localparam CN_SHIFT = 14;
    localparam DIVIDEND_W = 61;
    localparam [DIVIDEND_W-1:0] INV_DIVIDEND = {1'b1, {(DIVIDEND_W - 1) {1'b0}}};
    localparam OP_W = 2;
    localparam COEF_W = `HLD_COEF_W;
    localparam MUL_LAT = 5;

    // multiplier operations
    localparam [OP_W-1:0] OP_DOT = 2'd0;
    localparam [OP_W-1:0] OP_SCALE = 2'd1;

    // ------------------------------------------------------------------------
    // Exact shifts
    // ------------------------------------------------------------------------

    localparam [SHIFT_W-1:0] RIGHT_LIMIT = WORD_W + 1;
    localparam [SHIFT_W-1:0] LEFT_LIMIT = COEF_W - 1;
    localparam [WIDE_W-1:0] WIDE_ONE = 1;
    localparam [SCALED_W-1:0] FACTOR_LIMIT = {
        {(SCALED_W - FACTOR_BITS) {1'b0}}, {FACTOR_BITS{1'b1}}
    };
    localparam [SCALED_W-1:0] SOLVE_LIMIT = {{(SCALED_W - SOLVE_BITS) {1'b0}}, {SOLVE_BITS{1'b1}}};
    localparam [SHIFT_W-1:0] CN_OFFSET = CN_SHIFT;
    localparam [WIDE_W-1:0] WIDE_OUT = {2'b01, {(WIDE_W - 2) {1'b0}}};

    // cn = x << r, or rounded x >> -r, top bit flags a value outside 24 bits
    function [COEF_W:0] round_coef;
        input [WORD_W-1:0] value;
        input [SHIFT_W-1:0] amount;
        reg [SHIFT_W-1:0] right;
        reg [ WIDE_W-1:0] wide;
        begin
            if (amount[SHIFT_W-1]) begin
                right = ~amount + 1'b1;
                if (right >= RIGHT_LIMIT) begin
                    wide = {WIDE_W{1'b0}};
                end else begin
                    wide = $signed({{(WIDE_W - WORD_W) {value[WORD_W-1]}}, value} +
                                   (WIDE_ONE << (right - 1'b1))) >>> right;
                end
            end else if (amount > LEFT_LIMIT) begin
                wide = (value == {WORD_W{1'b0}}) ? {WIDE_W{1'b0}} : WIDE_OUT;
            end else begin
                wide = {{(WIDE_W - WORD_W) {value[WORD_W-1]}}, value} << amount;
            end
            round_coef = {
                (wide[WIDE_W-1:COEF_W-1] != {(WIDE_W - COEF_W + 1) {1'b0}}) &&
                    (wide[WIDE_W-1:COEF_W-1] != {(WIDE_W - COEF_W + 1) {1'b1}}),
                wide[COEF_W-1:0]
            };
        end
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    // scaling and results
    reg [SHIFT_W-1:0] amount_reg;
    reg [SHIFT_W-1:0] amount_next;
    reg [WORD_W-1:0] word_re_reg;
    reg [WORD_W-1:0] word_re_next;
    reg [WORD_W-1:0] word_im_reg;
    reg [WORD_W-1:0] word_im_next;
    reg [WORD_W-1:0] hold_re_reg;
    reg [WORD_W-1:0] hold_im_reg;
    reg [ACC_W-1:0] acc_re_reg;
    reg [ACC_W-1:0] acc_im_reg;
    reg [ACC_W-1:0] acc_re_next;
    reg [ACC_W-1:0] acc_im_next;
    reg [ROOT_W-1:0] root_reg;
    reg [OP_W-1:0] op_kind_reg;
    reg [OP_W-1:0] op_kind_next;
    reg [2*COEF_W-1:0] vector_data_reg;
    reg [2*COEF_W-1:0] vector_data_next;
    reg [LAMBDA_W-1:0] lambda_reg;

    // range checks
    reg pivot_fault_reg;
    reg num_fits_reg;
    reg result_fits_reg;
    reg coef_overflow_reg;

    // arrays
    reg [INV_W-1:0] inv_reg[0:NB-1];
    reg [WORD_W-1:0] cache_re_reg[0:NB-1];
    reg [WORD_W-1:0] cache_im_reg[0:NB-1];

    // steps gated by the range checks
    wire scale_start;
    wire word_load;
    wire product_write;
    wire coef_write;
    wire cache_wr = product_write | coef_write;
    reg [WORD_W-1:0] cache_wre;
    reg [WORD_W-1:0] cache_wim;

    // multiplier operands and tags
    reg op_valid_reg;
    reg op_valid_next;
    reg op_comp_reg;
    reg op_comp_next;
    reg [OPA_W-1:0] op_a0_reg;
    reg [OPA_W-1:0] op_a0_next;
    reg [OPA_W-1:0] op_a1_reg;
    reg [OPA_W-1:0] op_a1_next;
    reg [OPB_W-1:0] op_b0_reg;
    reg [OPB_W-1:0] op_b0_next;
    reg [OPB_W-1:0] op_b1_reg;
    reg [OPB_W-1:0] op_b1_next;
    reg [MUL_LAT-1:0] mul_valid_reg;
    reg [MUL_LAT-1:0] mul_comp_reg;
    // Every product is used after the shift right by 30.
    // verilator lint_off UNUSEDSIGNAL
    wire [PROD_W-1:0] product0;
    wire [PROD_W-1:0] product1;
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Derived values
    // ------------------------------------------------------------------------

    // products after the fixed-point shift
    wire [SCALED_W-1:0] prod0_shift = product0[PROD_W-1:SCALE_SHIFT];
    wire [SCALED_W-1:0] prod1_shift = product1[PROD_W-1:SCALE_SHIFT];
    wire [ACC_W-1:0] p0 = prod0_shift[ACC_W-1:0];
    wire [ACC_W-1:0] p1 = prod1_shift[ACC_W-1:0];

    // factor row and pivot
    wire [NUM_W-1:0] lambda_wide = {
        {(NUM_W - LAMBDA_W - LAMBDA_SHIFT) {1'b0}}, lambda_reg, {LAMBDA_SHIFT{1'b0}}
    };
    wire [NUM_W-1:0] hold_re_wide = {{(NUM_W - WORD_W) {hold_re_reg[WORD_W-1]}}, hold_re_reg};
    wire [NUM_W-1:0] hold_im_wide = {{(NUM_W - WORD_W) {hold_im_reg[WORD_W-1]}}, hold_im_reg};
    wire [NUM_W-1:0] acc_re_wide = {{(NUM_W - ACC_W) {acc_re_reg[ACC_W-1]}}, acc_re_reg};
    wire [NUM_W-1:0] acc_im_wide = {{(NUM_W - ACC_W) {acc_im_reg[ACC_W-1]}}, acc_im_reg};
    wire [NUM_W-1:0] pivot = hold_re_wide + lambda_wide - acc_re_wide;
    wire [WORD_W-1:0] cache_row_re = cache_re_reg[row];
    wire [WORD_W-1:0] cache_row_im = cache_im_reg[row];
    wire [NUM_W-1:0] base_re = phase_backward ?
        {{(NUM_W - WORD_W) {cache_row_re[WORD_W-1]}}, cache_row_re} : hold_re_wide;
    wire [NUM_W-1:0] base_im = phase_backward ?
        {{(NUM_W - WORD_W) {cache_row_im[WORD_W-1]}}, cache_row_im} :
        phase_factor ? ({NUM_W{1'b0}} - hold_im_wide) : hold_im_wide;
    wire [NUM_W-1:0] num_re = base_re - acc_re_wide;
    wire [NUM_W-1:0] num_im = base_im - acc_im_wide;

    // The factor scales by inv_j of its column, the substitution by inv_i.
    wire [INDEX_W-1:0] inv_idx = phase_factor ? col : row;
    wire [INV_W-1:0] inv_sel = inv_reg[inv_idx];

    // scaled result limits, |L| < 2^31 and |w|, |x| < 2^38
    wire signed [SCALED_W-1:0] limit_hi = phase_factor ? FACTOR_LIMIT : SOLVE_LIMIT;
    wire signed [SCALED_W-1:0] limit_lo = -limit_hi;
    wire signed [SCALED_W-1:0] result0 = prod0_shift;
    wire signed [SCALED_W-1:0] result1 = prod1_shift;

    // square root and reciprocal
    wire [2*ROOT_W-1:0] root_value = {pivot[ROOT_W:0], {(ROOT_W - 1) {1'b0}}};
    wire [ROOT_W-1:0] root_result;
    wire [INV_W-1:0] div_quotient;
    // The divider busy flag is not needed, the sequencer waits for done.
    // verilator lint_off UNUSEDSIGNAL
    wire div_busy;
    // verilator lint_on UNUSEDSIGNAL

    // new vector
    wire [COEF_W:0] coef_re = round_coef(cache_row_re, amount_reg);
    wire [COEF_W:0] coef_im = round_coef(cache_row_im, amount_reg);

    // range checks
    wire pivot_not_positive = pivot[NUM_W-1] || pivot == {NUM_W{1'b0}};
    wire num_in_range = (num_re[NUM_W-1:OPA_W-1] == {(NUM_W-OPA_W+1){num_re[NUM_W-1]}}) &&
        (num_im[NUM_W-1:OPA_W-1] == {(NUM_W-OPA_W+1){num_im[NUM_W-1]}});
    wire result_in_range = (result0 <= limit_hi) && (result0 >= limit_lo) &&
        (result1 <= limit_hi) && (result1 >= limit_lo);
    wire coef_out_of_range = coef_re[COEF_W] || coef_im[COEF_W];

    // ------------------------------------------------------------------------
    // Next values
    // ------------------------------------------------------------------------
    always @* begin
        amount_next      = amount_reg;
        word_re_next     = word_re_reg;
        word_im_next     = word_im_reg;
        acc_re_next      = acc_re_reg;
        acc_im_next      = acc_im_reg;
        op_kind_next     = op_kind_reg;
        vector_data_next = vector_data_reg;

        cache_wre        = {WORD_W{1'b0}};
        cache_wim        = {WORD_W{1'b0}};

        op_valid_next    = 1'b0;
        op_comp_next     = read_comp;
        op_a0_next       = op_a0_reg;
        op_a1_next       = op_a1_reg;
        op_b0_next       = op_b0_reg;
        op_b1_next       = op_b1_reg;

        // read data and multiplier operands
        if (read_dot) begin
            op_valid_next = 1'b1;
            op_a0_next = {ram_rdata[WORD_W-1], ram_rdata};
            op_a1_next = {ram_rdata[WORD_W-1], ram_rdata};
            op_b0_next = {
                {(OPB_W - WORD_W) {cache_re_reg[read_slot][WORD_W-1]}}, cache_re_reg[read_slot]
            };
            op_b1_next = {
                {(OPB_W - WORD_W) {cache_im_reg[read_slot][WORD_W-1]}}, cache_im_reg[read_slot]
            };
        end

        // --------------------------------------------------------------------
        // Dot product accumulation
        // --------------------------------------------------------------------
        // Each real product is shifted right by 30 before it is added, so a
        // conjugate only changes the sign with which a shifted product is
        // added. Word 0 of an entry is the real part, word 1 the imaginary.
        if (product_valid && (op_kind_reg == OP_DOT)) begin
            if (!mul_comp_reg[MUL_LAT-1]) begin
                acc_re_next = acc_re_reg + p0;
                acc_im_next = phase_factor ? acc_im_reg - p1 : acc_im_reg + p1;
            end else begin
                acc_re_next = phase_forward ? acc_re_reg - p1 : acc_re_reg + p1;
                acc_im_next = phase_backward ? acc_im_reg - p0 : acc_im_reg + p0;
            end
        end

        // row start and scaling by the reciprocal
        if (row_setup) begin
            acc_re_next  = {ACC_W{1'b0}};
            acc_im_next  = {ACC_W{1'b0}};
            op_kind_next = OP_DOT;
        end
        if (scale_start) begin
            op_kind_next  = OP_SCALE;
            op_valid_next = 1'b1;
            op_a0_next    = num_re[OPA_W-1:0];
            op_a1_next    = num_im[OPA_W-1:0];
            op_b0_next    = {{(OPB_W - INV_W) {1'b0}}, inv_sel};
            op_b1_next    = {{(OPB_W - INV_W) {1'b0}}, inv_sel};
        end

        // scaled entry of L, w or x
        if (word_load) begin
            word_re_next = prod0_shift[WORD_W-1:0];
            word_im_next = prod1_shift[WORD_W-1:0];
        end
        if (product_write) begin
            cache_wre = prod0_shift[WORD_W-1:0];
            cache_wim = prod1_shift[WORD_W-1:0];
        end

        // new vector at scale 2^16
        if (amount_load) begin
            amount_next = {1'b0, front_eb} -
                {{(SHIFT_W - EXP_W) {front_exp[EXP_W-1]}}, front_exp} - CN_OFFSET;
        end
        if (coef_write) begin
            cache_wre = {{(WORD_W - COEF_W) {coef_re[COEF_W-1]}}, coef_re[COEF_W-1:0]};
            cache_wim = {{(WORD_W - COEF_W) {coef_im[COEF_W-1]}}, coef_im[COEF_W-1:0]};
        end
        if (vector_send) begin
            vector_data_next = {cache_row_im[COEF_W-1:0], cache_row_re[COEF_W-1:0]};
        end
    end

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            amount_reg        <= {SHIFT_W{1'b0}};
            op_kind_reg       <= OP_DOT;
            vector_data_reg   <= {2 * COEF_W{1'b0}};
            op_valid_reg      <= 1'b0;
            mul_valid_reg     <= {MUL_LAT{1'b0}};
            pivot_fault_reg   <= 1'b1;
            num_fits_reg      <= 1'b0;
            result_fits_reg   <= 1'b0;
            coef_overflow_reg <= 1'b1;
        end else begin
            amount_reg        <= amount_next;
            op_kind_reg       <= op_kind_next;
            vector_data_reg   <= vector_data_next;
            op_valid_reg      <= op_valid_next & ~clear;
            mul_valid_reg     <= {mul_valid_reg[MUL_LAT-2:0], op_valid_reg & ~clear};
            pivot_fault_reg   <= pivot_not_positive;
            num_fits_reg      <= num_in_range;
            result_fits_reg   <= result_in_range;
            coef_overflow_reg <= coef_out_of_range;
        end
    end

    // ------------------------------------------------------------------------
    // Data registers
    // ------------------------------------------------------------------------
    integer slot_pos;

    always @(posedge clk) begin
        word_re_reg  <= word_re_next;
        word_im_reg  <= word_im_next;
        acc_re_reg   <= acc_re_next;
        acc_im_reg   <= acc_im_next;
        op_comp_reg  <= op_comp_next;
        op_a0_reg    <= op_a0_next;
        op_a1_reg    <= op_a1_next;
        op_b0_reg    <= op_b0_next;
        op_b1_reg    <= op_b1_next;
        mul_comp_reg <= {mul_comp_reg[MUL_LAT-2:0], op_comp_reg};
        lambda_reg   <= lambda;

        // extra word of a row read
        if (read_extra) begin
            if (read_comp) begin
                hold_im_reg <= ram_rdata;
            end else begin
                hold_re_reg <= ram_rdata;
            end
        end

        // cache
        if (read_cache) begin
            if (read_comp) begin
                cache_im_reg[read_slot] <= ram_rdata;
            end else begin
                cache_re_reg[read_slot] <= ram_rdata;
            end
        end
        if (cache_wr) begin
            cache_re_reg[row] <= cache_wre;
            cache_im_reg[row] <= cache_wim;
        end
        if (vector_load) begin
            for (slot_pos = 0; slot_pos < NB; slot_pos = slot_pos + 1) begin
                cache_re_reg[slot_pos] <= {
                    {(WORD_W - COEF_W) {vector_in[2*COEF_W*slot_pos+COEF_W-1]}},
                    vector_in[2*COEF_W*slot_pos+:COEF_W]
                };
                cache_im_reg[slot_pos] <= {
                    {(WORD_W - COEF_W) {vector_in[2*COEF_W*slot_pos+2*COEF_W-1]}},
                    vector_in[2*COEF_W*slot_pos+COEF_W+:COEF_W]
                };
            end
        end

        if (inverse_write) begin
            inv_reg[col] <= div_quotient;
        end
        if (root_done) begin
            root_reg <= root_result;
        end
    end

    // ------------------------------------------------------------------------
    // Multipliers, square root, divider
    // ------------------------------------------------------------------------
    hld_eng_solver_mul u_mul0 (
        .clk    (clk),
        .a      (op_a0_reg),
        .b      (op_b0_reg),
        .product(product0)
    );

    hld_eng_solver_mul u_mul1 (
        .clk    (clk),
        .a      (op_a1_reg),
        .b      (op_b1_reg),
        .product(product1)
    );

    hld_eng_solver_isqrt #(
        .ROOT_W(ROOT_W)
    ) u_isqrt (
        .clk  (clk),
        .rst_n(rst_n),
        .start(root_start),
        .value(root_value),
        .done (root_done),
        .root (root_result)
    );

    hld_seq_divider #(
        .DIVIDEND_W(DIVIDEND_W),
        .DIVISOR_W (ROOT_W),
        .QUOTIENT_W(INV_W)
    ) u_divider (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (divide_start),
        .dividend(INV_DIVIDEND),
        .divisor (root_reg),
        .busy    (div_busy),
        .done    (divide_done),
        .quotient(div_quotient)
    );

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    // The product is written in the clock it arrives, so the write is gated
    // by the unregistered check. The sequencer acts on the registered one.
    assign scale_start   = scale_ready & num_fits_reg;
    assign word_load     = scale_step & product_valid;
    assign product_write = word_load & result_in_range & ~phase_factor;
    assign coef_write    = coef_step & ~coef_overflow_reg;

    // status, all from registers
    assign mul_busy      = op_valid_reg | (|mul_valid_reg);
    assign product_valid = mul_valid_reg[MUL_LAT-1];
    assign pivot_fault   = pivot_fault_reg;
    assign num_fits      = num_fits_reg;
    assign result_fits   = result_fits_reg;
    assign coef_overflow = coef_overflow_reg;
    assign word_re       = word_re_reg;
    assign word_im       = word_im_reg;
    assign vector_data   = vector_data_reg;

    // cache in the layout of vector_in
    genvar entry;
    generate
        for (entry = 0; entry < NB; entry = entry + 1) begin : g_cache_vector
            assign cache_vector[2*COEF_W*entry+:COEF_W]        = cache_re_reg[entry][COEF_W-1:0];
            assign cache_vector[2*COEF_W*entry+COEF_W+:COEF_W] = cache_im_reg[entry][COEF_W-1:0];
        end
    endgenerate

endmodule
