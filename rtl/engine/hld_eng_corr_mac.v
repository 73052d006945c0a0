// ============================================================================
// hld_eng_corr_mac.v : conjugate complex multiply-accumulator
// ============================================================================

`include "hld_defs.vh"

// acc += conj(left) * right. The tags travel with the operands, and the first
// accumulated sample replaces the old sum.
module hld_eng_corr_mac (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                       acc_en,
    input wire                       acc_first,
    input wire [      `HLD_IQ_W-1:0] left,
    input wire [2*`HLD_TARGET_W-1:0] right,

    output wire [2*`HLD_ACC_W-1:0] acc
);

    localparam LEFT_W = `HLD_SAMPLE_W;
    localparam RIGHT_W = `HLD_TARGET_W;
    localparam PROD_W = LEFT_W + RIGHT_W;
    localparam SUM_W = PROD_W + 1;
    localparam ACC_W = `HLD_ACC_W;
    localparam LAT = 2;

    // ------------------------------------------------------------------------
    // Partial products
    // ------------------------------------------------------------------------
    wire signed [ LEFT_W-1:0] a_re = left[LEFT_W-1:0];
    wire signed [ LEFT_W-1:0] a_im = left[2*LEFT_W-1:LEFT_W];
    wire signed [RIGHT_W-1:0] b_re = right[RIGHT_W-1:0];
    wire signed [RIGHT_W-1:0] b_im = right[2*RIGHT_W-1:RIGHT_W];

    reg signed  [ PROD_W-1:0] rr_reg;
    reg signed  [ PROD_W-1:0] ii_reg;
    reg signed  [ PROD_W-1:0] ri_reg;
    reg signed  [ PROD_W-1:0] ir_reg;

    always @(posedge clk) begin
        rr_reg <= a_re * b_re;
        ii_reg <= a_im * b_im;
        ri_reg <= a_re * b_im;
        ir_reg <= a_im * b_re;
    end

    // ------------------------------------------------------------------------
    // Conjugate product
    // ------------------------------------------------------------------------
    reg signed [SUM_W-1:0] sum_re_reg;
    reg signed [SUM_W-1:0] sum_im_reg;

    always @(posedge clk) begin
        sum_re_reg <= {rr_reg[PROD_W-1], rr_reg} + {ii_reg[PROD_W-1], ii_reg};
        sum_im_reg <= {ri_reg[PROD_W-1], ri_reg} - {ir_reg[PROD_W-1], ir_reg};
    end

    // ------------------------------------------------------------------------
    // Tags
    // ------------------------------------------------------------------------
    reg [LAT-1:0] en_reg;
    reg [LAT-1:0] first_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            en_reg    <= {LAT{1'b0}};
            first_reg <= {LAT{1'b0}};
        end else begin
            en_reg    <= {en_reg[LAT-2:0], acc_en};
            first_reg <= {first_reg[LAT-2:0], acc_first};
        end
    end

    // ------------------------------------------------------------------------
    // Accumulators
    // ------------------------------------------------------------------------
    reg signed  [ACC_W-1:0] acc_re_reg;
    reg signed  [ACC_W-1:0] acc_im_reg;

    wire signed [ACC_W-1:0] base_re = first_reg[LAT-1] ? {ACC_W{1'b0}} : acc_re_reg;
    wire signed [ACC_W-1:0] base_im = first_reg[LAT-1] ? {ACC_W{1'b0}} : acc_im_reg;

    always @(posedge clk) begin
        if (en_reg[LAT-1]) begin
            acc_re_reg <= base_re + {{(ACC_W - SUM_W) {sum_re_reg[SUM_W-1]}}, sum_re_reg};
            acc_im_reg <= base_im + {{(ACC_W - SUM_W) {sum_im_reg[SUM_W-1]}}, sum_im_reg};
        end
    end

    assign acc = {acc_im_reg, acc_re_reg};

endmodule
