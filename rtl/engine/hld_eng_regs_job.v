// ============================================================================
// hld_eng_regs_job.v : engine configuration taken per job
// ============================================================================

`include "hld_defs.vh"

module hld_eng_regs_job (
    input wire clk,
    input wire rst_n,

    // clock 5 of the dispatch slot, one bit per path, and clock 0 of a slot
    input wire [`HLD_NUM_PATHS-1:0] take,
    input wire                      hand,

    // configuration registers
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                             `HLD_MU_W-1:0] mu,
    input wire [                         `HLD_LAMBDA_W-1:0] lambda,
    input wire [                       `HLD_CORR_MIN_W-1:0] corr_min,
    input wire [                     `HLD_NMSE_LIMIT_W-1:0] nmse_margin,
    input wire [                     `HLD_NMSE_LIMIT_W-1:0] nmse_ceiling,
    input wire [                    `HLD_FAULT_LIMIT_W-1:0] fault_limit,

    // job in its dispatch slot
    output wire [                      `HLD_NUM_BASIS_W-1:0] front_num_basis,
    output wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] front_basis,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] front_term_cfg,
    output wire [                             `HLD_MU_W-1:0] front_mu,
    output wire [                       `HLD_CORR_MIN_W-1:0] front_corr_min,
    output wire [                     `HLD_NMSE_LIMIT_W-1:0] front_nmse_margin,
    output wire [                     `HLD_NMSE_LIMIT_W-1:0] front_nmse_ceiling,

    // job in its solve slot
    output wire [                      `HLD_NUM_BASIS_W-1:0] back_num_basis,
    output wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] back_basis,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] back_term_cfg,
    output wire [                         `HLD_LAMBDA_W-1:0] back_lambda,

    // every path's current job, wherever it is
    output wire [`HLD_NUM_PATHS*`HLD_FAULT_LIMIT_W-1:0] job_fault_limit
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam BASIS_BUS_W = `HLD_MAX_BASIS * `HLD_BASIS_CFG_W;
    localparam TERM_BUS_W = `HLD_DPD_NUM_TERMS * `HLD_ENG_TERM_CFG_W;
    localparam MU_W = `HLD_MU_W;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam CORR_W = `HLD_CORR_MIN_W;
    localparam NMSE_LIMIT_W = `HLD_NMSE_LIMIT_W;
    localparam LIMIT_W = `HLD_FAULT_LIMIT_W;

    // ------------------------------------------------------------------------
    // Dispatch slot copy
    // ------------------------------------------------------------------------
    reg  [ NUM_BASIS_W-1:0] front_num_basis_reg;
    reg  [ BASIS_BUS_W-1:0] front_basis_reg;
    reg  [  TERM_BUS_W-1:0] front_term_reg;
    reg  [        MU_W-1:0] front_mu_reg;
    reg  [    LAMBDA_W-1:0] front_lambda_reg;
    reg  [      CORR_W-1:0] front_corr_min_reg;
    reg  [NMSE_LIMIT_W-1:0] front_margin_reg;
    reg  [NMSE_LIMIT_W-1:0] front_ceiling_reg;

    wire                    take_any;

    assign take_any = |take;

    always @(posedge clk) begin
        if (!rst_n) begin
            front_num_basis_reg <= {NUM_BASIS_W{1'b0}};
            front_basis_reg     <= {BASIS_BUS_W{1'b0}};
            front_term_reg      <= {TERM_BUS_W{1'b0}};
            front_mu_reg        <= {MU_W{1'b0}};
            front_lambda_reg    <= {LAMBDA_W{1'b0}};
            front_corr_min_reg  <= {CORR_W{1'b0}};
            front_margin_reg    <= {NMSE_LIMIT_W{1'b0}};
            front_ceiling_reg   <= {NMSE_LIMIT_W{1'b0}};
        end else if (take_any) begin
            front_num_basis_reg <= num_basis;
            front_basis_reg     <= basis;
            front_term_reg      <= term_cfg;
            front_mu_reg        <= mu;
            front_lambda_reg    <= lambda;
            front_corr_min_reg  <= corr_min;
            front_margin_reg    <= nmse_margin;
            front_ceiling_reg   <= nmse_ceiling;
        end
    end

    // ------------------------------------------------------------------------
    // Solve slot copy
    // ------------------------------------------------------------------------
    // Copied at every boundary, which also ends the solve slot of the previous
    // job. An aborted solve still drives registered strobes in clock 1, but
    // none of them is formed from the configuration by then.
    reg [NUM_BASIS_W-1:0] back_num_basis_reg;
    reg [BASIS_BUS_W-1:0] back_basis_reg;
    reg [ TERM_BUS_W-1:0] back_term_reg;
    reg [   LAMBDA_W-1:0] back_lambda_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            back_num_basis_reg <= {NUM_BASIS_W{1'b0}};
            back_basis_reg     <= {BASIS_BUS_W{1'b0}};
            back_term_reg      <= {TERM_BUS_W{1'b0}};
            back_lambda_reg    <= {LAMBDA_W{1'b0}};
        end else if (hand) begin
            back_num_basis_reg <= front_num_basis_reg;
            back_basis_reg     <= front_basis_reg;
            back_term_reg      <= front_term_reg;
            back_lambda_reg    <= front_lambda_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Fault limit of each path's job
    // ------------------------------------------------------------------------
    // A path has one job at a time, and a capture that drains past its slot
    // ends before the path's next dispatch, so one copy per path serves it.
    reg [NUM_PATHS*LIMIT_W-1:0] limit_reg;

    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_limit
            always @(posedge clk) begin
                if (!rst_n) begin
                    limit_reg[path*LIMIT_W+:LIMIT_W] <= {LIMIT_W{1'b0}};
                end else if (take[path]) begin
                    limit_reg[path*LIMIT_W+:LIMIT_W] <= fault_limit;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign front_num_basis    = front_num_basis_reg;
    assign front_basis        = front_basis_reg;
    assign front_term_cfg     = front_term_reg;
    assign front_mu           = front_mu_reg;
    assign front_corr_min     = front_corr_min_reg;
    assign front_nmse_margin  = front_margin_reg;
    assign front_nmse_ceiling = front_ceiling_reg;

    assign back_num_basis     = back_num_basis_reg;
    assign back_basis         = back_basis_reg;
    assign back_term_cfg      = back_term_reg;
    assign back_lambda        = back_lambda_reg;

    assign job_fault_limit    = limit_reg;

endmodule
