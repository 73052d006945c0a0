// ============================================================================
// hld_eng_align_log.v : base-2 logarithm at scale 2^-8
// ============================================================================

module hld_eng_align_log #(
    parameter VALUE_W = 48,
    parameter LOG_W   = 14
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire               start,
    input  wire [VALUE_W-1:0] value,
    output wire               done,
    output wire [  LOG_W-1:0] log_value
);

    localparam COUNT_W = $clog2(VALUE_W);
    localparam FRAC_W = 6;
    localparam [COUNT_W-1:0] TOP_EXPONENT = VALUE_W - 1;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg                busy_reg;
    reg                busy_next;
    reg                done_reg;
    reg                done_next;
    reg  [COUNT_W-1:0] exponent_reg;
    reg  [COUNT_W-1:0] exponent_next;
    reg  [VALUE_W-1:0] norm_reg;
    reg  [VALUE_W-1:0] norm_next;
    reg  [  LOG_W-1:0] log_reg;
    reg  [  LOG_W-1:0] log_next;

    wire [ FRAC_W+1:0] mantissa;

    hld_log_table u_log_table (
        .index(norm_reg[VALUE_W-2-:FRAC_W]),
        .value(mantissa)
    );

    // LOG_W must be COUNT_W + 8
    wire [COUNT_W+7:0] log_joined = {exponent_reg, mantissa};

    // ------------------------------------------------------------------------
    // Normalization, one bit per clock
    // ------------------------------------------------------------------------

    always @* begin
        busy_next     = busy_reg;
        done_next     = 1'b0;
        exponent_next = exponent_reg;
        norm_next     = norm_reg;
        log_next      = log_reg;

        if (start) begin
            busy_next     = 1'b1;
            exponent_next = TOP_EXPONENT;
            norm_next     = value;
        end else if (busy_reg) begin
            if (norm_reg == {VALUE_W{1'b0}}) begin
                // zero counts as LOG = 0
                log_next  = {LOG_W{1'b0}};
                busy_next = 1'b0;
                done_next = 1'b1;
            end else if (norm_reg[VALUE_W-1]) begin
                log_next  = log_joined[LOG_W-1:0];
                busy_next = 1'b0;
                done_next = 1'b1;
            end else begin
                norm_next     = {norm_reg[VALUE_W-2:0], 1'b0};
                exponent_next = exponent_reg - 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b0;
        end else begin
            busy_reg <= busy_next;
            done_reg <= done_next;
        end
    end

    always @(posedge clk) begin
        exponent_reg <= exponent_next;
        norm_reg     <= norm_next;
        log_reg      <= log_next;
    end

    assign done      = done_reg;
    assign log_value = log_reg;

endmodule
