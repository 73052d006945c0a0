// ============================================================================
// hld_eng_corr.v : correlation accumulator and normal equations
// ============================================================================

`include "hld_defs.vh"

// NE entry data is {exponent[7:0], im[31:0], re[31:0]}. Read port a serves
// the solver and port b the register window. A read is held until its ack.
//
// The transmit buffers are read by the passes on phase 0 clocks and by the
// target unit on phase 1 clocks. Passes that hold B entries start only after
// every z(n) has been written over e(n).
module hld_eng_corr (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    // The engine interface names this port, so a lint run with this unit as
    // the top sees a C++ word.
    // verilator lint_off SYMRSVDWORD
    input  wire                       abort,
    // verilator lint_on SYMRSVDWORD
    output wire                       busy,
    output wire                       done,
    output wire [`HLD_LUT_ADDR_W-1:0] highest_bin,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input wire [                             `HLD_MU_W-1:0] mu,

    // applied set, basis j at [48j+47:48j] as {im, re}
    input wire [     `HLD_VEC_W-1:0] applied_vec,
    input wire [`HLD_LUT_ADDR_W-1:0] applied_bin,

    // normal equation reads
    input  wire                      ne_a_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_a_addr,
    output wire                      ne_a_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_a_data,
    input  wire                      ne_b_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_b_addr,
    output wire                      ne_b_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_b_data,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                `HLD_BUF_SLOTS-1:0] buf_en,
    output wire [                `HLD_BUF_SLOTS-1:0] buf_wr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam TERM_CFG_W = `HLD_ENG_TERM_CFG_W;
    localparam POWER_W = `HLD_BASIS_POWER_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam Z_W = `HLD_TARGET_W;
    localparam MACS = `HLD_CORR_MACS;
    localparam DELAY_W = `HLD_DPD_DELAY_W;
    localparam MAC_COUNT_W = `HLD_CORR_MAC_COUNT_W;
    localparam PASS_W = `HLD_CORR_PASS_W;
    localparam TAG_W = `HLD_CORR_TAG_W;
    localparam HIST_DEPTH = `HLD_HIST_DEPTH;
    localparam POWERS = `HLD_RPOW_POWERS;
    localparam R_W = `HLD_RPOW_W;
    localparam CFG_W = POWER_W + TERM_CFG_W;
    localparam ACC_W = 2 * `HLD_ACC_W;

    // ------------------------------------------------------------------------
    // Job control, pass data and buffer ports
    // ------------------------------------------------------------------------
    wire                   stop;
    // Only the bound checker reads these two.
    // verilator lint_off UNUSEDSIGNAL
    wire                   job_start;
    wire                   z_ready;
    // verilator lint_on UNUSEDSIGNAL
    wire                   phase;
    wire                   target_start;
    wire                   target_done;
    wire                   target_tx_rd;
    wire                   target_obs_rd;
    wire                   target_obs_wr;
    wire                   target_lane;
    wire [     ADDR_W-1:0] target_addr;
    wire [     DATA_W-1:0] target_wdata;
    wire                   store_start;
    wire                   store_cancel;
    wire [MAC_COUNT_W-1:0] store_count;
    wire [     PASS_W-1:0] store_pass;
    wire                   store_busy;
    wire [      TAG_W-1:0] stream_tag;
    wire [       IQ_W-1:0] stream_u;
    wire [      2*Z_W-1:0] stream_z;
    wire                   idx_valid;
    wire [      BIN_W-1:0] idx;
    wire [      TAG_W-1:0] hist_tag;
    wire [      2*Z_W-1:0] hist_z;
    wire [ MACS*CFG_W-1:0] cfg_left;
    wire [ MACS*CFG_W-1:0] cfg_right;
    wire [  MACS*IQ_W-1:0] right_phi;
    wire [ MACS*2*Z_W-1:0] mac_right;
    wire [       MACS-1:0] mac_acc_en;
    wire                   mac_acc_first;

    hld_eng_corr_control u_control (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .start        (start),
        .abort        (abort),
        .busy         (busy),
        .done         (done),
        .highest_bin  (highest_bin),
        .stop         (stop),
        .job_start    (job_start),
        .z_ready      (z_ready),
        .num_basis    (num_basis),
        .basis        (basis),
        .term_cfg     (term_cfg),
        .target_start (target_start),
        .phase        (phase),
        .target_done  (target_done),
        .target_tx_rd (target_tx_rd),
        .target_obs_rd(target_obs_rd),
        .target_obs_wr(target_obs_wr),
        .target_lane  (target_lane),
        .target_addr  (target_addr),
        .target_wdata (target_wdata),
        .store_start  (store_start),
        .store_cancel (store_cancel),
        .store_count  (store_count),
        .store_pass   (store_pass),
        .store_busy   (store_busy),
        .stream_tag   (stream_tag),
        .stream_u     (stream_u),
        .stream_z     (stream_z),
        .idx_valid    (idx_valid),
        .idx          (idx),
        .hist_tag     (hist_tag),
        .hist_z       (hist_z),
        .cfg_left     (cfg_left),
        .cfg_right    (cfg_right),
        .right_phi    (right_phi),
        .mac_right    (mac_right),
        .mac_acc_en   (mac_acc_en),
        .mac_acc_first(mac_acc_first),
        .buf_en       (buf_en),
        .buf_wr       (buf_wr),
        .buf_addr     (buf_addr),
        .buf_wdata    (buf_wdata),
        .buf_rdata    (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Sample history
    // ------------------------------------------------------------------------
    wire [      HIST_DEPTH*IQ_W-1:0] u_hist;
    wire [HIST_DEPTH*POWERS*R_W-1:0] r_hist;

    hld_eng_corr_stream u_stream (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (stop),
        .in_tag   (stream_tag),
        .in_u     (stream_u),
        .in_z     (stream_z),
        .idx_valid(idx_valid),
        .idx      (idx),
        .hist_tag (hist_tag),
        .u_hist   (u_hist),
        .r_hist   (r_hist),
        .z_out    (hist_z)
    );

    // ------------------------------------------------------------------------
    // Generators and multiply-accumulators
    // ------------------------------------------------------------------------
    wire [MACS*ACC_W-1:0] acc_bus;

    genvar q;
    generate
        for (q = 0; q < MACS; q = q + 1) begin : g_mac
            wire [CFG_W-1:0] left_cfg = cfg_left[CFG_W*q+:CFG_W];
            wire [CFG_W-1:0] right_cfg = cfg_right[CFG_W*q+:CFG_W];
            wire [ IQ_W-1:0] left_phi;

            hld_eng_corr_gen u_left (
                .clk      (clk),
                .sig_delay(left_cfg[DELAY_W-1:0]),
                .env_delay(left_cfg[TERM_CFG_W-1:DELAY_W]),
                .power    (left_cfg[CFG_W-1:TERM_CFG_W]),
                .u_hist   (u_hist),
                .r_hist   (r_hist),
                .phi      (left_phi)
            );

            hld_eng_corr_gen u_right (
                .clk      (clk),
                .sig_delay(right_cfg[DELAY_W-1:0]),
                .env_delay(right_cfg[TERM_CFG_W-1:DELAY_W]),
                .power    (right_cfg[CFG_W-1:TERM_CFG_W]),
                .u_hist   (u_hist),
                .r_hist   (r_hist),
                .phi      (right_phi[IQ_W*q+:IQ_W])
            );

            hld_eng_corr_mac u_mac (
                .clk      (clk),
                .rst_n    (rst_n),
                .clear    (stop),
                .acc_en   (mac_acc_en[q]),
                .acc_first(mac_acc_first),
                .left     (left_phi),
                .right    (mac_right[2*Z_W*q+:2*Z_W]),
                .acc      (acc_bus[ACC_W*q+:ACC_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Target unit
    // ------------------------------------------------------------------------
    // The target unit has its own done pulse, so its busy flag is not needed.
    // verilator lint_off UNUSEDSIGNAL
    wire target_busy;
    // verilator lint_on UNUSEDSIGNAL

    hld_eng_corr_target u_target (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .start      (target_start),
        .abort      (abort),
        .phase      (phase),
        .busy       (target_busy),
        .done       (target_done),
        .num_basis  (num_basis),
        .basis      (basis),
        .term_cfg   (term_cfg),
        .mu         (mu),
        .applied_vec(applied_vec),
        .applied_bin(applied_bin),
        .tx_rd      (target_tx_rd),
        .obs_rd     (target_obs_rd),
        .obs_wr     (target_obs_wr),
        .lane       (target_lane),
        .addr       (target_addr),
        .wdata      (target_wdata),
        .buf_rdata  (buf_rdata)
    );

    // ------------------------------------------------------------------------
    // Normal equation store
    // ------------------------------------------------------------------------
    hld_eng_corr_ne u_ne (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .store_cancel(store_cancel),
        .store_start (store_start),
        .store_count (store_count),
        .store_pass  (store_pass),
        .acc_bus     (acc_bus),
        .store_busy  (store_busy),
        .ne_a_req    (ne_a_req),
        .ne_a_addr   (ne_a_addr),
        .ne_a_ack    (ne_a_ack),
        .ne_a_data   (ne_a_data),
        .ne_b_req    (ne_b_req),
        .ne_b_addr   (ne_b_addr),
        .ne_b_ack    (ne_b_ack),
        .ne_b_data   (ne_b_data)
    );

endmodule
