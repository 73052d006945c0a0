// ============================================================================
// hld_eng_solver_conv.v : coefficient to LUT conversion and bank load
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_conv (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // control
    input  wire                        start,
    input  wire [`HLD_NUM_BASIS_W-1:0] count,
    input  wire [ `HLD_LUT_ADDR_W-1:0] highest_bin,
    output wire                        done,
    output wire                        fault,

    // configuration
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,

    // coefficient read, cn of basis coef_idx
    output wire [`HLD_BASIS_INDEX_W-1:0] coef_idx,
    input  wire [       `HLD_COEF_W-1:0] coef_re,
    input  wire [       `HLD_COEF_W-1:0] coef_im,

    // working RAM port, read data two clocks after the access
    output reg                        ram_en,
    output reg                        ram_we,
    output reg  [`HLD_RAM_ADDR_W-1:0] ram_addr,
    output reg  [`HLD_RAM_WORD_W-1:0] ram_wdata,
    // A LUT entry fills 36 bits of the 39-bit word.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_RAM_WORD_W-1:0] ram_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // load port
    input  wire                        write_blocked,
    output wire                        term_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] term_sel,
    output wire [ `HLD_TERM_CFG_W-1:0] term_wdata,
    output wire                        lut_wr,
    output wire [ `HLD_DPD_TERM_W-1:0] lut_term,
    output wire [ `HLD_LUT_ADDR_W-1:0] lut_idx,
    output wire [`HLD_LUT_ENTRY_W-1:0] lut_wdata
);

    localparam NB = `HLD_MAX_BASIS;
    localparam COEF_W = `HLD_COEF_W;
    localparam LUT_W = `HLD_LUT_COEF_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam NUM_TERMS = `HLD_DPD_NUM_TERMS;
    localparam TERM_SEL_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_ENG_TERM_CFG_W;
    localparam BASIS_CFG_W = `HLD_BASIS_CFG_W;
    localparam POWER_W = `HLD_BASIS_POWER_W;
    localparam R_W = `HLD_RPOW_W;
    localparam LUT_COUNT_W = TERM_SEL_W + BIN_W;
    localparam PROD_W = COEF_W + R_W + 1;
    localparam TACC_W = 46;
    localparam ROUND_SHIFT = 15;
    localparam ROUNDED_W = TACC_W - ROUND_SHIFT;
    localparam CONV_LAT = 3;
    localparam RAM_ADDR_W = `HLD_RAM_ADDR_W;
    localparam WORD_W = `HLD_RAM_WORD_W;
    localparam [RAM_ADDR_W-1:0] LUT_BASE = 1536;
    localparam [TACC_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
    localparam [BIN_W-1:0] LAST_BIN = {BIN_W{1'b1}};
    localparam [TERM_SEL_W-1:0] LAST_TERM = {TERM_SEL_W{1'b1}};
    localparam [LUT_COUNT_W-1:0] LAST_ENTRY = {LUT_COUNT_W{1'b1}};

    // states
    localparam ST_W = 3;
    localparam [ST_W-1:0] ST_IDLE = 3'd0;
    localparam [ST_W-1:0] ST_ISSUE = 3'd1;
    localparam [ST_W-1:0] ST_DRAIN = 3'd2;
    localparam [ST_W-1:0] ST_EMIT = 3'd3;
    localparam [ST_W-1:0] ST_TERM = 3'd4;
    localparam [ST_W-1:0] ST_LUT_READ = 3'd5;
    localparam [ST_W-1:0] ST_LUT_WAIT = 3'd6;
    localparam [ST_W-1:0] ST_LUT_WRITE = 3'd7;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg [ST_W-1:0] state_reg;
    reg [ST_W-1:0] state_next;
    reg done_reg;
    reg done_next;
    reg fault_reg;
    reg fault_next;
    reg [NUM_BASIS_W-1:0] col_reg;
    reg [NUM_BASIS_W-1:0] col_next;
    reg [BIN_W-1:0] bin_reg;
    reg [BIN_W-1:0] bin_next;
    reg [TERM_SEL_W-1:0] term_reg;
    reg [TERM_SEL_W-1:0] term_next;
    reg [NUM_TERMS-1:0] term_en_reg;
    reg [NUM_TERMS-1:0] term_en_next;
    reg [LUT_COUNT_W-1:0] lut_count_reg;
    reg [LUT_COUNT_W-1:0] lut_count_next;
    reg term_pend_reg;
    reg term_pend_next;
    reg [`HLD_TERM_CFG_W-1:0] term_wdata_reg;
    reg [`HLD_TERM_CFG_W-1:0] term_wdata_next;
    reg lut_pend_reg;
    reg lut_pend_next;
    reg [`HLD_LUT_ENTRY_W-1:0] lut_wdata_reg;
    reg [`HLD_LUT_ENTRY_W-1:0] lut_wdata_next;
    reg clear_terms;
    reg issue;

    // product pipeline
    reg [CONV_LAT-1:0] valid_reg;
    reg [TERM_SEL_W-1:0] stage_term_reg[0:CONV_LAT-1];
    reg [COEF_W-1:0] stage_re_reg;
    reg [COEF_W-1:0] stage_im_reg;
    reg [POWER_W-1:0] stage_power_reg;
    reg [COEF_W-1:0] operand_re_reg;
    reg [COEF_W-1:0] operand_im_reg;
    reg [R_W-1:0] operand_r_reg;
    reg [PROD_W-1:0] product_re_reg;
    reg [PROD_W-1:0] product_im_reg;
    reg [TACC_W-1:0] tacc_re_reg[0:NUM_TERMS-1];
    reg [TACC_W-1:0] tacc_im_reg[0:NUM_TERMS-1];

    // ------------------------------------------------------------------------
    // Power table, bins above the highest reached bin take its value
    // ------------------------------------------------------------------------
    wire [BIN_W-1:0] table_bin = (bin_reg > highest_bin) ? highest_bin : bin_reg;
    wire [R_W-1:0] rpow_value;

    hld_rpow_table u_rpow (
        .bin  (table_bin),
        .power(stage_power_reg),
        .value(rpow_value)
    );

    // ------------------------------------------------------------------------
    // Rounding and range of one entry
    // ------------------------------------------------------------------------
    // The 15 fraction bits of the rounded sums are dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire [TACC_W-1:0] round_re = tacc_re_reg[term_reg] + ROUND_HALF;
    wire [TACC_W-1:0] round_im = tacc_im_reg[term_reg] + ROUND_HALF;
    // verilator lint_on UNUSEDSIGNAL
    wire [ROUNDED_W-1:0] lut_re = round_re[TACC_W-1:ROUND_SHIFT];
    wire [ROUNDED_W-1:0] lut_im = round_im[TACC_W-1:ROUND_SHIFT];
    wire lut_fits = (lut_re[ROUNDED_W-1:LUT_W-1] == {(ROUNDED_W - LUT_W + 1) {lut_re[ROUNDED_W-1]}}) &&
        (lut_im[ROUNDED_W-1:LUT_W-1] == {(ROUNDED_W - LUT_W + 1) {lut_im[ROUNDED_W-1]}});

    // ------------------------------------------------------------------------
    // Terms with a basis entry
    // ------------------------------------------------------------------------
    reg [NUM_TERMS-1:0] term_used;
    integer basis_pos;

    always @* begin
        term_used = {NUM_TERMS{1'b0}};
        for (basis_pos = 0; basis_pos < NB; basis_pos = basis_pos + 1) begin
            if (basis_pos < count) begin
                term_used[basis[basis_pos*BASIS_CFG_W+:TERM_SEL_W]] = 1'b1;
            end
        end
    end

    wire [BASIS_CFG_W-1:0] basis_cfg = basis[col_reg[INDEX_W-1:0]*BASIS_CFG_W+:BASIS_CFG_W];
    wire [ TERM_CFG_W-1:0] term_delays = term_cfg[term_reg*TERM_CFG_W+:TERM_CFG_W];

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next      = state_reg;
        done_next       = 1'b0;
        fault_next      = fault_reg;
        col_next        = col_reg;
        bin_next        = bin_reg;
        term_next       = term_reg;
        term_en_next    = term_en_reg;
        lut_count_next  = lut_count_reg;
        term_pend_next  = term_pend_reg;
        term_wdata_next = term_wdata_reg;
        lut_pend_next   = lut_pend_reg;
        lut_wdata_next  = lut_wdata_reg;
        clear_terms     = 1'b0;
        issue           = 1'b0;
        ram_en          = 1'b0;
        ram_we          = 1'b0;
        ram_addr        = LUT_BASE + {{(RAM_ADDR_W - LUT_COUNT_W) {1'b0}}, lut_count_reg};
        ram_wdata       = {{(WORD_W - 2 * LUT_W) {1'b0}}, lut_im[LUT_W-1:0], lut_re[LUT_W-1:0]};

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    fault_next  = 1'b0;
                    col_next    = {NUM_BASIS_W{1'b0}};
                    bin_next    = {BIN_W{1'b0}};
                    clear_terms = 1'b1;
                    state_next  = ST_ISSUE;
                end
            end

            // one product per basis entry
            ST_ISSUE: begin
                term_en_next = term_used;
                if (col_reg != count) begin
                    issue    = 1'b1;
                    col_next = col_reg + 1'b1;
                end
                if (col_reg == count || col_reg == count - 1'b1) begin
                    state_next = ST_DRAIN;
                end
            end

            ST_DRAIN: begin
                term_next = {TERM_SEL_W{1'b0}};
                if (valid_reg == {CONV_LAT{1'b0}}) begin
                    state_next = ST_EMIT;
                end
            end

            // eight entries of the bin into the LUT buffer
            ST_EMIT: begin
                ram_en    = 1'b1;
                ram_we    = 1'b1;
                ram_addr  = LUT_BASE + {{(RAM_ADDR_W - LUT_COUNT_W) {1'b0}}, term_reg, bin_reg};
                term_next = term_reg + 1'b1;
                if (!lut_fits && bin_reg <= highest_bin) begin
                    ram_en     = 1'b0;
                    fault_next = 1'b1;
                    done_next  = 1'b1;
                    state_next = ST_IDLE;
                end else if (term_reg == LAST_TERM) begin
                    clear_terms = 1'b1;
                    col_next    = {NUM_BASIS_W{1'b0}};
                    bin_next    = bin_reg + 1'b1;
                    if (bin_reg == LAST_BIN) begin
                        term_next  = {TERM_SEL_W{1'b0}};
                        state_next = ST_TERM;
                    end else begin
                        state_next = ST_ISSUE;
                    end
                end
            end

            // bank load, term configurations then tables
            ST_TERM: begin
                if (!term_pend_reg) begin
                    term_pend_next  = 1'b1;
                    term_wdata_next = {term_delays, term_en_reg[term_reg]};
                end else if (!write_blocked) begin
                    term_pend_next = 1'b0;
                    term_next      = term_reg + 1'b1;
                    if (term_reg == LAST_TERM) begin
                        lut_count_next = {LUT_COUNT_W{1'b0}};
                        state_next     = ST_LUT_READ;
                    end
                end
            end

            ST_LUT_READ: begin
                ram_en     = 1'b1;
                state_next = ST_LUT_WAIT;
            end

            ST_LUT_WAIT: begin
                state_next = ST_LUT_WRITE;
            end

            ST_LUT_WRITE: begin
                if (!lut_pend_reg) begin
                    lut_pend_next  = 1'b1;
                    lut_wdata_next = ram_rdata[`HLD_LUT_ENTRY_W-1:0];
                end else if (!write_blocked) begin
                    lut_pend_next  = 1'b0;
                    lut_count_next = lut_count_reg + 1'b1;
                    if (lut_count_reg == LAST_ENTRY) begin
                        done_next  = 1'b1;
                        state_next = ST_IDLE;
                    end else begin
                        state_next = ST_LUT_READ;
                    end
                end
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        if (clear) begin
            state_next     = ST_IDLE;
            done_next      = 1'b0;
            term_pend_next = 1'b0;
            lut_pend_next  = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= ST_IDLE;
            done_reg       <= 1'b0;
            fault_reg      <= 1'b0;
            col_reg        <= {NUM_BASIS_W{1'b0}};
            bin_reg        <= {BIN_W{1'b0}};
            term_reg       <= {TERM_SEL_W{1'b0}};
            term_en_reg    <= {NUM_TERMS{1'b0}};
            lut_count_reg  <= {LUT_COUNT_W{1'b0}};
            term_pend_reg  <= 1'b0;
            term_wdata_reg <= {`HLD_TERM_CFG_W{1'b0}};
            lut_pend_reg   <= 1'b0;
            lut_wdata_reg  <= {`HLD_LUT_ENTRY_W{1'b0}};
            valid_reg      <= {CONV_LAT{1'b0}};
        end else begin
            state_reg      <= state_next;
            done_reg       <= done_next;
            fault_reg      <= fault_next;
            col_reg        <= col_next;
            bin_reg        <= bin_next;
            term_reg       <= term_next;
            term_en_reg    <= term_en_next;
            lut_count_reg  <= lut_count_next;
            term_pend_reg  <= term_pend_next;
            term_wdata_reg <= term_wdata_next;
            lut_pend_reg   <= lut_pend_next;
            lut_wdata_reg  <= lut_wdata_next;
            valid_reg      <= clear ? {CONV_LAT{1'b0}} : {valid_reg[CONV_LAT-2:0], issue};
        end
    end

    // ------------------------------------------------------------------------
    // Products and term sums
    // ------------------------------------------------------------------------
    integer term_pos;

    always @(posedge clk) begin
        stage_re_reg      <= coef_re;
        stage_im_reg      <= coef_im;
        stage_power_reg   <= basis_cfg[BASIS_CFG_W-1:TERM_SEL_W];
        stage_term_reg[0] <= basis_cfg[TERM_SEL_W-1:0];

        operand_re_reg    <= stage_re_reg;
        operand_im_reg    <= stage_im_reg;
        operand_r_reg     <= rpow_value;
        stage_term_reg[1] <= stage_term_reg[0];

        product_re_reg    <= $signed(operand_re_reg) * $signed({1'b0, operand_r_reg});
        product_im_reg    <= $signed(operand_im_reg) * $signed({1'b0, operand_r_reg});
        stage_term_reg[2] <= stage_term_reg[1];

        if (clear_terms) begin
            for (term_pos = 0; term_pos < NUM_TERMS; term_pos = term_pos + 1) begin
                tacc_re_reg[term_pos] <= {TACC_W{1'b0}};
                tacc_im_reg[term_pos] <= {TACC_W{1'b0}};
            end
        end else if (valid_reg[CONV_LAT-1]) begin
            tacc_re_reg[stage_term_reg[CONV_LAT-1]] <= tacc_re_reg[stage_term_reg[CONV_LAT-1]] +
                {{(TACC_W - PROD_W) {product_re_reg[PROD_W-1]}}, product_re_reg};
            tacc_im_reg[stage_term_reg[CONV_LAT-1]] <= tacc_im_reg[stage_term_reg[CONV_LAT-1]] +
                {{(TACC_W - PROD_W) {product_im_reg[PROD_W-1]}}, product_im_reg};
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign done       = done_reg;
    assign fault      = fault_reg;
    assign coef_idx   = col_reg[INDEX_W-1:0];

    // Writes are gated by write_blocked in the same clock, because a swap can
    // be armed in any clock.
    assign term_wr    = term_pend_reg & ~write_blocked;
    assign term_sel   = term_reg;
    assign term_wdata = term_wdata_reg;
    assign lut_wr     = lut_pend_reg & ~write_blocked;
    assign lut_term   = lut_count_reg[LUT_COUNT_W-1:BIN_W];
    assign lut_idx    = lut_count_reg[BIN_W-1:0];
    assign lut_wdata  = lut_wdata_reg;

endmodule
