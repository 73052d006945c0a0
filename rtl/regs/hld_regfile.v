// ============================================================================
// hld_regfile.v : AXI4-Lite register file and interrupt
// ============================================================================

`include "hld_defs.vh"

// Per-path buses carry path p in slice p.
module hld_regfile (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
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
    output wire                        irq,

    // global control
    output wire engine_reset,

    // path control
    output wire [                                              `HLD_NUM_PATHS-1:0] path_reset,
    output wire [                            `HLD_NUM_PATHS*`HLD_CFR_THRESH_W-1:0] cfr_thresh1,
    output wire [                            `HLD_NUM_PATHS*`HLD_CFR_THRESH_W-1:0] cfr_thresh2,
    output wire [                            `HLD_NUM_PATHS*`HLD_NUM_CARRIERS-1:0] car_enable,
    output wire [            `HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] car_freq,
    output wire [          `HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] car_weight,
    output wire [`HLD_NUM_PATHS*`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] car_proto,
    output wire [                                              `HLD_NUM_PATHS-1:0] cfr_commit,
    output wire [                                              `HLD_NUM_PATHS-1:0] swap_req,
    output wire [                              `HLD_NUM_PATHS*`HLD_BOUNDARY_W-1:0] boundary_period,
    output wire [                              `HLD_NUM_PATHS*`HLD_BOUNDARY_W-1:0] boundary_offset,
    output wire [                                              `HLD_NUM_PATHS-1:0] boundary_restart,
    output wire [                                              `HLD_NUM_PATHS-1:0] dpd_term_wr,
    output wire [                              `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_term_sel,
    output wire [                              `HLD_NUM_PATHS*`HLD_TERM_CFG_W-1:0] dpd_term_wdata,
    input  wire [           `HLD_NUM_PATHS*`HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] dpd_term_rdata,
    output wire [                                              `HLD_NUM_PATHS-1:0] dpd_lut_wr,
    output wire [                              `HLD_NUM_PATHS*`HLD_DPD_TERM_W-1:0] dpd_lut_term,
    output wire [                              `HLD_NUM_PATHS*`HLD_LUT_ADDR_W-1:0] dpd_lut_idx,
    output wire [                             `HLD_NUM_PATHS*`HLD_LUT_ENTRY_W-1:0] dpd_lut_wdata,

    // path status
    input wire [             `HLD_NUM_PATHS-1:0] commit_pending,
    input wire [             `HLD_NUM_PATHS-1:0] cfr_bank,
    input wire [             `HLD_NUM_PATHS-1:0] cfr_active,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_bank,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_valid,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,
    input wire [             `HLD_NUM_PATHS-1:0] swap_hold,
    input wire [             `HLD_NUM_PATHS-1:0] dpd_write_blocked,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] sample_index,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] swap_index,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] switch_index,

    // path events
    input wire [`HLD_NUM_PATHS-1:0] ev_underflow,
    input wire [`HLD_NUM_PATHS-1:0] ev_pulse1,
    input wire [`HLD_NUM_PATHS-1:0] ev_clip1,
    input wire [`HLD_NUM_PATHS-1:0] ev_pulse2,
    input wire [`HLD_NUM_PATHS-1:0] ev_clip2,
    input wire [`HLD_NUM_PATHS-1:0] ev_swap_done,
    input wire [`HLD_NUM_PATHS-1:0] ev_cfr_switch,

    // adaptation engine register bus
    output wire                        eng_reg_wr,
    output wire [`HLD_AXIL_ADDR_W-1:0] eng_reg_wr_addr,
    output wire [`HLD_AXIL_DATA_W-1:0] eng_reg_wr_data,
    input  wire                        eng_reg_wr_error,
    output wire                        eng_reg_rd,
    output wire [`HLD_AXIL_ADDR_W-1:0] eng_reg_rd_addr,
    input  wire                        eng_reg_rd_valid,
    input  wire [`HLD_AXIL_DATA_W-1:0] eng_reg_rd_data,
    input  wire                        eng_reg_rd_error,

    // adaptation engine state and events
    input wire [  `HLD_NUM_PATHS-1:0] engine_owns,
    input wire [  `HLD_NUM_PATHS-1:0] engine_owns_next,
    input wire [`HLD_NUM_PATHS*2-1:0] mode_req,
    input wire [`HLD_NUM_PATHS*2-1:0] mode,
    input wire [  `HLD_NUM_PATHS-1:0] ev_job_fault,
    input wire [  `HLD_NUM_PATHS-1:0] ev_quarantine,
    input wire [  `HLD_NUM_PATHS-1:0] ev_deadline_miss
);

    // ------------------------------------------------------------------------
    // Sizes and global map
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam ADDR_W = `HLD_AXIL_ADDR_W;
    localparam DATA_W = `HLD_AXIL_DATA_W;
    localparam NUM_IRQ_BITS = 7 * NUM_PATHS;

    localparam CAR_FREQ_BUS_W = `HLD_NUM_CARRIERS * `HLD_CAR_FREQ_W;
    localparam CAR_WEIGHT_BUS_W = `HLD_NUM_CARRIERS * `HLD_CAR_WEIGHT_W;
    localparam CAR_PROTO_BUS_W = `HLD_NUM_CARRIERS * `HLD_PROTO_LEN * `HLD_PROTO_W;
    localparam TERM_RDATA_W = `HLD_DPD_NUM_TERMS * `HLD_TERM_CFG_W;

    localparam [3:0] PAGE_GLOBAL = 4'h0;
    localparam [5:0] WORD_ID = 6'h00;
    localparam [5:0] WORD_VERSION = 6'h01;
    localparam [5:0] WORD_CTRL = 6'h02;
    localparam [5:0] WORD_IRQ_STATUS = 6'h04;
    localparam [5:0] WORD_IRQ_ENABLE = 6'h05;
    localparam [5:0] WORD_IRQ_RAW = 6'h06;

    // ------------------------------------------------------------------------
    // AXI4-Lite slave
    // ------------------------------------------------------------------------
    wire              wr_en;
    wire [ADDR_W-1:0] wr_addr;
    wire [DATA_W-1:0] wr_data;
    wire              wr_error;
    wire [ADDR_W-1:0] rd_addr;
    wire              rd_start;
    wire              rd_ready;
    wire [DATA_W-1:0] rd_data;
    wire              rd_error;

    hld_axil_slave u_axil_slave (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .wr_en         (wr_en),
        .wr_addr       (wr_addr),
        .wr_data       (wr_data),
        .wr_error      (wr_error),
        .rd_addr       (rd_addr),
        .rd_start      (rd_start),
        .rd_ready      (rd_ready),
        .rd_data       (rd_data),
        .rd_error      (rd_error)
    );

    // Protection, strobes and the low address bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_inputs;
    assign unused_inputs = ^{
        s_axil_awprot, s_axil_arprot, s_axil_wstrb, wr_addr[1:0], rd_addr[1:0]
    };
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Page decode
    // ------------------------------------------------------------------------
    wire                 wr_global;
    wire                 rd_global;
    wire                 wr_engine;
    wire                 rd_engine;
    wire [NUM_PATHS-1:0] wr_path_hit;
    wire [NUM_PATHS-1:0] rd_path_hit;

    assign wr_global = (wr_addr[15:12] == PAGE_GLOBAL) && (wr_addr[11:8] == 4'h0);
    assign rd_global = (rd_addr[15:12] == PAGE_GLOBAL) && (rd_addr[11:8] == 4'h0);

    // Engine registers 0x0100-0x0FFF and read windows 0x8000-0xBFFF
    assign wr_engine = ((wr_addr[15:12] == PAGE_GLOBAL) && (wr_addr[11:8] != 4'h0)) ||
        (wr_addr[15:14] == 2'b10);
    assign rd_engine = ((rd_addr[15:12] == PAGE_GLOBAL) && (rd_addr[11:8] != 4'h0)) ||
        (rd_addr[15:14] == 2'b10);

    // ------------------------------------------------------------------------
    // Engine register bus
    // ------------------------------------------------------------------------
    // A window read holds the read channel until the engine answers
    assign eng_reg_wr = wr_en && wr_engine;
    assign eng_reg_wr_addr = wr_addr;
    assign eng_reg_wr_data = wr_data;
    assign eng_reg_rd = rd_start && rd_engine;
    assign eng_reg_rd_addr = rd_addr;
    assign rd_ready = !rd_engine || eng_reg_rd_valid;

    // ------------------------------------------------------------------------
    // Global registers and interrupt
    // ------------------------------------------------------------------------
    reg                     engine_reset_reg;
    reg                     engine_reset_next;
    reg  [NUM_IRQ_BITS-1:0] irq_enable_reg;
    reg  [NUM_IRQ_BITS-1:0] irq_enable_next;
    reg  [NUM_IRQ_BITS-1:0] irq_raw_reg;
    reg  [NUM_IRQ_BITS-1:0] irq_raw_next;
    reg                     irq_reg;
    reg                     irq_next;

    wire [NUM_IRQ_BITS-1:0] irq_events;
    wire [NUM_IRQ_BITS-1:0] irq_raw_word;
    wire [NUM_IRQ_BITS-1:0] irq_status_word;
    wire                    global_wr;
    reg                     global_wr_error;

    assign irq_events = {
        ev_deadline_miss,
        ev_quarantine,
        ev_job_fault,
        ev_underflow,
        ev_clip1 | ev_clip2,
        ev_cfr_switch,
        ev_swap_done
    };
    assign irq_raw_word = irq_raw_reg;
    assign irq_status_word = irq_raw_word & irq_enable_reg;
    assign global_wr = wr_en && wr_global && !wr_error;

    always @* begin
        case (wr_addr[7:2])
            WORD_CTRL:       global_wr_error = 1'b0;
            WORD_IRQ_STATUS: global_wr_error = 1'b0;
            WORD_IRQ_ENABLE: global_wr_error = 1'b0;
            default:         global_wr_error = 1'b1;
        endcase
    end

    // A clearing write loses no event of its own clock
    always @* begin
        engine_reset_next = engine_reset_reg;
        irq_enable_next   = irq_enable_reg;
        irq_raw_next      = irq_raw_reg;
        if (global_wr && (wr_addr[7:2] == WORD_CTRL)) begin
            engine_reset_next = wr_data[0];
        end
        if (global_wr && (wr_addr[7:2] == WORD_IRQ_ENABLE)) begin
            irq_enable_next = wr_data[NUM_IRQ_BITS-1:0];
        end
        if (global_wr && (wr_addr[7:2] == WORD_IRQ_STATUS)) begin
            irq_raw_next = irq_raw_reg & ~wr_data[NUM_IRQ_BITS-1:0];
        end
        irq_raw_next = irq_raw_next | irq_events;
        irq_next     = |(irq_raw_next & irq_enable_next);
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            engine_reset_reg <= 1'b0;
            irq_enable_reg   <= {NUM_IRQ_BITS{1'b0}};
            irq_raw_reg      <= {NUM_IRQ_BITS{1'b0}};
            irq_reg          <= 1'b0;
        end else begin
            engine_reset_reg <= engine_reset_next;
            irq_enable_reg   <= irq_enable_next;
            irq_raw_reg      <= irq_raw_next;
            irq_reg          <= irq_next;
        end
    end

    assign engine_reset = engine_reset_reg;

    assign irq          = irq_reg;

    reg [DATA_W-1:0] global_rd_data;
    reg              global_rd_error;

    always @* begin
        global_rd_data  = {DATA_W{1'b0}};
        global_rd_error = 1'b0;
        case (rd_addr[7:2])
            WORD_ID:         global_rd_data = `HLD_ID;
            WORD_VERSION:    global_rd_data = `HLD_VERSION;
            WORD_CTRL:       global_rd_data[0] = engine_reset_reg;
            WORD_IRQ_STATUS: global_rd_data[NUM_IRQ_BITS-1:0] = irq_status_word;
            WORD_IRQ_ENABLE: global_rd_data[NUM_IRQ_BITS-1:0] = irq_enable_reg;
            WORD_IRQ_RAW:    global_rd_data[NUM_IRQ_BITS-1:0] = irq_raw_word;
            default:         global_rd_error = 1'b1;
        endcase
    end

    // ------------------------------------------------------------------------
    // Path registers, path p at 0x1000 * (p + 1)
    // ------------------------------------------------------------------------
    wire [       NUM_PATHS-1:0] path_wr_error;
    wire [NUM_PATHS*DATA_W-1:0] path_rd_data;
    wire [       NUM_PATHS-1:0] path_rd_error;

    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_path
            localparam [3:0] PAGE = path + 1;

            assign wr_path_hit[path] = (wr_addr[15:12] == PAGE);
            assign rd_path_hit[path] = (rd_addr[15:12] == PAGE);

            hld_path_regs u_path_regs (
                .clk              (clk),
                .rst_n            (rst_n),
                .wr_en            (wr_en && wr_path_hit[path]),
                .wr_word          (wr_addr[11:2]),
                .wr_data          (wr_data),
                .wr_error         (path_wr_error[path]),
                .rd_word          (rd_addr[11:2]),
                .rd_data          (path_rd_data[path*DATA_W+:DATA_W]),
                .rd_error         (path_rd_error[path]),
                .path_reset       (path_reset[path]),
                .cfr_thresh1      (cfr_thresh1[path*`HLD_CFR_THRESH_W+:`HLD_CFR_THRESH_W]),
                .cfr_thresh2      (cfr_thresh2[path*`HLD_CFR_THRESH_W+:`HLD_CFR_THRESH_W]),
                .car_enable       (car_enable[path*`HLD_NUM_CARRIERS+:`HLD_NUM_CARRIERS]),
                .car_freq         (car_freq[path*CAR_FREQ_BUS_W+:CAR_FREQ_BUS_W]),
                .car_weight       (car_weight[path*CAR_WEIGHT_BUS_W+:CAR_WEIGHT_BUS_W]),
                .car_proto        (car_proto[path*CAR_PROTO_BUS_W+:CAR_PROTO_BUS_W]),
                .cfr_commit       (cfr_commit[path]),
                .swap_req         (swap_req[path]),
                .boundary_period  (boundary_period[path*`HLD_BOUNDARY_W+:`HLD_BOUNDARY_W]),
                .boundary_offset  (boundary_offset[path*`HLD_BOUNDARY_W+:`HLD_BOUNDARY_W]),
                .boundary_restart (boundary_restart[path]),
                .dpd_term_wr      (dpd_term_wr[path]),
                .dpd_term_sel     (dpd_term_sel[path*`HLD_DPD_TERM_W+:`HLD_DPD_TERM_W]),
                .dpd_term_wdata   (dpd_term_wdata[path*`HLD_TERM_CFG_W+:`HLD_TERM_CFG_W]),
                .dpd_term_rdata   (dpd_term_rdata[path*TERM_RDATA_W+:TERM_RDATA_W]),
                .dpd_lut_wr       (dpd_lut_wr[path]),
                .dpd_lut_term     (dpd_lut_term[path*`HLD_DPD_TERM_W+:`HLD_DPD_TERM_W]),
                .dpd_lut_idx      (dpd_lut_idx[path*`HLD_LUT_ADDR_W+:`HLD_LUT_ADDR_W]),
                .dpd_lut_wdata    (dpd_lut_wdata[path*`HLD_LUT_ENTRY_W+:`HLD_LUT_ENTRY_W]),
                .commit_pending   (commit_pending[path]),
                .cfr_bank         (cfr_bank[path]),
                .cfr_active       (cfr_active[path]),
                .dpd_bank         (dpd_bank[path]),
                .dpd_valid        (dpd_valid[path]),
                .swap_armed       (swap_armed[path]),
                .swap_hold        (swap_hold[path]),
                .dpd_write_blocked(dpd_write_blocked[path]),
                .engine_owns      (engine_owns[path]),
                .engine_owns_next (engine_owns_next[path]),
                .mode_req         (mode_req[2*path+:2]),
                .mode             (mode[2*path+:2]),
                .sample_index     (sample_index[path*`HLD_INDEX_W+:`HLD_INDEX_W]),
                .swap_index       (swap_index[path*`HLD_INDEX_W+:`HLD_INDEX_W]),
                .switch_index     (switch_index[path*`HLD_INDEX_W+:`HLD_INDEX_W]),
                .ev_underflow     (ev_underflow[path]),
                .ev_pulse1        (ev_pulse1[path]),
                .ev_clip1         (ev_clip1[path]),
                .ev_pulse2        (ev_pulse2[path]),
                .ev_clip2         (ev_clip2[path])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Response select
    // ------------------------------------------------------------------------
    // Pages are one-hot, an address outside every page is unmapped
    wire [             NUM_PATHS:0] wr_error_chain;
    wire [             NUM_PATHS:0] rd_error_chain;
    wire [(NUM_PATHS+1)*DATA_W-1:0] rd_data_chain;

    assign wr_error_chain[0] = wr_global ? global_wr_error :
        wr_engine ? eng_reg_wr_error : !(|wr_path_hit);
    assign rd_error_chain[0] = rd_global ? global_rd_error :
        rd_engine ? eng_reg_rd_error : !(|rd_path_hit);
    assign rd_data_chain[0+:DATA_W] = rd_global ? global_rd_data :
        rd_engine ? eng_reg_rd_data : {DATA_W{1'b0}};

    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_select
            assign wr_error_chain[path+1] = wr_error_chain[path] ||
                (wr_path_hit[path] && path_wr_error[path]);
            assign rd_error_chain[path+1] = rd_error_chain[path] ||
                (rd_path_hit[path] && path_rd_error[path]);
            assign rd_data_chain[(path+1)*DATA_W+:DATA_W] = rd_data_chain[path*DATA_W+:DATA_W] |
                (rd_path_hit[path] ? path_rd_data[path*DATA_W+:DATA_W] : {DATA_W{1'b0}});
        end
    endgenerate

    assign wr_error = wr_error_chain[NUM_PATHS];
    assign rd_error = rd_error_chain[NUM_PATHS];
    assign rd_data  = rd_data_chain[NUM_PATHS*DATA_W+:DATA_W];

endmodule
