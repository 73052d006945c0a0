// ============================================================================
// hld_eng_align_mul.v : sequential unsigned shift-add multiplier
// ============================================================================

module hld_eng_align_mul #(
    parameter A_W = 32,
    parameter B_W = 52
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire               busy,
    output wire               done,
    output wire [A_W+B_W-1:0] product
);

    localparam COUNT_W = $clog2(A_W + 1);
    localparam integer LAST = A_W - 1;
    localparam [COUNT_W-1:0] LAST_STEP = LAST[COUNT_W-1:0];

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg                busy_reg;
    reg                busy_next;
    reg                done_reg;
    reg                done_next;
    reg  [COUNT_W-1:0] step_reg;
    reg  [COUNT_W-1:0] step_next;
    reg  [    B_W-1:0] high_reg;
    reg  [    B_W-1:0] high_next;
    reg  [    A_W-1:0] low_reg;
    reg  [    A_W-1:0] low_next;
    reg  [    B_W-1:0] operand_reg;
    reg  [    B_W-1:0] operand_next;

    // ------------------------------------------------------------------------
    // Partial sum
    // ------------------------------------------------------------------------

    wire [      B_W:0] partial = {1'b0, high_reg} + {1'b0, low_reg[0] ? operand_reg : {B_W{1'b0}}};

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------

    always @* begin
        busy_next    = busy_reg;
        done_next    = 1'b0;
        step_next    = step_reg;
        high_next    = high_reg;
        low_next     = low_reg;
        operand_next = operand_reg;

        if (start) begin
            busy_next    = 1'b1;
            step_next    = {COUNT_W{1'b0}};
            high_next    = {B_W{1'b0}};
            low_next     = a;
            operand_next = b;
        end else if (busy_reg) begin
            high_next = partial[B_W:1];
            low_next  = {partial[0], low_reg[A_W-1:1]};
            step_next = step_reg + 1'b1;
            if (step_reg == LAST_STEP) begin
                busy_next = 1'b0;
                done_next = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b0;
            step_reg <= {COUNT_W{1'b0}};
        end else begin
            busy_reg <= busy_next;
            done_reg <= done_next;
            step_reg <= step_next;
        end
    end

    always @(posedge clk) begin
        high_reg    <= high_next;
        low_reg     <= low_next;
        operand_reg <= operand_next;
    end

    assign busy    = busy_reg;
    assign done    = done_reg;
    assign product = {high_reg, low_reg};

endmodule
