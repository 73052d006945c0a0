// ============================================================================
// hld_eng_corr_target.v : fit target of the normal equations
// ============================================================================

`include "hld_defs.vh"

// One sample every cadence clocks (num_basis rounded up to even, at least 2),
// one basis term per clock. Reads are issued on phase 1 clocks only and z
// is written back over e(n) on phase 0 clocks, which leaves every phase 0
// clock to the pass on the transmit buffers.
module hld_eng_corr_target (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire start,
    // The engine interface names this port, so a lint run with this unit as
    // the top sees a C++ word.
    // verilator lint_off SYMRSVDWORD
    input  wire abort,
    // verilator lint_on SYMRSVDWORD
    input  wire phase,
    output wire busy,
    output wire done,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                             `HLD_MU_W-1:0] mu,
    input wire [                            `HLD_VEC_W-1:0] applied_vec,
    input wire [                       `HLD_LUT_ADDR_W-1:0] applied_bin,

    // buffer requests, same slot order as the capture buffers
    output wire                                      tx_rd,
    output wire                                      obs_rd,
    output wire                                      obs_wr,
    output wire                                      lane,
    output wire [               `HLD_BUF_ADDR_W-1:0] addr,
    output wire [               `HLD_BUF_DATA_W-1:0] wdata,
    // Only u of the transmit words and e of the observed words are read.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
    // verilator lint_on UNUSEDSIGNAL
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam CADENCE_W = NUM_BASIS_W + 1;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam BASIS_CFG_W = `HLD_BASIS_CFG_W;
    localparam TERM_SEL_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_ENG_TERM_CFG_W;
    localparam DELAY_W = `HLD_DPD_DELAY_W;
    localparam POWER_W = `HLD_BASIS_POWER_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam MU_W = `HLD_MU_W;
    localparam N_W = ADDR_W + 1;
    localparam [N_W-1:0] FIRST_N = 3;
    localparam [N_W-1:0] LAST_N = `HLD_ALIGN_LEN - 1;
    localparam E_W = 18;
    localparam Z_W = `HLD_TARGET_W;
    localparam COEF_W = `HLD_COEF_W;
    localparam SQ_W = 2 * SAMPLE_W - 1;
    localparam MAG_W = 14;
    localparam R_W = `HLD_RPOW_W;
    localparam PHI_W = SAMPLE_W;
    localparam PHI_PROD_W = SAMPLE_W + R_W + 1;
    localparam CPROD_W = COEF_W + PHI_W;
    localparam CSUM_W = CPROD_W + 1;
    localparam ACC_W = `HLD_ACC_W;
    localparam XA_SHIFT = 16;
    localparam XA_W = ACC_W - XA_SHIFT;
    localparam ROUND_SHIFT = 15;
    localparam MU_PROD_W = E_W + MU_W + 1;
    localparam TAG_W = 3;
    localparam FETCH_LAT = 3;
    localparam INDEX_LAT = 5;
    localparam [ACC_W-1:0] XA_HALF = 1 << (XA_SHIFT - 1);
    localparam [MU_PROD_W-1:0] MU_HALF = 1 << (ROUND_SHIFT - 1);
    localparam [PHI_PROD_W-1:0] PHI_HALF = 1 << (ROUND_SHIFT - 1);
    localparam [Z_W:0] Z_MAX = (1 << (Z_W - 1)) - 1;
    localparam [Z_W:0] Z_MIN = -(1 << (Z_W - 1));
    localparam [CADENCE_W-1:0] MIN_CADENCE = 2;

    // ------------------------------------------------------------------------
    // Cadence
    // ------------------------------------------------------------------------
    wire [NUM_BASIS_W-1:0] cadence_odd = {num_basis[NUM_BASIS_W-1:1], 1'b0} +
        {{(NUM_BASIS_W - 2) {1'b0}}, num_basis[0], 1'b0};
    wire [CADENCE_W-1:0] cadence = (num_basis < MIN_CADENCE[NUM_BASIS_W-1:0]) ? MIN_CADENCE :
        {1'b0, cadence_odd};
    wire [NUM_BASIS_W-1:0] last_j = num_basis - 1'b1;

    reg run_reg;
    reg done_reg;
    reg aligned_reg;
    reg [CADENCE_W-1:0] tick_reg;
    reg [N_W-1:0] fetch_n_reg;
    reg fetching_reg;

    wire fetch = run_reg && fetching_reg && aligned_reg && (tick_reg == {CADENCE_W{1'b0}});

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            run_reg      <= 1'b0;
            aligned_reg  <= 1'b0;
            tick_reg     <= {CADENCE_W{1'b0}};
            fetch_n_reg  <= {N_W{1'b0}};
            fetching_reg <= 1'b0;
        end else if (start) begin
            run_reg      <= 1'b1;
            aligned_reg  <= 1'b0;
            tick_reg     <= {CADENCE_W{1'b0}};
            fetch_n_reg  <= {N_W{1'b0}};
            fetching_reg <= 1'b1;
        end else if (run_reg) begin
            if (!aligned_reg) begin
                aligned_reg <= !phase;
            end else begin
                tick_reg <= (tick_reg == cadence - 1'b1) ? {CADENCE_W{1'b0}} : tick_reg + 1'b1;
            end
            if (fetch) begin
                fetch_n_reg <= fetch_n_reg + {{(N_W - 1) {1'b0}}, 1'b1};
                if (fetch_n_reg == LAST_N) begin
                    fetching_reg <= 1'b0;
                end
            end
            if (done_reg) begin
                run_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Fetch tags, the data returns three clocks after the request
    // ------------------------------------------------------------------------
    reg     [FETCH_LAT-1:0] fetch_tag_reg;
    reg     [      N_W-1:0] fetch_line_reg[0:FETCH_LAT-1];
    integer                 stage;
    integer                 line_stage;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            fetch_tag_reg <= {FETCH_LAT{1'b0}};
        end else begin
            fetch_tag_reg <= {fetch_tag_reg[FETCH_LAT-2:0], fetch};
        end
    end

    always @(posedge clk) begin
        fetch_line_reg[0] <= fetch_n_reg;
        for (stage = 1; stage < FETCH_LAT; stage = stage + 1) begin
            fetch_line_reg[stage] <= fetch_line_reg[stage-1];
        end
    end

    wire data_valid = fetch_tag_reg[FETCH_LAT-1];
    wire [N_W-1:0] data_n = fetch_line_reg[FETCH_LAT-1];
    wire [IQ_W-1:0] data_u = data_n[0] ? buf_rdata[DATA_W+IQ_W-1:DATA_W] : buf_rdata[IQ_W-1:0];
    wire [2*E_W-1:0] data_e = data_n[0] ? buf_rdata[3*DATA_W+2*E_W-1:3*DATA_W]
                                        : buf_rdata[2*DATA_W+2*E_W-1:2*DATA_W];

    // ------------------------------------------------------------------------
    // Sample registers
    // ------------------------------------------------------------------------
    reg s_valid_reg;
    reg [N_W-1:0] s_n_reg;
    reg [IQ_W-1:0] s_u_reg;
    reg [2*E_W-1:0] s_e_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            s_valid_reg <= 1'b0;
        end else begin
            s_valid_reg <= data_valid;
        end
    end

    always @(posedge clk) begin
        if (data_valid) begin
            s_n_reg <= data_n;
            s_u_reg <= data_u;
            s_e_reg <= data_e;
        end
    end

    // ------------------------------------------------------------------------
    // Squares and step term
    // ------------------------------------------------------------------------
    wire signed [  SAMPLE_W-1:0] s_re = s_u_reg[SAMPLE_W-1:0];
    wire signed [  SAMPLE_W-1:0] s_im = s_u_reg[IQ_W-1:SAMPLE_W];
    wire signed [2*SAMPLE_W-1:0] sq_re_full = s_re * s_re;
    wire signed [2*SAMPLE_W-1:0] sq_im_full = s_im * s_im;
    wire signed [       E_W-1:0] e_re = s_e_reg[E_W-1:0];
    wire signed [       E_W-1:0] e_im = s_e_reg[2*E_W-1:E_W];
    wire signed [        MU_W:0] mu_value = {1'b0, mu};

    reg         [        SQ_W:0] sq_re_reg;
    reg         [        SQ_W:0] sq_im_reg;
    reg signed  [ MU_PROD_W-1:0] mu_re_reg;
    reg signed  [ MU_PROD_W-1:0] mu_im_reg;

    always @(posedge clk) begin
        sq_re_reg <= sq_re_full;
        sq_im_reg <= sq_im_full;
        mu_re_reg <= mu_value * e_re;
        mu_im_reg <= mu_value * e_im;
    end

    // ------------------------------------------------------------------------
    // Power sum and rounded step term
    // ------------------------------------------------------------------------
    // The power is shifted right by 18 before the root.
    // verilator lint_off UNUSEDSIGNAL
    wire [       SQ_W:0] mag_sum = sq_re_reg + sq_im_reg;
    // verilator lint_on UNUSEDSIGNAL
    // Only bits 33:15 of the rounded step term carry the result.
    // verilator lint_off UNUSEDSIGNAL
    wire [MU_PROD_W-1:0] mu_re_round = mu_re_reg + MU_HALF;
    wire [MU_PROD_W-1:0] mu_im_round = mu_im_reg + MU_HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg  [    MAG_W-1:0] mag_reg;
    reg  [    2*Z_W-1:0] step_reg;

    always @(posedge clk) begin
        mag_reg <= mag_sum[SQ_W:SQ_W-MAG_W+1];
        step_reg <= {
            mu_im_round[Z_W+ROUND_SHIFT-1:ROUND_SHIFT], mu_re_round[Z_W+ROUND_SHIFT-1:ROUND_SHIFT]
        };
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
    // Delay to the index
    // ------------------------------------------------------------------------
    reg [INDEX_LAT-1:0] idx_tag_reg;
    reg [ IQ_W+N_W-1:0] idx_line_reg [0:INDEX_LAT-1];
    reg [    2*Z_W-1:0] step_line_reg[0:INDEX_LAT-3];

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            idx_tag_reg <= {INDEX_LAT{1'b0}};
        end else begin
            idx_tag_reg <= {idx_tag_reg[INDEX_LAT-2:0], s_valid_reg};
        end
    end

    always @(posedge clk) begin
        idx_line_reg[0] <= {s_n_reg, s_u_reg};
        for (line_stage = 1; line_stage < INDEX_LAT; line_stage = line_stage + 1) begin
            idx_line_reg[line_stage] <= idx_line_reg[line_stage-1];
        end
        step_line_reg[0] <= step_reg;
        for (line_stage = 1; line_stage < INDEX_LAT - 2; line_stage = line_stage + 1) begin
            step_line_reg[line_stage] <= step_line_reg[line_stage-1];
        end
    end

    wire              hist_load = idx_tag_reg[INDEX_LAT-1];
    wire [   N_W-1:0] hist_n = idx_line_reg[INDEX_LAT-1][IQ_W+N_W-1:IQ_W];
    wire [  IQ_W-1:0] hist_u = idx_line_reg[INDEX_LAT-1][IQ_W-1:0];
    wire [ BIN_W-1:0] hist_idx = (root > applied_bin) ? applied_bin : root;

    // ------------------------------------------------------------------------
    // History of u, the clamped index and the step term
    // ------------------------------------------------------------------------
    reg  [4*IQ_W-1:0] u_hist_reg;
    reg  [   4*6-1:0] idx_hist_reg;
    reg  [ 2*Z_W-1:0] step_hist_reg;

    always @(posedge clk) begin
        if (hist_load) begin
            u_hist_reg    <= {u_hist_reg[3*IQ_W-1:0], hist_u};
            idx_hist_reg  <= {idx_hist_reg[3*6-1:0], hist_idx};
            step_hist_reg <= step_line_reg[INDEX_LAT-3];
        end
    end

    // ------------------------------------------------------------------------
    // Basis loop, one term per clock from the history load on
    // ------------------------------------------------------------------------
    reg loop_reg;
    reg [NUM_BASIS_W-1:0] j_reg;

    wire loop_start = hist_load && (hist_n >= FIRST_N) && (num_basis != {NUM_BASIS_W{1'b0}});
    wire loop_issue = loop_start || loop_reg;
    wire [NUM_BASIS_W-1:0] j_now = loop_start ? {NUM_BASIS_W{1'b0}} : j_reg;
    wire loop_last = loop_issue && (j_now == last_j);

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            loop_reg <= 1'b0;
            j_reg    <= {NUM_BASIS_W{1'b0}};
        end else begin
            loop_reg <= loop_issue && !loop_last;
            j_reg    <= j_now + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // T0: basis decode
    // ------------------------------------------------------------------------
    wire [BASIS_CFG_W-1:0] basis_cfg = basis[BASIS_CFG_W*j_now[INDEX_W-1:0]+:BASIS_CFG_W];
    wire [ TERM_CFG_W-1:0] term_bits = term_cfg[TERM_CFG_W*basis_cfg[TERM_SEL_W-1:0]+:TERM_CFG_W];

    reg  [      TAG_W-1:0] t0_tag_reg;
    reg  [    DELAY_W-1:0] t0_sig_reg;
    reg  [    DELAY_W-1:0] t0_env_reg;
    reg  [    POWER_W-1:0] t0_power_reg;
    reg  [   2*COEF_W-1:0] t0_coef_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t0_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t0_tag_reg <= {loop_last, j_now == {NUM_BASIS_W{1'b0}}, loop_issue};
        end
    end

    always @(posedge clk) begin
        t0_sig_reg   <= term_bits[DELAY_W-1:0];
        t0_env_reg   <= term_bits[TERM_CFG_W-1:DELAY_W];
        t0_power_reg <= basis_cfg[BASIS_CFG_W-1:TERM_SEL_W];
        t0_coef_reg  <= applied_vec[2*COEF_W*j_now[INDEX_W-1:0]+:2*COEF_W];
    end

    // ------------------------------------------------------------------------
    // T1: operand select and power bin
    // ------------------------------------------------------------------------
    wire [R_W-1:0] r_value;

    hld_rpow_table u_rpow (
        .bin  (idx_hist_reg[6*t0_env_reg+:6]),
        .power(t0_power_reg),
        .value(r_value)
    );

    reg [   TAG_W-1:0] t1_tag_reg;
    reg [    IQ_W-1:0] t1_u_reg;
    reg [     R_W-1:0] t1_r_reg;
    reg [2*COEF_W-1:0] t1_coef_reg;
    reg [   2*Z_W-1:0] t1_step_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t1_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t1_tag_reg <= t0_tag_reg;
        end
    end

    always @(posedge clk) begin
        t1_u_reg    <= u_hist_reg[IQ_W*t0_sig_reg+:IQ_W];
        t1_r_reg    <= r_value;
        t1_coef_reg <= t0_coef_reg;
        t1_step_reg <= step_hist_reg;
    end

    // ------------------------------------------------------------------------
    // T2: phiF products
    // ------------------------------------------------------------------------
    wire signed [  SAMPLE_W-1:0] t1_re = t1_u_reg[SAMPLE_W-1:0];
    wire signed [  SAMPLE_W-1:0] t1_im = t1_u_reg[IQ_W-1:SAMPLE_W];
    wire signed [         R_W:0] t1_r = {1'b0, t1_r_reg};

    reg         [     TAG_W-1:0] t2_tag_reg;
    reg signed  [PHI_PROD_W-1:0] t2_re_reg;
    reg signed  [PHI_PROD_W-1:0] t2_im_reg;
    reg         [  2*COEF_W-1:0] t2_coef_reg;
    reg         [     2*Z_W-1:0] t2_step_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t2_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t2_tag_reg <= t1_tag_reg;
        end
    end

    always @(posedge clk) begin
        t2_re_reg   <= t1_re * t1_r;
        t2_im_reg   <= t1_im * t1_r;
        t2_coef_reg <= t1_coef_reg;
        t2_step_reg <= t1_step_reg;
    end

    // ------------------------------------------------------------------------
    // T3: phiF rounding
    // ------------------------------------------------------------------------
    // Only bits 30:15 of the rounded products carry phiF.
    // verilator lint_off UNUSEDSIGNAL
    wire [PHI_PROD_W-1:0] t2_re_round = t2_re_reg + PHI_HALF;
    wire [PHI_PROD_W-1:0] t2_im_round = t2_im_reg + PHI_HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg  [     TAG_W-1:0] t3_tag_reg;
    reg  [   2*PHI_W-1:0] t3_phi_reg;
    reg  [  2*COEF_W-1:0] t3_coef_reg;
    reg  [     2*Z_W-1:0] t3_step_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t3_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t3_tag_reg <= t2_tag_reg;
        end
    end

    always @(posedge clk) begin
        t3_phi_reg <= {
            t2_im_round[PHI_W+ROUND_SHIFT-1:ROUND_SHIFT],
            t2_re_round[PHI_W+ROUND_SHIFT-1:ROUND_SHIFT]
        };
        t3_coef_reg <= t2_coef_reg;
        t3_step_reg <= t2_step_reg;
    end

    // ------------------------------------------------------------------------
    // T4: coefficient partial products
    // ------------------------------------------------------------------------
    wire signed [ COEF_W-1:0] c_re = t3_coef_reg[COEF_W-1:0];
    wire signed [ COEF_W-1:0] c_im = t3_coef_reg[2*COEF_W-1:COEF_W];
    wire signed [  PHI_W-1:0] f_re = t3_phi_reg[PHI_W-1:0];
    wire signed [  PHI_W-1:0] f_im = t3_phi_reg[2*PHI_W-1:PHI_W];

    reg         [  TAG_W-1:0] t4_tag_reg;
    reg signed  [CPROD_W-1:0] t4_rr_reg;
    reg signed  [CPROD_W-1:0] t4_ii_reg;
    reg signed  [CPROD_W-1:0] t4_ri_reg;
    reg signed  [CPROD_W-1:0] t4_ir_reg;
    reg         [  2*Z_W-1:0] t4_step_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t4_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t4_tag_reg <= t3_tag_reg;
        end
    end

    always @(posedge clk) begin
        t4_rr_reg   <= c_re * f_re;
        t4_ii_reg   <= c_im * f_im;
        t4_ri_reg   <= c_re * f_im;
        t4_ir_reg   <= c_im * f_re;
        t4_step_reg <= t3_step_reg;
    end

    // ------------------------------------------------------------------------
    // T5: complex product
    // ------------------------------------------------------------------------
    reg        [ TAG_W-1:0] t5_tag_reg;
    reg signed [CSUM_W-1:0] t5_re_reg;
    reg signed [CSUM_W-1:0] t5_im_reg;
    reg        [ 2*Z_W-1:0] t5_step_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t5_tag_reg <= {TAG_W{1'b0}};
        end else begin
            t5_tag_reg <= t4_tag_reg;
        end
    end

    always @(posedge clk) begin
        t5_re_reg   <= {t4_rr_reg[CPROD_W-1], t4_rr_reg} - {t4_ii_reg[CPROD_W-1], t4_ii_reg};
        t5_im_reg   <= {t4_ri_reg[CPROD_W-1], t4_ri_reg} + {t4_ir_reg[CPROD_W-1], t4_ir_reg};
        t5_step_reg <= t4_step_reg;
    end

    // ------------------------------------------------------------------------
    // T6: sum over the basis
    // ------------------------------------------------------------------------
    reg                     t6_last_reg;
    reg signed  [ACC_W-1:0] acc_re_reg;
    reg signed  [ACC_W-1:0] acc_im_reg;
    reg         [2*Z_W-1:0] t6_step_reg;

    wire signed [ACC_W-1:0] base_re = t5_tag_reg[1] ? {ACC_W{1'b0}} : acc_re_reg;
    wire signed [ACC_W-1:0] base_im = t5_tag_reg[1] ? {ACC_W{1'b0}} : acc_im_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t6_last_reg <= 1'b0;
        end else begin
            t6_last_reg <= t5_tag_reg[0] && t5_tag_reg[2];
        end
    end

    always @(posedge clk) begin
        if (t5_tag_reg[0]) begin
            acc_re_reg <= base_re + {{(ACC_W - CSUM_W) {t5_re_reg[CSUM_W-1]}}, t5_re_reg};
            acc_im_reg <= base_im + {{(ACC_W - CSUM_W) {t5_im_reg[CSUM_W-1]}}, t5_im_reg};
        end
        t6_step_reg <= t5_step_reg;
    end

    // ------------------------------------------------------------------------
    // T7: applied output xa
    // ------------------------------------------------------------------------
    // Only bits 47:16 of the rounded sums carry xa.
    // verilator lint_off UNUSEDSIGNAL
    wire       [ACC_W-1:0] xa_re_round = acc_re_reg + XA_HALF;
    wire       [ACC_W-1:0] xa_im_round = acc_im_reg + XA_HALF;
    // verilator lint_on UNUSEDSIGNAL

    reg                    t7_valid_reg;
    reg signed [ XA_W-1:0] xa_re_reg;
    reg signed [ XA_W-1:0] xa_im_reg;
    reg signed [  Z_W-1:0] step_re_reg;
    reg signed [  Z_W-1:0] step_im_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || abort) begin
            t7_valid_reg <= 1'b0;
        end else begin
            t7_valid_reg <= t6_last_reg;
        end
    end

    always @(posedge clk) begin
        xa_re_reg   <= xa_re_round[ACC_W-1:XA_SHIFT];
        xa_im_reg   <= xa_im_round[ACC_W-1:XA_SHIFT];
        step_re_reg <= t6_step_reg[Z_W-1:0];
        step_im_reg <= t6_step_reg[2*Z_W-1:Z_W];
    end

    // ------------------------------------------------------------------------
    // T8: target
    // ------------------------------------------------------------------------
    wire signed [XA_W:0] diff_re = {xa_re_reg[XA_W-1], xa_re_reg}
                                 - {{(XA_W - Z_W + 1) {step_re_reg[Z_W-1]}}, step_re_reg};
    wire signed [XA_W:0] diff_im = {xa_im_reg[XA_W-1], xa_im_reg}
                                 - {{(XA_W - Z_W + 1) {step_im_reg[Z_W-1]}}, step_im_reg};

    function [Z_W-1:0] sat19;
        input signed [XA_W:0] value;
        begin
            if (value > $signed({{(XA_W - Z_W) {1'b0}}, Z_MAX})) begin
                sat19 = Z_MAX[Z_W-1:0];
            end else if (value < $signed({{(XA_W - Z_W) {1'b1}}, Z_MIN})) begin
                sat19 = Z_MIN[Z_W-1:0];
            end else begin
                sat19 = value[Z_W-1:0];
            end
        end
    endfunction

    reg              z_valid_reg;
    reg  [2*Z_W-1:0] z_reg;
    reg  [  N_W-1:0] z_n_reg;

    wire             z_write = z_valid_reg && !phase;

    always @(posedge clk) begin
        if (!rst_n || clear || abort || start) begin
            z_valid_reg <= 1'b0;
            z_n_reg     <= FIRST_N;
            done_reg    <= 1'b0;
        end else begin
            done_reg <= z_write && (z_n_reg == LAST_N);
            if (t7_valid_reg) begin
                z_valid_reg <= 1'b1;
            end else if (z_write) begin
                z_valid_reg <= 1'b0;
            end
            if (z_write) begin
                z_n_reg <= z_n_reg + {{(N_W - 1) {1'b0}}, 1'b1};
            end
        end
    end

    always @(posedge clk) begin
        if (t7_valid_reg) begin
            z_reg <= {sat19(diff_im), sat19(diff_re)};
        end
    end

    // ------------------------------------------------------------------------
    // Buffer requests
    // ------------------------------------------------------------------------
    assign tx_rd  = fetch;
    assign obs_rd = fetch;
    assign obs_wr = z_write;
    assign lane   = z_write ? z_n_reg[0] : fetch_n_reg[0];
    assign addr   = z_write ? z_n_reg[ADDR_W:1] : fetch_n_reg[ADDR_W:1];
    assign wdata  = {1'b0, z_reg};
    assign busy   = run_reg;
    assign done   = done_reg;

endmodule
