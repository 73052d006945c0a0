// ============================================================================
// hld_eng_capture.v : observation select, settling and capture
// ============================================================================

`include "hld_defs.vh"

// Buffer slot order in the buf_* buses: 0 transmit lane 0, 1 transmit lane 1,
// 2 observed lane 0, 3 observed lane 1.
module hld_eng_capture (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                       start,
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    // The job ports are named alike in every engine unit
    /* verilator lint_off SYMRSVDWORD */
    input  wire                       abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                       busy,
    output wire                       done,
    output wire [ `HLD_OUTCOME_W-1:0] result,
    output wire [   `HLD_INDEX_W-1:0] capture_index,
    output wire [ `HLD_NUM_PATHS-1:0] holding,

    // configuration
    input wire [    `HLD_SETTLE_W-1:0] settle,
    input wire [`HLD_OBS_OFFSET_W-1:0] obs_offset,
    input wire [ `HLD_POWER_MIN_W-1:0] tx_power_min,
    input wire [ `HLD_POWER_MIN_W-1:0] obs_power_min,
    input wire [ `HLD_SAT_LIMIT_W-1:0] sat_limit,

    // transmit taps and swap state of every path
    input wire [             `HLD_NUM_PATHS-1:0] tap_adv,
    input wire [             `HLD_NUM_PATHS-1:0] tap_real,
    input wire [ `HLD_NUM_PATHS*`HLD_BEAT_W-1:0] tap_data,
    input wire [`HLD_NUM_PATHS*`HLD_INDEX_W-1:0] tap_index,
    input wire [             `HLD_NUM_PATHS-1:0] swap_armed,

    // observation stream
    input  wire                       s_axis_obs_tvalid,
    input  wire [    `HLD_BEAT_W-1:0] s_axis_obs_tdata,
    output wire [`HLD_PATH_SEL_W-1:0] obs_path_sel,

    // capture buffers, lane 0 and 1 of the transmit and observed windows
    output wire [                `HLD_BUF_SLOTS-1:0] buf_en,
    output wire [                `HLD_BUF_SLOTS-1:0] buf_wr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_ADDR_W-1:0] buf_addr,
    output wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_wdata,
    input  wire [`HLD_BUF_SLOTS*`HLD_BUF_DATA_W-1:0] buf_rdata
);

    // ------------------------------------------------------------------------
    // Sizes and states
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam PATH_SEL_W = `HLD_PATH_SEL_W;
    localparam BEAT_W = `HLD_BEAT_W;
    localparam IQ_W = `HLD_IQ_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam OUTCOME_W = `HLD_OUTCOME_W;
    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam NUM_SLOTS = `HLD_BUF_SLOTS;
    localparam COUNT_W = `HLD_SETTLE_W;
    localparam POWER_MIN_W = `HLD_POWER_MIN_W;
    localparam SAT_LIMIT_W = `HLD_SAT_LIMIT_W;
    localparam STATE_W = 2;
    localparam SEG_ADDR_W = $clog2(`HLD_SEGMENT_SAMPLES / 2);
    localparam CHECK_LAT = 5;
    localparam DRAIN_W = 3;
    localparam [DRAIN_W-1:0] DRAIN_CLOCKS = CHECK_LAT - 1;

    localparam [ADDR_W-1:0] LAST_BEAT = {ADDR_W{1'b1}};
    localparam [SEG_ADDR_W-1:0] SEG_FIRST = {SEG_ADDR_W{1'b0}};
    localparam [SEG_ADDR_W-1:0] SEG_LAST = {SEG_ADDR_W{1'b1}};
    localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};

    localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
    localparam [STATE_W-1:0] STATE_ARM = 2'd1;
    localparam [STATE_W-1:0] STATE_SETTLE = 2'd2;
    localparam [STATE_W-1:0] STATE_RUN = 2'd3;

    // ------------------------------------------------------------------------
    // Tap and observation registers
    // ------------------------------------------------------------------------
    // Both streams are registered once, so every decision below looks at the
    // port values of the previous clock.
    reg [PATH_SEL_W-1:0] path_reg;

    reg                  tap_adv_reg;
    reg                  tap_real_reg;
    reg                  tap_armed_reg;
    reg [    BEAT_W-1:0] tap_data_reg;
    reg [   INDEX_W-1:0] tap_index_reg;
    reg                  obs_valid_reg;
    reg [    BEAT_W-1:0] obs_data_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            tap_adv_reg   <= 1'b0;
            tap_real_reg  <= 1'b0;
            tap_armed_reg <= 1'b0;
            obs_valid_reg <= 1'b0;
        end else begin
            tap_adv_reg   <= tap_adv[path_reg];
            tap_real_reg  <= tap_real[path_reg];
            tap_armed_reg <= swap_armed[path_reg];
            obs_valid_reg <= s_axis_obs_tvalid;
        end
    end

    always @(posedge clk) begin
        tap_data_reg  <= tap_data[path_reg*BEAT_W+:BEAT_W];
        tap_index_reg <= tap_index[path_reg*INDEX_W+:INDEX_W];
        obs_data_reg  <= s_axis_obs_tdata;
    end

    // ------------------------------------------------------------------------
    // Job state
    // ------------------------------------------------------------------------
    reg  [    STATE_W-1:0] state_reg;
    reg  [    STATE_W-1:0] state_next;
    reg  [ PATH_SEL_W-1:0] path_next;
    reg  [    COUNT_W-1:0] settle_left_reg;
    reg  [    COUNT_W-1:0] settle_left_next;
    reg  [    COUNT_W-1:0] obs_wait_reg;
    reg  [    COUNT_W-1:0] obs_wait_next;
    reg                    tx_open_reg;
    reg                    tx_open_next;
    reg                    obs_open_reg;
    reg                    obs_open_next;
    reg  [     ADDR_W-1:0] tx_addr_reg;
    reg  [     ADDR_W-1:0] tx_addr_next;
    reg  [     ADDR_W-1:0] obs_addr_reg;
    reg  [     ADDR_W-1:0] obs_addr_next;

    reg  [POWER_MIN_W-1:0] tx_power_min_reg;
    reg  [POWER_MIN_W-1:0] obs_power_min_reg;
    reg  [SAT_LIMIT_W-1:0] sat_limit_reg;

    wire                   settled;
    wire                   first_beat;
    wire                   tx_window;
    wire                   tx_gap;
    wire                   tx_write;
    wire                   obs_phase;
    wire                   obs_window;
    wire                   obs_gap;
    wire                   obs_write;
    wire                   final_beat;
    wire                   finish;
    wire                   ending;

    // Transmit window, from the first advance with no swap armed once settled
    assign settled    = (settle_left_reg == COUNT_ZERO);
    assign first_beat = (state_reg == STATE_SETTLE) & settled & tap_adv_reg & ~tap_armed_reg;
    assign tx_window  = first_beat | tx_open_reg;
    assign tx_gap     = tx_window & ~(tap_adv_reg & tap_real_reg);
    assign tx_write   = tx_window & tap_adv_reg & tap_real_reg;

    // Observed window, obs_offset clocks after the first transmit clock
    assign obs_phase  = first_beat | obs_open_reg;
    assign obs_window = obs_phase & (obs_wait_reg == COUNT_ZERO);
    assign obs_gap    = obs_window & ~obs_valid_reg;
    assign obs_write  = obs_window & obs_valid_reg;
    assign final_beat = obs_window & (obs_addr_reg == LAST_BEAT);

    always @* begin
        state_next       = state_reg;
        path_next        = path_reg;
        settle_left_next = settle_left_reg;
        obs_wait_next    = obs_wait_reg;
        tx_open_next     = tx_window & (tx_addr_reg != LAST_BEAT);
        obs_open_next    = obs_phase & ~final_beat;
        tx_addr_next     = tx_window ? tx_addr_reg + 1'b1 : tx_addr_reg;
        obs_addr_next    = obs_window ? obs_addr_reg + 1'b1 : obs_addr_reg;

        if (obs_phase && obs_wait_reg != COUNT_ZERO) begin
            obs_wait_next = obs_wait_reg - 1'b1;
        end

        // The taps registered in the start clock belong to the previous path
        case (state_reg)
            STATE_ARM: begin
                state_next = STATE_SETTLE;
            end
            STATE_SETTLE: begin
                if (first_beat) begin
                    state_next = STATE_RUN;
                end else if (!settled && obs_valid_reg) begin
                    settle_left_next = settle_left_reg - 1'b1;
                end
            end
            default: ;
        endcase

        if (start) begin
            state_next       = STATE_ARM;
            path_next        = path;
            settle_left_next = settle;
            obs_wait_next    = obs_offset;
            tx_open_next     = 1'b0;
            obs_open_next    = 1'b0;
            tx_addr_next     = {ADDR_W{1'b0}};
            obs_addr_next    = {ADDR_W{1'b0}};
        end else if (ending) begin
            state_next    = STATE_IDLE;
            tx_open_next  = 1'b0;
            obs_open_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            state_reg       <= STATE_IDLE;
            path_reg        <= {PATH_SEL_W{1'b0}};
            settle_left_reg <= COUNT_ZERO;
            obs_wait_reg    <= COUNT_ZERO;
            tx_open_reg     <= 1'b0;
            obs_open_reg    <= 1'b0;
            tx_addr_reg     <= {ADDR_W{1'b0}};
            obs_addr_reg    <= {ADDR_W{1'b0}};
        end else begin
            state_reg       <= state_next;
            path_reg        <= path_next;
            settle_left_reg <= settle_left_next;
            obs_wait_reg    <= obs_wait_next;
            tx_open_reg     <= tx_open_next;
            obs_open_reg    <= obs_open_next;
            tx_addr_reg     <= tx_addr_next;
            obs_addr_reg    <= obs_addr_next;
        end
    end

    // Limits are latched for the whole job
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            tx_power_min_reg  <= {POWER_MIN_W{1'b0}};
            obs_power_min_reg <= {POWER_MIN_W{1'b0}};
            sat_limit_reg     <= {SAT_LIMIT_W{1'b0}};
        end else if (start) begin
            tx_power_min_reg  <= tx_power_min;
            obs_power_min_reg <= obs_power_min;
            sat_limit_reg     <= sat_limit;
        end
    end

    // ------------------------------------------------------------------------
    // Segment checks
    // ------------------------------------------------------------------------
    // Gap flags wait as long as the segment sums, so the first event in time
    // is always the first to reach the verdict. The abort comes in clock 1 of
    // the next slot, so the beats registered then are masked and the checks
    // of earlier beats drain for CHECK_LAT - 1 more clocks. The next start
    // comes in the last of them at the earliest and ends the drain.
    reg  [  DRAIN_W-1:0] drain_left_reg;
    reg  [  DRAIN_W-1:0] drain_left_next;
    wire                 draining;
    wire                 tx_gap_in;
    wire                 obs_gap_in;
    wire                 final_in;
    wire                 tx_check_en;
    wire                 obs_check_en;
    wire                 pipe_clear;
    wire                 tx_low;
    wire                 obs_low;
    wire                 obs_saturated;
    wire                 tx_unused_sat;

    reg  [CHECK_LAT-1:0] tx_gap_pipe_reg;
    reg  [CHECK_LAT-1:0] obs_gap_pipe_reg;
    reg  [CHECK_LAT-1:0] final_pipe_reg;

    assign draining     = (drain_left_reg != {DRAIN_W{1'b0}});
    assign tx_gap_in    = tx_gap & ~abort;
    assign obs_gap_in   = obs_gap & ~abort;
    assign final_in     = final_beat & ~abort;
    assign tx_check_en  = tx_write & ~abort;
    assign obs_check_en = obs_write & ~abort;
    assign pipe_clear   = clear | start | ((state_reg == STATE_IDLE) & ~draining);

    hld_eng_capture_seg #(
        .CHECK_SAT(0)
    ) u_tx_seg (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (pipe_clear),
        .beat_en  (tx_check_en),
        .seg_first(tx_addr_reg[SEG_ADDR_W-1:0] == SEG_FIRST),
        .seg_last (tx_addr_reg[SEG_ADDR_W-1:0] == SEG_LAST),
        .beat_data(tap_data_reg),
        .power_min(tx_power_min_reg),
        .sat_limit(sat_limit_reg),
        .low_power(tx_low),
        .saturated(tx_unused_sat)
    );

    hld_eng_capture_seg #(
        .CHECK_SAT(1)
    ) u_obs_seg (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (pipe_clear),
        .beat_en  (obs_check_en),
        .seg_first(obs_addr_reg[SEG_ADDR_W-1:0] == SEG_FIRST),
        .seg_last (obs_addr_reg[SEG_ADDR_W-1:0] == SEG_LAST),
        .beat_data(obs_data_reg),
        .power_min(obs_power_min_reg),
        .sat_limit(sat_limit_reg),
        .low_power(obs_low),
        .saturated(obs_saturated)
    );

    always @(posedge clk) begin
        if (!rst_n || pipe_clear) begin
            tx_gap_pipe_reg  <= {CHECK_LAT{1'b0}};
            obs_gap_pipe_reg <= {CHECK_LAT{1'b0}};
            final_pipe_reg   <= {CHECK_LAT{1'b0}};
        end else begin
            tx_gap_pipe_reg  <= {tx_gap_pipe_reg[CHECK_LAT-2:0], tx_gap_in};
            obs_gap_pipe_reg <= {obs_gap_pipe_reg[CHECK_LAT-2:0], obs_gap_in};
            final_pipe_reg   <= {final_pipe_reg[CHECK_LAT-2:0], final_in};
        end
    end

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    // Events of one clock rank as capture gap, no signal, feedback loss,
    // then saturation. A silent path must not be faulted through its quiet
    // observed segment.
    wire                 tx_gap_late;
    wire                 obs_gap_late;
    wire                 final_late;
    wire                 verdict_live;
    wire                 drain_out;
    reg  [OUTCOME_W-1:0] verdict;

    reg                  done_reg;
    reg  [OUTCOME_W-1:0] result_reg;

    assign tx_gap_late  = tx_gap_pipe_reg[CHECK_LAT-1];
    assign obs_gap_late = obs_gap_pipe_reg[CHECK_LAT-1];
    assign final_late   = final_pipe_reg[CHECK_LAT-1];
    assign verdict_live = ((state_reg == STATE_RUN) & ~start) | draining;

    always @* begin
        if (tx_gap_late) begin
            verdict = `HLD_OUT_CAPTURE_GAP;
        end else if (tx_low) begin
            verdict = `HLD_OUT_NO_SIGNAL;
        end else if (obs_gap_late || obs_low) begin
            verdict = `HLD_OUT_FEEDBACK;
        end else if (obs_saturated) begin
            verdict = `HLD_OUT_SATURATION;
        end else begin
            verdict = `HLD_OUT_NONE;
        end
    end

    // An aborted job still reports once, with none when no check fired
    assign finish = verdict_live &
        (tx_gap_late | obs_gap_late | obs_low | obs_saturated | tx_low | final_late);
    assign drain_out = (drain_left_reg == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) & ~finish;
    assign ending = finish | abort;

    always @* begin
        drain_left_next = draining ? drain_left_reg - 1'b1 : drain_left_reg;
        if (finish || start) begin
            drain_left_next = {DRAIN_W{1'b0}};
        end else if (abort && (state_reg != STATE_IDLE)) begin
            drain_left_next = DRAIN_CLOCKS;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            drain_left_reg <= {DRAIN_W{1'b0}};
            done_reg       <= 1'b0;
            result_reg     <= `HLD_OUT_NONE;
        end else begin
            drain_left_reg <= drain_left_next;
            done_reg       <= finish | drain_out;
            if (finish) begin
                result_reg <= verdict;
            end else if (drain_out) begin
                result_reg <= `HLD_OUT_NONE;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Capture index and swap hold
    // ------------------------------------------------------------------------
    reg [  INDEX_W-1:0] capture_index_reg;
    reg [NUM_PATHS-1:0] holding_reg;
    reg [NUM_PATHS-1:0] holding_next;

    always @(posedge clk) begin
        if (!rst_n) begin
            capture_index_reg <= {INDEX_W{1'b0}};
        end else if (first_beat) begin
            capture_index_reg <= tap_index_reg;
        end
    end

    integer holding_path;
    always @* begin
        for (holding_path = 0; holding_path < NUM_PATHS; holding_path = holding_path + 1) begin
            holding_next[holding_path] = (state_next != STATE_IDLE) &&
                (path_next == holding_path[PATH_SEL_W-1:0]);
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            holding_reg <= {NUM_PATHS{1'b0}};
        end else begin
            holding_reg <= holding_next;
        end
    end

    // ------------------------------------------------------------------------
    // Buffer writes
    // ------------------------------------------------------------------------
    reg  [       NUM_SLOTS-1:0] buf_en_reg;
    wire [       NUM_SLOTS-1:0] buf_en_next;
    reg  [NUM_SLOTS*ADDR_W-1:0] buf_addr_reg;
    reg  [NUM_SLOTS*DATA_W-1:0] buf_wdata_reg;
    wire [     DATA_W-IQ_W-1:0] word_pad;

    assign word_pad    = {(DATA_W - IQ_W) {1'b0}};
    assign buf_en_next = {NUM_SLOTS{~ending}} & {obs_write, obs_write, tx_write, tx_write};

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            buf_en_reg <= {NUM_SLOTS{1'b0}};
        end else begin
            buf_en_reg <= buf_en_next;
        end
    end

    always @(posedge clk) begin
        buf_addr_reg <= {obs_addr_reg, obs_addr_reg, tx_addr_reg, tx_addr_reg};
        buf_wdata_reg <= {
            word_pad,
            obs_data_reg[IQ_W+:IQ_W],
            word_pad,
            obs_data_reg[0+:IQ_W],
            word_pad,
            tap_data_reg[IQ_W+:IQ_W],
            word_pad,
            tap_data_reg[0+:IQ_W]
        };
    end

    // Capture only writes
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_rdata;
    assign unused_rdata  = ^{buf_rdata, tx_unused_sat};
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign busy          = (state_reg != STATE_IDLE);
    assign done          = done_reg;
    assign result        = result_reg;
    assign capture_index = capture_index_reg;
    assign holding       = holding_reg;
    assign obs_path_sel  = path_reg;
    assign buf_en        = buf_en_reg;
    assign buf_wr        = buf_en_reg;
    assign buf_addr      = buf_addr_reg;
    assign buf_wdata     = buf_wdata_reg;

endmodule
