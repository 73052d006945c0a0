// ============================================================================
// hld_eng_solver.v : Cholesky solver and LUT conversion
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control, mode 0 solves the normal equations, 1 converts vector_in
    input  wire                       start,
    input  wire                       mode,
    // The path is chosen by the scheduler and needs no action here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`HLD_LUT_ADDR_W-1:0] highest_bin,
    // The port name is fixed by the engine interface.
    // verilator lint_off SYMRSVDWORD
    input  wire                       abort,
    // verilator lint_on SYMRSVDWORD
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    output wire [`HLD_LUT_ADDR_W-1:0] result_bin,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                         `HLD_LAMBDA_W-1:0] lambda,

    // starting vector of a conversion, applied vector of a solve, basis j at
    // [48j+47:48j] as {im, re}
    input wire [`HLD_VEC_W-1:0] vector_in,

    // solved vector, one basis entry per valid
    output wire                          vector_valid,
    output wire [`HLD_BASIS_INDEX_W-1:0] vector_index,
    output wire [     2*`HLD_COEF_W-1:0] vector_data,

    // normal equation reads
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data,

    // load port of the path being served
    input  wire                        write_blocked,
    output wire                        term_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] term_sel,
    output wire [ `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire                        lut_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] lut_term,
    output wire [ `HLD_LUT_ADDR_W-1:0] lut_idx,
    output wire [`HLD_LUT_ENTRY_W-1:0] lut_wdata
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam NB = `HLD_MAX_BASIS;
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam ADDR_PAD = NE_W - NUM_BASIS_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam RAM_ADDR_W = `HLD_RAM_ADDR_W;
    localparam EXP_W = `HLD_SOLVER_EXP_W;
    localparam SHIFT_W = `HLD_SOLVER_SHIFT_W;
    localparam EB_W = `HLD_SOLVER_EB_W;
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
    localparam PHASE_W = 2;
    localparam KIND_W = 2;
    localparam OP_W = 2;
    localparam READ_LAT = 2;
    localparam COEF_W = `HLD_COEF_W;
    localparam [NUM_BASIS_W-1:0] MAX_N = `HLD_MAX_BASIS;

    // states
    localparam ST_W = 5;
    localparam [ST_W-1:0] ST_IDLE = {INDEX_W{1'b0}};
    localparam [ST_W-1:0] ST_FRONT = 5'd1;
    localparam [ST_W-1:0] ST_ROW = 5'd2;
    localparam [ST_W-1:0] ST_ISSUE = 5'd3;
    localparam [ST_W-1:0] ST_DRAIN = 5'd4;
    localparam [ST_W-1:0] ST_PIVOT = 5'd5;
    localparam [ST_W-1:0] ST_SQRT = 5'd6;
    localparam [ST_W-1:0] ST_DIVIDE = 5'd7;
    localparam [ST_W-1:0] ST_SCALE = 5'd8;
    localparam [ST_W-1:0] ST_STORE_RE = 5'd9;
    localparam [ST_W-1:0] ST_STORE_IM = 5'd10;
    localparam [ST_W-1:0] ST_CN_AMT = 5'd11;
    localparam [ST_W-1:0] ST_CN_SHIFT = 5'd12;
    localparam [ST_W-1:0] ST_VECTOR = 5'd13;
    localparam [ST_W-1:0] ST_CONV = 5'd14;
    localparam [ST_W-1:0] ST_DONE = 5'd15;

    // phases of the factor and substitution
    localparam [PHASE_W-1:0] PH_CHOL = 2'd0;
    localparam [PHASE_W-1:0] PH_FWD = 2'd1;
    localparam [PHASE_W-1:0] PH_BWD = 2'd2;

    // data kinds of a row read
    localparam [KIND_W-1:0] KIND_DOT = 2'd0;
    localparam [KIND_W-1:0] KIND_CACHE = 2'd1;
    localparam [KIND_W-1:0] KIND_EXTRA = 2'd2;

    // multiplier operations
    localparam [OP_W-1:0] OP_DOT = 2'd0;
    localparam [OP_W-1:0] OP_SCALE = 2'd1;

    localparam MUL_LAT = 5;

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
    reg [ST_W-1:0] state_reg;
    reg [ST_W-1:0] state_next;
    reg [NUM_BASIS_W-1:0] count_reg;
    reg [NUM_BASIS_W-1:0] count_next;
    reg [BIN_W-1:0] bin_hr_reg;
    reg [BIN_W-1:0] bin_hr_next;
    reg [NE_W-1:0] na_reg;
    reg [NE_W-1:0] na_next;
    reg [`HLD_OUTCOME_W-1:0] result_reg;
    reg [`HLD_OUTCOME_W-1:0] result_next;
    reg done_reg;
    reg done_next;

    // loop indices
    reg [NUM_BASIS_W-1:0] row_reg;
    reg [NUM_BASIS_W-1:0] row_next;
    reg [NUM_BASIS_W-1:0] col_reg;
    reg [NUM_BASIS_W-1:0] col_next;
    reg [NUM_BASIS_W-1:0] pair_reg;
    reg [NUM_BASIS_W-1:0] pair_next;
    reg comp_reg;
    reg comp_next;
    reg [NE_W-1:0] diag_reg;
    reg [NE_W-1:0] diag_next;
    reg [PHASE_W-1:0] phase_reg;
    reg [PHASE_W-1:0] phase_next;
    reg loading_reg;
    reg loading_next;

    // row read
    reg [NE_W-1:0] addr_reg;
    reg [NE_W-1:0] addr_next;
    reg [NE_W-1:0] extra_reg;
    reg [NE_W-1:0] extra_next;
    reg has_extra_reg;
    reg has_extra_next;
    reg unit_stride_reg;
    reg unit_stride_next;
    reg [NUM_BASIS_W-1:0] pairs_reg;
    reg [NUM_BASIS_W-1:0] pairs_next;
    reg [INDEX_W-1:0] slot_reg;
    reg [INDEX_W-1:0] slot_next;
    reg [KIND_W-1:0] kind_reg;
    reg [KIND_W-1:0] kind_next;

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
    reg root_start_reg;
    reg root_start_next;
    reg div_start_reg;
    reg div_start_next;
    reg [OP_W-1:0] op_kind_reg;
    reg [OP_W-1:0] op_kind_next;

    // vector output
    reg vector_valid_reg;
    reg vector_valid_next;
    reg [INDEX_W-1:0] vector_index_reg;
    reg [INDEX_W-1:0] vector_index_next;
    reg [2*COEF_W-1:0] vector_data_reg;
    reg [2*COEF_W-1:0] vector_data_next;

    // arrays
    reg [INV_W-1:0] inv_reg[0:NB-1];
    reg [WORD_W-1:0] cache_re_reg[0:NB-1];
    reg [WORD_W-1:0] cache_im_reg[0:NB-1];

    // array writes
    reg inv_wr;
    reg cache_wr;
    reg [INDEX_W-1:0] cache_widx;
    reg [WORD_W-1:0] cache_wre;
    reg [WORD_W-1:0] cache_wim;
    reg vector_load;

    // RAM port
    reg ram_en;
    reg ram_we;
    reg [RAM_ADDR_W-1:0] ram_addr;
    reg [WORD_W-1:0] ram_wdata;
    wire [WORD_W-1:0] ram_rdata;

    // read pipeline
    reg [READ_LAT-1:0] rd_valid_reg;
    reg [KIND_W-1:0] rd_kind_reg[0:READ_LAT-1];
    reg [READ_LAT-1:0] rd_comp_reg;
    reg [INDEX_W-1:0] rd_slot_reg[0:READ_LAT-1];
    reg rd_issue;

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

    // front end
    reg front_start;
    wire front_done;
    wire front_fault;
    wire [EXP_W-1:0] front_exp;
    wire [EB_W-1:0] front_eb;
    wire [INDEX_W-1:0] front_vec_idx;
    wire front_ram_we;
    wire [RAM_ADDR_W-1:0] front_ram_addr;
    wire [WORD_W-1:0] front_ram_wdata;

    // conversion
    reg conv_start;
    wire conv_done;
    wire conv_fault;
    wire [INDEX_W-1:0] conv_idx;
    wire [COEF_W-1:0] conv_coef_re = cache_re_reg[conv_idx][COEF_W-1:0];
    wire [COEF_W-1:0] conv_coef_im = cache_im_reg[conv_idx][COEF_W-1:0];
    wire conv_ram_en;
    wire conv_ram_we;
    wire [RAM_ADDR_W-1:0] conv_ram_addr;
    wire [WORD_W-1:0] conv_ram_wdata;

    // ------------------------------------------------------------------------
    // Derived values
    // ------------------------------------------------------------------------
    wire [NUM_BASIS_W-1:0] count_limit = (num_basis > MAX_N) ? MAX_N : num_basis;
    wire [NUM_BASIS_W-1:0] last_index = count_reg - 1'b1;
    // The product is even, so its low bit is dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire [2*NUM_BASIS_W-1:0] na_product = {{NUM_BASIS_W{1'b0}}, count_limit} *
        ({{NUM_BASIS_W{1'b0}}, count_limit} + 1'b1);
    // verilator lint_on UNUSEDSIGNAL
    wire pipe_busy = (|rd_valid_reg) | op_valid_reg | (|mul_valid_reg);

    // Fill bin, a quarter above the highest bin reached
    wire [BIN_W:0] fill_sum = {1'b0, highest_bin} + {1'b0, highest_bin >> 2};
    wire [BIN_W-1:0] fill_bin = fill_sum[BIN_W] ? {BIN_W{1'b1}} : fill_sum[BIN_W-1:0];

    // products after the fixed-point shift
    wire [SCALED_W-1:0] prod0_shift = product0[PROD_W-1:SCALE_SHIFT];
    wire [SCALED_W-1:0] prod1_shift = product1[PROD_W-1:SCALE_SHIFT];
    wire [ACC_W-1:0] p0 = prod0_shift[ACC_W-1:0];
    wire [ACC_W-1:0] p1 = prod1_shift[ACC_W-1:0];

    // factor row and pivot
    wire [NUM_W-1:0] lambda_wide = {
        {(NUM_W - LAMBDA_W - LAMBDA_SHIFT) {1'b0}}, lambda, {LAMBDA_SHIFT{1'b0}}
    };
    wire [NUM_W-1:0] hold_re_wide = {{(NUM_W - WORD_W) {hold_re_reg[WORD_W-1]}}, hold_re_reg};
    wire [NUM_W-1:0] hold_im_wide = {{(NUM_W - WORD_W) {hold_im_reg[WORD_W-1]}}, hold_im_reg};
    wire [NUM_W-1:0] acc_re_wide = {{(NUM_W - ACC_W) {acc_re_reg[ACC_W-1]}}, acc_re_reg};
    wire [NUM_W-1:0] acc_im_wide = {{(NUM_W - ACC_W) {acc_im_reg[ACC_W-1]}}, acc_im_reg};
    wire [NUM_W-1:0] pivot = hold_re_wide + lambda_wide - acc_re_wide;
    wire [WORD_W-1:0] cache_row_re = cache_re_reg[row_reg[INDEX_W-1:0]];
    wire [WORD_W-1:0] cache_row_im = cache_im_reg[row_reg[INDEX_W-1:0]];
    wire [NUM_W-1:0] base_re = (phase_reg == PH_BWD) ?
        {{(NUM_W - WORD_W) {cache_row_re[WORD_W-1]}}, cache_row_re} : hold_re_wide;
    wire [NUM_W-1:0] base_im = (phase_reg == PH_BWD) ?
        {{(NUM_W - WORD_W) {cache_row_im[WORD_W-1]}}, cache_row_im} :
        (phase_reg == PH_CHOL) ? ({NUM_W{1'b0}} - hold_im_wide) : hold_im_wide;
    wire [NUM_W-1:0] num_re = base_re - acc_re_wide;
    wire [NUM_W-1:0] num_im = base_im - acc_im_wide;
    wire num_fits = (num_re[NUM_W-1:OPA_W-1] == {(NUM_W-OPA_W+1){num_re[NUM_W-1]}}) &&
        (num_im[NUM_W-1:OPA_W-1] == {(NUM_W-OPA_W+1){num_im[NUM_W-1]}});

    // The factor scales by inv_j of its column, the substitution by inv_i.
    wire [INDEX_W-1:0] inv_idx = (phase_reg == PH_CHOL) ? col_reg[INDEX_W-1:0] :
        row_reg[INDEX_W-1:0];
    wire [INV_W-1:0] inv_sel = inv_reg[inv_idx];

    // scaled result limits, |L| < 2^31 and |w|, |x| < 2^38
    wire signed [SCALED_W-1:0] limit_hi = (phase_reg == PH_CHOL) ? FACTOR_LIMIT : SOLVE_LIMIT;
    wire signed [SCALED_W-1:0] limit_lo = -limit_hi;
    wire signed [SCALED_W-1:0] result0 = prod0_shift;
    wire signed [SCALED_W-1:0] result1 = prod1_shift;
    wire res_fits = (result0 <= limit_hi) && (result0 >= limit_lo) && (result1 <= limit_hi) &&
        (result1 >= limit_lo);

    // square root and reciprocal
    wire [2*ROOT_W-1:0] root_value = {pivot[ROOT_W:0], {(ROOT_W - 1) {1'b0}}};
    wire root_done;
    wire [ROOT_W-1:0] root_result;
    wire div_done;
    wire [INV_W-1:0] div_quotient;
    // The divider busy flag is not needed, the state machine waits for done.
    // verilator lint_off UNUSEDSIGNAL
    wire div_busy;
    // verilator lint_on UNUSEDSIGNAL

    // new vector
    wire [COEF_W:0] coef_re = round_coef(cache_row_re, amount_reg);
    wire [COEF_W:0] coef_im = round_coef(cache_row_im, amount_reg);

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next        = state_reg;
        count_next        = count_reg;
        bin_hr_next       = bin_hr_reg;
        na_next           = na_reg;
        result_next       = result_reg;
        done_next         = 1'b0;
        row_next          = row_reg;
        col_next          = col_reg;
        pair_next         = pair_reg;
        comp_next         = comp_reg;
        diag_next         = diag_reg;
        phase_next        = phase_reg;
        loading_next      = loading_reg;
        addr_next         = addr_reg;
        extra_next        = extra_reg;
        has_extra_next    = has_extra_reg;
        unit_stride_next  = unit_stride_reg;
        pairs_next        = pairs_reg;
        slot_next         = slot_reg;
        kind_next         = kind_reg;
        amount_next       = amount_reg;
        word_re_next      = word_re_reg;
        word_im_next      = word_im_reg;
        acc_re_next       = acc_re_reg;
        acc_im_next       = acc_im_reg;
        root_start_next   = 1'b0;
        front_start       = 1'b0;
        conv_start        = 1'b0;
        div_start_next    = 1'b0;
        op_kind_next      = op_kind_reg;
        vector_valid_next = 1'b0;
        vector_index_next = vector_index_reg;
        vector_data_next  = vector_data_reg;

        inv_wr            = 1'b0;
        cache_wr          = 1'b0;
        cache_widx        = row_reg[INDEX_W-1:0];
        cache_wre         = {WORD_W{1'b0}};
        cache_wim         = {WORD_W{1'b0}};
        vector_load       = 1'b0;

        ram_en            = 1'b0;
        ram_we            = 1'b0;
        ram_addr          = {RAM_ADDR_W{1'b0}};
        ram_wdata         = {WORD_W{1'b0}};
        rd_issue          = 1'b0;

        op_valid_next     = 1'b0;
        op_comp_next      = rd_comp_reg[1];
        op_a0_next        = op_a0_reg;
        op_a1_next        = op_a1_reg;
        op_b0_next        = op_b0_reg;
        op_b1_next        = op_b1_reg;

        // --------------------------------------------------------------------
        // Read data and multiplier operands
        // --------------------------------------------------------------------
        if (rd_valid_reg[1]) begin
            if (rd_kind_reg[1] == KIND_DOT) begin
                op_valid_next = 1'b1;
                op_a0_next = {ram_rdata[WORD_W-1], ram_rdata};
                op_a1_next = {ram_rdata[WORD_W-1], ram_rdata};
                op_b0_next = {
                    {(OPB_W - WORD_W) {cache_re_reg[rd_slot_reg[1]][WORD_W-1]}},
                    cache_re_reg[rd_slot_reg[1]]
                };
                op_b1_next = {
                    {(OPB_W - WORD_W) {cache_im_reg[rd_slot_reg[1]][WORD_W-1]}},
                    cache_im_reg[rd_slot_reg[1]]
                };
            end
        end

        // --------------------------------------------------------------------
        // Dot product accumulation
        // --------------------------------------------------------------------
        // Each real product is shifted right by 30 before it is added, so a
        // conjugate only changes the sign with which a shifted product is
        // added. Word 0 of an entry is the real part, word 1 the imaginary.
        if (mul_valid_reg[MUL_LAT-1] && (op_kind_reg == OP_DOT)) begin
            if (!mul_comp_reg[MUL_LAT-1]) begin
                acc_re_next = acc_re_reg + p0;
                acc_im_next = (phase_reg == PH_CHOL) ? acc_im_reg - p1 : acc_im_reg + p1;
            end else begin
                acc_re_next = (phase_reg == PH_FWD) ? acc_re_reg - p1 : acc_re_reg + p1;
                acc_im_next = (phase_reg == PH_BWD) ? acc_im_reg - p0 : acc_im_reg + p0;
            end
        end

        // --------------------------------------------------------------------
        // Sequence
        // --------------------------------------------------------------------
        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    count_next  = count_limit;
                    bin_hr_next = mode ? {BIN_W{1'b1}} : fill_bin;
                    na_next     = na_product[NE_W:1];
                    result_next = `HLD_OUT_NONE;
                    row_next    = {NUM_BASIS_W{1'b0}};
                    col_next    = {NUM_BASIS_W{1'b0}};
                    diag_next   = {NE_W{1'b0}};
                    if (mode) begin
                        vector_load = 1'b1;
                        conv_start  = 1'b1;
                        state_next  = ST_CONV;
                    end else if (count_limit == {NUM_BASIS_W{1'b0}}) begin
                        conv_start = 1'b1;
                        state_next = ST_CONV;
                    end else begin
                        vector_load = 1'b1;
                        front_start = 1'b1;
                        state_next  = ST_FRONT;
                    end
                end
            end

            ST_FRONT: begin
                ram_en    = front_ram_we;
                ram_we    = front_ram_we;
                ram_addr  = front_ram_addr;
                ram_wdata = front_ram_wdata;
                if (front_done) begin
                    if (front_fault) begin
                        result_next = `HLD_OUT_SOLVER;
                        state_next  = ST_DONE;
                    end else begin
                        phase_next   = PH_CHOL;
                        col_next     = {NUM_BASIS_W{1'b0}};
                        diag_next    = {NE_W{1'b0}};
                        loading_next = 1'b1;
                        state_next   = ST_ROW;
                    end
                end
            end

            // ----------------------------------------------------------------
            // Row read setup. In the factor, col is the column j and row the
            // row i. The cache holds row j of L, then w and x.
            // ----------------------------------------------------------------
            ST_ROW: begin
                acc_re_next  = {ACC_W{1'b0}};
                acc_im_next  = {ACC_W{1'b0}};
                pair_next    = {NUM_BASIS_W{1'b0}};
                comp_next    = 1'b0;
                op_kind_next = OP_DOT;
                state_next   = ST_ISSUE;
                case (phase_reg)
                    PH_CHOL: begin
                        unit_stride_next = 1'b0;
                        slot_next        = {INDEX_W{1'b0}};
                        has_extra_next   = 1'b1;
                        pairs_next       = col_reg;
                        extra_next       = diag_reg + {{ADDR_PAD{1'b0}}, row_reg - col_reg};
                        if (loading_reg) begin
                            kind_next  = KIND_CACHE;
                            addr_next  = {{ADDR_PAD{1'b0}}, col_reg};
                            extra_next = diag_reg;
                            row_next   = col_reg;
                        end else begin
                            kind_next = KIND_DOT;
                            addr_next = {{ADDR_PAD{1'b0}}, row_reg};
                        end
                    end
                    PH_FWD: begin
                        unit_stride_next = 1'b0;
                        slot_next        = {INDEX_W{1'b0}};
                        has_extra_next   = 1'b1;
                        pairs_next       = row_reg;
                        kind_next        = KIND_DOT;
                        addr_next        = {{ADDR_PAD{1'b0}}, row_reg};
                        extra_next       = na_reg + {{ADDR_PAD{1'b0}}, row_reg};
                    end
                    default: begin
                        unit_stride_next = 1'b1;
                        slot_next        = row_reg[INDEX_W-1:0] + 1'b1;
                        has_extra_next   = 1'b0;
                        pairs_next       = last_index - row_reg;
                        kind_next        = KIND_DOT;
                        addr_next        = diag_reg + 1'b1;
                    end
                endcase
            end

            ST_ISSUE: begin
                comp_next = ~comp_reg;
                if (pair_reg != pairs_reg) begin
                    ram_en   = 1'b1;
                    ram_addr = {addr_reg, comp_reg};
                    rd_issue = 1'b1;
                    if (comp_reg) begin
                        pair_next = pair_reg + 1'b1;
                        slot_next = slot_reg + 1'b1;
                        addr_next = unit_stride_reg ? addr_reg + 1'b1 :
                            addr_reg + {{ADDR_PAD{1'b0}}, last_index - pair_reg};
                    end
                end else if (has_extra_reg) begin
                    ram_en   = 1'b1;
                    ram_addr = {extra_reg, comp_reg};
                    rd_issue = 1'b1;
                    if (comp_reg) begin
                        state_next = ST_DRAIN;
                    end
                end else begin
                    state_next = ST_DRAIN;
                end
            end

            // a row ends in the pivot or in the scaling by the reciprocal
            ST_DRAIN: begin
                if (!pipe_busy) begin
                    if (phase_reg == PH_CHOL && loading_reg) begin
                        loading_next = 1'b0;
                        state_next   = ST_ROW;
                    end else if (phase_reg == PH_CHOL && row_reg == col_reg) begin
                        state_next = ST_PIVOT;
                    end else if (!num_fits) begin
                        result_next = `HLD_OUT_SOLVER;
                        state_next  = ST_DONE;
                    end else begin
                        op_kind_next  = OP_SCALE;
                        op_valid_next = 1'b1;
                        op_a0_next    = num_re[OPA_W-1:0];
                        op_a1_next    = num_im[OPA_W-1:0];
                        op_b0_next    = {{(OPB_W - INV_W) {1'b0}}, inv_sel};
                        op_b1_next    = {{(OPB_W - INV_W) {1'b0}}, inv_sel};
                        state_next    = ST_SCALE;
                    end
                end
            end

            // diagonal of L and its reciprocal
            ST_PIVOT: begin
                if (pivot[NUM_W-1] || pivot == {NUM_W{1'b0}}) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else begin
                    root_start_next = 1'b1;
                    state_next      = ST_SQRT;
                end
            end

            ST_SQRT: begin
                if (root_done) begin
                    div_start_next = 1'b1;
                    state_next     = ST_DIVIDE;
                end
            end

            ST_DIVIDE: begin
                if (div_done) begin
                    inv_wr = 1'b1;
                    if (col_reg == last_index) begin
                        phase_next = PH_FWD;
                        row_next   = {NUM_BASIS_W{1'b0}};
                    end else begin
                        row_next = row_reg + 1'b1;
                    end
                    state_next = ST_ROW;
                end
            end

            ST_SCALE: begin
                if (mul_valid_reg[MUL_LAT-1]) begin
                    word_re_next = prod0_shift[WORD_W-1:0];
                    word_im_next = prod1_shift[WORD_W-1:0];
                    if (!res_fits) begin
                        result_next = `HLD_OUT_SOLVER;
                        state_next  = ST_DONE;
                    end else if (phase_reg == PH_CHOL) begin
                        state_next = ST_STORE_RE;
                    end else begin
                        cache_wr   = 1'b1;
                        cache_wre  = prod0_shift[WORD_W-1:0];
                        cache_wim  = prod1_shift[WORD_W-1:0];
                        state_next = ST_ROW;
                        if (phase_reg == PH_FWD) begin
                            if (row_reg == last_index) begin
                                phase_next = PH_BWD;
                                diag_next  = na_reg - 1'b1;
                            end else begin
                                row_next = row_reg + 1'b1;
                            end
                        end else if (row_reg == {NUM_BASIS_W{1'b0}}) begin
                            state_next = ST_CN_AMT;
                        end else begin
                            row_next  = row_reg - 1'b1;
                            diag_next = diag_reg - {{ADDR_PAD{1'b0}}, count_reg - row_reg + 1'b1};
                        end
                    end
                end
            end

            ST_STORE_RE: begin
                ram_en     = 1'b1;
                ram_we     = 1'b1;
                ram_addr   = {extra_reg, 1'b0};
                ram_wdata  = word_re_reg;
                state_next = ST_STORE_IM;
            end

            ST_STORE_IM: begin
                ram_en     = 1'b1;
                ram_we     = 1'b1;
                ram_addr   = {extra_reg, 1'b1};
                ram_wdata  = word_im_reg;
                state_next = ST_ROW;
                if (row_reg == last_index) begin
                    col_next     = col_reg + 1'b1;
                    diag_next    = diag_reg + {{ADDR_PAD{1'b0}}, count_reg - col_reg};
                    loading_next = 1'b1;
                end else begin
                    row_next = row_reg + 1'b1;
                end
            end

            // new vector at scale 2^16
            ST_CN_AMT: begin
                amount_next = {1'b0, front_eb} - {{(SHIFT_W - EXP_W) {front_exp[EXP_W-1]}}, front_exp} - CN_OFFSET;
                state_next = ST_CN_SHIFT;
            end

            ST_CN_SHIFT: begin
                if (coef_re[COEF_W] || coef_im[COEF_W]) begin
                    result_next = `HLD_OUT_SOLVER;
                    state_next  = ST_DONE;
                end else begin
                    cache_wr  = 1'b1;
                    cache_wre = {{(WORD_W - COEF_W) {coef_re[COEF_W-1]}}, coef_re[COEF_W-1:0]};
                    cache_wim = {{(WORD_W - COEF_W) {coef_im[COEF_W-1]}}, coef_im[COEF_W-1:0]};
                    if (row_reg == last_index) begin
                        row_next   = {NUM_BASIS_W{1'b0}};
                        state_next = ST_VECTOR;
                    end else begin
                        row_next   = row_reg + 1'b1;
                        state_next = ST_CN_AMT;
                    end
                end
            end

            ST_VECTOR: begin
                vector_valid_next = 1'b1;
                vector_index_next = row_reg[INDEX_W-1:0];
                vector_data_next  = {cache_row_im[COEF_W-1:0], cache_row_re[COEF_W-1:0]};
                if (row_reg == last_index) begin
                    col_next   = {NUM_BASIS_W{1'b0}};
                    conv_start = 1'b1;
                    state_next = ST_CONV;
                end else begin
                    row_next = row_reg + 1'b1;
                end
            end

            ST_CONV: begin
                ram_en    = conv_ram_en;
                ram_we    = conv_ram_we;
                ram_addr  = conv_ram_addr;
                ram_wdata = conv_ram_wdata;
                if (conv_done) begin
                    result_next = conv_fault ? `HLD_OUT_CONVERSION : `HLD_OUT_NONE;
                    state_next  = ST_DONE;
                end
            end

            ST_DONE: begin
                done_next  = 1'b1;
                state_next = ST_IDLE;
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        if (clear || abort) begin
            state_next = ST_IDLE;
            done_next  = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            count_reg        <= {NUM_BASIS_W{1'b0}};
            bin_hr_reg       <= {NUM_BASIS_W{1'b0}};
            na_reg           <= {NE_W{1'b0}};
            result_reg       <= `HLD_OUT_NONE;
            done_reg         <= 1'b0;
            row_reg          <= {NUM_BASIS_W{1'b0}};
            col_reg          <= {NUM_BASIS_W{1'b0}};
            pair_reg         <= {NUM_BASIS_W{1'b0}};
            comp_reg         <= 1'b0;
            diag_reg         <= {NE_W{1'b0}};
            phase_reg        <= PH_CHOL;
            loading_reg      <= 1'b0;
            addr_reg         <= {NE_W{1'b0}};
            extra_reg        <= {NE_W{1'b0}};
            has_extra_reg    <= 1'b0;
            unit_stride_reg  <= 1'b0;
            pairs_reg        <= {NUM_BASIS_W{1'b0}};
            slot_reg         <= {INDEX_W{1'b0}};
            kind_reg         <= KIND_DOT;
            amount_reg       <= {SHIFT_W{1'b0}};
            root_start_reg   <= 1'b0;
            div_start_reg    <= 1'b0;
            op_kind_reg      <= OP_DOT;
            vector_valid_reg <= 1'b0;
            vector_index_reg <= {INDEX_W{1'b0}};
            vector_data_reg  <= {2 * COEF_W{1'b0}};
            rd_valid_reg     <= {READ_LAT{1'b0}};
            op_valid_reg     <= 1'b0;
            mul_valid_reg    <= {MUL_LAT{1'b0}};
        end else begin
            state_reg        <= state_next;
            count_reg        <= count_next;
            bin_hr_reg       <= bin_hr_next;
            na_reg           <= na_next;
            result_reg       <= result_next;
            done_reg         <= done_next;
            row_reg          <= row_next;
            col_reg          <= col_next;
            pair_reg         <= pair_next;
            comp_reg         <= comp_next;
            diag_reg         <= diag_next;
            phase_reg        <= phase_next;
            loading_reg      <= loading_next;
            addr_reg         <= addr_next;
            extra_reg        <= extra_next;
            has_extra_reg    <= has_extra_next;
            unit_stride_reg  <= unit_stride_next;
            pairs_reg        <= pairs_next;
            slot_reg         <= slot_next;
            kind_reg         <= kind_next;
            amount_reg       <= amount_next;
            root_start_reg   <= root_start_next;
            div_start_reg    <= div_start_next;
            op_kind_reg      <= op_kind_next;
            vector_valid_reg <= vector_valid_next & ~clear & ~abort;
            vector_index_reg <= vector_index_next;
            vector_data_reg  <= vector_data_next;
            rd_valid_reg     <= {rd_valid_reg[0], rd_issue & ~clear & ~abort};
            op_valid_reg     <= op_valid_next & ~clear & ~abort;
            mul_valid_reg    <= {mul_valid_reg[MUL_LAT-2:0], op_valid_reg & ~clear & ~abort};
        end
    end

    // ------------------------------------------------------------------------
    // Data registers
    // ------------------------------------------------------------------------
    integer slot_pos;

    always @(posedge clk) begin
        word_re_reg    <= word_re_next;
        word_im_reg    <= word_im_next;
        acc_re_reg     <= acc_re_next;
        acc_im_reg     <= acc_im_next;
        op_comp_reg    <= op_comp_next;
        op_a0_reg      <= op_a0_next;
        op_a1_reg      <= op_a1_next;
        op_b0_reg      <= op_b0_next;
        op_b1_reg      <= op_b1_next;
        rd_kind_reg[0] <= kind_reg;
        rd_kind_reg[1] <= rd_kind_reg[0];
        rd_slot_reg[0] <= (has_extra_reg && pair_reg == pairs_reg) ? {INDEX_W{1'b0}} : slot_reg;
        rd_slot_reg[1] <= rd_slot_reg[0];
        rd_comp_reg    <= {rd_comp_reg[0], comp_reg};
        mul_comp_reg   <= {mul_comp_reg[MUL_LAT-2:0], op_comp_reg};

        if (state_reg == ST_ISSUE && pair_reg == pairs_reg) begin
            rd_kind_reg[0] <= KIND_EXTRA;
        end

        // extra word of a row read
        if (rd_valid_reg[1] && rd_kind_reg[1] == KIND_EXTRA) begin
            if (rd_comp_reg[1]) begin
                hold_im_reg <= ram_rdata;
            end else begin
                hold_re_reg <= ram_rdata;
            end
        end

        // cache
        if (rd_valid_reg[1] && rd_kind_reg[1] == KIND_CACHE) begin
            if (rd_comp_reg[1]) begin
                cache_im_reg[rd_slot_reg[1]] <= ram_rdata;
            end else begin
                cache_re_reg[rd_slot_reg[1]] <= ram_rdata;
            end
        end
        if (cache_wr) begin
            cache_re_reg[cache_widx] <= cache_wre;
            cache_im_reg[cache_widx] <= cache_wim;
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

        if (inv_wr) begin
            inv_reg[col_reg[INDEX_W-1:0]] <= div_quotient;
        end
        if (root_done) begin
            root_reg <= root_result;
        end
    end

    // ------------------------------------------------------------------------
    // Working RAM, multipliers, square root, divider, power table
    // ------------------------------------------------------------------------
    hld_ram_sp #(
        .ADDR_W(RAM_ADDR_W),
        .DATA_W(WORD_W)
    ) u_ram (
        .clk    (clk),
        .en     (ram_en),
        .wr_en  (ram_we),
        .addr   (ram_addr),
        .wr_data(ram_wdata),
        .rd_data(ram_rdata)
    );

    hld_eng_solver_front u_front (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear | abort),
        .start    (front_start),
        .count    (count_reg),
        .na       (na_reg),
        .done     (front_done),
        .fault    (front_fault),
        .lambda   (lambda),
        .vec_idx  (front_vec_idx),
        .vec_re   (cache_re_reg[front_vec_idx][COEF_W-1:0]),
        .vec_im   (cache_im_reg[front_vec_idx][COEF_W-1:0]),
        .exp_idx  (row_reg[INDEX_W-1:0]),
        .exp_value(front_exp),
        .eb       (front_eb),
        .ne_req   (ne_req),
        .ne_addr  (ne_addr),
        .ne_ack   (ne_ack),
        .ne_data  (ne_data),
        .ram_we   (front_ram_we),
        .ram_addr (front_ram_addr),
        .ram_wdata(front_ram_wdata)
    );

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
        .start(root_start_reg),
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
        .start   (div_start_reg),
        .dividend(INV_DIVIDEND),
        .divisor (root_reg),
        .busy    (div_busy),
        .done    (div_done),
        .quotient(div_quotient)
    );

    hld_eng_solver_conv u_conv (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear | abort),
        .start        (conv_start),
        .count        (count_reg),
        .highest_bin  (bin_hr_reg),
        .done         (conv_done),
        .fault        (conv_fault),
        .basis        (basis),
        .term_cfg     (term_cfg),
        .coef_idx     (conv_idx),
        .coef_re      (conv_coef_re),
        .coef_im      (conv_coef_im),
        .ram_en       (conv_ram_en),
        .ram_we       (conv_ram_we),
        .ram_addr     (conv_ram_addr),
        .ram_wdata    (conv_ram_wdata),
        .ram_rdata    (ram_rdata),
        .write_blocked(write_blocked),
        .term_wr      (term_wr),
        .term_sel     (term_sel),
        .term_wdata   (term_wdata),
        .lut_wr       (lut_wr),
        .lut_term     (lut_term),
        .lut_idx      (lut_idx),
        .lut_wdata    (lut_wdata)
    );

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign busy         = (state_reg != ST_IDLE);
    assign done         = done_reg;
    assign result       = result_reg;
    assign result_bin   = bin_hr_reg;
    assign vector_valid = vector_valid_reg;
    assign vector_index = vector_index_reg;
    assign vector_data  = vector_data_reg;

    // Writes are gated by write_blocked in the same clock, because a swap can
    // be armed in any clock.

endmodule
