// ============================================================================
// hld_seq_divider.v : sequential unsigned restoring divider
// ============================================================================

// One quotient bit per clock. quotient = floor(dividend / divisor), valid
// with done. A zero divisor gives an all-ones quotient.
// A quotient that does not fit in QUOTIENT_W bits saturates to all ones, and
// the result holds until the next start. QUOTIENT_W must not exceed
// DIVIDEND_W. A start while busy restarts the division.
module hld_seq_divider #(
    parameter DIVIDEND_W = 48,
    parameter DIVISOR_W  = 34,
    parameter QUOTIENT_W = 33
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  busy,
    output wire                  done,
    output wire [QUOTIENT_W-1:0] quotient
);

    localparam COUNT_W = $clog2(DIVIDEND_W + 1);
    localparam integer LAST = DIVIDEND_W - 1;
    localparam [COUNT_W-1:0] LAST_STEP = LAST[COUNT_W-1:0];
    localparam TRIAL_W = DIVISOR_W + 1;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg                   busy_reg;
    reg                   busy_next;
    reg                   done_reg;
    reg                   done_next;
    reg                   overflow_reg;
    reg                   overflow_next;
    reg  [   COUNT_W-1:0] step_reg;
    reg  [   COUNT_W-1:0] step_next;
    reg  [DIVIDEND_W-1:0] shift_reg;
    reg  [DIVIDEND_W-1:0] shift_next;
    reg  [ DIVISOR_W-1:0] divisor_reg;
    reg  [ DIVISOR_W-1:0] divisor_next;
    reg  [ DIVISOR_W-1:0] remainder_reg;
    reg  [ DIVISOR_W-1:0] remainder_next;
    reg  [QUOTIENT_W-1:0] quotient_reg;
    reg  [QUOTIENT_W-1:0] quotient_next;

    // ------------------------------------------------------------------------
    // Trial subtraction
    // ------------------------------------------------------------------------

    wire [   TRIAL_W-1:0] trial = {remainder_reg, shift_reg[DIVIDEND_W-1]};
    wire [     TRIAL_W:0] difference = {1'b0, trial} - {2'b00, divisor_reg};
    wire                  fits = ~difference[TRIAL_W];
    wire [QUOTIENT_W-1:0] quotient_shifted = {quotient_reg[QUOTIENT_W-2:0], fits};
    wire                  overflow_shifted = overflow_reg | quotient_reg[QUOTIENT_W-1];

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------

    always @* begin
        busy_next      = busy_reg;
        done_next      = 1'b0;
        overflow_next  = overflow_reg;
        step_next      = step_reg;
        shift_next     = shift_reg;
        divisor_next   = divisor_reg;
        remainder_next = remainder_reg;
        quotient_next  = quotient_reg;

        if (start) begin
            busy_next      = 1'b1;
            overflow_next  = 1'b0;
            step_next      = {COUNT_W{1'b0}};
            shift_next     = dividend;
            divisor_next   = divisor;
            remainder_next = {DIVISOR_W{1'b0}};
            quotient_next  = {QUOTIENT_W{1'b0}};
        end else if (busy_reg) begin
            shift_next     = {shift_reg[DIVIDEND_W-2:0], 1'b0};
            remainder_next = fits ? difference[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
            quotient_next  = quotient_shifted;
            overflow_next  = overflow_shifted;
            step_next      = step_reg + 1'b1;
            if (step_reg == LAST_STEP) begin
                busy_next = 1'b0;
                done_next = 1'b1;
                if (overflow_shifted) begin
                    quotient_next = {QUOTIENT_W{1'b1}};
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg     <= 1'b0;
            done_reg     <= 1'b0;
            overflow_reg <= 1'b0;
            step_reg     <= {COUNT_W{1'b0}};
            quotient_reg <= {QUOTIENT_W{1'b0}};
        end else begin
            busy_reg     <= busy_next;
            done_reg     <= done_next;
            overflow_reg <= overflow_next;
            step_reg     <= step_next;
            quotient_reg <= quotient_next;
        end
    end

    always @(posedge clk) begin
        shift_reg     <= shift_next;
        divisor_reg   <= divisor_next;
        remainder_reg <= remainder_next;
    end

    assign busy     = busy_reg;
    assign done     = done_reg;
    assign quotient = quotient_reg;

endmodule
