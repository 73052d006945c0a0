// ============================================================================
// hld_path_regs.v : registers, counters and commands of one path
// ============================================================================

`include "hld_defs.vh"

module hld_path_regs (
    input wire clk,
    input wire rst_n,

    // register access inside the path window, word offset from the path base
    input  wire                        wr_en,
    input  wire [                 9:0] wr_word,
    input  wire [`HLD_AXIL_DATA_W-1:0] wr_data,
    output wire                        wr_error,
    input  wire [                 9:0] rd_word,
    output wire [`HLD_AXIL_DATA_W-1:0] rd_data,
    output wire                        rd_error,

    // path control
    output wire                                                     path_reset,
    output wire [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh1,
    output wire [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh2,
    output wire [                            `HLD_NUM_CARRIERS-1:0] car_enable,
    output wire [            `HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] car_freq,
    output wire [          `HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] car_weight,
    output wire [`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] car_proto,
    output wire                                                     cfr_commit,
    output wire                                                     swap_req,
    output wire [                              `HLD_BOUNDARY_W-1:0] boundary_period,
    output wire [                              `HLD_BOUNDARY_W-1:0] boundary_offset,
    output wire                                                     boundary_restart,
    output wire                                                     dpd_term_wr,
    output wire [                              `HLD_DPD_TERM_W-1:0] dpd_term_sel,
    output wire [                              `HLD_TERM_CFG_W-1:0] dpd_term_wdata,
    input  wire [           `HLD_DPD_NUM_TERMS*`HLD_TERM_CFG_W-1:0] dpd_term_rdata,
    output wire                                                     dpd_lut_wr,
    output wire [                              `HLD_DPD_TERM_W-1:0] dpd_lut_term,
    output wire [                              `HLD_LUT_ADDR_W-1:0] dpd_lut_idx,
    output wire [                             `HLD_LUT_ENTRY_W-1:0] dpd_lut_wdata,

    // path status
    input wire                    commit_pending,
    input wire                    cfr_bank,
    input wire                    cfr_active,
    input wire                    dpd_bank,
    input wire                    dpd_valid,
    input wire                    swap_armed,
    input wire                    swap_hold,
    input wire                    dpd_write_blocked,
    input wire                    engine_owns,
    input wire                    engine_owns_next,
    input wire [             1:0] mode_req,
    input wire [             1:0] mode,
    input wire [`HLD_INDEX_W-1:0] sample_index,
    input wire [`HLD_INDEX_W-1:0] swap_index,
    input wire [`HLD_INDEX_W-1:0] switch_index,

    // path events
    input wire ev_underflow,
    input wire ev_pulse1,
    input wire ev_clip1,
    input wire ev_pulse2,
    input wire ev_clip2
);

    // ------------------------------------------------------------------------
    // Sizes and register kinds
    // ------------------------------------------------------------------------
    localparam DATA_W = `HLD_AXIL_DATA_W;
    localparam THRESH_W = `HLD_CFR_THRESH_W;
    localparam NUM_CAR = `HLD_NUM_CARRIERS;
    localparam FREQ_W = `HLD_CAR_FREQ_W;
    localparam WEIGHT_W = `HLD_CAR_WEIGHT_W;
    localparam PROTO_LEN = `HLD_PROTO_LEN;
    localparam PROTO_W = `HLD_PROTO_W;
    localparam NUM_PROTO = NUM_CAR * PROTO_LEN;
    localparam PROTO_SEL_W = 6;
    localparam BOUNDARY_W = `HLD_BOUNDARY_W;
    localparam TERM_W = `HLD_DPD_TERM_W;
    localparam TERM_CFG_W = `HLD_TERM_CFG_W;
    localparam LUT_ADDR_W = `HLD_LUT_ADDR_W;
    localparam COEF_W = `HLD_LUT_COEF_W;
    localparam NUM_COUNT = 5;

    localparam KIND_W = 5;
    localparam [KIND_W-1:0] KIND_NONE = 5'd0;
    localparam [KIND_W-1:0] KIND_PATH_CTRL = 5'd1;
    localparam [KIND_W-1:0] KIND_PATH_STATUS = 5'd2;
    localparam [KIND_W-1:0] KIND_SWAP_REQ = 5'd3;
    localparam [KIND_W-1:0] KIND_BOUNDARY_PERIOD = 5'd4;
    localparam [KIND_W-1:0] KIND_BOUNDARY_OFFSET = 5'd5;
    localparam [KIND_W-1:0] KIND_SAMPLE_INDEX = 5'd6;
    localparam [KIND_W-1:0] KIND_SWAP_INDEX = 5'd7;
    localparam [KIND_W-1:0] KIND_SWITCH_INDEX = 5'd8;
    localparam [KIND_W-1:0] KIND_COUNT = 5'd9;
    localparam [KIND_W-1:0] KIND_THRESH1 = 5'd10;
    localparam [KIND_W-1:0] KIND_THRESH2 = 5'd11;
    localparam [KIND_W-1:0] KIND_COMMIT = 5'd12;
    localparam [KIND_W-1:0] KIND_CAR_CTRL = 5'd13;
    localparam [KIND_W-1:0] KIND_CAR_FREQ = 5'd14;
    localparam [KIND_W-1:0] KIND_CAR_WEIGHT = 5'd15;
    localparam [KIND_W-1:0] KIND_CAR_PROTO = 5'd16;
    localparam [KIND_W-1:0] KIND_TERM_CFG = 5'd17;
    localparam [KIND_W-1:0] KIND_LUT_STAGE = 5'd18;
    localparam [KIND_W-1:0] KIND_LUT = 5'd19;

    // Word offsets of the registers below 0x100
    localparam [5:0] WORD_PATH_CTRL = 6'h00;
    localparam [5:0] WORD_PATH_STATUS = 6'h01;
    localparam [5:0] WORD_SWAP_REQ = 6'h02;
    localparam [5:0] WORD_BOUNDARY_PERIOD = 6'h03;
    localparam [5:0] WORD_BOUNDARY_OFFSET = 6'h04;
    localparam [5:0] WORD_SAMPLE_INDEX = 6'h05;
    localparam [5:0] WORD_SWAP_INDEX = 6'h06;
    localparam [5:0] WORD_SWITCH_INDEX = 6'h07;
    localparam [5:0] WORD_UNDERFLOW_COUNT = 6'h08;
    localparam [5:0] WORD_CFR1_PULSE_COUNT = 6'h09;
    localparam [5:0] WORD_CFR1_CLIP_COUNT = 6'h0A;
    localparam [5:0] WORD_CFR2_PULSE_COUNT = 6'h0B;
    localparam [5:0] WORD_CFR2_CLIP_COUNT = 6'h0C;
    localparam [5:0] WORD_CFR_THRESH1 = 6'h10;
    localparam [5:0] WORD_CFR_THRESH2 = 6'h11;
    localparam [5:0] WORD_CFR_COMMIT = 6'h12;
    localparam [5:0] WORD_CAR0_CTRL = 6'h14;
    localparam [5:0] WORD_CAR0_FREQ = 6'h15;
    localparam [5:0] WORD_CAR0_WEIGHT = 6'h16;
    localparam [5:0] WORD_CAR1_CTRL = 6'h18;
    localparam [5:0] WORD_CAR1_FREQ = 6'h19;
    localparam [5:0] WORD_CAR1_WEIGHT = 6'h1A;

    // Window bases, word bits [9:6] or [9:3]
    localparam [3:0] PAGE_LOW = 4'h0;
    localparam [3:0] PAGE_PROTO = 4'h1;
    localparam [6:0] BLOCK_TERM_CFG = 7'h10;
    localparam [9:0] WORD_LUT_STAGE = 10'h090;

    // Clocks an issued command is held busy while its status is not yet seen
    localparam FLIGHT_W = 2;
    localparam [FLIGHT_W-1:0] FLIGHT_LAST = 2'd3;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    function [KIND_W-1:0] decode_kind;
        input [9:0] word;
        begin
            decode_kind = KIND_NONE;
            if (word[9]) begin
                decode_kind = KIND_LUT;
            end else if (word == WORD_LUT_STAGE) begin
                decode_kind = KIND_LUT_STAGE;
            end else if (word[9:3] == BLOCK_TERM_CFG) begin
                decode_kind = KIND_TERM_CFG;
            end else if (word[9:6] == PAGE_PROTO) begin
                if (word[4:0] < PROTO_LEN) begin
                    decode_kind = KIND_CAR_PROTO;
                end
            end else if (word[9:6] == PAGE_LOW) begin
                case (word[5:0])
                    WORD_PATH_CTRL:        decode_kind = KIND_PATH_CTRL;
                    WORD_PATH_STATUS:      decode_kind = KIND_PATH_STATUS;
                    WORD_SWAP_REQ:         decode_kind = KIND_SWAP_REQ;
                    WORD_BOUNDARY_PERIOD:  decode_kind = KIND_BOUNDARY_PERIOD;
                    WORD_BOUNDARY_OFFSET:  decode_kind = KIND_BOUNDARY_OFFSET;
                    WORD_SAMPLE_INDEX:     decode_kind = KIND_SAMPLE_INDEX;
                    WORD_SWAP_INDEX:       decode_kind = KIND_SWAP_INDEX;
                    WORD_SWITCH_INDEX:     decode_kind = KIND_SWITCH_INDEX;
                    WORD_UNDERFLOW_COUNT:  decode_kind = KIND_COUNT;
                    WORD_CFR1_PULSE_COUNT: decode_kind = KIND_COUNT;
                    WORD_CFR1_CLIP_COUNT:  decode_kind = KIND_COUNT;
                    WORD_CFR2_PULSE_COUNT: decode_kind = KIND_COUNT;
                    WORD_CFR2_CLIP_COUNT:  decode_kind = KIND_COUNT;
                    WORD_CFR_THRESH1:      decode_kind = KIND_THRESH1;
                    WORD_CFR_THRESH2:      decode_kind = KIND_THRESH2;
                    WORD_CFR_COMMIT:       decode_kind = KIND_COMMIT;
                    WORD_CAR0_CTRL:        decode_kind = KIND_CAR_CTRL;
                    WORD_CAR0_FREQ:        decode_kind = KIND_CAR_FREQ;
                    WORD_CAR0_WEIGHT:      decode_kind = KIND_CAR_WEIGHT;
                    WORD_CAR1_CTRL:        decode_kind = KIND_CAR_CTRL;
                    WORD_CAR1_FREQ:        decode_kind = KIND_CAR_FREQ;
                    WORD_CAR1_WEIGHT:      decode_kind = KIND_CAR_WEIGHT;
                    default:               decode_kind = KIND_NONE;
                endcase
            end
        end
    endfunction

    wire [     KIND_W-1:0] wr_kind;
    wire [     KIND_W-1:0] rd_kind;
    wire                   wr_car;
    wire                   rd_car;
    wire [PROTO_SEL_W-1:0] wr_proto_sel;
    wire [PROTO_SEL_W-1:0] rd_proto_sel;
    wire [            2:0] wr_count_sel;
    wire [            2:0] rd_count_sel;

    assign wr_kind      = decode_kind(wr_word);
    assign rd_kind      = decode_kind(rd_word);

    // Carrier 1 sits at +0x10 in the low page and +0x80 in the prototype page
    assign wr_car       = (wr_word[9:6] == PAGE_PROTO) ? wr_word[5] : wr_word[3];
    assign rd_car       = (rd_word[9:6] == PAGE_PROTO) ? rd_word[5] : rd_word[3];

    // Prototype entry c*25 + k
    assign wr_proto_sel = {1'b0, wr_word[4:0]} + (wr_word[5] ? PROTO_LEN[PROTO_SEL_W-1:0] : 0);
    assign rd_proto_sel = {1'b0, rd_word[4:0]} + (rd_word[5] ? PROTO_LEN[PROTO_SEL_W-1:0] : 0);

    // Counter number from UNDERFLOW_COUNT upwards
    assign wr_count_sel = wr_word[2:0];
    assign rd_count_sel = rd_word[2:0];

    // ------------------------------------------------------------------------
    // Busy state and write acceptance
    // ------------------------------------------------------------------------
    // The path status arrives a clock or two after a command, so every issued
    // command is kept busy here until the path reports it or FLIGHT_LAST
    // clocks have passed. Without this a second commit, or a bank write after
    // a swap request, could slip through before the status rises. A swap
    // request that a capture holds is not armed until the handover, so it
    // starts no flight and a second request merges with it.
    reg                 commit_flight_reg;
    reg                 commit_flight_next;
    reg  [FLIGHT_W-1:0] commit_age_reg;
    reg  [FLIGHT_W-1:0] commit_age_next;
    reg                 swap_flight_reg;
    reg                 swap_flight_next;
    reg  [FLIGHT_W-1:0] swap_age_reg;
    reg  [FLIGHT_W-1:0] swap_age_next;
    reg                 path_ctrl_reset_reg;

    wire                commit_busy;
    wire                swap_busy;
    wire                bank_blocked;
    wire                write_blocked;
    wire                swap_barred;
    wire                bank_barred;
    wire                command;
    reg                 read_only;
    reg                 commit_kind;
    reg                 swap_kind;
    reg                 bank_kind;
    wire                flight_refused;
    wire                status_refused;
    wire                wr_accept;

    // The ready terms are kept as nets, because synthesis otherwise merges
    // the decode with the late status ports and puts the ports deeper in the
    // command strobes.
    (* keep *)
    wire                commit_ready;
    (* keep *)
    wire                swap_ready;

    // Reserved data bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    wire                unused_data;
    assign unused_data   = ^wr_data[DATA_W-1:BOUNDARY_W];
    /* verilator lint_on UNUSEDSIGNAL */

    assign commit_busy   = commit_pending || commit_flight_reg;
    assign swap_busy     = swap_armed || swap_flight_reg;
    assign bank_blocked  = dpd_write_blocked || swap_armed;
    assign write_blocked = bank_blocked || swap_flight_reg;
    assign swap_barred   = swap_armed || engine_owns_next;
    assign bank_barred   = bank_blocked || engine_owns_next;
    assign command       = wr_data[0];

    // Writes by the guard that can refuse them
    always @* begin
        read_only   = 1'b0;
        commit_kind = 1'b0;
        swap_kind   = 1'b0;
        bank_kind   = 1'b0;
        case (wr_kind)
            KIND_NONE:         read_only = 1'b1;
            KIND_PATH_STATUS:  read_only = 1'b1;
            KIND_SAMPLE_INDEX: read_only = 1'b1;
            KIND_SWAP_INDEX:   read_only = 1'b1;
            KIND_SWITCH_INDEX: read_only = 1'b1;
            KIND_SWAP_REQ:     swap_kind = command;
            KIND_COMMIT:       commit_kind = command;
            KIND_THRESH1:      commit_kind = 1'b1;
            KIND_THRESH2:      commit_kind = 1'b1;
            KIND_CAR_CTRL:     commit_kind = 1'b1;
            KIND_CAR_FREQ:     commit_kind = 1'b1;
            KIND_CAR_WEIGHT:   commit_kind = 1'b1;
            KIND_CAR_PROTO:    commit_kind = 1'b1;
            KIND_TERM_CFG:     bank_kind = 1'b1;
            KIND_LUT:          bank_kind = 1'b1;
            default:           ;
        endcase
    end

    // The status and ownership ports arrive late in the clock, so they join
    // the decode and the flight registers only in the last gates of the
    // refusal and of every command strobe.
    assign flight_refused = (commit_kind && commit_flight_reg) ||
        ((swap_kind || bank_kind) && swap_flight_reg);
    assign status_refused = (commit_kind && commit_pending) || (swap_kind && swap_barred) ||
        (bank_kind && bank_barred);
    assign wr_error  = read_only || flight_refused || status_refused;
    assign wr_accept = wr_en && !wr_error;

    assign commit_ready = wr_en && (wr_kind == KIND_COMMIT) && command && !commit_flight_reg;
    assign swap_ready   = wr_en && (wr_kind == KIND_SWAP_REQ) && command && !swap_flight_reg;

    assign cfr_commit = commit_ready && !commit_pending;
    assign swap_req   = swap_ready && !swap_barred;

    // Boundary writes are never refused
    assign boundary_restart = wr_en &&
        ((wr_kind == KIND_BOUNDARY_PERIOD) || (wr_kind == KIND_BOUNDARY_OFFSET));

    // A path held in reset drops a commit, so none is waited for
    always @* begin
        commit_flight_next = commit_flight_reg;
        commit_age_next    = commit_age_reg + 1'b1;
        if (cfr_commit) begin
            commit_flight_next = !path_ctrl_reset_reg;
            commit_age_next    = {FLIGHT_W{1'b0}};
        end else if (commit_pending || path_ctrl_reset_reg || (commit_age_reg == FLIGHT_LAST)) begin
            commit_flight_next = 1'b0;
        end
    end

    always @* begin
        swap_flight_next = swap_flight_reg;
        swap_age_next    = swap_age_reg + 1'b1;
        if (swap_req) begin
            swap_flight_next = !swap_hold;
            swap_age_next    = {FLIGHT_W{1'b0}};
        end else if (swap_armed || (swap_age_reg == FLIGHT_LAST)) begin
            swap_flight_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            commit_flight_reg <= 1'b0;
            commit_age_reg    <= {FLIGHT_W{1'b0}};
            swap_flight_reg   <= 1'b0;
            swap_age_reg      <= {FLIGHT_W{1'b0}};
        end else begin
            commit_flight_reg <= commit_flight_next;
            commit_age_reg    <= commit_age_next;
            swap_flight_reg   <= swap_flight_next;
            swap_age_reg      <= swap_age_next;
        end
    end

    // ------------------------------------------------------------------------
    // Configuration registers
    // ------------------------------------------------------------------------
    localparam [BOUNDARY_W-1:0] PERIOD_RESET = 1;

    reg                         path_ctrl_reset_next;
    reg [       BOUNDARY_W-1:0] boundary_period_reg;
    reg [       BOUNDARY_W-1:0] boundary_period_next;
    reg [       BOUNDARY_W-1:0] boundary_offset_reg;
    reg [       BOUNDARY_W-1:0] boundary_offset_next;
    reg [         THRESH_W-1:0] thresh1_reg;
    reg [         THRESH_W-1:0] thresh1_next;
    reg [         THRESH_W-1:0] thresh2_reg;
    reg [         THRESH_W-1:0] thresh2_next;
    reg [          NUM_CAR-1:0] car_enable_reg;
    reg [          NUM_CAR-1:0] car_enable_next;
    reg [   NUM_CAR*FREQ_W-1:0] car_freq_reg;
    reg [   NUM_CAR*FREQ_W-1:0] car_freq_next;
    reg [ NUM_CAR*WEIGHT_W-1:0] car_weight_reg;
    reg [ NUM_CAR*WEIGHT_W-1:0] car_weight_next;
    reg [NUM_PROTO*PROTO_W-1:0] car_proto_reg;
    reg [NUM_PROTO*PROTO_W-1:0] car_proto_next;
    reg [           COEF_W-1:0] lut_stage_reg;
    reg [           COEF_W-1:0] lut_stage_next;

    always @* begin
        path_ctrl_reset_next = path_ctrl_reset_reg;
        boundary_period_next = boundary_period_reg;
        boundary_offset_next = boundary_offset_reg;
        thresh1_next         = thresh1_reg;
        thresh2_next         = thresh2_reg;
        car_enable_next      = car_enable_reg;
        car_freq_next        = car_freq_reg;
        car_weight_next      = car_weight_reg;
        car_proto_next       = car_proto_reg;
        lut_stage_next       = lut_stage_reg;

        if (wr_accept) begin
            case (wr_kind)
                KIND_PATH_CTRL:       path_ctrl_reset_next = wr_data[0];
                KIND_BOUNDARY_PERIOD: boundary_period_next = wr_data[BOUNDARY_W-1:0];
                KIND_BOUNDARY_OFFSET: boundary_offset_next = wr_data[BOUNDARY_W-1:0];
                KIND_THRESH1:         thresh1_next = wr_data[THRESH_W-1:0];
                KIND_THRESH2:         thresh2_next = wr_data[THRESH_W-1:0];
                KIND_CAR_CTRL:        car_enable_next[wr_car] = wr_data[0];
                KIND_CAR_FREQ:        car_freq_next[wr_car*FREQ_W+:FREQ_W] = wr_data[FREQ_W-1:0];
                KIND_CAR_WEIGHT: begin
                    car_weight_next[wr_car*WEIGHT_W+:WEIGHT_W] = wr_data[WEIGHT_W-1:0];
                end
                KIND_CAR_PROTO: begin
                    car_proto_next[wr_proto_sel*PROTO_W+:PROTO_W] = wr_data[PROTO_W-1:0];
                end
                KIND_LUT_STAGE:       lut_stage_next = wr_data[COEF_W-1:0];
                default:              ;
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            path_ctrl_reset_reg <= 1'b0;
            boundary_period_reg <= PERIOD_RESET;
            boundary_offset_reg <= {BOUNDARY_W{1'b0}};
            thresh1_reg         <= {THRESH_W{1'b0}};
            thresh2_reg         <= {THRESH_W{1'b0}};
            car_enable_reg      <= {NUM_CAR{1'b0}};
            car_freq_reg        <= {(NUM_CAR * FREQ_W) {1'b0}};
            car_weight_reg      <= {(NUM_CAR * WEIGHT_W) {1'b0}};
            car_proto_reg       <= {(NUM_PROTO * PROTO_W) {1'b0}};
            lut_stage_reg       <= {COEF_W{1'b0}};
        end else begin
            path_ctrl_reset_reg <= path_ctrl_reset_next;
            boundary_period_reg <= boundary_period_next;
            boundary_offset_reg <= boundary_offset_next;
            thresh1_reg         <= thresh1_next;
            thresh2_reg         <= thresh2_next;
            car_enable_reg      <= car_enable_next;
            car_freq_reg        <= car_freq_next;
            car_weight_reg      <= car_weight_next;
            car_proto_reg       <= car_proto_next;
            lut_stage_reg       <= lut_stage_next;
        end
    end

    assign path_reset      = path_ctrl_reset_reg;
    assign cfr_thresh1     = thresh1_reg;
    assign cfr_thresh2     = thresh2_reg;
    assign car_enable      = car_enable_reg;
    assign car_freq        = car_freq_reg;
    assign car_weight      = car_weight_reg;
    assign car_proto       = car_proto_reg;
    assign boundary_period = boundary_period_reg;
    assign boundary_offset = boundary_offset_reg;

    // ------------------------------------------------------------------------
    // Inactive bank writes
    // ------------------------------------------------------------------------
    // The bank select in the top follows the registered mode. A write accepted
    // in the clock in which the path leaves ADAPT is judged by the new mode
    // while the engine still holds the select, so it is passed on one clock
    // later. The register file leaves two clocks between writes, so the late
    // write meets no other.
    reg               late_term_wr_reg;
    reg               late_lut_wr_reg;
    reg  [       8:0] late_word_reg;
    reg  [COEF_W-1:0] late_data_reg;

    (* keep *)
    wire              term_ready;
    (* keep *)
    wire              lut_ready;
    wire              term_accept;
    wire              lut_accept;
    wire              bank_direct;
    wire              late_write;
    wire [       8:0] bank_word;
    wire [COEF_W-1:0] bank_data;

    assign term_ready  = wr_en && (wr_kind == KIND_TERM_CFG) && !swap_flight_reg;
    assign lut_ready   = wr_en && (wr_kind == KIND_LUT) && !swap_flight_reg;
    assign term_accept = term_ready && !bank_barred;
    assign lut_accept  = lut_ready && !bank_barred;

    // Accepted and passed on in its own clock. The strobes take this term of
    // their own rather than the accept terms, whose fanout to the capture
    // enables would slow the late ports.
    assign bank_direct = !(bank_barred || engine_owns);

    always @(posedge clk) begin
        if (!rst_n) begin
            late_term_wr_reg <= 1'b0;
            late_lut_wr_reg  <= 1'b0;
        end else begin
            late_term_wr_reg <= term_accept && engine_owns;
            late_lut_wr_reg  <= lut_accept && engine_owns;
        end
    end

    always @(posedge clk) begin
        if (term_accept || lut_accept) begin
            late_word_reg <= wr_word[8:0];
            late_data_reg <= wr_data[COEF_W-1:0];
        end
    end

    assign late_write     = late_term_wr_reg || late_lut_wr_reg;
    assign bank_word      = late_write ? late_word_reg : wr_word[8:0];
    assign bank_data      = late_write ? late_data_reg : wr_data[COEF_W-1:0];

    assign dpd_term_wr    = (term_ready && bank_direct) || late_term_wr_reg;
    assign dpd_lut_wr     = (lut_ready && bank_direct) || late_lut_wr_reg;
    assign dpd_term_sel   = bank_word[2:0];
    assign dpd_term_wdata = bank_data[TERM_CFG_W-1:0];
    assign dpd_lut_term   = bank_word[6+:TERM_W];
    assign dpd_lut_idx    = bank_word[0+:LUT_ADDR_W];
    assign dpd_lut_wdata  = {bank_data, lut_stage_reg};

    // ------------------------------------------------------------------------
    // Event counters
    // ------------------------------------------------------------------------
    wire [       NUM_COUNT-1:0] count_incr;
    wire [       NUM_COUNT-1:0] count_wr_clear;
    wire [NUM_COUNT*DATA_W-1:0] count_value;

    assign count_incr = {ev_clip2, ev_pulse2, ev_clip1, ev_pulse1, ev_underflow};

    genvar count;
    generate
        for (count = 0; count < NUM_COUNT; count = count + 1) begin : g_count
            assign count_wr_clear[count] = wr_accept && (wr_kind == KIND_COUNT) &&
                (wr_count_sel == count);

            hld_event_counter #(
                .COUNT_W(DATA_W)
            ) u_counter (
                .clk     (clk),
                .rst_n   (rst_n),
                .clear   (path_ctrl_reset_reg),
                .wr_clear(count_wr_clear[count]),
                .incr    (count_incr[count]),
                .count   (count_value[count*DATA_W+:DATA_W])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------
    wire        [ DATA_W-1:0] status_word;
    wire signed [ FREQ_W-1:0] rd_freq;
    wire signed [PROTO_W-1:0] rd_proto;
    reg         [ DATA_W-1:0] read_word;
    reg                       read_error;

    assign status_word = {
        20'd0,
        mode,
        mode_req,
        commit_busy,
        cfr_active,
        cfr_bank,
        write_blocked,
        swap_busy,
        dpd_valid,
        dpd_bank,
        path_ctrl_reset_reg
    };

    assign rd_freq = car_freq_reg[rd_car*FREQ_W+:FREQ_W];
    assign rd_proto = car_proto_reg[rd_proto_sel*PROTO_W+:PROTO_W];

    always @* begin
        read_word  = {DATA_W{1'b0}};
        read_error = 1'b0;
        case (rd_kind)
            KIND_NONE:            read_error = 1'b1;
            KIND_LUT:             read_error = 1'b1;
            KIND_PATH_CTRL:       read_word[0] = path_ctrl_reset_reg;
            KIND_PATH_STATUS:     read_word = status_word;
            KIND_BOUNDARY_PERIOD: read_word[BOUNDARY_W-1:0] = boundary_period_reg;
            KIND_BOUNDARY_OFFSET: read_word[BOUNDARY_W-1:0] = boundary_offset_reg;
            KIND_SAMPLE_INDEX:    read_word = sample_index;
            KIND_SWAP_INDEX:      read_word = swap_index;
            KIND_SWITCH_INDEX:    read_word = switch_index;
            KIND_COUNT:           read_word = count_value[rd_count_sel*DATA_W+:DATA_W];
            KIND_THRESH1:         read_word[THRESH_W-1:0] = thresh1_reg;
            KIND_THRESH2:         read_word[THRESH_W-1:0] = thresh2_reg;
            KIND_CAR_CTRL:        read_word[0] = car_enable_reg[rd_car];
            KIND_CAR_FREQ:        read_word = {{(DATA_W - FREQ_W) {rd_freq[FREQ_W-1]}}, rd_freq};
            KIND_CAR_WEIGHT: begin
                read_word[WEIGHT_W-1:0] = car_weight_reg[rd_car*WEIGHT_W+:WEIGHT_W];
            end
            KIND_CAR_PROTO: begin
                read_word = {{(DATA_W - PROTO_W) {rd_proto[PROTO_W-1]}}, rd_proto};
            end
            KIND_TERM_CFG: begin
                read_word[TERM_CFG_W-1:0] = dpd_term_rdata[rd_word[2:0]*TERM_CFG_W+:TERM_CFG_W];
            end
            KIND_LUT_STAGE:       read_word[COEF_W-1:0] = lut_stage_reg;
            default:              read_word = {DATA_W{1'b0}};
        endcase
    end

    assign rd_data  = read_word;
    assign rd_error = read_error;

endmodule
