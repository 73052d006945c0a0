// ============================================================================
// hld_sched_tb_top.v : engine registers and scheduler test top
// ============================================================================

`include "hld_defs.vh"

module hld_sched_tb_top (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // register bus
    input  wire        reg_wr,
    input  wire [15:0] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    output wire        reg_wr_error,
    input  wire        reg_rd,
    input  wire [15:0] reg_rd_addr,
    output wire        reg_rd_valid,
    output wire [31:0] reg_rd_data,
    output wire        reg_rd_error,

    // normal equation window
    output wire        ne_req,
    output wire [ 9:0] ne_addr,
    input  wire        ne_ack,
    input  wire [71:0] ne_data,

    // unit stubs
    output wire                       cap_start,
    output wire [`HLD_PATH_SEL_W-1:0] cap_path,
    output wire                       cap_abort,
    input  wire                       cap_busy,
    input  wire                       cap_done,
    input  wire [ `HLD_OUTCOME_W-1:0] cap_result,
    input  wire [   `HLD_INDEX_W-1:0] cap_index,
    output wire                       align_start,
    output wire                       align_abort,
    output wire [               15:0] align_gain_ref,
    output wire                       align_gain_latch,
    input  wire                       align_busy,
    input  wire                       align_done,
    input  wire [ `HLD_OUTCOME_W-1:0] align_result,
    input  wire [               15:0] align_gain_out,
    input  wire [    `HLD_NMSE_W-1:0] align_nmse,
    output wire                       acc_start,
    output wire                       acc_abort,
    output wire [     `HLD_VEC_W-1:0] acc_vec,
    output wire [`HLD_LUT_ADDR_W-1:0] acc_bin,
    input  wire                       acc_busy,
    input  wire                       acc_done,
    input  wire [`HLD_LUT_ADDR_W-1:0] acc_highest_bin,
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
    input  wire [  `HLD_NUM_PATHS-1:0] ev_swap_done,
    input  wire [  `HLD_NUM_PATHS-1:0] swap_armed,
    input  wire [  `HLD_NUM_PATHS-1:0] swap_held,
    input  wire [  `HLD_NUM_PATHS-1:0] dpd_bank,
    output wire [  `HLD_NUM_PATHS-1:0] arm_req,
    output wire [  `HLD_NUM_PATHS-1:0] engine_owns,
    output wire [  `HLD_NUM_PATHS-1:0] engine_owns_next,
    output wire [`HLD_NUM_PATHS*2-1:0] mode,
    output wire [`HLD_NUM_PATHS*2-1:0] mode_req,
    output wire [  `HLD_NUM_PATHS-1:0] ev_quarantine,
    output wire [  `HLD_NUM_PATHS-1:0] quarantine_clear,
    output wire [  `HLD_NUM_PATHS-1:0] ev_fault,
    output wire [  `HLD_NUM_PATHS-1:0] ev_miss,
    output wire [                31:0] slot_index,

    // basis count of the job in its solve slot
    output wire [                 5:0] back_num_basis
);

    localparam NUM_PATHS = `HLD_NUM_PATHS;

    wire [                                      19:0] slot_len;
    wire [                             NUM_PATHS-1:0] job_take;
    wire                                              job_hand;
    wire [                                       5:0] front_num_basis;
    wire [                           NUM_PATHS*8-1:0] job_fault_limit;
    wire [                                      15:0] front_nmse_margin;
    wire [                                      15:0] front_nmse_ceiling;
    wire [                           NUM_PATHS*8-1:0] period;
    wire [                           NUM_PATHS*8-1:0] deadline;
    wire [                           NUM_PATHS*8-1:0] phase;
    wire [                          NUM_PATHS*16-1:0] gain_ref;
    wire [                             NUM_PATHS-1:0] gain_ref_wr;
    wire [                                      15:0] gain_ref_wdata;
    wire [                          NUM_PATHS*16-1:0] job_status;
    wire [                           NUM_PATHS*8-1:0] min_slack;
    wire [                 NUM_PATHS*`HLD_NMSE_W-1:0] last_nmse;
    wire [                NUM_PATHS*`HLD_INDEX_W-1:0] capture_index;
    wire [                                      15:0] eng_status;
    wire [                             NUM_PATHS-1:0] ev_complete;
    wire                                              store_req;
    wire                                              store_wr;
    wire [                                      10:0] store_addr;
    wire [                                      31:0] store_wdata;
    wire                                              store_ack;
    wire [                                      31:0] store_rdata;

    // Settings used by the other units only
    /* verilator lint_off UNUSEDSIGNAL */
    wire [                                      11:0] settle;
    wire [                                      11:0] obs_offset;
    wire [                                      15:0] obs_power_min;
    wire [                                       9:0] sat_limit;
    wire [                                      15:0] tx_power_min;
    wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] front_basis;
    wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] front_term_cfg;
    wire [                                      15:0] front_mu;
    wire [                                      15:0] front_corr_min;
    wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] back_basis;
    wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] back_term_cfg;
    wire [                                      15:0] back_lambda;
    /* verilator lint_on UNUSEDSIGNAL */

    hld_eng_regs u_regs (
        .clk               (clk),
        .rst_n             (rst_n),
        .reg_wr            (reg_wr),
        .reg_wr_addr       (reg_wr_addr),
        .reg_wr_data       (reg_wr_data),
        .reg_wr_error      (reg_wr_error),
        .reg_rd            (reg_rd),
        .reg_rd_addr       (reg_rd_addr),
        .reg_rd_valid      (reg_rd_valid),
        .reg_rd_data       (reg_rd_data),
        .reg_rd_error      (reg_rd_error),
        .slot_len          (slot_len),
        .settle            (settle),
        .obs_offset        (obs_offset),
        .obs_power_min     (obs_power_min),
        .sat_limit         (sat_limit),
        .tx_power_min      (tx_power_min),
        .job_take          (job_take),
        .job_hand          (job_hand),
        .front_num_basis   (front_num_basis),
        .front_basis       (front_basis),
        .front_term_cfg    (front_term_cfg),
        .front_mu          (front_mu),
        .front_corr_min    (front_corr_min),
        .front_nmse_margin (front_nmse_margin),
        .front_nmse_ceiling(front_nmse_ceiling),
        .back_num_basis    (back_num_basis),
        .back_basis        (back_basis),
        .back_term_cfg     (back_term_cfg),
        .back_lambda       (back_lambda),
        .job_fault_limit   (job_fault_limit),
        .mode_req          (mode_req),
        .period            (period),
        .deadline          (deadline),
        .phase             (phase),
        .gain_ref          (gain_ref),
        .quarantine_clear  (quarantine_clear),
        .gain_ref_wr       (gain_ref_wr),
        .gain_ref_wdata    (gain_ref_wdata),
        .engine_owns_next  (engine_owns_next),
        .job_status        (job_status),
        .min_slack         (min_slack),
        .last_nmse         (last_nmse),
        .capture_index     (capture_index),
        .eng_status        (eng_status),
        .slot_index        (slot_index),
        .ev_fault          (ev_fault),
        .ev_miss           (ev_miss),
        .ev_complete       (ev_complete),
        .held_delays       ({(`HLD_NUM_PATHS * `HLD_DELAY_W) {1'b0}}),
        .held              ({`HLD_NUM_PATHS{1'b0}}),
        .store_req         (store_req),
        .store_wr          (store_wr),
        .store_addr        (store_addr),
        .store_wdata       (store_wdata),
        .store_ack         (store_ack),
        .store_rdata       (store_rdata),
        .ne_req            (ne_req),
        .ne_addr           (ne_addr),
        .ne_ack            (ne_ack),
        .ne_data           (ne_data)
    );

    hld_eng_sched u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .slot_len        (slot_len),
        .num_basis       (front_num_basis),
        .job_fault_limit (job_fault_limit),
        .nmse_margin     (front_nmse_margin),
        .nmse_ceiling    (front_nmse_ceiling),
        .mode_req        (mode_req),
        .period          (period),
        .deadline        (deadline),
        .phase           (phase),
        .gain_ref        (gain_ref),
        .quarantine_clear(quarantine_clear),
        .store_req       (store_req),
        .store_wr        (store_wr),
        .store_addr      (store_addr),
        .store_wdata     (store_wdata),
        .store_ack       (store_ack),
        .store_rdata     (store_rdata),
        .cap_start       (cap_start),
        .cap_path        (cap_path),
        .cap_abort       (cap_abort),
        .cap_busy        (cap_busy),
        .cap_done        (cap_done),
        .cap_result      (cap_result),
        .cap_index       (cap_index),
        .align_start     (align_start),
        .align_abort     (align_abort),
        .align_gain_ref  (align_gain_ref),
        .align_gain_latch(align_gain_latch),
        .align_busy      (align_busy),
        .align_done      (align_done),
        .align_result    (align_result),
        .align_gain_out  (align_gain_out),
        .align_nmse      (align_nmse),
        .acc_start       (acc_start),
        .acc_abort       (acc_abort),
        .acc_vec         (acc_vec),
        .acc_bin         (acc_bin),
        .acc_busy        (acc_busy),
        .acc_done        (acc_done),
        .acc_highest_bin (acc_highest_bin),
        .sol_start       (sol_start),
        .sol_mode        (sol_mode),
        .sol_path        (sol_path),
        .sol_bin         (sol_bin),
        .sol_abort       (sol_abort),
        .sol_vec         (sol_vec),
        .sol_busy        (sol_busy),
        .sol_done        (sol_done),
        .sol_result      (sol_result),
        .sol_result_bin  (sol_result_bin),
        .sol_vector_valid(sol_vector_valid),
        .sol_vector_index(sol_vector_index),
        .sol_vector_data (sol_vector_data),
        .ev_swap_done    (ev_swap_done),
        .swap_armed      (swap_armed),
        .swap_held       (swap_held),
        .dpd_bank        (dpd_bank),
        .arm_req         (arm_req),
        .engine_owns     (engine_owns),
        .engine_owns_next(engine_owns_next),
        .job_take        (job_take),
        .job_hand        (job_hand),
        .mode            (mode),
        .job_status      (job_status),
        .min_slack       (min_slack),
        .last_nmse       (last_nmse),
        .capture_index   (capture_index),
        .gain_ref_wr     (gain_ref_wr),
        .gain_ref_wdata  (gain_ref_wdata),
        .eng_status      (eng_status),
        .slot_index      (slot_index),
        .ev_fault        (ev_fault),
        .ev_miss         (ev_miss),
        .ev_complete     (ev_complete),
        .ev_quarantine   (ev_quarantine)
    );

endmodule
