// ============================================================================
// hld_eng_solver_front.v : normal equation read and equilibration
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_front (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // control
    input  wire                      start,
    input  wire [               5:0] count,
    input  wire [`HLD_NE_ADDR_W-1:0] na,
    output wire                      done,
    output wire                      fault,

    // exponents for the solver
    input  wire [4:0] exp_idx,
    output wire [8:0] exp_value,
    output wire [9:0] eb,

    // normal equation reads
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data,

    // working RAM writes, word 2k + 1 holds the imaginary part of entry k
    output reg        ram_we,
    output reg [10:0] ram_addr,
    output reg [38:0] ram_wdata
);

    localparam NB = `HLD_MAX_BASIS;
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam WORD_W = 39;
    localparam EXP_W = 9;
    localparam SHIFT_W = 11;
    localparam EB_W = 10;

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

    // ------------------------------------------------------------------------
    // Exact shifts
    // ------------------------------------------------------------------------

    // bit length of an unsigned value
    function [5:0] bit_length;
        input [32:0] value;
        integer bit_pos;
        begin
            bit_length = 6'd0;
            for (bit_pos = 0; bit_pos < 33; bit_pos = bit_pos + 1) begin
                if (value[bit_pos]) begin
                    bit_length = bit_pos[5:0] + 6'd1;
                end
            end
        end
    endfunction

    function [32:0] abs33;
        input [32:0] value;
        begin
            abs33 = value[32] ? (~value + 33'd1) : value;
        end
    endfunction

    // bit length of |floor(m * 2^q)|
    function [EB_W-1:0] scaled_length;
        input [31:0] mantissa;
        input [SHIFT_W-1:0] amount;
        reg [SHIFT_W-1:0] right;
        reg [       32:0] shifted;
        begin
            if (!amount[SHIFT_W-1]) begin
                scaled_length = {4'd0, bit_length(abs33({mantissa[31], mantissa}))} +
                    amount[EB_W-1:0];
            end else begin
                right = ~amount + 1'b1;
                if (right >= 11'd32) begin
                    shifted = {33{mantissa[31]}};
                end else begin
                    shifted = $signed({mantissa[31], mantissa}) >>> right;
                end
                scaled_length = {4'd0, bit_length(abs33(shifted))};
            end
        end
    endfunction

    // floor(m * 2^n) in 39 bits, top bit flags an overflow
    function [WORD_W:0] scale_word;
        input [31:0] mantissa;
        input [SHIFT_W-1:0] amount;
        reg [SHIFT_W-1:0] right;
        reg [       70:0] wide;
        begin
            if (amount[SHIFT_W-1]) begin
                right = ~amount + 1'b1;
                if (right >= 11'd32) begin
                    scale_word = {1'b0, {WORD_W{mantissa[31]}}};
                end else begin
                    wide       = $signed({{39{mantissa[31]}}, mantissa}) >>> right;
                    scale_word = {1'b0, wide[WORD_W-1:0]};
                end
            end else if (amount > 11'd38) begin
                scale_word = {(mantissa != 32'd0), {WORD_W{1'b0}}};
            end else begin
                wide = {{39{mantissa[31]}}, mantissa} << amount;
                scale_word = {
                    (wide[70:WORD_W-1] != {33{1'b0}}) && (wide[70:WORD_W-1] != {33{1'b1}}),
                    wide[WORD_W-1:0]
                };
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
    reg [5:0] row_reg;
    reg [5:0] row_next;
    reg [5:0] col_reg;
    reg [5:0] col_next;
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

    // ------------------------------------------------------------------------
    // Entry fields and shifts
    // ------------------------------------------------------------------------
    wire [5:0] last_index = count - 6'd1;
    wire signed [31:0] ne_re = ne_data_reg[31:0];
    wire signed [31:0] ne_im = ne_data_reg[63:32];
    wire [7:0] ne_exp = ne_data_reg[71:64];
    wire [EXP_W-1:0] exp_row = exp_reg[row_reg[4:0]];
    wire [EXP_W-1:0] exp_col = exp_reg[col_reg[4:0]];
    // e_i is floor((bit length - 29) / 2), so bit 0 of the sum is dropped.
    // verilator lint_off UNUSEDSIGNAL
    wire [EXP_W:0] exp_sum = {4'd0, bit_length({1'b0, ne_re})} + {2'd0, ne_exp} - 10'd29;
    // verilator lint_on UNUSEDSIGNAL
    wire [WORD_W:0] fill_re = scale_word(ne_re, amount_reg);
    wire [WORD_W:0] fill_im = scale_word(ne_im, amount_reg);
    wire [EB_W-1:0] length_re = scaled_length(ne_re, amount_reg);
    wire [EB_W-1:0] length_im = scaled_length(ne_im, amount_reg);

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next   = state_reg;
        done_next    = 1'b0;
        fault_next   = fault_reg;
        ne_req_next  = ne_req_reg;
        ne_addr_next = ne_addr_reg;
        ne_data_next = ne_data_reg;
        row_next     = row_reg;
        col_next     = col_reg;
        is_b_next    = is_b_reg;
        entry_next   = entry_reg;
        diag_next    = diag_reg;
        eb_next      = eb_reg;
        amount_next  = amount_reg;
        word_re_next = word_re_reg;
        word_im_next = word_im_reg;
        exp_wr       = 1'b0;
        ram_we       = 1'b0;
        ram_addr     = {entry_reg, 1'b0};
        ram_wdata    = word_re_reg;

        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    fault_next = 1'b0;
                    eb_next    = {EB_W{1'b0}};
                    row_next   = 6'd0;
                    col_next   = 6'd0;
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
                    diag_next = diag_reg + {4'd0, count - row_reg};
                    if (row_reg == last_index) begin
                        row_next   = 6'd0;
                        state_next = ST_BSCAN_REQ;
                    end else begin
                        row_next   = row_reg + 6'd1;
                        state_next = ST_DIAG_REQ;
                    end
                end
            end

            // pass 1, right-hand side exponent
            ST_BSCAN_REQ: begin
                if (!ne_req_reg) begin
                    ne_req_next  = 1'b1;
                    ne_addr_next = na + {4'd0, row_reg};
                end else if (ne_ack) begin
                    ne_req_next  = 1'b0;
                    ne_data_next = ne_data;
                    state_next   = ST_BSCAN_AMT;
                end
            end

            ST_BSCAN_AMT: begin
                amount_next = {3'd0, ne_exp} - {{2{exp_row[EXP_W-1]}}, exp_row};
                state_next  = ST_BSCAN_PROC;
            end

            ST_BSCAN_PROC: begin
                if (length_re > eb_next + 10'd30) begin
                    eb_next = length_re - 10'd30;
                end
                if (length_im > eb_next + 10'd30) begin
                    eb_next = length_im - 10'd30;
                end
                if (row_reg == last_index) begin
                    row_next   = 6'd0;
                    col_next   = 6'd0;
                    state_next = ST_FILL_REQ;
                end else begin
                    row_next   = row_reg + 6'd1;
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
                    amount_next = {3'd0, ne_exp} - {{2{exp_row[EXP_W-1]}}, exp_row} -
                        {1'b0, eb_reg};
                end else begin
                    amount_next = {3'd0, ne_exp} - {{2{exp_row[EXP_W-1]}}, exp_row} -
                        {{2{exp_col[EXP_W-1]}}, exp_col};
                end
                state_next = ST_FILL_SHIFT;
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
                    row_next = row_reg + 6'd1;
                    if (row_reg == last_index) begin
                        done_next  = 1'b1;
                        state_next = ST_IDLE;
                    end
                end else if (col_reg == last_index) begin
                    if (row_reg == last_index) begin
                        is_b_next = 1'b1;
                        row_next  = 6'd0;
                    end else begin
                        row_next = row_reg + 6'd1;
                        col_next = row_reg + 6'd1;
                    end
                end else begin
                    col_next = col_reg + 6'd1;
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
            row_reg     <= 6'd0;
            col_reg     <= 6'd0;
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
        ne_data_reg <= ne_data_next;
        word_re_reg <= word_re_next;
        word_im_reg <= word_im_next;
        if (exp_wr) begin
            exp_reg[row_reg[4:0]] <= exp_sum[EXP_W:1];
        end
    end

    assign done      = done_reg;
    assign fault     = fault_reg;
    assign exp_value = exp_reg[exp_idx];
    assign eb        = eb_reg;
    assign ne_req    = ne_req_reg;
    assign ne_addr   = ne_addr_reg;

endmodule
