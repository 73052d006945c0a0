// ============================================================================
// hld_eng_corr_control.v : accumulator job control, pass data and buffer ports
// ============================================================================

`include "hld_defs.vh"

module hld_eng_corr_control (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    // same name as the port of the accumulator
    // verilator lint_off SYMRSVDWORD
    input  wire                       abort,
    // verilator lint_on SYMRSVDWORD
    output wire                       busy,
    output wire                       done,
    output wire [`HLD_LUT_ADDR_W-1:0] highest_bin,
    output wire                       stop,
    output wire                       job_start,
    output wire                       z_ready,

    // configuration
    input wire [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input wire [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,

    // target unit
    output wire                       target_start,
    output wire                       phase,
    input  wire                       target_done,
    input  wire                       target_tx_rd,
    input  wire                       target_obs_rd,
    input  wire                       target_obs_wr,
    input  wire                       target_lane,
    input  wire [`HLD_BUF_ADDR_W-1:0] target_addr,
    input  wire [`HLD_BUF_DATA_W-1:0] target_wdata,

    // normal equation store
    output wire                             store_start,
    output wire                             store_cancel,
    output wire [`HLD_CORR_MAC_COUNT_W-1:0] store_count,
    output wire [     `HLD_CORR_PASS_W-1:0] store_pass,
    input  wire                             store_busy,

    // sample history
    output wire [`HLD_CORR_TAG_W-1:0] stream_tag,
    output wire [      `HLD_IQ_W-1:0] stream_u,
    output wire [2*`HLD_TARGET_W-1:0] stream_z,
    input  wire                       idx_valid,
    input  wire [`HLD_LUT_ADDR_W-1:0] idx,
    input  wire [`HLD_CORR_TAG_W-1:0] hist_tag,
    input  wire [2*`HLD_TARGET_W-1:0] hist_z,

    // generators and multiply-accumulators, one field per accumulator
    output wire [`HLD_CORR_MACS*(`HLD_BASIS_POWER_W+`HLD_ENG_TERM_CFG_W)-1:0] cfg_left,
    output wire [`HLD_CORR_MACS*(`HLD_BASIS_POWER_W+`HLD_ENG_TERM_CFG_W)-1:0] cfg_right,
    input  wire [                               `HLD_CORR_MACS*`HLD_IQ_W-1:0] right_phi,
    output wire [                         `HLD_CORR_MACS*2*`HLD_TARGET_W-1:0] mac_right,
    output wire [                                         `HLD_CORR_MACS-1:0] mac_acc_en,
    output wire                                                               mac_acc_first,

    // capture buffers
    output wire [                `HLD_BUF_SLOTS-1:0] buf_en,
    output wire [                `HLD_BUF_SLOTS-1:0] buf_wr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_wdata,
    // Only the samples and targets of the read words are taken here. The
    // target unit reads the whole words.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
    // verilator lint_on UNUSEDSIGNAL
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam SAMPLE_W = `HLD_SAMPLE_W;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam BASIS_CFG_W = `HLD_BASIS_CFG_W;
    localparam TERM_SEL_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_ENG_TERM_CFG_W;
    localparam POWER_W = `HLD_BASIS_POWER_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam Z_W = `HLD_TARGET_W;
    localparam MACS = `HLD_CORR_MACS;
    localparam MAC_COUNT_W = `HLD_CORR_MAC_COUNT_W;
    localparam PASS_W = `HLD_CORR_PASS_W;
    localparam TAG_W = `HLD_CORR_TAG_W;
    localparam CFG_W = POWER_W + TERM_CFG_W;
    localparam GEN_LAT = 3;
    localparam MAC_LAT = 3;
    localparam READ_LAT = 3;
    localparam integer LAST_WORD_INDEX = `HLD_ALIGN_LEN / 2 - 1;
    localparam [ADDR_W-1:0] LAST_WORD = LAST_WORD_INDEX[ADDR_W-1:0];
    localparam [ADDR_W:0] FIRST_N = 3;
    localparam [ADDR_W:0] LAST_N = `HLD_ALIGN_LEN - 1;

    // job states
    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_SETUP = 3'd1;
    localparam [STATE_W-1:0] ST_WAIT = 3'd2;
    localparam [STATE_W-1:0] ST_STREAM = 3'd3;
    localparam [STATE_W-1:0] ST_DRAIN = 3'd4;

    // tag bits
    localparam TAG_VALID = 0;
    localparam TAG_ACC = 1;
    localparam TAG_FIRST = 2;
    localparam TAG_LAST = 3;

    // ------------------------------------------------------------------------
    // Job state
    // ------------------------------------------------------------------------
    reg  [    STATE_W-1:0] state_reg;
    reg  [    STATE_W-1:0] state_next;
    reg                    busy_reg;
    reg                    done_reg;
    reg                    phase_reg;
    reg                    first_pass_reg;
    reg                    z_ready_reg;
    reg  [     PASS_W-1:0] pass_reg;
    reg  [     ADDR_W-1:0] word_reg;
    reg  [MAC_COUNT_W-1:0] cfg_q_reg;
    reg  [MAC_COUNT_W-1:0] cfg_count_reg;
    reg                    cfg_z_pass_reg;
    reg  [      BIN_W-1:0] hr_reg;

    wire                   pass_end;
    assign stop = abort || clear;
    wire setup_done = (cfg_q_reg == MACS[MAC_COUNT_W-1:0]) && !store_busy;
    wire       job_end = (state_reg == ST_SETUP) && setup_done && (cfg_count_reg == {MAC_COUNT_W{1'b0}})
                       && !first_pass_reg;
    assign job_start = start && !busy_reg && !stop;
    wire pass_rd = (state_reg == ST_STREAM) && !phase_reg;
    wire pass_obs = pass_rd && cfg_z_pass_reg;
    assign store_start = (state_reg == ST_DRAIN) && pass_end;

    always @* begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE: begin
                if (job_start) begin
                    state_next = ST_SETUP;
                end
            end
            ST_SETUP: begin
                if (setup_done) begin
                    state_next = job_end ? ST_IDLE : ST_WAIT;
                end
            end
            ST_WAIT: begin
                if (!cfg_z_pass_reg || z_ready_reg) begin
                    state_next = ST_STREAM;
                end
            end
            ST_STREAM: begin
                if (pass_rd && word_reg == LAST_WORD) begin
                    state_next = ST_DRAIN;
                end
            end
            ST_DRAIN: begin
                if (pass_end) begin
                    state_next = ST_SETUP;
                end
            end
            default: begin
                state_next = ST_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n || stop) begin
            state_reg      <= ST_IDLE;
            busy_reg       <= 1'b0;
            done_reg       <= 1'b0;
            phase_reg      <= 1'b0;
            first_pass_reg <= 1'b0;
            z_ready_reg    <= 1'b0;
            pass_reg       <= {PASS_W{1'b0}};
            word_reg       <= {ADDR_W{1'b0}};
        end else begin
            state_reg <= state_next;
            done_reg  <= job_end;
            phase_reg <= !phase_reg && busy_reg;
            if (job_start) begin
                busy_reg       <= 1'b1;
                first_pass_reg <= 1'b1;
                z_ready_reg    <= 1'b0;
                pass_reg       <= {PASS_W{1'b0}};
            end else if (job_end) begin
                busy_reg <= 1'b0;
            end
            if (target_done) begin
                z_ready_reg <= 1'b1;
            end
            if (state_reg == ST_WAIT) begin
                word_reg <= {ADDR_W{1'b0}};
            end else if (pass_rd) begin
                word_reg <= word_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};
            end
            if (store_start) begin
                pass_reg       <= pass_reg + 1'b1;
                first_pass_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Entry walker, A row by row then B
    // ------------------------------------------------------------------------
    reg  [INDEX_W-1:0] walk_i_reg;
    reg  [INDEX_W-1:0] walk_j_reg;
    reg                walk_b_reg;
    reg                walk_end_reg;

    wire [INDEX_W-1:0] last_basis = num_basis[INDEX_W-1:0] - 1'b1;
    wire               walk_step = (state_reg == ST_SETUP) && (cfg_q_reg != MACS[MAC_COUNT_W-1:0]);
    wire               walk_valid = !walk_end_reg;

    always @(posedge clk) begin
        if (!rst_n || stop) begin
            walk_i_reg   <= {INDEX_W{1'b0}};
            walk_j_reg   <= {INDEX_W{1'b0}};
            walk_b_reg   <= 1'b0;
            walk_end_reg <= 1'b1;
        end else if (job_start) begin
            walk_i_reg   <= {INDEX_W{1'b0}};
            walk_j_reg   <= {INDEX_W{1'b0}};
            walk_b_reg   <= 1'b0;
            walk_end_reg <= (num_basis == {NUM_BASIS_W{1'b0}});
        end else if (walk_step && walk_valid) begin
            if (walk_b_reg) begin
                walk_i_reg <= walk_i_reg + 1'b1;
                if (walk_i_reg == last_basis) begin
                    walk_end_reg <= 1'b1;
                end
            end else if (walk_j_reg == last_basis) begin
                if (walk_i_reg == last_basis) begin
                    walk_b_reg <= 1'b1;
                    walk_i_reg <= {INDEX_W{1'b0}};
                end else begin
                    walk_i_reg <= walk_i_reg + 1'b1;
                    walk_j_reg <= walk_i_reg + 1'b1;
                end
            end else begin
                walk_j_reg <= walk_j_reg + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Pass configuration, {power, env delay, sig delay} per operand
    // ------------------------------------------------------------------------
    function [CFG_W-1:0] decode;
        input [BASIS_CFG_W-1:0] basis_entry;
        input [`HLD_DPD_NUM_TERMS*TERM_CFG_W-1:0] terms;
        reg [TERM_CFG_W-1:0] term_bits;
        begin
            term_bits = terms[TERM_CFG_W*basis_entry[TERM_SEL_W-1:0]+:TERM_CFG_W];
            decode    = {basis_entry[BASIS_CFG_W-1:TERM_SEL_W], term_bits};
        end
    endfunction

    reg [MACS*CFG_W-1:0] cfg_left_reg;
    reg [MACS*CFG_W-1:0] cfg_right_reg;
    reg [      MACS-1:0] cfg_z_reg;
    reg [      MACS-1:0] cfg_valid_reg;

    always @(posedge clk) begin
        if (!rst_n || stop) begin
            cfg_q_reg      <= {MAC_COUNT_W{1'b0}};
            cfg_count_reg  <= {MAC_COUNT_W{1'b0}};
            cfg_z_pass_reg <= 1'b0;
            cfg_valid_reg  <= {MACS{1'b0}};
        end else if (job_start || store_start) begin
            cfg_q_reg      <= {MAC_COUNT_W{1'b0}};
            cfg_count_reg  <= {MAC_COUNT_W{1'b0}};
            cfg_z_pass_reg <= 1'b0;
        end else if (walk_step) begin
            cfg_q_reg                                 <= cfg_q_reg + 1'b1;
            cfg_valid_reg[cfg_q_reg[MAC_COUNT_W-2:0]] <= walk_valid;
            if (walk_valid) begin
                cfg_count_reg <= cfg_count_reg + 1'b1;
                if (walk_b_reg) begin
                    cfg_z_pass_reg <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (walk_step) begin
            cfg_left_reg[CFG_W*cfg_q_reg[MAC_COUNT_W-2:0]+:CFG_W] <= decode(
                basis[BASIS_CFG_W*walk_i_reg+:BASIS_CFG_W], term_cfg
            );
            cfg_right_reg[CFG_W*cfg_q_reg[MAC_COUNT_W-2:0]+:CFG_W] <= decode(
                basis[BASIS_CFG_W*walk_j_reg+:BASIS_CFG_W], term_cfg
            );
            cfg_z_reg[cfg_q_reg[MAC_COUNT_W-2:0]] <= walk_b_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Pass read data, both lanes three clocks after the read
    // ------------------------------------------------------------------------
    reg     [READ_LAT-1:0] read_tag_reg;
    reg     [  ADDR_W-1:0] read_word_reg                               [0:READ_LAT-1];
    reg     [    IQ_W-1:0] hold_u_reg;
    reg     [   2*Z_W-1:0] hold_z_reg;
    reg     [    ADDR_W:0] hold_n_reg;
    reg                    hold_valid_reg;
    reg     [   TAG_W-1:0] s_tag_reg;
    reg     [    IQ_W-1:0] s_u_reg;
    reg     [   2*Z_W-1:0] s_z_reg;
    integer                stage;
    integer                tag_stage;
    integer                z_stage;

    wire                   read_valid = read_tag_reg[READ_LAT-1];
    wire    [  ADDR_W-1:0] read_word = read_word_reg[READ_LAT-1];
    wire    [    ADDR_W:0] read_n = {read_word, 1'b0};
    wire    [    ADDR_W:0] sample_n = read_valid ? read_n : hold_n_reg;
    wire                   sample_valid = read_valid || hold_valid_reg;

    always @(posedge clk) begin
        if (!rst_n || stop) begin
            read_tag_reg   <= {READ_LAT{1'b0}};
            hold_valid_reg <= 1'b0;
            s_tag_reg      <= {TAG_W{1'b0}};
        end else begin
            read_tag_reg         <= {read_tag_reg[READ_LAT-2:0], pass_rd};
            hold_valid_reg       <= read_valid;
            s_tag_reg[TAG_VALID] <= sample_valid;
            s_tag_reg[TAG_ACC]   <= sample_valid && (sample_n >= FIRST_N);
            s_tag_reg[TAG_FIRST] <= sample_valid && (sample_n == FIRST_N);
            s_tag_reg[TAG_LAST]  <= sample_valid && (sample_n == LAST_N);
        end
    end

    always @(posedge clk) begin
        read_word_reg[0] <= word_reg;
        for (stage = 1; stage < READ_LAT; stage = stage + 1) begin
            read_word_reg[stage] <= read_word_reg[stage-1];
        end
        if (read_valid) begin
            s_u_reg    <= buf_rdata[IQ_W-1:0];
            s_z_reg    <= buf_rdata[2*DATA_W+2*Z_W-1:2*DATA_W];
            hold_u_reg <= buf_rdata[DATA_W+IQ_W-1:DATA_W];
            hold_z_reg <= buf_rdata[3*DATA_W+2*Z_W-1:3*DATA_W];
            hold_n_reg <= {read_word, 1'b1};
        end else begin
            s_u_reg <= hold_u_reg;
            s_z_reg <= hold_z_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Highest bin
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            hr_reg <= {BIN_W{1'b0}};
        end else if (job_start) begin
            hr_reg <= {BIN_W{1'b0}};
        end else if (busy_reg && idx_valid && (idx > hr_reg)) begin
            hr_reg <= idx;
        end
    end

    // ------------------------------------------------------------------------
    // Tag and target alignment to the generator outputs
    // ------------------------------------------------------------------------
    reg [  TAG_W-1:0] gen_tag_reg  [0:GEN_LAT-1];
    reg [  2*Z_W-1:0] gen_z_reg    [0:GEN_LAT-1];
    reg [MAC_LAT-1:0] end_line_reg;

    always @(posedge clk) begin
        if (!rst_n || stop) begin
            for (tag_stage = 0; tag_stage < GEN_LAT; tag_stage = tag_stage + 1) begin
                gen_tag_reg[tag_stage] <= {TAG_W{1'b0}};
            end
            end_line_reg <= {MAC_LAT{1'b0}};
        end else begin
            gen_tag_reg[0] <= hist_tag;
            for (tag_stage = 1; tag_stage < GEN_LAT; tag_stage = tag_stage + 1) begin
                gen_tag_reg[tag_stage] <= gen_tag_reg[tag_stage-1];
            end
            end_line_reg <= {end_line_reg[MAC_LAT-2:0], gen_tag_reg[GEN_LAT-1][TAG_LAST]};
        end
    end

    always @(posedge clk) begin
        gen_z_reg[0] <= hist_z;
        for (z_stage = 1; z_stage < GEN_LAT; z_stage = z_stage + 1) begin
            gen_z_reg[z_stage] <= gen_z_reg[z_stage-1];
        end
    end

    wire [TAG_W-1:0] mac_tag = gen_tag_reg[GEN_LAT-1];
    wire [2*Z_W-1:0] mac_z = gen_z_reg[GEN_LAT-1];

    assign pass_end = end_line_reg[MAC_LAT-1];

    // ------------------------------------------------------------------------
    // Multiply-accumulator operands
    // ------------------------------------------------------------------------
    genvar q;
    generate
        for (q = 0; q < MACS; q = q + 1) begin : g_mac
            wire [IQ_W-1:0] phi = right_phi[IQ_W*q+:IQ_W];
            wire [2*Z_W-1:0] right_ext = {
                {(Z_W - SAMPLE_W) {phi[IQ_W-1]}},
                phi[IQ_W-1:SAMPLE_W],
                {(Z_W - SAMPLE_W) {phi[SAMPLE_W-1]}},
                phi[SAMPLE_W-1:0]
            };

            assign mac_acc_en[q]             = mac_tag[TAG_ACC] && cfg_valid_reg[q];
            assign mac_right[2*Z_W*q+:2*Z_W] = cfg_z_reg[q] ? mac_z : right_ext;
        end
    endgenerate

    assign mac_acc_first = mac_tag[TAG_FIRST];

    // ------------------------------------------------------------------------
    // Buffer port registers
    // ------------------------------------------------------------------------
    wire [NUM_SLOTS-1:0] en_next = {
        pass_obs || ((target_obs_rd || target_obs_wr) && target_lane),
        pass_obs || ((target_obs_rd || target_obs_wr) && !target_lane),
        pass_rd || (target_tx_rd && target_lane),
        pass_rd || (target_tx_rd && !target_lane)
    };
    wire [NUM_SLOTS-1:0] wr_next = {
        target_obs_wr && target_lane, target_obs_wr && !target_lane, 2'b00
    };
    wire [ADDR_W-1:0] tx_addr_next = pass_rd ? word_reg : target_addr;
    wire [ADDR_W-1:0] obs_addr_next = pass_obs ? word_reg : target_addr;

    reg [NUM_SLOTS-1:0] buf_en_reg;
    reg [NUM_SLOTS-1:0] buf_wr_reg;
    reg [ADDR_W-1:0] tx_addr_reg;
    reg [ADDR_W-1:0] obs_addr_reg;
    reg [DATA_W-1:0] buf_wdata_reg;

    always @(posedge clk) begin
        if (!rst_n || stop || job_end) begin
            buf_en_reg <= {NUM_SLOTS{1'b0}};
            buf_wr_reg <= {NUM_SLOTS{1'b0}};
        end else begin
            buf_en_reg <= busy_reg ? en_next : {NUM_SLOTS{1'b0}};
            buf_wr_reg <= busy_reg ? wr_next : {NUM_SLOTS{1'b0}};
        end
    end

    always @(posedge clk) begin
        tx_addr_reg   <= tx_addr_next;
        obs_addr_reg  <= obs_addr_next;
        buf_wdata_reg <= target_wdata;
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign target_start = job_start && (num_basis != {NUM_BASIS_W{1'b0}});
    assign store_cancel = stop || job_start;
    assign store_count  = cfg_count_reg;
    assign store_pass   = pass_reg;
    assign phase        = phase_reg;
    assign z_ready      = z_ready_reg;
    assign stream_tag   = s_tag_reg;
    assign stream_u     = s_u_reg;
    assign stream_z     = s_z_reg;
    assign cfg_left     = cfg_left_reg;
    assign cfg_right    = cfg_right_reg;
    assign buf_en       = buf_en_reg;
    assign buf_wr       = buf_wr_reg;
    assign buf_addr     = {obs_addr_reg, obs_addr_reg, tx_addr_reg, tx_addr_reg};
    assign buf_wdata    = {buf_wdata_reg, buf_wdata_reg, {2 * DATA_W{1'b0}}};
    assign busy         = busy_reg;
    assign done         = done_reg;
    assign highest_bin  = hr_reg;

endmodule
