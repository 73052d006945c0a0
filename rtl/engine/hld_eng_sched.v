// ============================================================================
// hld_eng_sched.v : slot scheduler, job control and health monitor
// ============================================================================

`include "hld_defs.vh"

// Vectors are flattened with basis j at [48j+47:48j] as {im[23:0], re[23:0]}.
module hld_eng_sched (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // configuration
    input wire [                 19:0] slot_len,
    input wire [                  5:0] num_basis,
    input wire [                  7:0] fault_limit,
    input wire [                 15:0] nmse_margin,
    input wire [                 15:0] nmse_ceiling,
    input wire [ `HLD_NUM_PATHS*2-1:0] mode_req,
    input wire [ `HLD_NUM_PATHS*8-1:0] period,
    input wire [ `HLD_NUM_PATHS*8-1:0] deadline,
    input wire [ `HLD_NUM_PATHS*8-1:0] phase,
    input wire [`HLD_NUM_PATHS*16-1:0] gain_ref,
    input wire [   `HLD_NUM_PATHS-1:0] quarantine_clear,

    // software access to the coefficient store, held until ack
    input  wire        store_req,
    input  wire        store_wr,
    input  wire [10:0] store_addr,
    input  wire [31:0] store_wdata,
    output wire        store_ack,
    output wire [31:0] store_rdata,

    // capture
    output wire                       cap_start,
    output wire [`HLD_PATH_SEL_W-1:0] cap_path,
    output wire                       cap_abort,
    input  wire                       cap_busy,
    input  wire                       cap_done,
    input  wire [ `HLD_OUTCOME_W-1:0] cap_result,
    input  wire [   `HLD_INDEX_W-1:0] cap_index,

    // alignment
    output wire                      align_start,
    output wire                      align_abort,
    output wire [              15:0] align_gain_ref,
    output wire                      align_gain_latch,
    input  wire                      align_busy,
    input  wire                      align_done,
    input  wire [`HLD_OUTCOME_W-1:0] align_result,
    input  wire [              15:0] align_gain_out,
    input  wire [   `HLD_NMSE_W-1:0] align_nmse,

    // accumulation
    output wire                       acc_start,
    output wire                       acc_abort,
    output wire [     `HLD_VEC_W-1:0] acc_vec,
    output wire [`HLD_LUT_ADDR_W-1:0] acc_bin,
    input  wire                       acc_busy,
    input  wire                       acc_done,
    input  wire [`HLD_LUT_ADDR_W-1:0] acc_highest_bin,

    // solve
    output wire                       sol_start,
    output wire                       sol_mode,
    output wire [`HLD_PATH_SEL_W-1:0] sol_path,
    output wire [`HLD_LUT_ADDR_W-1:0] sol_bin,
    output wire                       sol_abort,
    output wire [     `HLD_VEC_W-1:0] sol_vec,
    input  wire                       sol_busy,
    input  wire                       sol_done,
    input  wire [ `HLD_OUTCOME_W-1:0] sol_result,
    input  wire [`HLD_LUT_ADDR_W-1:0] sol_result_bin,
    input  wire                       sol_vector_valid,
    input  wire [                4:0] sol_vector_index,
    input  wire [  2*`HLD_COEF_W-1:0] sol_vector_data,

    // paths
    input  wire [`HLD_NUM_PATHS-1:0] ev_swap_done,
    input  wire [`HLD_NUM_PATHS-1:0] dpd_bank,
    output wire [`HLD_NUM_PATHS-1:0] arm_req,
    output wire [`HLD_NUM_PATHS-1:0] engine_owns,

    // status
    output wire [           `HLD_NUM_PATHS*2-1:0] mode,
    output wire [          `HLD_NUM_PATHS*16-1:0] job_status,
    output wire [           `HLD_NUM_PATHS*8-1:0] min_slack,
    output wire [ `HLD_NUM_PATHS*`HLD_NMSE_W-1:0] last_nmse,
    output wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] capture_index,
    output wire [             `HLD_NUM_PATHS-1:0] gain_ref_wr,
    output wire [                           15:0] gain_ref_wdata,
    output wire [                           15:0] eng_status,
    output wire [                           31:0] slot_index,

    // events, one clock each
    output wire [`HLD_NUM_PATHS-1:0] ev_fault,
    output wire [`HLD_NUM_PATHS-1:0] ev_miss,
    output wire [`HLD_NUM_PATHS-1:0] ev_complete,
    output wire [`HLD_NUM_PATHS-1:0] ev_quarantine
);

endmodule
