// ============================================================================
// hld_eng_regs.v : adaptation engine registers and windows
// ============================================================================

`include "hld_defs.vh"

// A write is decided in the clock of reg_wr. A read started by reg_rd
// answers with reg_rd_valid in the same clock for a register and up to 64
// clocks later for a window.
module hld_eng_regs (
    input wire clk,
    input wire rst_n,

    // register bus from the register file
    input  wire                        reg_wr,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [`HLD_AXIL_DATA_W-1:0] reg_wr_data,
    output wire                        reg_wr_error,
    input  wire                        reg_rd,
    input  wire [`HLD_AXIL_ADDR_W-1:0] reg_rd_addr,
    output wire                        reg_rd_valid,
    output wire [`HLD_AXIL_DATA_W-1:0] reg_rd_data,
    output wire                        reg_rd_error,

    // configuration taken by the slot counter and the capture
    output wire [  `HLD_SLOT_LEN_W-1:0] slot_len,
    output wire [    `HLD_SETTLE_W-1:0] settle,
    output wire [`HLD_OBS_OFFSET_W-1:0] obs_offset,
    output wire [ `HLD_POWER_MIN_W-1:0] obs_power_min,
    output wire [ `HLD_SAT_LIMIT_W-1:0] sat_limit,
    output wire [ `HLD_POWER_MIN_W-1:0] tx_power_min,

    // job configuration, taken in clock 5 of the dispatch slot
    input  wire [                        `HLD_NUM_PATHS-1:0] job_take,
    input  wire                                              job_hand,
    output wire [                      `HLD_NUM_BASIS_W-1:0] front_num_basis,
    output wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] front_basis,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] front_term_cfg,
    output wire [                             `HLD_MU_W-1:0] front_mu,
    output wire [                       `HLD_CORR_MIN_W-1:0] front_corr_min,
    output wire [                     `HLD_NMSE_LIMIT_W-1:0] front_nmse_margin,
    output wire [                     `HLD_NMSE_LIMIT_W-1:0] front_nmse_ceiling,
    output wire [                      `HLD_NUM_BASIS_W-1:0] back_num_basis,
    output wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] back_basis,
    output wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] back_term_cfg,
    output wire [                         `HLD_LAMBDA_W-1:0] back_lambda,
    output wire [     `HLD_NUM_PATHS*`HLD_FAULT_LIMIT_W-1:0] job_fault_limit,

    // path registers
    output wire [     `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode_req,
    output wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] period,
    output wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] deadline,
    output wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] phase,
    output wire [     `HLD_NUM_PATHS*`HLD_GAIN_W-1:0] gain_ref,
    output wire [                 `HLD_NUM_PATHS-1:0] quarantine_clear,
    input  wire [                 `HLD_NUM_PATHS-1:0] gain_ref_wr,
    input  wire [                    `HLD_GAIN_W-1:0] gain_ref_wdata,

    // status and events from the scheduler
    input wire [                  `HLD_NUM_PATHS-1:0] engine_owns_next,
    input wire [`HLD_NUM_PATHS*`HLD_JOB_STATUS_W-1:0] job_status,
    input wire [     `HLD_NUM_PATHS*`HLD_SLACK_W-1:0] min_slack,
    input wire [      `HLD_NUM_PATHS*`HLD_NMSE_W-1:0] last_nmse,
    input wire [     `HLD_NUM_PATHS*`HLD_INDEX_W-1:0] capture_index,
    input wire [               `HLD_ENG_STATUS_W-1:0] eng_status,
    input wire [               `HLD_SLOT_INDEX_W-1:0] slot_index,
    input wire [                  `HLD_NUM_PATHS-1:0] ev_fault,
    input wire [                  `HLD_NUM_PATHS-1:0] ev_miss,
    input wire [                  `HLD_NUM_PATHS-1:0] ev_complete,

    // held loop delays from the alignment
    input wire [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    input wire [             `HLD_NUM_PATHS-1:0] held,

    // coefficient store, held until ack
    output wire                         store_req,
    output wire                         store_wr,
    output wire [`HLD_STORE_ADDR_W-1:0] store_addr,
    output wire [  `HLD_REG_DATA_W-1:0] store_wdata,
    input  wire                         store_ack,
    input  wire [  `HLD_REG_DATA_W-1:0] store_rdata,

    // normal equation window, held until ack
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data
);


    // ------------------------------------------------------------------------
    // Sizes and register kinds
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam ADDR_W = `HLD_AXIL_ADDR_W;
    localparam DATA_W = `HLD_AXIL_DATA_W;
    localparam NUM_BASIS = `HLD_MAX_BASIS;
    localparam BASIS_W = `HLD_BASIS_CFG_W;
    localparam NUM_TERMS = `HLD_DPD_NUM_TERMS;
    localparam TERM_W = `HLD_ENG_TERM_CFG_W;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam PATH_SEL_W = `HLD_PATH_SEL_W;
    localparam STORE_W = `HLD_STORE_ADDR_W;
    localparam SLOT_LEN_W = `HLD_SLOT_LEN_W;
    localparam SETTLE_W = `HLD_SETTLE_W;
    localparam OFFSET_W = `HLD_OBS_OFFSET_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam MU_W = `HLD_MU_W;
    localparam LAMBDA_W = `HLD_LAMBDA_W;
    localparam LIMIT_W = `HLD_FAULT_LIMIT_W;
    localparam NMSE_LIMIT_W = `HLD_NMSE_LIMIT_W;
    localparam POWER_W = `HLD_POWER_MIN_W;
    localparam SAT_W = `HLD_SAT_LIMIT_W;
    localparam CORR_W = `HLD_CORR_MIN_W;
    localparam MODE_W = `HLD_MODE_W;
    localparam SLOTS_W = `HLD_JOB_SLOTS_W;
    localparam GAIN_W = `HLD_GAIN_W;
    localparam STATUS_W = `HLD_JOB_STATUS_W;
    localparam SLACK_W = `HLD_SLACK_W;
    localparam ENG_STATUS_W = `HLD_ENG_STATUS_W;
    localparam NUM_COUNT = 3 * NUM_PATHS;

    localparam KIND_W = 5;
    localparam [KIND_W-1:0] KIND_NONE = 5'd0;
    localparam [KIND_W-1:0] KIND_CONFIG = 5'd1;
    localparam [KIND_W-1:0] KIND_STATUS = 5'd2;
    localparam [KIND_W-1:0] KIND_SLOT_INDEX = 5'd3;
    localparam [KIND_W-1:0] KIND_BASIS = 5'd4;
    localparam [KIND_W-1:0] KIND_TERM = 5'd5;
    localparam [KIND_W-1:0] KIND_MODE = 5'd6;
    localparam [KIND_W-1:0] KIND_PERIOD = 5'd7;
    localparam [KIND_W-1:0] KIND_DEADLINE = 5'd8;
    localparam [KIND_W-1:0] KIND_PHASE = 5'd9;
    localparam [KIND_W-1:0] KIND_JOB_STATUS = 5'd10;
    localparam [KIND_W-1:0] KIND_COUNT = 5'd11;
    localparam [KIND_W-1:0] KIND_MIN_SLACK = 5'd12;
    localparam [KIND_W-1:0] KIND_LAST_NMSE = 5'd13;
    localparam [KIND_W-1:0] KIND_CAPTURE_INDEX = 5'd14;
    localparam [KIND_W-1:0] KIND_QUARANTINE_CLEAR = 5'd15;
    localparam [KIND_W-1:0] KIND_GAIN_REF = 5'd16;
    localparam [KIND_W-1:0] KIND_START = 5'd17;
    localparam [KIND_W-1:0] KIND_NE = 5'd18;
    localparam [KIND_W-1:0] KIND_SOLVE = 5'd19;
    localparam [KIND_W-1:0] KIND_GOOD = 5'd20;
    localparam [KIND_W-1:0] KIND_ENG_DELAY = 5'd21;

    // Global words from 0x0100
    localparam [3:0] WORD_SLOT_LEN = 4'd0;
    localparam [3:0] WORD_SETTLE = 4'd1;
    localparam [3:0] WORD_OBS_OFFSET = 4'd2;
    localparam [3:0] WORD_NUM_BASIS = 4'd3;
    localparam [3:0] WORD_MU = 4'd4;
    localparam [3:0] WORD_LAMBDA = 4'd5;
    localparam [3:0] WORD_FAULT_LIMIT = 4'd6;
    localparam [3:0] WORD_NMSE_MARGIN = 4'd7;
    localparam [3:0] WORD_NMSE_CEILING = 4'd8;
    localparam [3:0] WORD_OBS_POWER_MIN = 4'd9;
    localparam [3:0] WORD_SAT_LIMIT = 4'd10;
    localparam [3:0] WORD_CORR_MIN = 4'd11;
    localparam [3:0] WORD_TX_POWER_MIN = 4'd12;
    localparam [3:0] WORD_STATUS = 4'd13;
    localparam [3:0] WORD_SLOT_INDEX = 4'd14;

    // Path words from 0x0200 + 0x40 * p
    localparam [3:0] WORD_MODE = 4'd0;
    localparam [3:0] WORD_PERIOD = 4'd1;
    localparam [3:0] WORD_DEADLINE = 4'd2;
    localparam [3:0] WORD_PHASE = 4'd3;
    localparam [3:0] WORD_JOB_STATUS = 4'd4;
    localparam [3:0] WORD_FAULT_COUNT = 4'd5;
    localparam [3:0] WORD_MISS_COUNT = 4'd6;
    localparam [3:0] WORD_MIN_SLACK = 4'd7;
    localparam [3:0] WORD_LAST_NMSE = 4'd8;
    localparam [3:0] WORD_CAPTURE_INDEX = 4'd9;
    localparam [3:0] WORD_QUARANTINE_CLEAR = 4'd10;
    localparam [3:0] WORD_GAIN_REF = 4'd11;
    localparam [3:0] WORD_COMPLETE_COUNT = 4'd12;
    localparam [3:0] WORD_ENG_DELAY = 4'd13;

    // Counter select, event kind times paths plus path
    localparam [1:0] COUNT_FAULT = 2'd0;
    localparam [1:0] COUNT_MISS = 2'd1;
    localparam [1:0] COUNT_COMPLETE = 2'd2;

    localparam [2:0] BLOCK_TERM = 3'b010;
    localparam [9:0] NE_LIMIT = `HLD_NE_ENTRIES;
    localparam [7:0] PAGE_SOLVE = 8'hA4;
    localparam [5:0] PAGE_GOOD = 6'b101010;

    localparam [2:0] REGION_START = 3'd0;
    localparam [2:0] REGION_SOLVE = 3'd3;
    localparam [2:0] REGION_GOOD = 3'd4;

    localparam [1:0] PART_EXP = 2'd2;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    function [KIND_W-1:0] decode_kind;
        input [ADDR_W-1:2] addr;
        begin
            decode_kind = KIND_NONE;
            if (addr[15:12] == 4'h0) begin
                if (addr[11:8] == 4'h1) begin
                    if (addr[7:6] == 2'b00) begin
                        case (addr[5:2])
                            WORD_STATUS:     decode_kind = KIND_STATUS;
                            WORD_SLOT_INDEX: decode_kind = KIND_SLOT_INDEX;
                            4'd15:           decode_kind = KIND_NONE;
                            default:         decode_kind = KIND_CONFIG;
                        endcase
                    end else if (addr[7:5] == BLOCK_TERM) begin
                        decode_kind = KIND_TERM;
                    end else if (addr[7]) begin
                        decode_kind = KIND_BASIS;
                    end
                end else if (addr[11:8] == 4'h2) begin
                    case (addr[5:2])
                        WORD_MODE:             decode_kind = KIND_MODE;
                        WORD_PERIOD:           decode_kind = KIND_PERIOD;
                        WORD_DEADLINE:         decode_kind = KIND_DEADLINE;
                        WORD_PHASE:            decode_kind = KIND_PHASE;
                        WORD_JOB_STATUS:       decode_kind = KIND_JOB_STATUS;
                        WORD_FAULT_COUNT:      decode_kind = KIND_COUNT;
                        WORD_MISS_COUNT:       decode_kind = KIND_COUNT;
                        WORD_MIN_SLACK:        decode_kind = KIND_MIN_SLACK;
                        WORD_LAST_NMSE:        decode_kind = KIND_LAST_NMSE;
                        WORD_CAPTURE_INDEX:    decode_kind = KIND_CAPTURE_INDEX;
                        WORD_QUARANTINE_CLEAR: decode_kind = KIND_QUARANTINE_CLEAR;
                        WORD_GAIN_REF:         decode_kind = KIND_GAIN_REF;
                        WORD_COMPLETE_COUNT:   decode_kind = KIND_COUNT;
                        WORD_ENG_DELAY:        decode_kind = KIND_ENG_DELAY;
                        default:               decode_kind = KIND_NONE;
                    endcase
                end else if (addr[11:10] == 2'b01) begin
                    decode_kind = KIND_START;
                end
            end else if (addr[15:14] == 2'b10) begin
                if ((addr[13:4] < NE_LIMIT) && (addr[3:2] <= PART_EXP)) begin
                    decode_kind = KIND_NE;
                end else if (addr[15:8] == PAGE_SOLVE) begin
                    decode_kind = KIND_SOLVE;
                end else if (addr[15:10] == PAGE_GOOD) begin
                    decode_kind = KIND_GOOD;
                end
            end
        end
    endfunction

    // Store word {region, path, basis, part}
    function [STORE_W-1:0] store_word;
        input [KIND_W-1:0] kind;
        input [9:2] addr;
        begin
            case (kind)
                KIND_SOLVE: store_word = {REGION_SOLVE, 2'b00, addr[7:2]};
                KIND_GOOD:  store_word = {REGION_GOOD, addr[9:8], addr[7:2]};
                default:    store_word = {REGION_START, addr[9:8], addr[7:2]};
            endcase
        end
    endfunction

    function [1:0] count_kind;
        input [3:0] word;
        begin
            case (word)
                WORD_FAULT_COUNT: count_kind = COUNT_FAULT;
                WORD_MISS_COUNT:  count_kind = COUNT_MISS;
                default:          count_kind = COUNT_COMPLETE;
            endcase
        end
    endfunction

    wire [    KIND_W-1:0] wr_kind;
    wire [    KIND_W-1:0] rd_kind;
    wire [PATH_SEL_W-1:0] wr_path;
    wire [PATH_SEL_W-1:0] rd_path;
    wire [           3:0] wr_word;
    wire [           3:0] rd_word;

    assign wr_kind = decode_kind(reg_wr_addr[ADDR_W-1:2]);
    assign rd_kind = decode_kind(reg_rd_addr[ADDR_W-1:2]);
    assign wr_path = (wr_kind == KIND_START) ? reg_wr_addr[9:8] : reg_wr_addr[7:6];
    assign rd_path = reg_rd_addr[7:6];
    assign wr_word = reg_wr_addr[5:2];
    assign rd_word = reg_rd_addr[5:2];

    // Only word addresses are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_addr;
    assign unused_addr = ^{reg_wr_addr[1:0], reg_rd_addr[1:0]};
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Write acceptance
    // ------------------------------------------------------------------------
    reg  wr_refused;
    wire wr_accept;

    always @* begin
        case (wr_kind)
            KIND_CONFIG:           wr_refused = 1'b0;
            KIND_BASIS:            wr_refused = 1'b0;
            KIND_TERM:             wr_refused = 1'b0;
            KIND_MODE:             wr_refused = 1'b0;
            KIND_PERIOD:           wr_refused = 1'b0;
            KIND_DEADLINE:         wr_refused = 1'b0;
            KIND_PHASE:            wr_refused = 1'b0;
            KIND_COUNT:            wr_refused = 1'b0;
            KIND_QUARANTINE_CLEAR: wr_refused = 1'b0;
            KIND_GAIN_REF:         wr_refused = 1'b0;
            KIND_START:            wr_refused = engine_owns_next[wr_path];
            default:               wr_refused = 1'b1;
        endcase
    end

    assign reg_wr_error = wr_refused;
    assign wr_accept    = reg_wr && !wr_refused;

    // ------------------------------------------------------------------------
    // Engine configuration
    // ------------------------------------------------------------------------
    reg  [       SLOT_LEN_W-1:0] slot_len_reg;
    reg  [         SETTLE_W-1:0] settle_reg;
    reg  [         OFFSET_W-1:0] obs_offset_reg;
    reg  [      NUM_BASIS_W-1:0] num_basis_reg;
    reg  [             MU_W-1:0] mu_reg;
    reg  [         LAMBDA_W-1:0] lambda_reg;
    reg  [          LIMIT_W-1:0] fault_limit_reg;
    reg  [     NMSE_LIMIT_W-1:0] nmse_margin_reg;
    reg  [     NMSE_LIMIT_W-1:0] nmse_ceiling_reg;
    reg  [          POWER_W-1:0] obs_power_min_reg;
    reg  [            SAT_W-1:0] sat_limit_reg;
    reg  [           CORR_W-1:0] corr_min_reg;
    reg  [          POWER_W-1:0] tx_power_min_reg;
    reg  [NUM_BASIS*BASIS_W-1:0] basis_reg;
    reg  [ NUM_TERMS*TERM_W-1:0] term_reg;

    wire                         config_wr;

    assign config_wr = wr_accept && (wr_kind == KIND_CONFIG);

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_len_reg      <= `HLD_SLOT_LEN_DEFAULT;
            settle_reg        <= 12'd256;
            obs_offset_reg    <= 12'd64;
            num_basis_reg     <= 6'd0;
            mu_reg            <= 16'h8000;
            lambda_reg        <= 16'h0000;
            fault_limit_reg   <= 8'd4;
            nmse_margin_reg   <= 16'h0300;
            nmse_ceiling_reg  <= 16'hF600;
            obs_power_min_reg <= 16'h0100;
            sat_limit_reg     <= 10'd8;
            corr_min_reg      <= 16'h4000;
            tx_power_min_reg  <= 16'h0040;
            basis_reg         <= {(NUM_BASIS * BASIS_W) {1'b0}};
            term_reg          <= {(NUM_TERMS * TERM_W) {1'b0}};
        end else begin
            if (config_wr) begin
                case (wr_word)
                    WORD_SLOT_LEN:      slot_len_reg <= reg_wr_data[SLOT_LEN_W-1:0];
                    WORD_SETTLE:        settle_reg <= reg_wr_data[SETTLE_W-1:0];
                    WORD_OBS_OFFSET:    obs_offset_reg <= reg_wr_data[OFFSET_W-1:0];
                    WORD_NUM_BASIS:     num_basis_reg <= reg_wr_data[NUM_BASIS_W-1:0];
                    WORD_MU:            mu_reg <= reg_wr_data[MU_W-1:0];
                    WORD_LAMBDA:        lambda_reg <= reg_wr_data[LAMBDA_W-1:0];
                    WORD_FAULT_LIMIT:   fault_limit_reg <= reg_wr_data[LIMIT_W-1:0];
                    WORD_NMSE_MARGIN:   nmse_margin_reg <= reg_wr_data[NMSE_LIMIT_W-1:0];
                    WORD_NMSE_CEILING:  nmse_ceiling_reg <= reg_wr_data[NMSE_LIMIT_W-1:0];
                    WORD_OBS_POWER_MIN: obs_power_min_reg <= reg_wr_data[POWER_W-1:0];
                    WORD_SAT_LIMIT:     sat_limit_reg <= reg_wr_data[SAT_W-1:0];
                    WORD_CORR_MIN:      corr_min_reg <= reg_wr_data[CORR_W-1:0];
                    WORD_TX_POWER_MIN:  tx_power_min_reg <= reg_wr_data[POWER_W-1:0];
                    default:            ;
                endcase
            end
            if (wr_accept && (wr_kind == KIND_BASIS)) begin
                basis_reg[reg_wr_addr[6:2]*BASIS_W+:BASIS_W] <= reg_wr_data[BASIS_W-1:0];
            end
            if (wr_accept && (wr_kind == KIND_TERM)) begin
                term_reg[reg_wr_addr[4:2]*TERM_W+:TERM_W] <= reg_wr_data[TERM_W:1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Path registers
    // ------------------------------------------------------------------------
    reg     [ NUM_PATHS*MODE_W-1:0] mode_req_reg;
    reg     [NUM_PATHS*SLOTS_W-1:0] period_reg;
    reg     [NUM_PATHS*SLOTS_W-1:0] deadline_reg;
    reg     [NUM_PATHS*SLOTS_W-1:0] phase_reg;
    reg     [ NUM_PATHS*GAIN_W-1:0] gain_ref_reg;
    reg     [        NUM_PATHS-1:0] quarantine_clear_reg;

    integer                         p;

    // A software GAIN_REF write wins over the latch of the same clock
    always @(posedge clk) begin
        if (!rst_n) begin
            mode_req_reg         <= {(NUM_PATHS * MODE_W) {1'b0}};
            period_reg           <= {NUM_PATHS{8'd4}};
            deadline_reg         <= {NUM_PATHS{8'd4}};
            phase_reg            <= {8'd3, 8'd2, 8'd1, 8'd0};
            gain_ref_reg         <= {NUM_PATHS{16'h8000}};
            quarantine_clear_reg <= {NUM_PATHS{1'b0}};
        end else begin
            for (p = 0; p < NUM_PATHS; p = p + 1) begin
                quarantine_clear_reg[p] <= wr_accept && (wr_path == p[1:0]) &&
                    (wr_kind == KIND_QUARANTINE_CLEAR) && reg_wr_data[0];
                if (gain_ref_wr[p]) begin
                    gain_ref_reg[GAIN_W*p+:GAIN_W] <= gain_ref_wdata;
                end
                if (wr_accept && (wr_path == p[1:0])) begin
                    case (wr_kind)
                        KIND_MODE: mode_req_reg[MODE_W*p+:MODE_W] <= reg_wr_data[MODE_W-1:0];
                        KIND_PERIOD: period_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        KIND_DEADLINE: deadline_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        KIND_PHASE: phase_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        KIND_GAIN_REF: gain_ref_reg[GAIN_W*p+:GAIN_W] <= reg_wr_data[GAIN_W-1:0];
                        default: ;
                    endcase
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    wire [       NUM_COUNT-1:0] count_incr;
    wire [NUM_COUNT*DATA_W-1:0] count_value;

    assign count_incr = {ev_complete, ev_miss, ev_fault};

    genvar count;
    generate
        for (count = 0; count < NUM_COUNT; count = count + 1) begin : g_count
            localparam integer KIND = count / NUM_PATHS;
            localparam integer PATH = count % NUM_PATHS;

            wire clear_write;

            assign clear_write = wr_accept && (wr_kind == KIND_COUNT) && (wr_path == PATH[1:0]) &&
                (count_kind(
                wr_word
            ) == KIND[1:0]);

            hld_event_counter #(
                .COUNT_W(DATA_W)
            ) u_counter (
                .clk     (clk),
                .rst_n   (rst_n),
                .clear   (1'b0),
                .wr_clear(clear_write),
                .incr    (count_incr[count]),
                .count   (count_value[count*DATA_W+:DATA_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Register reads
    // ------------------------------------------------------------------------
    reg         [ DATA_W-1:0] read_word;
    reg                       read_error;
    wire                      rd_window;
    wire signed [SLACK_W-1:0] rd_slack;
    wire signed [ NMSE_W-1:0] rd_nmse;
    wire        [        4:0] rd_count_sel;

    assign rd_window    = (rd_kind == KIND_START) || (rd_kind == KIND_NE) ||
        (rd_kind == KIND_SOLVE) || (rd_kind == KIND_GOOD);
    assign rd_slack = min_slack[SLACK_W*rd_path+:SLACK_W];
    assign rd_nmse = last_nmse[NMSE_W*rd_path+:NMSE_W];
    assign rd_count_sel = {1'b0, count_kind(rd_word), rd_path};

    always @* begin
        read_word  = {DATA_W{1'b0}};
        read_error = 1'b0;
        case (rd_kind)
            KIND_CONFIG: begin
                case (rd_word)
                    WORD_SLOT_LEN:      read_word[SLOT_LEN_W-1:0] = slot_len_reg;
                    WORD_SETTLE:        read_word[SETTLE_W-1:0] = settle_reg;
                    WORD_OBS_OFFSET:    read_word[OFFSET_W-1:0] = obs_offset_reg;
                    WORD_NUM_BASIS:     read_word[NUM_BASIS_W-1:0] = num_basis_reg;
                    WORD_MU:            read_word[MU_W-1:0] = mu_reg;
                    WORD_LAMBDA:        read_word[LAMBDA_W-1:0] = lambda_reg;
                    WORD_FAULT_LIMIT:   read_word[LIMIT_W-1:0] = fault_limit_reg;
                    WORD_NMSE_MARGIN:   read_word[NMSE_LIMIT_W-1:0] = nmse_margin_reg;
                    WORD_NMSE_CEILING:  read_word[NMSE_LIMIT_W-1:0] = nmse_ceiling_reg;
                    WORD_OBS_POWER_MIN: read_word[POWER_W-1:0] = obs_power_min_reg;
                    WORD_SAT_LIMIT:     read_word[SAT_W-1:0] = sat_limit_reg;
                    WORD_CORR_MIN:      read_word[CORR_W-1:0] = corr_min_reg;
                    WORD_TX_POWER_MIN:  read_word[POWER_W-1:0] = tx_power_min_reg;
                    default:            read_word = {DATA_W{1'b0}};
                endcase
            end
            KIND_STATUS: read_word[ENG_STATUS_W-1:0] = eng_status;
            KIND_SLOT_INDEX: read_word = slot_index;
            KIND_BASIS: read_word[BASIS_W-1:0] = basis_reg[reg_rd_addr[6:2]*BASIS_W+:BASIS_W];
            KIND_TERM: read_word[TERM_W:1] = term_reg[reg_rd_addr[4:2]*TERM_W+:TERM_W];
            KIND_MODE: read_word[MODE_W-1:0] = mode_req_reg[MODE_W*rd_path+:MODE_W];
            KIND_PERIOD: read_word[SLOTS_W-1:0] = period_reg[SLOTS_W*rd_path+:SLOTS_W];
            KIND_DEADLINE: read_word[SLOTS_W-1:0] = deadline_reg[SLOTS_W*rd_path+:SLOTS_W];
            KIND_PHASE: read_word[SLOTS_W-1:0] = phase_reg[SLOTS_W*rd_path+:SLOTS_W];
            KIND_JOB_STATUS: read_word[STATUS_W-1:0] = job_status[STATUS_W*rd_path+:STATUS_W];
            KIND_COUNT: read_word = count_value[rd_count_sel*DATA_W+:DATA_W];
            KIND_MIN_SLACK: read_word = {{(DATA_W - SLACK_W) {rd_slack[SLACK_W-1]}}, rd_slack};
            KIND_LAST_NMSE: read_word = {{(DATA_W - NMSE_W) {rd_nmse[NMSE_W-1]}}, rd_nmse};
            KIND_CAPTURE_INDEX: read_word = capture_index[`HLD_INDEX_W*rd_path+:`HLD_INDEX_W];
            KIND_GAIN_REF: read_word[GAIN_W-1:0] = gain_ref_reg[GAIN_W*rd_path+:GAIN_W];
            KIND_QUARANTINE_CLEAR: read_word = {DATA_W{1'b0}};
            KIND_ENG_DELAY: begin
                read_word[`HLD_DELAY_W-1:0]    = held_delays[`HLD_DELAY_W*rd_path+:`HLD_DELAY_W];
                read_word[`HLD_DELAY_HELD_BIT] = held[rd_path];
            end
            KIND_NONE: read_error = 1'b1;
            default: read_word = {DATA_W{1'b0}};
        endcase
    end

    // ------------------------------------------------------------------------
    // Window reads and store writes
    // ------------------------------------------------------------------------
    wire              answer;
    wire              answer_error;
    wire [DATA_W-1:0] answer_data;

    hld_eng_regs_window u_window (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_start  (reg_rd && rd_window),
        .read_store  (rd_kind != KIND_NE),
        .read_addr   (store_word(rd_kind, reg_rd_addr[9:2])),
        .read_entry  (reg_rd_addr[13:4]),
        .read_part   (reg_rd_addr[3:2]),
        .answer      (answer),
        .answer_error(answer_error),
        .answer_data (answer_data),
        .write_start (wr_accept && (wr_kind == KIND_START)),
        .write_addr  (store_word(KIND_START, reg_wr_addr[9:2])),
        .write_data  (reg_wr_data),
        .store_req   (store_req),
        .store_wr    (store_wr),
        .store_addr  (store_addr),
        .store_wdata (store_wdata),
        .store_ack   (store_ack),
        .store_rdata (store_rdata),
        .ne_req      (ne_req),
        .ne_addr     (ne_addr),
        .ne_ack      (ne_ack),
        .ne_data     (ne_data)
    );

    // ------------------------------------------------------------------------
    // Job copies
    // ------------------------------------------------------------------------
    hld_eng_regs_job u_job (
        .clk               (clk),
        .rst_n             (rst_n),
        .take              (job_take),
        .hand              (job_hand),
        .num_basis         (num_basis_reg),
        .basis             (basis_reg),
        .term_cfg          (term_reg),
        .mu                (mu_reg),
        .lambda            (lambda_reg),
        .corr_min          (corr_min_reg),
        .nmse_margin       (nmse_margin_reg),
        .nmse_ceiling      (nmse_ceiling_reg),
        .fault_limit       (fault_limit_reg),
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
        .job_fault_limit   (job_fault_limit)
    );

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign reg_rd_valid     = (reg_rd && !rd_window) || answer;
    assign reg_rd_data      = answer ? answer_data : read_word;
    assign reg_rd_error     = answer ? answer_error : read_error;

    assign slot_len         = slot_len_reg;
    assign settle           = settle_reg;
    assign obs_offset       = obs_offset_reg;
    assign obs_power_min    = obs_power_min_reg;
    assign sat_limit        = sat_limit_reg;
    assign tx_power_min     = tx_power_min_reg;
    assign mode_req         = mode_req_reg;
    assign period           = period_reg;
    assign deadline         = deadline_reg;
    assign phase            = phase_reg;
    assign gain_ref         = gain_ref_reg;
    assign quarantine_clear = quarantine_clear_reg;

endmodule
