// ============================================================================
// hld_engine.v : shared adaptation engine
// ============================================================================

`include "hld_defs.vh"

module hld_engine (
    input wire clk,
    input wire rst_n,
    input wire engine_reset,

    // transmit taps and path state
    input wire [             `HLD_NUM_PATHS-1:0] tap_adv,
    input wire [             `HLD_NUM_PATHS-1:0] tap_real,
    input wire [ `HLD_NUM_PATHS*`HLD_BEAT_W-1:0] tap_data,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] tap_index,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_write_blocked,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_bank,
    input wire [             `HLD_NUM_PATHS-1:0] ev_swap_done,

    // software swap requests in, swap requests to the paths out
    input  wire [`HLD_NUM_PATHS-1:0] sw_swap_req,
    output wire [`HLD_NUM_PATHS-1:0] swap_hold,
    output wire [`HLD_NUM_PATHS-1:0] path_swap_req,

    // engine load ports, used by a path while engine_owns is set
    output wire [                 `HLD_NUM_PATHS-1:0] engine_owns,
    output wire [                 `HLD_NUM_PATHS-1:0] engine_owns_next,
    output wire [                 `HLD_NUM_PATHS-1:0] eng_term_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_term_sel,
    output wire [ `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] eng_term_wdata,
    output wire [                 `HLD_NUM_PATHS-1:0] eng_lut_wr,
    output wire [ `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] eng_lut_term,
    output wire [ `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] eng_lut_idx,
    output wire [`HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] eng_lut_wdata,

    // observation receiver
    input  wire                       s_axis_obs_tvalid,
    output wire                       s_axis_obs_tready,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // register bus
    input  wire                        reg_wr,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [`HLD_AXIL_DATA_W-1:0] reg_wr_data,
    output wire                        reg_wr_error,
    input  wire                        reg_rd,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_rd_addr,
    output wire                        reg_rd_valid,
    output wire [`HLD_AXIL_DATA_W-1:0] reg_rd_data,
    output wire                        reg_rd_error,

    // mode status and events
    output wire [`HLD_NUM_PATHS*2-1:0] mode_req,
    output wire [`HLD_NUM_PATHS*2-1:0] mode,
    output wire [  `HLD_NUM_PATHS-1:0] ev_job_fault,
    output wire [  `HLD_NUM_PATHS-1:0] ev_quarantine,
    output wire [  `HLD_NUM_PATHS-1:0] ev_deadline_miss
);


    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam PATH_SEL_W = `HLD_PATH_SEL_W;
    localparam OUTCOME_W = `HLD_OUTCOME_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam VEC_W = `HLD_VEC_W;
    localparam COEF_W = `HLD_COEF_W;
    localparam NE_ADDR_W = `HLD_NE_ADDR_W;
    localparam NE_DATA_W = `HLD_NE_DATA_W;
    localparam BASIS_BUS_W = `HLD_MAX_BASIS * `HLD_BASIS_CFG_W;
    localparam TERM_BUS_W = `HLD_DPD_NUM_TERMS * `HLD_ENG_TERM_CFG_W;
    localparam TERM_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_TERM_CFG_W;
    localparam LUT_ENTRY_W = `HLD_LUT_ENTRY_W;
    localparam BUF_ADDR_W = `HLD_BUF_ADDR_W;
    localparam BUF_DATA_W = `HLD_BUF_DATA_W;
    localparam DELAY_W = `HLD_DELAY_W;
    localparam NUM_SLOTS = 4;
    localparam SLOT_LEN_W = `HLD_SLOT_LEN_W;
    localparam SLOT_W = `HLD_SLOT_INDEX_W;
    localparam SETTLE_W = `HLD_SETTLE_W;
    localparam OFFSET_W = `HLD_OBS_OFFSET_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam BASIS_INDEX_W = `HLD_BASIS_INDEX_W;
    localparam MU_W = `HLD_MU_W;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam LIMIT_W = `HLD_FAULT_LIMIT_W;
    localparam NMSE_LIMIT_W = `HLD_NMSE_LIMIT_W;
    localparam POWER_W = `HLD_POWER_MIN_W;
    localparam SAT_W = `HLD_SAT_LIMIT_W;
    localparam CORR_W = `HLD_CORR_MIN_W;
    localparam SLOTS_W = `HLD_JOB_SLOTS_W;
    localparam GAIN_W = `HLD_GAIN_W;
    localparam STATUS_W = `HLD_JOB_STATUS_W;
    localparam SLACK_W = `HLD_SLACK_W;
    localparam ENG_STATUS_W = `HLD_ENG_STATUS_W;
    localparam STORE_ADDR_W = `HLD_STORE_ADDR_W;
    localparam REG_DATA_W = `HLD_REG_DATA_W;

    // ------------------------------------------------------------------------
    // Configuration and status
    // ------------------------------------------------------------------------
    wire [          SLOT_LEN_W-1:0] slot_len;
    wire [            SETTLE_W-1:0] settle;
    wire [            OFFSET_W-1:0] obs_offset;
    wire [             POWER_W-1:0] obs_power_min;
    wire [               SAT_W-1:0] sat_limit;
    wire [             POWER_W-1:0] tx_power_min;

    wire [           NUM_PATHS-1:0] job_take;
    wire                            job_hand;
    wire [         NUM_BASIS_W-1:0] front_num_basis;
    wire [         BASIS_BUS_W-1:0] front_basis;
    wire [          TERM_BUS_W-1:0] front_term_cfg;
    wire [                MU_W-1:0] front_mu;
    wire [              CORR_W-1:0] front_corr_min;
    wire [        NMSE_LIMIT_W-1:0] front_nmse_margin;
    wire [        NMSE_LIMIT_W-1:0] front_nmse_ceiling;
    wire [         NUM_BASIS_W-1:0] back_num_basis;
    wire [         BASIS_BUS_W-1:0] back_basis;
    wire [          TERM_BUS_W-1:0] back_term_cfg;
    wire [            LAMBDA_W-1:0] back_lambda;
    wire [   NUM_PATHS*LIMIT_W-1:0] job_fault_limit;
    wire [   NUM_PATHS*SLOTS_W-1:0] period;
    wire [   NUM_PATHS*SLOTS_W-1:0] deadline;
    wire [   NUM_PATHS*SLOTS_W-1:0] phase;
    wire [    NUM_PATHS*GAIN_W-1:0] gain_ref;
    wire [           NUM_PATHS-1:0] quarantine_clear;
    wire [           NUM_PATHS-1:0] gain_ref_wr;
    wire [              GAIN_W-1:0] gain_ref_wdata;

    wire [  NUM_PATHS*STATUS_W-1:0] job_status;
    wire [   NUM_PATHS*SLACK_W-1:0] min_slack;
    wire [    NUM_PATHS*NMSE_W-1:0] last_nmse;
    wire [   NUM_PATHS*INDEX_W-1:0] capture_index;
    wire [        ENG_STATUS_W-1:0] eng_status;
    wire [              SLOT_W-1:0] slot_index;
    wire [           NUM_PATHS-1:0] ev_fault;
    wire [           NUM_PATHS-1:0] ev_miss;
    wire [           NUM_PATHS-1:0] ev_complete;

    wire                            store_req;
    wire                            store_wr;
    wire [        STORE_ADDR_W-1:0] store_addr;
    wire [          REG_DATA_W-1:0] store_wdata;
    wire                            store_ack;
    wire [          REG_DATA_W-1:0] store_rdata;

    wire                            ne_a_req;
    wire [           NE_ADDR_W-1:0] ne_a_addr;
    wire                            ne_a_ack;
    wire [           NE_DATA_W-1:0] ne_a_data;
    wire                            ne_b_req;
    wire [           NE_ADDR_W-1:0] ne_b_addr;
    wire                            ne_b_ack;
    wire [           NE_DATA_W-1:0] ne_b_data;

    // ------------------------------------------------------------------------
    // Job handshakes
    // ------------------------------------------------------------------------
    wire                            cap_start;
    wire [          PATH_SEL_W-1:0] cap_path;
    wire                            cap_abort;
    wire                            cap_busy;
    wire                            cap_done;
    wire [           OUTCOME_W-1:0] cap_result;
    wire [             INDEX_W-1:0] cap_index;
    wire [           NUM_PATHS-1:0] holding;
    wire [          PATH_SEL_W-1:0] capture_path_sel;

    wire                            align_start;
    wire                            align_abort;
    wire [              GAIN_W-1:0] align_gain_ref;
    wire                            align_gain_latch;
    wire                            align_busy;
    wire                            align_done;
    wire [           OUTCOME_W-1:0] align_result;
    wire [              GAIN_W-1:0] align_gain_out;
    wire [              NMSE_W-1:0] align_nmse;
    wire [   NUM_PATHS*DELAY_W-1:0] held_delays;
    wire [           NUM_PATHS-1:0] held;

    wire                            acc_start;
    wire                            acc_abort;
    wire [               VEC_W-1:0] acc_vec;
    wire [               BIN_W-1:0] acc_bin;
    wire                            acc_busy;
    wire                            acc_done;
    wire [               BIN_W-1:0] acc_highest_bin;

    wire                            sol_start;
    wire                            sol_mode;
    wire [          PATH_SEL_W-1:0] sol_path;
    wire [               BIN_W-1:0] sol_bin;
    wire                            sol_abort;
    wire [               VEC_W-1:0] sol_vec;
    wire                            sol_busy;
    wire                            sol_done;
    wire [           OUTCOME_W-1:0] sol_result;
    wire [               BIN_W-1:0] sol_result_bin;
    wire                            sol_vector_valid;
    wire [       BASIS_INDEX_W-1:0] sol_vector_index;
    wire [            2*COEF_W-1:0] sol_vector_data;

    wire                            sol_write_blocked;
    wire                            sol_term_wr;
    wire [              TERM_W-1:0] sol_term_sel;
    wire [          TERM_CFG_W-1:0] sol_term_wdata;
    wire                            sol_lut_wr;
    wire [              TERM_W-1:0] sol_lut_term;
    wire [               BIN_W-1:0] sol_lut_idx;
    wire [         LUT_ENTRY_W-1:0] sol_lut_wdata;

    wire [           NUM_PATHS-1:0] arm_req;
    wire [           NUM_PATHS-1:0] swap_held;

    // ------------------------------------------------------------------------
    // Capture buffer ports
    // ------------------------------------------------------------------------
    wire [           NUM_SLOTS-1:0] cap_buf_en;
    wire [           NUM_SLOTS-1:0] cap_buf_wr;
    wire [NUM_SLOTS*BUF_ADDR_W-1:0] cap_buf_addr;
    wire [NUM_SLOTS*BUF_DATA_W-1:0] cap_buf_wdata;
    wire [           NUM_SLOTS-1:0] align_buf_en;
    wire [           NUM_SLOTS-1:0] align_buf_wr;
    wire [NUM_SLOTS*BUF_ADDR_W-1:0] align_buf_addr;
    wire [NUM_SLOTS*BUF_DATA_W-1:0] align_buf_wdata;
    wire [           NUM_SLOTS-1:0] acc_buf_en;
    wire [           NUM_SLOTS-1:0] acc_buf_wr;
    wire [NUM_SLOTS*BUF_ADDR_W-1:0] acc_buf_addr;
    wire [NUM_SLOTS*BUF_DATA_W-1:0] acc_buf_wdata;
    wire [NUM_SLOTS*BUF_DATA_W-1:0] buf_rdata;

    wire [           NUM_SLOTS-1:0] ram_en;
    wire [           NUM_SLOTS-1:0] ram_wr;
    wire [NUM_SLOTS*BUF_ADDR_W-1:0] ram_addr;
    wire [NUM_SLOTS*BUF_DATA_W-1:0] ram_wdata;

    // ------------------------------------------------------------------------
    // Buffer, load strobe and swap request control
    // ------------------------------------------------------------------------
    hld_engine_control u_control (
        .clk              (clk),
        .rst_n            (rst_n),
        .engine_reset     (engine_reset),
        .s_axis_obs_tready(s_axis_obs_tready),
        .capture_path_sel (capture_path_sel),
        .obs_path_sel     (obs_path_sel),
        .cap_busy         (cap_busy),
        .cap_buf_en       (cap_buf_en),
        .cap_buf_wr       (cap_buf_wr),
        .cap_buf_addr     (cap_buf_addr),
        .cap_buf_wdata    (cap_buf_wdata),
        .align_busy       (align_busy),
        .align_buf_en     (align_buf_en),
        .align_buf_wr     (align_buf_wr),
        .align_buf_addr   (align_buf_addr),
        .align_buf_wdata  (align_buf_wdata),
        .acc_busy         (acc_busy),
        .acc_buf_en       (acc_buf_en),
        .acc_buf_wr       (acc_buf_wr),
        .acc_buf_addr     (acc_buf_addr),
        .acc_buf_wdata    (acc_buf_wdata),
        .ram_en           (ram_en),
        .ram_wr           (ram_wr),
        .ram_addr         (ram_addr),
        .ram_wdata        (ram_wdata),
        .sol_path         (sol_path),
        .dpd_write_blocked(dpd_write_blocked),
        .sol_write_blocked(sol_write_blocked),
        .sol_term_wr      (sol_term_wr),
        .sol_lut_wr       (sol_lut_wr),
        .eng_term_wr      (eng_term_wr),
        .eng_lut_wr       (eng_lut_wr),
        .sw_swap_req      (sw_swap_req),
        .holding          (holding),
        .arm_req          (arm_req),
        .swap_held        (swap_held),
        .path_swap_req    (path_swap_req)
    );

    // ------------------------------------------------------------------------
    // Capture buffers
    // ------------------------------------------------------------------------
    genvar slot;
    generate
        for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_buf
            hld_ram_sp #(
                .ADDR_W(BUF_ADDR_W),
                .DATA_W(BUF_DATA_W)
            ) u_ram (
                .clk    (clk),
                .en     (ram_en[slot]),
                .wr_en  (ram_wr[slot]),
                .addr   (ram_addr[slot*BUF_ADDR_W+:BUF_ADDR_W]),
                .wr_data(ram_wdata[slot*BUF_DATA_W+:BUF_DATA_W]),
                .rd_data(buf_rdata[slot*BUF_DATA_W+:BUF_DATA_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Load data, swap hold and events
    // ------------------------------------------------------------------------
    assign eng_term_sel     = {NUM_PATHS{sol_term_sel}};
    assign eng_term_wdata   = {NUM_PATHS{sol_term_wdata}};
    assign eng_lut_term     = {NUM_PATHS{sol_lut_term}};
    assign eng_lut_idx      = {NUM_PATHS{sol_lut_idx}};
    assign eng_lut_wdata    = {NUM_PATHS{sol_lut_wdata}};

    assign swap_hold        = holding;
    assign ev_job_fault     = ev_fault;
    assign ev_deadline_miss = ev_miss;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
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
        .held_delays       (held_delays),
        .held              (held),
        .store_req         (store_req),
        .store_wr          (store_wr),
        .store_addr        (store_addr),
        .store_wdata       (store_wdata),
        .store_ack         (store_ack),
        .store_rdata       (store_rdata),
        .ne_req            (ne_b_req),
        .ne_addr           (ne_b_addr),
        .ne_ack            (ne_b_ack),
        .ne_data           (ne_b_data)
    );

    // ------------------------------------------------------------------------
    // Scheduler
    // ------------------------------------------------------------------------
    hld_eng_sched u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (engine_reset),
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

    // ------------------------------------------------------------------------
    // Capture
    // ------------------------------------------------------------------------
    hld_eng_capture u_capture (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (engine_reset),
        .start            (cap_start),
        .path             (cap_path),
        .abort            (cap_abort),
        .busy             (cap_busy),
        .done             (cap_done),
        .result           (cap_result),
        .capture_index    (cap_index),
        .holding          (holding),
        .settle           (settle),
        .obs_offset       (obs_offset),
        .tx_power_min     (tx_power_min),
        .obs_power_min    (obs_power_min),
        .sat_limit        (sat_limit),
        .tap_adv          (tap_adv),
        .tap_real         (tap_real),
        .tap_data         (tap_data),
        .tap_index        (tap_index),
        .swap_armed       (swap_armed),
        .s_axis_obs_tvalid(s_axis_obs_tvalid),
        .s_axis_obs_tdata (s_axis_obs_tdata),
        .obs_path_sel     (capture_path_sel),
        .buf_en           (cap_buf_en),
        .buf_wr           (cap_buf_wr),
        .buf_addr         (cap_buf_addr),
        .buf_wdata        (cap_buf_wdata),
        .buf_rdata        (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Alignment
    // ------------------------------------------------------------------------
    hld_eng_align u_align (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (engine_reset),
        .start           (align_start),
        .abort           (align_abort),
        .busy            (align_busy),
        .done            (align_done),
        .result          (align_result),
        .corr_min        (front_corr_min),
        .gain_ref        (align_gain_ref),
        .gain_latch      (align_gain_latch),
        .gain_out        (align_gain_out),
        .nmse            (align_nmse),
        .path            (cap_path),
        .mode            (mode),
        .quarantine_clear(quarantine_clear),
        .held_delays     (held_delays),
        .held            (held),
        .buf_en          (align_buf_en),
        .buf_wr          (align_buf_wr),
        .buf_addr        (align_buf_addr),
        .buf_wdata       (align_buf_wdata),
        .buf_rdata       (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Correlation accumulator
    // ------------------------------------------------------------------------
    hld_eng_corr u_corr (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (engine_reset),
        .start      (acc_start),
        .abort      (acc_abort),
        .busy       (acc_busy),
        .done       (acc_done),
        .highest_bin(acc_highest_bin),
        .num_basis  (front_num_basis),
        .basis      (front_basis),
        .term_cfg   (front_term_cfg),
        .mu         (front_mu),
        .applied_vec(acc_vec),
        .applied_bin(acc_bin),
        .ne_a_req   (ne_a_req),
        .ne_a_addr  (ne_a_addr),
        .ne_a_ack   (ne_a_ack),
        .ne_a_data  (ne_a_data),
        .ne_b_req   (ne_b_req),
        .ne_b_addr  (ne_b_addr),
        .ne_b_ack   (ne_b_ack),
        .ne_b_data  (ne_b_data),
        .buf_en     (acc_buf_en),
        .buf_wr     (acc_buf_wr),
        .buf_addr   (acc_buf_addr),
        .buf_wdata  (acc_buf_wdata),
        .buf_rdata  (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Solver
    // ------------------------------------------------------------------------
    hld_eng_solver u_solver (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (engine_reset),
        .start        (sol_start),
        .mode         (sol_mode),
        .path         (sol_path),
        .highest_bin  (sol_bin),
        .abort        (sol_abort),
        .busy         (sol_busy),
        .done         (sol_done),
        .result       (sol_result),
        .result_bin   (sol_result_bin),
        .num_basis    (back_num_basis),
        .basis        (back_basis),
        .term_cfg     (back_term_cfg),
        .lambda       (back_lambda),
        .vector_in    (sol_vec),
        .vector_valid (sol_vector_valid),
        .vector_index (sol_vector_index),
        .vector_data  (sol_vector_data),
        .ne_req       (ne_a_req),
        .ne_addr      (ne_a_addr),
        .ne_ack       (ne_a_ack),
        .ne_data      (ne_a_data),
        .write_blocked(sol_write_blocked),
        .term_wr      (sol_term_wr),
        .term_sel     (sol_term_sel),
        .term_wdata   (sol_term_wdata),
        .lut_wr       (sol_lut_wr),
        .lut_term     (sol_lut_term),
        .lut_idx      (sol_lut_idx),
        .lut_wdata    (sol_lut_wdata)
    );

endmodule
