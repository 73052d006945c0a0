// ============================================================================
// hld_dfe_top.v : Headland-DFE four-path transmit front end
// ============================================================================

`include "hld_defs.vh"

module hld_dfe_top (
    input wire clk,
    input wire rst_n,

    // input streams, path p at slice p
    input  wire [          `HLD_NUM_PATHS-1:0] s_axis_tx_tvalid,
    output wire [          `HLD_NUM_PATHS-1:0] s_axis_tx_tready,
    input  wire [`HLD_NUM_PATHS*`HLD_IQ_W-1:0] s_axis_tx_tdata,

    // DAC streams
    output wire [            `HLD_NUM_PATHS-1:0] m_axis_dac_tvalid,
    input  wire [            `HLD_NUM_PATHS-1:0] m_axis_dac_tready,
    output wire [`HLD_NUM_PATHS*`HLD_BEAT_W-1:0] m_axis_dac_tdata,

    // observation receiver
    input  wire                       s_axis_obs_tvalid,
    output wire                       s_axis_obs_tready,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // AXI4-Lite
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`HLD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`HLD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    output wire irq
);

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam THRESH_W = `HLD_CFR_THRESH_W;
    localparam NUM_CAR = `HLD_NUM_CARRIERS;
    localparam CAR_FREQ_BUS_W = `HLD_NUM_CARRIERS * `HLD_CAR_FREQ_W;
    localparam CAR_WEIGHT_BUS_W = `HLD_NUM_CARRIERS * `HLD_CAR_WEIGHT_W;
    localparam CAR_PROTO_BUS_W = `HLD_NUM_CARRIERS * `HLD_PROTO_LEN * `HLD_PROTO_W;
    localparam BOUNDARY_W = `HLD_BOUNDARY_W;
    localparam TERM_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_TERM_CFG_W;
    localparam TERM_RDATA_W = `HLD_DPD_NUM_TERMS * `HLD_TERM_CFG_W;
    localparam LUT_ADDR_W = `HLD_LUT_ADDR_W;
    localparam LUT_ENTRY_W = `HLD_LUT_ENTRY_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam BEAT_W = `HLD_BEAT_W;
    localparam ADDR_W = `HLD_AXIL_ADDR_W;
    localparam DATA_W = `HLD_AXIL_DATA_W;

    // ------------------------------------------------------------------------
    // Register file to path buses
    // ------------------------------------------------------------------------
    wire                                  engine_reset;
    wire [                 NUM_PATHS-1:0] path_reset;
    wire [        NUM_PATHS*THRESH_W-1:0] cfr_thresh1;
    wire [        NUM_PATHS*THRESH_W-1:0] cfr_thresh2;
    wire [         NUM_PATHS*NUM_CAR-1:0] car_enable;
    wire [  NUM_PATHS*CAR_FREQ_BUS_W-1:0] car_freq;
    wire [NUM_PATHS*CAR_WEIGHT_BUS_W-1:0] car_weight;
    wire [ NUM_PATHS*CAR_PROTO_BUS_W-1:0] car_proto;
    wire [                 NUM_PATHS-1:0] cfr_commit;
    wire [                 NUM_PATHS-1:0] swap_req;
    wire [      NUM_PATHS*BOUNDARY_W-1:0] boundary_period;
    wire [      NUM_PATHS*BOUNDARY_W-1:0] boundary_offset;
    wire [                 NUM_PATHS-1:0] boundary_restart;
    wire [                 NUM_PATHS-1:0] dpd_term_wr;
    wire [          NUM_PATHS*TERM_W-1:0] dpd_term_sel;
    wire [      NUM_PATHS*TERM_CFG_W-1:0] dpd_term_wdata;
    wire [    NUM_PATHS*TERM_RDATA_W-1:0] dpd_term_rdata;
    wire [                 NUM_PATHS-1:0] dpd_lut_wr;
    wire [          NUM_PATHS*TERM_W-1:0] dpd_lut_term;
    wire [      NUM_PATHS*LUT_ADDR_W-1:0] dpd_lut_idx;
    wire [     NUM_PATHS*LUT_ENTRY_W-1:0] dpd_lut_wdata;

    wire [                 NUM_PATHS-1:0] commit_pending;
    wire [                 NUM_PATHS-1:0] cfr_bank;
    wire [                 NUM_PATHS-1:0] cfr_active;
    wire [                 NUM_PATHS-1:0] dpd_bank;
    wire [                 NUM_PATHS-1:0] dpd_valid;
    wire [                 NUM_PATHS-1:0] swap_armed;
    wire [                 NUM_PATHS-1:0] dpd_write_blocked;
    wire [         NUM_PATHS*INDEX_W-1:0] sample_index;
    wire [         NUM_PATHS*INDEX_W-1:0] swap_index;
    wire [         NUM_PATHS*INDEX_W-1:0] switch_index;

    wire [                 NUM_PATHS-1:0] ev_underflow;
    wire [                 NUM_PATHS-1:0] ev_pulse1;
    wire [                 NUM_PATHS-1:0] ev_clip1;
    wire [                 NUM_PATHS-1:0] ev_pulse2;
    wire [                 NUM_PATHS-1:0] ev_clip2;
    wire [                 NUM_PATHS-1:0] ev_swap_done;
    wire [                 NUM_PATHS-1:0] ev_cfr_switch;

    // ------------------------------------------------------------------------
    // Engine buses
    // ------------------------------------------------------------------------
    wire                                  eng_reg_wr;
    wire [                    ADDR_W-1:0] eng_reg_wr_addr;
    wire [                    DATA_W-1:0] eng_reg_wr_data;
    wire                                  eng_reg_wr_error;
    wire                                  eng_reg_rd;
    wire [                    ADDR_W-1:0] eng_reg_rd_addr;
    wire                                  eng_reg_rd_valid;
    wire [                    DATA_W-1:0] eng_reg_rd_data;
    wire                                  eng_reg_rd_error;
    wire [                 NUM_PATHS-1:0] engine_owns;
    wire [                 NUM_PATHS-1:0] engine_owns_next;
    wire [               NUM_PATHS*2-1:0] mode_req;
    wire [               NUM_PATHS*2-1:0] mode;
    wire [                 NUM_PATHS-1:0] ev_job_fault;
    wire [                 NUM_PATHS-1:0] ev_quarantine;
    wire [                 NUM_PATHS-1:0] ev_deadline_miss;

    wire [                 NUM_PATHS-1:0] tap_adv;
    wire [                 NUM_PATHS-1:0] tap_real;
    wire [          NUM_PATHS*BEAT_W-1:0] tap_data;
    wire [         NUM_PATHS*INDEX_W-1:0] tap_index;
    wire [                 NUM_PATHS-1:0] swap_hold;
    wire [                 NUM_PATHS-1:0] path_swap_req;

    wire [                 NUM_PATHS-1:0] eng_term_wr;
    wire [          NUM_PATHS*TERM_W-1:0] eng_term_sel;
    wire [      NUM_PATHS*TERM_CFG_W-1:0] eng_term_wdata;
    wire [                 NUM_PATHS-1:0] eng_lut_wr;
    wire [          NUM_PATHS*TERM_W-1:0] eng_lut_term;
    wire [      NUM_PATHS*LUT_ADDR_W-1:0] eng_lut_idx;
    wire [     NUM_PATHS*LUT_ENTRY_W-1:0] eng_lut_wdata;

    wire [                 NUM_PATHS-1:0] term_wr;
    wire [          NUM_PATHS*TERM_W-1:0] term_sel;
    wire [      NUM_PATHS*TERM_CFG_W-1:0] term_wdata;
    wire [                 NUM_PATHS-1:0] lut_wr;
    wire [          NUM_PATHS*TERM_W-1:0] lut_term;
    wire [      NUM_PATHS*LUT_ADDR_W-1:0] lut_idx;
    wire [     NUM_PATHS*LUT_ENTRY_W-1:0] lut_wdata;

    // ------------------------------------------------------------------------
    // Register file
    // ------------------------------------------------------------------------
    hld_regfile u_regfile (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awaddr    (s_axil_awaddr),
        .s_axil_awprot    (s_axil_awprot),
        .s_axil_awvalid   (s_axil_awvalid),
        .s_axil_awready   (s_axil_awready),
        .s_axil_wdata     (s_axil_wdata),
        .s_axil_wstrb     (s_axil_wstrb),
        .s_axil_wvalid    (s_axil_wvalid),
        .s_axil_wready    (s_axil_wready),
        .s_axil_bresp     (s_axil_bresp),
        .s_axil_bvalid    (s_axil_bvalid),
        .s_axil_bready    (s_axil_bready),
        .s_axil_araddr    (s_axil_araddr),
        .s_axil_arprot    (s_axil_arprot),
        .s_axil_arvalid   (s_axil_arvalid),
        .s_axil_arready   (s_axil_arready),
        .s_axil_rdata     (s_axil_rdata),
        .s_axil_rresp     (s_axil_rresp),
        .s_axil_rvalid    (s_axil_rvalid),
        .s_axil_rready    (s_axil_rready),
        .irq              (irq),
        .engine_reset     (engine_reset),
        .path_reset       (path_reset),
        .cfr_thresh1      (cfr_thresh1),
        .cfr_thresh2      (cfr_thresh2),
        .car_enable       (car_enable),
        .car_freq         (car_freq),
        .car_weight       (car_weight),
        .car_proto        (car_proto),
        .cfr_commit       (cfr_commit),
        .swap_req         (swap_req),
        .boundary_period  (boundary_period),
        .boundary_offset  (boundary_offset),
        .boundary_restart (boundary_restart),
        .dpd_term_wr      (dpd_term_wr),
        .dpd_term_sel     (dpd_term_sel),
        .dpd_term_wdata   (dpd_term_wdata),
        .dpd_term_rdata   (dpd_term_rdata),
        .dpd_lut_wr       (dpd_lut_wr),
        .dpd_lut_term     (dpd_lut_term),
        .dpd_lut_idx      (dpd_lut_idx),
        .dpd_lut_wdata    (dpd_lut_wdata),
        .commit_pending   (commit_pending),
        .cfr_bank         (cfr_bank),
        .cfr_active       (cfr_active),
        .dpd_bank         (dpd_bank),
        .dpd_valid        (dpd_valid),
        .swap_armed       (swap_armed),
        .swap_hold        (swap_hold),
        .dpd_write_blocked(dpd_write_blocked),
        .sample_index     (sample_index),
        .swap_index       (swap_index),
        .switch_index     (switch_index),
        .ev_underflow     (ev_underflow),
        .ev_pulse1        (ev_pulse1),
        .ev_clip1         (ev_clip1),
        .ev_pulse2        (ev_pulse2),
        .ev_clip2         (ev_clip2),
        .ev_swap_done     (ev_swap_done),
        .ev_cfr_switch    (ev_cfr_switch),
        .eng_reg_wr       (eng_reg_wr),
        .eng_reg_wr_addr  (eng_reg_wr_addr),
        .eng_reg_wr_data  (eng_reg_wr_data),
        .eng_reg_wr_error (eng_reg_wr_error),
        .eng_reg_rd       (eng_reg_rd),
        .eng_reg_rd_addr  (eng_reg_rd_addr),
        .eng_reg_rd_valid (eng_reg_rd_valid),
        .eng_reg_rd_data  (eng_reg_rd_data),
        .eng_reg_rd_error (eng_reg_rd_error),
        .engine_owns      (engine_owns),
        .engine_owns_next (engine_owns_next),
        .mode_req         (mode_req),
        .mode             (mode),
        .ev_job_fault     (ev_job_fault),
        .ev_quarantine    (ev_quarantine),
        .ev_deadline_miss (ev_deadline_miss)
    );

    // ------------------------------------------------------------------------
    // Inactive bank write owner
    // ------------------------------------------------------------------------
    hld_dfe_top_write_select u_write_select (
        .engine_owns   (engine_owns),
        .dpd_term_wr   (dpd_term_wr),
        .dpd_term_sel  (dpd_term_sel),
        .dpd_term_wdata(dpd_term_wdata),
        .dpd_lut_wr    (dpd_lut_wr),
        .dpd_lut_term  (dpd_lut_term),
        .dpd_lut_idx   (dpd_lut_idx),
        .dpd_lut_wdata (dpd_lut_wdata),
        .eng_term_wr   (eng_term_wr),
        .eng_term_sel  (eng_term_sel),
        .eng_term_wdata(eng_term_wdata),
        .eng_lut_wr    (eng_lut_wr),
        .eng_lut_term  (eng_lut_term),
        .eng_lut_idx   (eng_lut_idx),
        .eng_lut_wdata (eng_lut_wdata),
        .term_wr       (term_wr),
        .term_sel      (term_sel),
        .term_wdata    (term_wdata),
        .lut_wr        (lut_wr),
        .lut_term      (lut_term),
        .lut_idx       (lut_idx),
        .lut_wdata     (lut_wdata)
    );

    // ------------------------------------------------------------------------
    // Transmit paths
    // ------------------------------------------------------------------------
    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_path
            hld_tx_path u_tx_path (
                .clk              (clk),
                .rst_n            (rst_n),
                .path_reset       (path_reset[path]),
                .s_axis_tx_tvalid (s_axis_tx_tvalid[path]),
                .s_axis_tx_tready (s_axis_tx_tready[path]),
                .s_axis_tx_tdata  (s_axis_tx_tdata[path*IQ_W+:IQ_W]),
                .m_axis_dac_tvalid(m_axis_dac_tvalid[path]),
                .m_axis_dac_tready(m_axis_dac_tready[path]),
                .m_axis_dac_tdata (m_axis_dac_tdata[path*BEAT_W+:BEAT_W]),
                .cfr_thresh1      (cfr_thresh1[path*THRESH_W+:THRESH_W]),
                .cfr_thresh2      (cfr_thresh2[path*THRESH_W+:THRESH_W]),
                .car_enable       (car_enable[path*NUM_CAR+:NUM_CAR]),
                .car_freq         (car_freq[path*CAR_FREQ_BUS_W+:CAR_FREQ_BUS_W]),
                .car_weight       (car_weight[path*CAR_WEIGHT_BUS_W+:CAR_WEIGHT_BUS_W]),
                .car_proto        (car_proto[path*CAR_PROTO_BUS_W+:CAR_PROTO_BUS_W]),
                .cfr_commit       (cfr_commit[path]),
                .swap_req         (path_swap_req[path]),
                .boundary_period  (boundary_period[path*BOUNDARY_W+:BOUNDARY_W]),
                .boundary_offset  (boundary_offset[path*BOUNDARY_W+:BOUNDARY_W]),
                .boundary_restart (boundary_restart[path]),
                .dpd_term_wr      (term_wr[path]),
                .dpd_term_sel     (term_sel[path*TERM_W+:TERM_W]),
                .dpd_term_wdata   (term_wdata[path*TERM_CFG_W+:TERM_CFG_W]),
                .dpd_term_rdata   (dpd_term_rdata[path*TERM_RDATA_W+:TERM_RDATA_W]),
                .dpd_lut_wr       (lut_wr[path]),
                .dpd_lut_term     (lut_term[path*TERM_W+:TERM_W]),
                .dpd_lut_idx      (lut_idx[path*LUT_ADDR_W+:LUT_ADDR_W]),
                .dpd_lut_wdata    (lut_wdata[path*LUT_ENTRY_W+:LUT_ENTRY_W]),
                .commit_pending   (commit_pending[path]),
                .cfr_bank         (cfr_bank[path]),
                .cfr_active       (cfr_active[path]),
                .dpd_bank         (dpd_bank[path]),
                .dpd_valid        (dpd_valid[path]),
                .swap_armed       (swap_armed[path]),
                .dpd_write_blocked(dpd_write_blocked[path]),
                .sample_index     (sample_index[path*INDEX_W+:INDEX_W]),
                .swap_index       (swap_index[path*INDEX_W+:INDEX_W]),
                .switch_index     (switch_index[path*INDEX_W+:INDEX_W]),
                .ev_underflow     (ev_underflow[path]),
                .ev_pulse1        (ev_pulse1[path]),
                .ev_clip1         (ev_clip1[path]),
                .ev_pulse2        (ev_pulse2[path]),
                .ev_clip2         (ev_clip2[path]),
                .ev_swap_done     (ev_swap_done[path]),
                .ev_cfr_switch    (ev_cfr_switch[path]),
                .tap_adv          (tap_adv[path]),
                .tap_real         (tap_real[path]),
                .tap_data         (tap_data[path*BEAT_W+:BEAT_W]),
                .tap_index        (tap_index[path*INDEX_W+:INDEX_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Adaptation engine
    // ------------------------------------------------------------------------
    hld_engine u_engine (
        .clk              (clk),
        .rst_n            (rst_n),
        .engine_reset     (engine_reset),
        .tap_adv          (tap_adv),
        .tap_real         (tap_real),
        .tap_data         (tap_data),
        .tap_index        (tap_index),
        .swap_armed       (swap_armed),
        .dpd_write_blocked(dpd_write_blocked),
        .dpd_bank         (dpd_bank),
        .ev_swap_done     (ev_swap_done),
        .sw_swap_req      (swap_req),
        .swap_hold        (swap_hold),
        .path_swap_req    (path_swap_req),
        .engine_owns      (engine_owns),
        .engine_owns_next (engine_owns_next),
        .eng_term_wr      (eng_term_wr),
        .eng_term_sel     (eng_term_sel),
        .eng_term_wdata   (eng_term_wdata),
        .eng_lut_wr       (eng_lut_wr),
        .eng_lut_term     (eng_lut_term),
        .eng_lut_idx      (eng_lut_idx),
        .eng_lut_wdata    (eng_lut_wdata),
        .s_axis_obs_tvalid(s_axis_obs_tvalid),
        .s_axis_obs_tready(s_axis_obs_tready),
        .s_axis_obs_tdata (s_axis_obs_tdata),
        .obs_path_sel     (obs_path_sel),
        .reg_wr           (eng_reg_wr),
        .reg_wr_addr      (eng_reg_wr_addr),
        .reg_wr_data      (eng_reg_wr_data),
        .reg_wr_error     (eng_reg_wr_error),
        .reg_rd           (eng_reg_rd),
        .reg_rd_addr      (eng_reg_rd_addr),
        .reg_rd_valid     (eng_reg_rd_valid),
        .reg_rd_data      (eng_reg_rd_data),
        .reg_rd_error     (eng_reg_rd_error),
        .mode_req         (mode_req),
        .mode             (mode),
        .ev_job_fault     (ev_job_fault),
        .ev_quarantine    (ev_quarantine),
        .ev_deadline_miss (ev_deadline_miss)
    );

endmodule
