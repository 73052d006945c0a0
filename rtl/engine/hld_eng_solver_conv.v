// ============================================================================
// hld_eng_solver_conv.v : coefficient to LUT conversion and bank load
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_conv (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // control
    input  wire       start,
    input  wire [5:0] count,
    input  wire [5:0] highest_bin,
    output wire       done,
    output wire       fault,

    // configuration
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,

    // coefficient read, cn of basis coef_idx
    output wire [            4:0] coef_idx,
    input  wire [`HLD_COEF_W-1:0] coef_re,
    input  wire [`HLD_COEF_W-1:0] coef_im,

    // working RAM port, read data two clocks after the access
    output reg         ram_en,
    output reg         ram_we,
    output reg  [10:0] ram_addr,
    output reg  [38:0] ram_wdata,
    // A LUT entry fills 36 bits of the 39-bit word.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [38:0] ram_rdata,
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
    localparam PROD_W = COEF_W + 18;
    localparam TACC_W = 46;
    localparam RAM_ADDR_W = 11;
    localparam WORD_W = 39;
    localparam [RAM_ADDR_W-1:0] LUT_BASE = 11'd1536;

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
    reg  [            ST_W-1:0] state_reg;
    reg  [            ST_W-1:0] state_next;
    reg                         done_reg;
    reg                         done_next;
    reg                         fault_reg;
    reg                         fault_next;
    reg  [                 5:0] col_reg;
    reg  [                 5:0] col_next;
    reg  [                 5:0] bin_reg;
    reg  [                 5:0] bin_next;
    reg  [                 2:0] term_reg;
    reg  [                 2:0] term_next;
    reg  [                 7:0] term_en_reg;
    reg  [                 7:0] term_en_next;
    reg  [                 8:0] lut_count_reg;
    reg  [                 8:0] lut_count_next;
    reg                         term_pend_reg;
    reg                         term_pend_next;
    reg  [ `HLD_TERM_CFG_W-1:0] term_wdata_reg;
    reg  [ `HLD_TERM_CFG_W-1:0] term_wdata_next;
    reg                         lut_pend_reg;
    reg                         lut_pend_next;
    reg  [`HLD_LUT_ENTRY_W-1:0] lut_wdata_reg;
    reg  [`HLD_LUT_ENTRY_W-1:0] lut_wdata_next;
    reg                         clear_terms;
    reg                         issue;

    // product pipeline
    reg  [                 2:0] valid_reg;
    reg  [                 2:0] stage_term_reg                                              [0:2];
    reg  [          COEF_W-1:0] stage_re_reg;
    reg  [          COEF_W-1:0] stage_im_reg;
    reg  [                 2:0] stage_power_reg;
    reg  [          COEF_W-1:0] operand_re_reg;
    reg  [          COEF_W-1:0] operand_im_reg;
    reg  [                16:0] operand_r_reg;
    reg  [          PROD_W-1:0] product_re_reg;
    reg  [          PROD_W-1:0] product_im_reg;
    reg  [          TACC_W-1:0] tacc_re_reg                                                 [0:7];
    reg  [          TACC_W-1:0] tacc_im_reg                                                 [0:7];

    // ------------------------------------------------------------------------
    // Power table, bins above the highest reached bin take its value
    // ------------------------------------------------------------------------
    wire [                 5:0] table_bin = (bin_reg > highest_bin) ? highest_bin : bin_reg;
    wire [                16:0] rpow_value;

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
    wire [TACC_W-1:0] round_re = tacc_re_reg[term_reg] + 46'd16384;
    wire [TACC_W-1:0] round_im = tacc_im_reg[term_reg] + 46'd16384;
    // verilator lint_on UNUSEDSIGNAL
    wire [TACC_W-16:0] lut_re = round_re[TACC_W-1:15];
    wire [TACC_W-16:0] lut_im = round_im[TACC_W-1:15];
    wire lut_fits = (lut_re[TACC_W-16:LUT_W-1] == {(TACC_W - 15 - LUT_W + 1) {lut_re[TACC_W-16]}}) &&
        (lut_im[TACC_W-16:LUT_W-1] == {(TACC_W - 15 - LUT_W + 1) {lut_im[TACC_W-16]}});

    // ------------------------------------------------------------------------
    // Terms with a basis entry
    // ------------------------------------------------------------------------
    reg [7:0] term_used;
    integer basis_pos;

    always @* begin
        term_used = 8'd0;
        for (basis_pos = 0; basis_pos < NB; basis_pos = basis_pos + 1) begin
            if (basis_pos < count) begin
                term_used[basis[basis_pos*`HLD_BASIS_CFG_W+:3]] = 1'b1;
            end
        end
    end

    wire [5:0] basis_cfg = basis[col_reg[4:0]*`HLD_BASIS_CFG_W+:`HLD_BASIS_CFG_W];
    wire [3:0] term_delays = term_cfg[term_reg*`HLD_ENG_TERM_CFG_W+:`HLD_ENG_TERM_CFG_W];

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
        ram_addr        = LUT_BASE + {2'd0, lut_count_reg};
        ram_wdata       = {{(WORD_W - 2 * LUT_W) {1'b0}}, lut_im[LUT_W-1:0], lut_re[LUT_W-1:0]};

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    fault_next  = 1'b0;
                    col_next    = 6'd0;
                    bin_next    = 6'd0;
                    clear_terms = 1'b1;
                    state_next  = ST_ISSUE;
                end
            end

            // one product per basis entry
            ST_ISSUE: begin
                term_en_next = term_used;
                if (col_reg != count) begin
                    issue    = 1'b1;
                    col_next = col_reg + 6'd1;
                end
                if (col_reg == count || col_reg == count - 6'd1) begin
                    state_next = ST_DRAIN;
                end
            end

            ST_DRAIN: begin
                term_next = 3'd0;
                if (valid_reg == 3'b000) begin
                    state_next = ST_EMIT;
                end
            end

            // eight entries of the bin into the LUT buffer
            ST_EMIT: begin
                ram_en    = 1'b1;
                ram_we    = 1'b1;
                ram_addr  = LUT_BASE + {2'd0, term_reg, bin_reg};
                term_next = term_reg + 3'd1;
                if (!lut_fits && bin_reg <= highest_bin) begin
                    ram_en     = 1'b0;
                    fault_next = 1'b1;
                    done_next  = 1'b1;
                    state_next = ST_IDLE;
                end else if (term_reg == 3'd7) begin
                    clear_terms = 1'b1;
                    col_next    = 6'd0;
                    bin_next    = bin_reg + 6'd1;
                    if (bin_reg == 6'd63) begin
                        term_next  = 3'd0;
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
                    term_next      = term_reg + 3'd1;
                    if (term_reg == 3'd7) begin
                        lut_count_next = 9'd0;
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
                    lut_count_next = lut_count_reg + 9'd1;
                    if (lut_count_reg == 9'd511) begin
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
            col_reg        <= 6'd0;
            bin_reg        <= 6'd0;
            term_reg       <= 3'd0;
            term_en_reg    <= 8'd0;
            lut_count_reg  <= 9'd0;
            term_pend_reg  <= 1'b0;
            term_wdata_reg <= {`HLD_TERM_CFG_W{1'b0}};
            lut_pend_reg   <= 1'b0;
            lut_wdata_reg  <= {`HLD_LUT_ENTRY_W{1'b0}};
            valid_reg      <= 3'b000;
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
            valid_reg      <= clear ? 3'b000 : {valid_reg[1:0], issue};
        end
    end

    // ------------------------------------------------------------------------
    // Products and term sums
    // ------------------------------------------------------------------------
    integer term_pos;

    always @(posedge clk) begin
        stage_re_reg      <= coef_re;
        stage_im_reg      <= coef_im;
        stage_power_reg   <= basis_cfg[5:3];
        stage_term_reg[0] <= basis_cfg[2:0];

        operand_re_reg    <= stage_re_reg;
        operand_im_reg    <= stage_im_reg;
        operand_r_reg     <= rpow_value;
        stage_term_reg[1] <= stage_term_reg[0];

        product_re_reg    <= $signed(operand_re_reg) * $signed({1'b0, operand_r_reg});
        product_im_reg    <= $signed(operand_im_reg) * $signed({1'b0, operand_r_reg});
        stage_term_reg[2] <= stage_term_reg[1];

        if (clear_terms) begin
            for (term_pos = 0; term_pos < 8; term_pos = term_pos + 1) begin
                tacc_re_reg[term_pos] <= {TACC_W{1'b0}};
                tacc_im_reg[term_pos] <= {TACC_W{1'b0}};
            end
        end else if (valid_reg[2]) begin
            tacc_re_reg[stage_term_reg[2]] <= tacc_re_reg[stage_term_reg[2]] +
                {{(TACC_W - PROD_W) {product_re_reg[PROD_W-1]}}, product_re_reg};
            tacc_im_reg[stage_term_reg[2]] <= tacc_im_reg[stage_term_reg[2]] +
                {{(TACC_W - PROD_W) {product_im_reg[PROD_W-1]}}, product_im_reg};
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign done       = done_reg;
    assign fault      = fault_reg;
    assign coef_idx   = col_reg[4:0];

    // Writes are gated by write_blocked in the same clock, because a swap can
    // be armed in any clock.
    assign term_wr    = term_pend_reg & ~write_blocked;
    assign term_sel   = term_reg;
    assign term_wdata = term_wdata_reg;
    assign lut_wr     = lut_pend_reg & ~write_blocked;
    assign lut_term   = lut_count_reg[8:6];
    assign lut_idx    = lut_count_reg[5:0];
    assign lut_wdata  = lut_wdata_reg;

endmodule
