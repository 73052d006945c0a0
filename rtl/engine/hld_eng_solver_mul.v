// ============================================================================
// hld_eng_solver_mul.v : pipelined 40 by 48 signed multiplier
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_mul (
    input  wire                                                  clk,
    input  wire signed [                  `HLD_SOLVER_OPA_W-1:0] a,
    input  wire signed [                  `HLD_SOLVER_OPB_W-1:0] b,
    output wire signed [`HLD_SOLVER_OPA_W+`HLD_SOLVER_OPB_W-1:0] product
);

    localparam A_W = `HLD_SOLVER_OPA_W;
    localparam B_W = `HLD_SOLVER_OPB_W;
    localparam PRODUCT_W = A_W + B_W;
    localparam LIMB_W = 16;
    localparam PART_W = 2 * (LIMB_W + 1);

    // ------------------------------------------------------------------------
    // Limbs, low limbs unsigned, top limbs signed
    // ------------------------------------------------------------------------
    wire signed [  LIMB_W:0] a0 = {1'b0, a[LIMB_W-1:0]};
    wire signed [  LIMB_W:0] a1 = {1'b0, a[2*LIMB_W-1:LIMB_W]};
    wire signed [  LIMB_W:0] a2 = {{(3 * LIMB_W + 1 - A_W) {a[A_W-1]}}, a[A_W-1:2*LIMB_W]};
    wire signed [  LIMB_W:0] b0 = {1'b0, b[LIMB_W-1:0]};
    wire signed [  LIMB_W:0] b1 = {1'b0, b[2*LIMB_W-1:LIMB_W]};
    wire signed [  LIMB_W:0] b2 = {{(3 * LIMB_W + 1 - B_W) {b[B_W-1]}}, b[B_W-1:2*LIMB_W]};

    // ------------------------------------------------------------------------
    // Stage 1, partial products
    // ------------------------------------------------------------------------
    reg signed  [PART_W-1:0] p00_reg;
    reg signed  [PART_W-1:0] p01_reg;
    reg signed  [PART_W-1:0] p02_reg;
    reg signed  [PART_W-1:0] p10_reg;
    reg signed  [PART_W-1:0] p11_reg;
    reg signed  [PART_W-1:0] p12_reg;
    reg signed  [PART_W-1:0] p20_reg;
    reg signed  [PART_W-1:0] p21_reg;
    reg signed  [PART_W-1:0] p22_reg;

    always @(posedge clk) begin
        p00_reg <= a0 * b0;
        p01_reg <= a0 * b1;
        p02_reg <= a0 * b2;
        p10_reg <= a1 * b0;
        p11_reg <= a1 * b1;
        p12_reg <= a1 * b2;
        p20_reg <= a2 * b0;
        p21_reg <= a2 * b1;
        p22_reg <= a2 * b2;
    end

    // ------------------------------------------------------------------------
    // Stage 2, sums of equal weight
    // ------------------------------------------------------------------------
    reg signed [PART_W-1:0] g0_reg;
    reg signed [  PART_W:0] g1_reg;
    reg signed [PART_W+1:0] g2_reg;
    reg signed [  PART_W:0] g3_reg;
    reg signed [PART_W-1:0] g4_reg;

    always @(posedge clk) begin
        g0_reg <= p00_reg;
        g1_reg <= {p01_reg[PART_W-1], p01_reg} + {p10_reg[PART_W-1], p10_reg};
        g2_reg <= {{2{p02_reg[PART_W-1]}}, p02_reg} + {{2{p11_reg[PART_W-1]}}, p11_reg} +
            {{2{p20_reg[PART_W-1]}}, p20_reg};
        g3_reg <= {p12_reg[PART_W-1], p12_reg} + {p21_reg[PART_W-1], p21_reg};
        g4_reg <= p22_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3, pairs of weights
    // ------------------------------------------------------------------------
    reg signed  [PRODUCT_W-1:0] h0_reg;
    reg signed  [PRODUCT_W-1:0] h1_reg;
    reg signed  [PRODUCT_W-1:0] h2_reg;

    wire signed [PRODUCT_W-1:0] g0_wide = {{(PRODUCT_W - PART_W) {g0_reg[PART_W-1]}}, g0_reg};
    wire signed [PRODUCT_W-1:0] g1_wide = {{(PRODUCT_W - 1 - PART_W) {g1_reg[PART_W]}}, g1_reg};
    wire signed [PRODUCT_W-1:0] g2_wide = {{(PRODUCT_W - 2 - PART_W) {g2_reg[PART_W+1]}}, g2_reg};
    wire signed [PRODUCT_W-1:0] g3_wide = {{(PRODUCT_W - 1 - PART_W) {g3_reg[PART_W]}}, g3_reg};
    wire signed [PRODUCT_W-1:0] g4_wide = {{(PRODUCT_W - PART_W) {g4_reg[PART_W-1]}}, g4_reg};

    always @(posedge clk) begin
        h0_reg <= g0_wide + (g1_wide <<< LIMB_W);
        h1_reg <= g2_wide + (g3_wide <<< LIMB_W);
        h2_reg <= g4_wide <<< (4 * LIMB_W);
    end

    // ------------------------------------------------------------------------
    // Stages 4 and 5, final sum
    // ------------------------------------------------------------------------
    reg signed [PRODUCT_W-1:0] t_reg;
    reg signed [PRODUCT_W-1:0] t2_reg;
    reg signed [PRODUCT_W-1:0] product_reg;

    always @(posedge clk) begin
        t_reg       <= h0_reg + (h1_reg <<< (2 * LIMB_W));
        t2_reg      <= h2_reg;
        product_reg <= t_reg + t2_reg;
    end

    assign product = product_reg;

endmodule
