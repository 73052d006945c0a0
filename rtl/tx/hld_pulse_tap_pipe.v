// ============================================================================
// hld_pulse_tap_pipe.v : pulse tap multiply and accumulate pipeline
// ============================================================================

`include "hld_defs.vh"

module hld_pulse_tap_pipe (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // one item per clock
    input wire                                s_valid,
    input wire                                s_denominator,
    input wire                                s_quadrature,
    input wire                                s_first,
    input wire                                s_last,
    input wire        [`HLD_PULSE_ADDR_W-1:0] s_tap,
    input wire        [                 31:0] s_weight,
    input wire signed [     `HLD_PROTO_W-1:0] s_proto,
    input wire signed [                 15:0] s_trig,

    // weight times prototype of denominator items
    output wire        m_product_valid,
    output wire        m_product_last,
    output wire [47:0] m_product,

    // finished pulse entries, {Q, I}
    output wire                          m_entry_valid,
    output wire [ `HLD_PULSE_ADDR_W-1:0] m_entry_tap,
    output wire [`HLD_PULSE_ENTRY_W-1:0] m_entry
);

    localparam TAP_W = `HLD_PULSE_ADDR_W;
    localparam COEF_W = `HLD_PULSE_COEF_W;
    localparam PIECE_W = 16;
    localparam PART_W = 32;
    localparam COLUMN_W = 34;
    localparam VALUE_W = 35;
    localparam signed [COLUMN_W-1:0] COLUMN_ZERO = 0;

    // ------------------------------------------------------------------------
    // Saturation to the coefficient width
    // ------------------------------------------------------------------------

    function [COEF_W-1:0] saturate;
        input [VALUE_W-1:0] value;
        begin
            if (&value[VALUE_W-1:COEF_W-1] || ~|value[VALUE_W-1:COEF_W-1]) begin
                saturate = value[COEF_W-1:0];
            end else if (value[VALUE_W-1]) begin
                saturate = {1'b1, {(COEF_W - 1) {1'b0}}};
            end else begin
                saturate = {1'b0, {(COEF_W - 1) {1'b1}}};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1, operands
    // ------------------------------------------------------------------------

    reg                      s1_valid_reg;
    reg                      s1_denominator_reg;
    reg                      s1_quadrature_reg;
    reg                      s1_first_reg;
    reg                      s1_last_reg;
    reg        [  TAP_W-1:0] s1_tap_reg;
    reg        [       31:0] s1_weight_reg;
    reg signed [PIECE_W-1:0] s1_proto_reg;
    reg signed [PIECE_W-1:0] s1_trig_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s1_valid_reg <= 1'b0;
        end else begin
            s1_valid_reg <= s_valid;
        end
    end

    always @(posedge clk) begin
        s1_denominator_reg <= s_denominator;
        s1_quadrature_reg  <= s_quadrature;
        s1_first_reg       <= s_first;
        s1_last_reg        <= s_last;
        s1_tap_reg         <= s_tap;
        s1_weight_reg      <= s_weight;
        s1_proto_reg       <= s_proto;
        s1_trig_reg        <= s_trig;
    end

    // ------------------------------------------------------------------------
    // Stage 2, weight halves times prototype
    // ------------------------------------------------------------------------

    // both products fit in PART_W because the weight halves are 16 bits
    wire signed [ PART_W-1:0] low_part_next = $signed({1'b0, s1_weight_reg[15:0]}) * s1_proto_reg;
    wire signed [ PART_W-1:0] high_part_next = $signed({1'b0, s1_weight_reg[31:16]}) * s1_proto_reg;

    reg                       s2_valid_reg;
    reg                       s2_denominator_reg;
    reg                       s2_quadrature_reg;
    reg                       s2_first_reg;
    reg                       s2_last_reg;
    reg         [  TAP_W-1:0] s2_tap_reg;
    reg signed  [ PART_W-1:0] s2_low_part_reg;
    reg signed  [ PART_W-1:0] s2_high_part_reg;
    reg signed  [PIECE_W-1:0] s2_trig_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s2_valid_reg <= 1'b0;
        end else begin
            s2_valid_reg <= s1_valid_reg;
        end
    end

    always @(posedge clk) begin
        s2_denominator_reg <= s1_denominator_reg;
        s2_quadrature_reg  <= s1_quadrature_reg;
        s2_first_reg       <= s1_first_reg;
        s2_last_reg        <= s1_last_reg;
        s2_tap_reg         <= s1_tap_reg;
        s2_low_part_reg    <= low_part_next;
        s2_high_part_reg   <= high_part_next;
        s2_trig_reg        <= s1_trig_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3, weighted prototype as three 16-bit pieces
    // ------------------------------------------------------------------------

    // |weight * proto| < 2^47, so the upper 32 bits never overflow
    wire signed [ PART_W-1:0] upper_next = s2_high_part_reg + (s2_low_part_reg >>> PIECE_W);

    reg                       s3_valid_reg;
    reg                       s3_denominator_reg;
    reg                       s3_quadrature_reg;
    reg                       s3_first_reg;
    reg                       s3_last_reg;
    reg         [  TAP_W-1:0] s3_tap_reg;
    reg signed  [ PART_W-1:0] s3_upper_reg;
    reg         [PIECE_W-1:0] s3_lower_reg;
    reg signed  [PIECE_W-1:0] s3_trig_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s3_valid_reg <= 1'b0;
        end else begin
            s3_valid_reg <= s2_valid_reg;
        end
    end

    always @(posedge clk) begin
        s3_denominator_reg <= s2_denominator_reg;
        s3_quadrature_reg  <= s2_quadrature_reg;
        s3_first_reg       <= s2_first_reg;
        s3_last_reg        <= s2_last_reg;
        s3_tap_reg         <= s2_tap_reg;
        s3_upper_reg       <= upper_next;
        s3_lower_reg       <= s2_low_part_reg[PIECE_W-1:0];
        s3_trig_reg        <= s2_trig_reg;
    end

    assign m_product_valid = s3_valid_reg & s3_denominator_reg;
    assign m_product_last  = s3_last_reg;
    assign m_product       = {s3_upper_reg, s3_lower_reg};

    // ------------------------------------------------------------------------
    // Stage 4, pieces times cosine or sine
    // ------------------------------------------------------------------------

    wire signed [COLUMN_W-1:0] low_term_next = $signed({1'b0, s3_lower_reg}) * s3_trig_reg;
    wire signed [COLUMN_W-1:0] middle_term_next = $signed({1'b0, s3_upper_reg[15:0]}) * s3_trig_reg;
    wire signed [COLUMN_W-1:0] high_term_next = $signed(s3_upper_reg[31:16]) * s3_trig_reg;

    reg s4_valid_reg;
    reg s4_quadrature_reg;
    reg s4_first_reg;
    reg s4_last_reg;
    reg [TAP_W-1:0] s4_tap_reg;
    reg signed [COLUMN_W-1:0] s4_low_term_reg;
    reg signed [COLUMN_W-1:0] s4_middle_term_reg;
    reg signed [COLUMN_W-1:0] s4_high_term_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s4_valid_reg <= 1'b0;
        end else begin
            s4_valid_reg <= s3_valid_reg & ~s3_denominator_reg;
        end
    end

    always @(posedge clk) begin
        s4_quadrature_reg  <= s3_quadrature_reg;
        s4_first_reg       <= s3_first_reg;
        s4_last_reg        <= s3_last_reg;
        s4_tap_reg         <= s3_tap_reg;
        s4_low_term_reg    <= low_term_next;
        s4_middle_term_reg <= middle_term_next;
        s4_high_term_reg   <= high_term_next;
    end

    // ------------------------------------------------------------------------
    // Stage 5, column sums over the carriers
    // ------------------------------------------------------------------------

    reg signed [COLUMN_W-1:0] i_low_reg;
    reg signed [COLUMN_W-1:0] i_low_next;
    reg signed [COLUMN_W-1:0] i_middle_reg;
    reg signed [COLUMN_W-1:0] i_middle_next;
    reg signed [COLUMN_W-1:0] i_high_reg;
    reg signed [COLUMN_W-1:0] i_high_next;
    reg signed [COLUMN_W-1:0] q_low_reg;
    reg signed [COLUMN_W-1:0] q_low_next;
    reg signed [COLUMN_W-1:0] q_middle_reg;
    reg signed [COLUMN_W-1:0] q_middle_next;
    reg signed [COLUMN_W-1:0] q_high_reg;
    reg signed [COLUMN_W-1:0] q_high_next;

    always @* begin
        i_low_next    = i_low_reg;
        i_middle_next = i_middle_reg;
        i_high_next   = i_high_reg;
        q_low_next    = q_low_reg;
        q_middle_next = q_middle_reg;
        q_high_next   = q_high_reg;

        if (s4_valid_reg && !s4_quadrature_reg) begin
            i_low_next    = (s4_first_reg ? COLUMN_ZERO : i_low_reg) + s4_low_term_reg;
            i_middle_next = (s4_first_reg ? COLUMN_ZERO : i_middle_reg) + s4_middle_term_reg;
            i_high_next   = (s4_first_reg ? COLUMN_ZERO : i_high_reg) + s4_high_term_reg;
        end

        if (s4_valid_reg && s4_quadrature_reg) begin
            q_low_next    = (s4_first_reg ? COLUMN_ZERO : q_low_reg) + s4_low_term_reg;
            q_middle_next = (s4_first_reg ? COLUMN_ZERO : q_middle_reg) + s4_middle_term_reg;
            q_high_next   = (s4_first_reg ? COLUMN_ZERO : q_high_reg) + s4_high_term_reg;
        end
    end

    reg             s5_valid_reg;
    reg [TAP_W-1:0] s5_tap_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s5_valid_reg <= 1'b0;
        end else begin
            s5_valid_reg <= s4_valid_reg & s4_last_reg;
        end
    end

    always @(posedge clk) begin
        s5_tap_reg   <= s4_tap_reg;
        i_low_reg    <= i_low_next;
        i_middle_reg <= i_middle_next;
        i_high_reg   <= i_high_next;
        q_low_reg    <= q_low_next;
        q_middle_reg <= q_middle_next;
        q_high_reg   <= q_high_next;
    end

    // ------------------------------------------------------------------------
    // Stage 6, carry the low column into the middle one
    // ------------------------------------------------------------------------

    // The column sums are read one clock after the last item of the tap,
    // before the first item of the next tap overwrites them.
    reg                       s6_valid_reg;
    reg        [   TAP_W-1:0] s6_tap_reg;
    // verilator lint_off UNUSEDSIGNAL
    // only bits 15 and 14 of the low word below 2^32 reach the rounding
    reg signed [COLUMN_W-1:0] s6_i_middle_reg;
    reg signed [COLUMN_W-1:0] s6_q_middle_reg;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [COLUMN_W-1:0] s6_i_high_reg;
    reg signed [COLUMN_W-1:0] s6_q_high_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s6_valid_reg <= 1'b0;
        end else begin
            s6_valid_reg <= s5_valid_reg;
        end
    end

    always @(posedge clk) begin
        s6_tap_reg      <= s5_tap_reg;
        s6_i_middle_reg <= i_middle_reg + (i_low_reg >>> PIECE_W);
        s6_q_middle_reg <= q_middle_reg + (q_low_reg >>> PIECE_W);
        s6_i_high_reg   <= i_high_reg;
        s6_q_high_reg   <= q_high_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 7, top word and rounding carry
    // ------------------------------------------------------------------------

    // Adding 2^30 to the low 32 bits carries into bit 31 and above as bits
    // 31 and 30 decide, which are bits 15 and 14 of the middle word.
    wire [1:0] i_carry = {
        s6_i_middle_reg[PIECE_W-1] & s6_i_middle_reg[PIECE_W-2],
        s6_i_middle_reg[PIECE_W-1] ^ s6_i_middle_reg[PIECE_W-2]
    };
    wire [1:0] q_carry = {
        s6_q_middle_reg[PIECE_W-1] & s6_q_middle_reg[PIECE_W-2],
        s6_q_middle_reg[PIECE_W-1] ^ s6_q_middle_reg[PIECE_W-2]
    };

    reg s7_valid_reg;
    reg [TAP_W-1:0] s7_tap_reg;
    reg signed [COLUMN_W-1:0] s7_i_top_reg;
    reg signed [COLUMN_W-1:0] s7_q_top_reg;
    reg [1:0] s7_i_carry_reg;
    reg [1:0] s7_q_carry_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s7_valid_reg <= 1'b0;
        end else begin
            s7_valid_reg <= s6_valid_reg;
        end
    end

    always @(posedge clk) begin
        s7_tap_reg     <= s6_tap_reg;
        s7_i_top_reg   <= s6_i_high_reg + (s6_i_middle_reg >>> PIECE_W);
        s7_q_top_reg   <= s6_q_high_reg + (s6_q_middle_reg >>> PIECE_W);
        s7_i_carry_reg <= i_carry;
        s7_q_carry_reg <= q_carry;
    end

    // ------------------------------------------------------------------------
    // Stage 8, shift by 31 and saturate
    // ------------------------------------------------------------------------

    wire signed [VALUE_W-1:0] i_rounding = {{(VALUE_W - 2) {1'b0}}, s7_i_carry_reg};
    wire signed [VALUE_W-1:0] q_rounding = {{(VALUE_W - 2) {1'b0}}, s7_q_carry_reg};
    wire signed [VALUE_W-1:0] i_value = (s7_i_top_reg <<< 1) + i_rounding;
    wire signed [VALUE_W-1:0] q_value = (s7_q_top_reg <<< 1) + q_rounding;

    reg                       s8_valid_reg;
    reg         [  TAP_W-1:0] s8_tap_reg;
    reg         [ COEF_W-1:0] s8_i_reg;
    reg         [ COEF_W-1:0] s8_q_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            s8_valid_reg <= 1'b0;
        end else begin
            s8_valid_reg <= s7_valid_reg;
        end
    end

    always @(posedge clk) begin
        s8_tap_reg <= s7_tap_reg;
        s8_i_reg   <= saturate(i_value);
        s8_q_reg   <= saturate(q_value);
    end

    assign m_entry_valid = s8_valid_reg;
    assign m_entry_tap   = s8_tap_reg;
    assign m_entry       = {s8_q_reg, s8_i_reg};

endmodule
