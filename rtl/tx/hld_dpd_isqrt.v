// ============================================================================
// hld_dpd_isqrt.v : pipelined clamped integer square root
// ============================================================================

// root = min(63, isqrt(value)), three advances after value is presented.
// Any value of 4096 or more saturates, so only the low 12 bits go through the
// digit recurrence, two result bits per stage.
module hld_dpd_isqrt #(
    parameter IN_W = 14
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clear,
    input  wire            en,
    input  wire [IN_W-1:0] value,
    output wire [     5:0] root
);

    localparam ROOT_W = 6;
    localparam REM_W = 9;
    localparam LOW_W = 2 * ROOT_W;
    localparam STEP_W = REM_W + ROOT_W;

    // ------------------------------------------------------------------------
    // One result bit of the restoring recurrence
    // ------------------------------------------------------------------------
    function [STEP_W-1:0] sqrt_step;
        // The remainder never exceeds twice the root, so its top bits are 0.
        // verilator lint_off UNUSEDSIGNAL
        input [REM_W-1:0] rem_in;
        // verilator lint_on UNUSEDSIGNAL
        input [ROOT_W-1:0] root_in;
        input [1:0] pair;
        reg [REM_W-1:0] partial;
        reg [REM_W-1:0] trial;
        begin
            partial = {rem_in[REM_W-3:0], pair};
            trial   = {1'b0, root_in, 2'b01};
            if (partial >= trial) begin
                sqrt_step = {partial - trial, root_in[ROOT_W-2:0], 1'b1};
            end else begin
                sqrt_step = {partial, root_in[ROOT_W-2:0], 1'b0};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1, bits 5 and 4
    // ------------------------------------------------------------------------
    wire              high_sat = |value[IN_W-1:LOW_W];
    wire [STEP_W-1:0] step5 = sqrt_step({REM_W{1'b0}}, {ROOT_W{1'b0}}, value[11:10]);
    wire [STEP_W-1:0] step4 = sqrt_step(step5[STEP_W-1:ROOT_W], step5[ROOT_W-1:0], value[9:8]);

    reg               sat1_reg;
    reg  [ REM_W-1:0] rem1_reg;
    reg  [ROOT_W-1:0] root1_reg;
    reg  [       7:0] low1_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            sat1_reg  <= 1'b0;
            rem1_reg  <= {REM_W{1'b0}};
            root1_reg <= {ROOT_W{1'b0}};
            low1_reg  <= 8'd0;
        end else if (en) begin
            sat1_reg  <= high_sat;
            rem1_reg  <= step4[STEP_W-1:ROOT_W];
            root1_reg <= step4[ROOT_W-1:0];
            low1_reg  <= value[7:0];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2, bits 3 and 2
    // ------------------------------------------------------------------------
    wire [STEP_W-1:0] step3 = sqrt_step(rem1_reg, root1_reg, low1_reg[7:6]);
    wire [STEP_W-1:0] step2 = sqrt_step(step3[STEP_W-1:ROOT_W], step3[ROOT_W-1:0], low1_reg[5:4]);

    reg               sat2_reg;
    reg  [ REM_W-1:0] rem2_reg;
    reg  [ROOT_W-1:0] root2_reg;
    reg  [       3:0] low2_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            sat2_reg  <= 1'b0;
            rem2_reg  <= {REM_W{1'b0}};
            root2_reg <= {ROOT_W{1'b0}};
            low2_reg  <= 4'd0;
        end else if (en) begin
            sat2_reg  <= sat1_reg;
            rem2_reg  <= step2[STEP_W-1:ROOT_W];
            root2_reg <= step2[ROOT_W-1:0];
            low2_reg  <= low1_reg[3:0];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3, bits 1 and 0, saturation
    // ------------------------------------------------------------------------
    wire [STEP_W-1:0] step1 = sqrt_step(rem2_reg, root2_reg, low2_reg[3:2]);
    // The last remainder is not needed.
    // verilator lint_off UNUSEDSIGNAL
    wire [STEP_W-1:0] step0 = sqrt_step(step1[STEP_W-1:ROOT_W], step1[ROOT_W-1:0], low2_reg[1:0]);
    // verilator lint_on UNUSEDSIGNAL

    reg  [ROOT_W-1:0] root3_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            root3_reg <= {ROOT_W{1'b0}};
        end else if (en) begin
            root3_reg <= sat2_reg ? {ROOT_W{1'b1}} : step0[ROOT_W-1:0];
        end
    end

    assign root = root3_reg;

endmodule
