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

    // Words mapped in each page, one bit per word
    localparam NUM_WORDS = 16;
    localparam [NUM_WORDS-1:0] GLOBAL_READABLE = 16'h7FFF;
    localparam [NUM_WORDS-1:0] GLOBAL_WRITABLE = 16'h1FFF;
    localparam [NUM_WORDS-1:0] PATH_READABLE = 16'h3FFF;
    localparam [NUM_WORDS-1:0] PATH_WRITABLE = 16'h1C6F;

    // Blocks and pages of the map
    localparam [7:0] PAGE_GLOBAL = 8'h01;
    localparam [7:0] PAGE_PATH = 8'h02;
    localparam [5:0] PAGE_START = 6'b000001;
    localparam [1:0] BLOCK_CONFIG = 2'b00;
    localparam [2:0] BLOCK_TERM = 3'b010;
    localparam [1:0] PAGE_WINDOW = 2'b10;
    localparam [9:0] NE_LIMIT = `HLD_NE_ENTRIES;
    localparam [7:0] PAGE_SOLVE = 8'hA4;
    localparam [5:0] PAGE_GOOD = 6'b101010;

    localparam [2:0] REGION_START = 3'd0;
    localparam [2:0] REGION_SOLVE = 3'd3;
    localparam [2:0] REGION_GOOD = 3'd4;

    localparam [1:0] PART_EXP = 2'd2;

    // Read offset in a page (reg_rd_addr[7:2]) in groups of 16 words, the
    // word in a group predecoded in bit pairs, pair k holding bits 2k+3:2k+2
    localparam NUM_PAIRS = 2;
    localparam PAIR_32 = 0;
    localparam PAIR_54 = 4;
    localparam NUM_OFFSETS = 64;
    localparam GROUP_WORDS = 16;
    localparam NUM_GROUPS = 2 * NUM_OFFSETS / GROUP_WORDS;
    localparam OFFSET_TERM = 16;
    localparam OFFSET_BASIS = 32;
    localparam OFFSET_PATH = NUM_OFFSETS;

    // Decoded blocks
    localparam HIT_W = 8;
    localparam HIT_CONFIG = 0;
    localparam HIT_TERM = 1;
    localparam HIT_BASIS = 2;
    localparam HIT_PATH = 3;
    localparam HIT_START = 4;
    localparam HIT_NE = 5;
    localparam HIT_SOLVE = 6;
    localparam HIT_GOOD = 7;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    // Each block is a flat compare of the word address, because reg_rd_error
    // and reg_rd_valid answer in the clock of reg_rd and a priority chain of
    // compares does not fit between the input and output budgets of the unit.
    // The read data has a decode of its own (register reads). A normal
    // equation entry takes precedence over the solve and good pages.
    function [HIT_W-1:0] decode_block;
        input [ADDR_W-1:2] addr;
        reg ne_entry;
        begin
            ne_entry = (addr[15:14] == PAGE_WINDOW) && (addr[13:4] < NE_LIMIT) &&
                (addr[3:2] <= PART_EXP);
            decode_block[HIT_CONFIG] = (addr[15:6] == {PAGE_GLOBAL, BLOCK_CONFIG});
            decode_block[HIT_TERM] = (addr[15:5] == {PAGE_GLOBAL, BLOCK_TERM});
            decode_block[HIT_BASIS] = (addr[15:7] == {PAGE_GLOBAL, 1'b1});
            decode_block[HIT_PATH] = (addr[15:8] == PAGE_PATH);
            decode_block[HIT_START] = (addr[15:10] == PAGE_START);
            decode_block[HIT_NE] = ne_entry;
            decode_block[HIT_SOLVE] = (addr[15:8] == PAGE_SOLVE);
            decode_block[HIT_GOOD] = (addr[15:10] == PAGE_GOOD);
        end
    endfunction

    // Store word {region, path, basis, part}
    function [STORE_W-1:0] store_word;
        input solve_page;
        input good_page;
        input [9:2] addr;
        begin
            if (solve_page) begin
                store_word = {REGION_SOLVE, 2'b00, addr[7:2]};
            end else if (good_page) begin
                store_word = {REGION_GOOD, addr[9:8], addr[7:2]};
            end else begin
                store_word = {REGION_START, addr[9:8], addr[7:2]};
            end
        end
    endfunction

    wire [      HIT_W-1:0] wr_hit;
    wire [      HIT_W-1:0] rd_hit;
    wire [ PATH_SEL_W-1:0] wr_path;
    wire [ PATH_SEL_W-1:0] wr_start_path;
    wire [            3:0] wr_word;
    wire [            3:0] rd_word;

    // Pair lines of the word in a group
    wire [NUM_PAIRS*4-1:0] rd_pair_hit;

    assign wr_hit        = decode_block(reg_wr_addr[ADDR_W-1:2]);
    assign rd_hit        = decode_block(reg_rd_addr[ADDR_W-1:2]);
    assign wr_path       = reg_wr_addr[7:6];
    assign wr_start_path = reg_wr_addr[9:8];
    assign wr_word       = reg_wr_addr[5:2];
    assign rd_word       = reg_rd_addr[5:2];

    genvar index;
    generate
        for (index = 0; index < NUM_PAIRS * 4; index = index + 1) begin : g_pair_hit
            localparam integer VALUE = index % 4;
            assign rd_pair_hit[index] = (reg_rd_addr[2*(index/4)+2+:2] == VALUE[1:0]);
        end
    endgenerate

    // Only word addresses are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_addr;
    assign unused_addr = ^{reg_wr_addr[1:0], reg_rd_addr[1:0]};
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Write acceptance
    // ------------------------------------------------------------------------
    wire wr_writable;
    wire wr_refused;
    wire wr_accept;

    assign wr_writable  = (wr_hit[HIT_CONFIG] && GLOBAL_WRITABLE[wr_word]) ||
        wr_hit[HIT_TERM] || wr_hit[HIT_BASIS] ||
        (wr_hit[HIT_PATH] && PATH_WRITABLE[wr_word]) || wr_hit[HIT_START];
    assign wr_refused = !wr_writable || (wr_hit[HIT_START] && engine_owns_next[wr_start_path]);

    assign reg_wr_error = wr_refused;
    assign wr_accept = reg_wr && !wr_refused;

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

    assign config_wr = wr_accept && wr_hit[HIT_CONFIG];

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
            if (wr_accept && wr_hit[HIT_BASIS]) begin
                basis_reg[reg_wr_addr[6:2]*BASIS_W+:BASIS_W] <= reg_wr_data[BASIS_W-1:0];
            end
            if (wr_accept && wr_hit[HIT_TERM]) begin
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
    integer                         path;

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
                quarantine_clear_reg[p] <= wr_accept && wr_hit[HIT_PATH] && (wr_path == p[1:0]) &&
                    (wr_word == WORD_QUARANTINE_CLEAR) && reg_wr_data[0];
                if (gain_ref_wr[p]) begin
                    gain_ref_reg[GAIN_W*p+:GAIN_W] <= gain_ref_wdata;
                end
                if (wr_accept && wr_hit[HIT_PATH] && (wr_path == p[1:0])) begin
                    case (wr_word)
                        WORD_MODE: mode_req_reg[MODE_W*p+:MODE_W] <= reg_wr_data[MODE_W-1:0];
                        WORD_PERIOD: period_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        WORD_DEADLINE: deadline_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        WORD_PHASE: phase_reg[SLOTS_W*p+:SLOTS_W] <= reg_wr_data[SLOTS_W-1:0];
                        WORD_GAIN_REF: gain_ref_reg[GAIN_W*p+:GAIN_W] <= reg_wr_data[GAIN_W-1:0];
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
            localparam [3:0] WORD = (KIND == 0) ? WORD_FAULT_COUNT :
                (KIND == 1) ? WORD_MISS_COUNT : WORD_COMPLETE_COUNT;

            wire clear_write;

            assign clear_write = wr_accept && wr_hit[HIT_PATH] && (wr_path == PATH[1:0]) &&
                (wr_word == WORD);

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
    reg     [          NUM_WORDS*DATA_W-1:0] global_words;
    reg     [NUM_PATHS*NUM_WORDS*DATA_W-1:0] path_words;
    reg     [      2*NUM_OFFSETS*DATA_W-1:0] page_words;
    reg     [         NUM_GROUPS*DATA_W-1:0] group_words;
    reg     [                    DATA_W-1:0] read_word;
    wire                                     read_error;
    wire                                     rd_window;
    wire                                     rd_mapped;
    wire                                     rd_store_solve;
    wire                                     rd_store_good;
    wire                                     answer;
    wire                                     answer_error;
    wire    [                    DATA_W-1:0] answer_data;

    wire    [               GROUP_WORDS-1:0] rd_word_sel;

    // The group lines are kept as nets, because synthesis otherwise merges
    // the group compare into the AND-OR of the words and lengthens the path
    // from reg_rd_addr.
    (* keep *)
    wire    [                NUM_GROUPS-1:0] rd_group_line;

    integer                                  w;
    integer                                  entry;
    integer                                  offset;

    // Global words
    always @* begin
        global_words                                         = {(NUM_WORDS * DATA_W) {1'b0}};
        global_words[WORD_SLOT_LEN*DATA_W+:SLOT_LEN_W]       = slot_len_reg;
        global_words[WORD_SETTLE*DATA_W+:SETTLE_W]           = settle_reg;
        global_words[WORD_OBS_OFFSET*DATA_W+:OFFSET_W]       = obs_offset_reg;
        global_words[WORD_NUM_BASIS*DATA_W+:NUM_BASIS_W]     = num_basis_reg;
        global_words[WORD_MU*DATA_W+:MU_W]                   = mu_reg;
        global_words[WORD_LAMBDA*DATA_W+:LAMBDA_W]           = lambda_reg;
        global_words[WORD_FAULT_LIMIT*DATA_W+:LIMIT_W]       = fault_limit_reg;
        global_words[WORD_NMSE_MARGIN*DATA_W+:NMSE_LIMIT_W]  = nmse_margin_reg;
        global_words[WORD_NMSE_CEILING*DATA_W+:DATA_W]       = {
            {(DATA_W - NMSE_LIMIT_W) {nmse_ceiling_reg[NMSE_LIMIT_W-1]}}, nmse_ceiling_reg
        };
        global_words[WORD_OBS_POWER_MIN*DATA_W+:POWER_W]     = obs_power_min_reg;
        global_words[WORD_SAT_LIMIT*DATA_W+:SAT_W]           = sat_limit_reg;
        global_words[WORD_CORR_MIN*DATA_W+:CORR_W]           = corr_min_reg;
        global_words[WORD_TX_POWER_MIN*DATA_W+:POWER_W]      = tx_power_min_reg;
        global_words[WORD_STATUS*DATA_W+:ENG_STATUS_W]       = eng_status;
        global_words[WORD_SLOT_INDEX*DATA_W+:DATA_W]         = slot_index;
    end

    // Path words, QUARANTINE_CLEAR reading 0
    always @* begin
        path_words = {(NUM_PATHS * NUM_WORDS * DATA_W) {1'b0}};
        for (path = 0; path < NUM_PATHS; path = path + 1) begin
            offset = path * NUM_WORDS * DATA_W;
            path_words[offset+WORD_MODE*DATA_W+:MODE_W] = mode_req_reg[MODE_W*path+:MODE_W];
            path_words[offset+WORD_PERIOD*DATA_W+:SLOTS_W] = period_reg[SLOTS_W*path+:SLOTS_W];
            path_words[offset+WORD_DEADLINE*DATA_W+:SLOTS_W] = deadline_reg[SLOTS_W*path+:SLOTS_W];
            path_words[offset+WORD_PHASE*DATA_W+:SLOTS_W] = phase_reg[SLOTS_W*path+:SLOTS_W];
            path_words[offset+WORD_JOB_STATUS*DATA_W+:STATUS_W] = job_status[STATUS_W*path+:STATUS_W];
            path_words[offset+WORD_FAULT_COUNT*DATA_W+:DATA_W] = count_value[path*DATA_W+:DATA_W];
            path_words[offset+WORD_MISS_COUNT*DATA_W+:DATA_W] =
                count_value[(NUM_PATHS+path)*DATA_W+:DATA_W];
            path_words[offset+WORD_MIN_SLACK*DATA_W+:DATA_W] = {
                {(DATA_W - SLACK_W) {min_slack[SLACK_W*path+SLACK_W-1]}}, min_slack[SLACK_W*path+:SLACK_W]
            };
            path_words[offset+WORD_LAST_NMSE*DATA_W+:DATA_W] = {
                {(DATA_W - NMSE_W) {last_nmse[NMSE_W*path+NMSE_W-1]}}, last_nmse[NMSE_W*path+:NMSE_W]
            };
            path_words[offset+WORD_CAPTURE_INDEX*DATA_W+:DATA_W] =
                capture_index[`HLD_INDEX_W*path+:`HLD_INDEX_W];
            path_words[offset+WORD_GAIN_REF*DATA_W+:GAIN_W] = gain_ref_reg[GAIN_W*path+:GAIN_W];
            path_words[offset+WORD_COMPLETE_COUNT*DATA_W+:DATA_W] =
                count_value[(2*NUM_PATHS+path)*DATA_W+:DATA_W];
            path_words[offset+WORD_ENG_DELAY*DATA_W+:`HLD_DELAY_W] =
                held_delays[`HLD_DELAY_W*path+:`HLD_DELAY_W];
            path_words[offset+WORD_ENG_DELAY*DATA_W+`HLD_DELAY_HELD_BIT] = held[path];
        end
    end

    // Both pages by offset, terms in bits 4:1
    always @* begin
        page_words = {(2 * NUM_OFFSETS * DATA_W) {1'b0}};
        page_words[0+:NUM_WORDS*DATA_W] = global_words;
        for (entry = 0; entry < NUM_TERMS; entry = entry + 1) begin
            page_words[(OFFSET_TERM+entry)*DATA_W+1+:TERM_W] = term_reg[entry*TERM_W+:TERM_W];
        end
        for (entry = 0; entry < NUM_BASIS; entry = entry + 1) begin
            page_words[(OFFSET_BASIS+entry)*DATA_W+:BASIS_W] = basis_reg[entry*BASIS_W+:BASIS_W];
        end
        page_words[OFFSET_PATH*DATA_W+:NUM_PATHS*NUM_WORDS*DATA_W] = path_words;
    end

    // Word selects from reg_rd_addr[5:2] alone, shared by every group
    generate
        for (index = 0; index < GROUP_WORDS; index = index + 1) begin : g_word_sel
            assign rd_word_sel[index] = rd_pair_hit[PAIR_54+index/4] && rd_pair_hit[PAIR_32+index%4];
        end
    endgenerate

    // Group lines from reg_rd_addr[15:6], closed while a window answers
    generate
        for (index = 0; index < NUM_GROUPS; index = index + 1) begin : g_group_line
            localparam [7:0] PAGE = (index < NUM_GROUPS / 2) ? PAGE_GLOBAL : PAGE_PATH;
            localparam integer QUARTER = index % 4;
            assign rd_group_line[index] = (reg_rd_addr[15:6] == {PAGE, QUARTER[1:0]}) && !answer;
        end
    endgenerate

    // Each group is an AND-OR of its words under the word selects, and the
    // group lines, one open at most, pick a group in the last AND-OR. The
    // page and group bits of the address cross their compare and that gate.
    always @* begin
        group_words = {(NUM_GROUPS * DATA_W) {1'b0}};
        for (w = 0; w < 2 * NUM_OFFSETS; w = w + 1) begin
            group_words[(w/GROUP_WORDS)*DATA_W+:DATA_W] = group_words[(w/GROUP_WORDS)*DATA_W+:DATA_W] |
                ({DATA_W{rd_word_sel[w%GROUP_WORDS]}} & page_words[w*DATA_W+:DATA_W]);
        end
        read_word = {DATA_W{1'b0}};
        for (w = 0; w < NUM_GROUPS; w = w + 1) begin
            read_word = read_word | ({DATA_W{rd_group_line[w]}} & group_words[w*DATA_W+:DATA_W]);
        end
    end

    assign rd_window = rd_hit[HIT_START] || rd_hit[HIT_NE] || rd_hit[HIT_SOLVE] || rd_hit[HIT_GOOD];
    assign rd_mapped  = (rd_hit[HIT_CONFIG] && GLOBAL_READABLE[rd_word]) || rd_hit[HIT_TERM] ||
        rd_hit[HIT_BASIS] || (rd_hit[HIT_PATH] && PATH_READABLE[rd_word]) || rd_window;
    assign read_error = !rd_mapped;

    assign rd_store_solve = rd_hit[HIT_SOLVE] && !rd_hit[HIT_NE];
    assign rd_store_good = rd_hit[HIT_GOOD] && !rd_hit[HIT_NE];

    // ------------------------------------------------------------------------
    // Window reads and store writes
    // ------------------------------------------------------------------------
    hld_eng_regs_window u_window (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_start  (reg_rd && rd_window),
        .read_store  (!rd_hit[HIT_NE]),
        .read_addr   (store_word(rd_store_solve, rd_store_good, reg_rd_addr[9:2])),
        .read_entry  (reg_rd_addr[13:4]),
        .read_part   (reg_rd_addr[3:2]),
        .answer      (answer),
        .answer_error(answer_error),
        .answer_data (answer_data),
        .write_start (wr_accept && wr_hit[HIT_START]),
        .write_addr  (store_word(1'b0, 1'b0, reg_wr_addr[9:2])),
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
    assign reg_rd_data      = ({DATA_W{answer}} & answer_data) | read_word;
    assign reg_rd_valid     = (reg_rd && !rd_window) || answer;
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
