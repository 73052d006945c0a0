// ============================================================================
// hld_eng_corr_stream.v : accumulator sample history and power bins
// ============================================================================

`include "hld_defs.vh"

// Tags are {last, first, accumulate, valid}. The history registers shift on
// every clock, so a pass must present its samples on consecutive clocks.
module hld_eng_corr_stream (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // one sample per clock
    input wire [`HLD_CORR_TAG_W-1:0] in_tag,
    input wire [      `HLD_IQ_W-1:0] in_u,
    input wire [2*`HLD_TARGET_W-1:0] in_z,

    // magnitude index for the highest bin
    output wire                       idx_valid,
    output wire [`HLD_LUT_ADDR_W-1:0] idx,

    // history, delay d of u at [32d+31:32d], R[idx(n-d)][p] at [17(8d+p)+16:17(8d+p)]
    output wire [                             `HLD_CORR_TAG_W-1:0] hist_tag,
    output wire [                   `HLD_HIST_DEPTH*`HLD_IQ_W-1:0] u_hist,
    output wire [`HLD_HIST_DEPTH*`HLD_RPOW_POWERS*`HLD_RPOW_W-1:0] r_hist,
    output wire [                             2*`HLD_TARGET_W-1:0] z_out
);

    localparam IQ_W = `HLD_IQ_W;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam Z_W = 2 * `HLD_TARGET_W;
    localparam TAG_W = `HLD_CORR_TAG_W;
    localparam POWERS = `HLD_RPOW_POWERS;
    localparam POWER_W = `HLD_BASIS_POWER_W;
    localparam R_W = `HLD_RPOW_W;
    localparam DEPTH = `HLD_HIST_DEPTH;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam MAG_W = 14;
    localparam SQ_W = 2 * SAMPLE_W - 1;
    localparam ROOT_STAGES = 3;
    localparam LINE_W = TAG_W + IQ_W + Z_W;

    // ------------------------------------------------------------------------
    // Squares
    // ------------------------------------------------------------------------
    wire signed [  SAMPLE_W-1:0] in_re = in_u[SAMPLE_W-1:0];
    wire signed [  SAMPLE_W-1:0] in_im = in_u[IQ_W-1:SAMPLE_W];
    wire signed [2*SAMPLE_W-1:0] sq_re_full = in_re * in_re;
    wire signed [2*SAMPLE_W-1:0] sq_im_full = in_im * in_im;

    reg         [        SQ_W:0] sq_re_reg;
    reg         [        SQ_W:0] sq_im_reg;
    reg         [     MAG_W-1:0] mag_reg;

    always @(posedge clk) begin
        sq_re_reg <= sq_re_full;
        sq_im_reg <= sq_im_full;
    end

    // ------------------------------------------------------------------------
    // Power sum
    // ------------------------------------------------------------------------
    // The power is shifted right by 18 before the root.
    // verilator lint_off UNUSEDSIGNAL
    wire [SQ_W:0] mag_sum = sq_re_reg + sq_im_reg;
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        mag_reg <= mag_sum[SQ_W:SQ_W-MAG_W+1];
    end

    // ------------------------------------------------------------------------
    // Magnitude index
    // ------------------------------------------------------------------------
    wire [BIN_W-1:0] root;

    hld_dpd_isqrt #(
        .IN_W(MAG_W)
    ) u_isqrt (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .en   (1'b1),
        .value(mag_reg),
        .root (root)
    );

    // ------------------------------------------------------------------------
    // Tag and data delay to the index
    // ------------------------------------------------------------------------
    // The delay lines are packed vectors. Yosys read them as memories when
    // they were arrays and left part of the data line undriven.
    localparam LINE_STAGES = 2 + ROOT_STAGES;
    localparam DATA_W = LINE_W - TAG_W;

    reg [ LINE_STAGES*TAG_W-1:0] tag_line_reg;
    reg [LINE_STAGES*DATA_W-1:0] data_line_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            tag_line_reg <= {(LINE_STAGES * TAG_W) {1'b0}};
        end else begin
            tag_line_reg <= {tag_line_reg[(LINE_STAGES-1)*TAG_W-1:0], in_tag};
        end
    end

    always @(posedge clk) begin
        data_line_reg <= {data_line_reg[(LINE_STAGES-1)*DATA_W-1:0], in_z, in_u};
    end

    wire [TAG_W-1:0] root_tag = tag_line_reg[(LINE_STAGES-1)*TAG_W+:TAG_W];
    wire [ IQ_W-1:0] root_u = data_line_reg[(LINE_STAGES-1)*DATA_W+:IQ_W];
    wire [  Z_W-1:0] root_z = data_line_reg[(LINE_STAGES-1)*DATA_W+IQ_W+:Z_W];

    assign idx_valid = root_tag[0];
    assign idx       = root;

    // ------------------------------------------------------------------------
    // Power bins of the newest sample
    // ------------------------------------------------------------------------
    wire [POWERS*R_W-1:0] r_now;

    genvar p;
    generate
        for (p = 0; p < POWERS; p = p + 1) begin : g_power
            hld_rpow_table u_rpow (
                .bin  (root),
                .power(p[POWER_W-1:0]),
                .value(r_now[R_W*p+:R_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // History
    // ------------------------------------------------------------------------
    reg [           TAG_W-1:0] hist_tag_reg;
    reg [      DEPTH*IQ_W-1:0] u_hist_reg;
    reg [DEPTH*POWERS*R_W-1:0] r_hist_reg;
    reg [             Z_W-1:0] z_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            hist_tag_reg <= {TAG_W{1'b0}};
        end else begin
            hist_tag_reg <= root_tag;
        end
    end

    always @(posedge clk) begin
        u_hist_reg <= {u_hist_reg[(DEPTH-1)*IQ_W-1:0], root_u};
        r_hist_reg <= {r_hist_reg[(DEPTH-1)*POWERS*R_W-1:0], r_now};
        z_reg      <= root_z;
    end

    assign hist_tag = hist_tag_reg;
    assign u_hist   = u_hist_reg;
    assign r_hist   = r_hist_reg;
    assign z_out    = z_reg;

endmodule
