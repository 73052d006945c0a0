// ============================================================================
// hld_eng_align_seq.v : alignment job sequencer
// ============================================================================

`include "hld_defs.vh"

module hld_eng_align_seq #(
    parameter STEP_W       = 12,
    parameter GROUP_W      = 3,
    parameter GROUP_SHIFT  = 4,
    parameter LAG_ENERGY_W = 42,
    parameter CM_W         = 52,
    parameter MUL_B_W      = 52,
    parameter LOG_W        = 14
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // job control
    input  wire                      start,
    // same name as the port of the alignment
    // verilator lint_off SYMRSVDWORD
    input  wire                      abort,
    // verilator lint_on SYMRSVDWORD
    output wire                      busy,
    output wire                      done,
    output wire [`HLD_OUTCOME_W-1:0] result,
    output wire                      job_start,
    output wire                      job_abort,
    output wire                      unit_clear,

    // job configuration
    input  wire [`HLD_CORR_MIN_W-1:0] corr_min,
    input  wire [    `HLD_GAIN_W-1:0] gain_ref,
    input  wire                       gain_latch,
    input  wire [`HLD_PATH_SEL_W-1:0] path,
    output wire [    `HLD_GAIN_W-1:0] job_gain_ref,
    output wire                       job_gain_latch,
    output wire [`HLD_PATH_SEL_W-1:0] job_path,

    // read and write steps
    output wire [     STEP_W-1:0] step,
    output wire [    GROUP_W-1:0] group,
    output wire [ `HLD_LAG_W-1:0] unload_lag,
    output wire [ `HLD_LAG_W-2:0] whole,
    output wire [`HLD_FRAC_W-1:0] frac,
    output reg                    lag_request,
    output reg                    pass_request,
    output reg                    unload,
    output reg                    unload_valid,
    output wire                   error_pass,
    output wire                   late,
    output wire [     STEP_W-1:0] written,
    input  wire                   first_clash,
    input  wire                   write_valid,

    // peak checks and fractional delay
    input  wire [             LAG_ENERGY_W-1:0] tx_energy_sum,
    input  wire [             LAG_ENERGY_W-1:0] obs_energy_sum,
    input  wire [               `HLD_LAG_W-1:0] peak_lag,
    input  wire [                     CM_W-1:0] peak_cm,
    input  wire [                     CM_W-1:0] below_cm,
    input  wire [                     CM_W-1:0] above_cm,
    output reg                                  mul_start,
    output reg  [        2*`HLD_CORR_MIN_W-1:0] mul_a,
    output reg  [                  MUL_B_W-1:0] mul_b,
    input  wire                                 mul_done,
    input  wire [2*`HLD_CORR_MIN_W+MUL_B_W-1:0] mul_product,
    output reg                                  div_start,
    input  wire                                 div_done,
    output wire [                     CM_W+5:0] frac_dividend,
    output wire [                     CM_W+2:0] frac_divisor,
    output wire                                 flat_peak,
    output wire                                 slope_neg,
    output reg                                  hold_update,
    input  wire [             `HLD_DELAY_W-1:0] delay_used,

    // gain and NMSE
    output reg                    gain_start,
    input  wire                   gain_done,
    input  wire [`HLD_GAIN_W-1:0] gain_used,
    output wire [`HLD_GAIN_W-1:0] gain_out,
    output reg                    log_start,
    input  wire                   log_e_done,
    input  wire                   log_u_done,
    input  wire [      LOG_W-1:0] log_e,
    input  wire [      LOG_W-1:0] log_u,
    output wire [`HLD_NMSE_W-1:0] nmse
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------

    localparam CORR_MIN_W = `HLD_CORR_MIN_W;
    localparam GAIN_REF_W = `HLD_GAIN_W;
    localparam FRAC_W = `HLD_FRAC_W;
    localparam LAG_W = `HLD_LAG_W;
    localparam DELAY_W = `HLD_DELAY_W;
    localparam PATH_W = `HLD_PATH_SEL_W;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam ENERGY_DROP = 16;
    localparam EU_W = LAG_ENERGY_W - ENERGY_DROP;
    localparam MUL_A_W = 2 * CORR_MIN_W;
    localparam CURVE_W = CM_W + 1;
    localparam WAIT_W = 4;
    localparam NMSE_PROD_W = LOG_W + 11;
    localparam ELAPSED_W = 14;

    localparam NUM_GROUP_LAGS = 1 << GROUP_SHIFT;
    localparam CM_SHIFT = 32;
    localparam integer LAST_GROUP_INDEX = (`HLD_CORR_LAGS - 1) / NUM_GROUP_LAGS;
    localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[GROUP_W-1:0];
    localparam integer LAST_LAG_INDEX = NUM_GROUP_LAGS - 1;
    localparam [GROUP_SHIFT-1:0] LAST_GROUP_LAG = LAST_LAG_INDEX[GROUP_SHIFT-1:0];
    localparam [LAG_W-1:0] MAX_LAG = `HLD_CORR_LAGS - 1;
    localparam [LAG_W-1:0] MIN_PEAK = 7'd4;
    localparam [LAG_W-1:0] MAX_PEAK = 7'd60;
    localparam [STEP_W-1:0] LAG_LAST = `HLD_CORR_LEN + NUM_GROUP_LAGS - 2;
    localparam [STEP_W-1:0] PASS_LAST = `HLD_ALIGN_LEN + 6;
    localparam [STEP_W-1:0] ALIGN_LEN = `HLD_ALIGN_LEN;
    localparam DB_W = 10;
    localparam [DB_W-1:0] DB_PER_OCTAVE = 771;
    localparam signed [NMSE_PROD_W-9:0] NMSE_MAX = 32767;
    localparam signed [NMSE_PROD_W-9:0] NMSE_MIN = -32768;

    // Drains count the clocks from the last buffer request to the result
    localparam [WAIT_W-1:0] LAG_DRAIN = 4'd6;
    localparam [WAIT_W-1:0] PEAK_DRAIN = 4'd5;
    localparam [WAIT_W-1:0] PASS_DRAIN = 4'd10;
    localparam [WAIT_W-1:0] ERROR_DRAIN = 4'd3;

    // The held delay decision and the done wait for fixed clocks after the
    // start, so every job ends in the same clock whatever its data. Each is
    // the clock of the slowest path: a fractional division for the decision,
    // and for the end a latched gain after 26 scaling shifts, a late error
    // write-back and a log of 47 shifts.
    localparam [ELAPSED_W-1:0] DECIDE_CLOCK = 14'd5445;
    localparam [ELAPSED_W-1:0] FINISH_CLOCK = 14'd13619;

    localparam STATE_W = 5;
    localparam [STATE_W-1:0] ST_IDLE = 5'd0;
    localparam [STATE_W-1:0] ST_LAG = 5'd1;
    localparam [STATE_W-1:0] ST_LAG_DRAIN = 5'd2;
    localparam [STATE_W-1:0] ST_UNLOAD = 5'd3;
    localparam [STATE_W-1:0] ST_PEAK_DRAIN = 5'd4;
    localparam [STATE_W-1:0] ST_BOUNDS = 5'd5;
    localparam [STATE_W-1:0] ST_ENERGY_MUL = 5'd6;
    localparam [STATE_W-1:0] ST_CORR_MUL = 5'd7;
    localparam [STATE_W-1:0] ST_WEAK = 5'd8;
    localparam [STATE_W-1:0] ST_CURVE = 5'd9;
    localparam [STATE_W-1:0] ST_FRAC_DIV = 5'd10;
    localparam [STATE_W-1:0] ST_DELAY = 5'd11;
    localparam [STATE_W-1:0] ST_PASS = 5'd12;
    localparam [STATE_W-1:0] ST_PASS_DRAIN = 5'd13;
    localparam [STATE_W-1:0] ST_GAIN = 5'd14;
    localparam [STATE_W-1:0] ST_ERROR = 5'd15;
    localparam [STATE_W-1:0] ST_ERROR_DRAIN = 5'd16;
    localparam [STATE_W-1:0] ST_LOG = 5'd17;
    localparam [STATE_W-1:0] ST_NMSE = 5'd18;
    localparam [STATE_W-1:0] ST_FINISH = 5'd19;
    localparam [STATE_W-1:0] ST_FAULT = 5'd20;
    localparam [STATE_W-1:0] ST_DECIDE = 5'd21;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg        [       STATE_W-1:0] state_reg;
    reg        [       STATE_W-1:0] state_next;
    reg                             busy_reg;
    reg                             done_reg;
    reg                             done_next;
    reg        [`HLD_OUTCOME_W-1:0] result_reg;
    reg        [`HLD_OUTCOME_W-1:0] result_next;
    reg        [    GAIN_REF_W-1:0] gain_out_reg;
    reg        [    GAIN_REF_W-1:0] gain_out_next;
    reg        [        NMSE_W-1:0] nmse_reg;
    reg        [        NMSE_W-1:0] nmse_next;

    reg        [        STEP_W-1:0] step_reg;
    reg        [        STEP_W-1:0] step_next;
    reg        [       GROUP_W-1:0] group_reg;
    reg        [       GROUP_W-1:0] group_next;
    reg        [        WAIT_W-1:0] wait_reg;
    reg        [        WAIT_W-1:0] wait_next;
    reg                             log_e_ready_reg;
    reg                             log_e_ready_next;
    reg                             log_u_ready_reg;
    reg                             log_u_ready_next;

    reg        [    CORR_MIN_W-1:0] corr_min_reg;
    reg        [    CORR_MIN_W-1:0] corr_min_next;
    reg        [    GAIN_REF_W-1:0] gain_ref_reg;
    reg        [    GAIN_REF_W-1:0] gain_ref_next;
    reg                             gain_latch_reg;
    reg                             gain_latch_next;
    reg        [  2*CORR_MIN_W-1:0] corr_square_reg;

    reg        [       CURVE_W-1:0] half_den_reg;
    reg        [       CURVE_W-1:0] half_den_next;
    reg        [       CURVE_W-1:0] slope_mag_reg;
    reg        [       CURVE_W-1:0] slope_mag_next;
    reg                             slope_neg_reg;
    reg                             slope_neg_next;
    reg        [         LAG_W-2:0] whole_reg;
    reg        [         LAG_W-2:0] whole_next;
    reg        [        FRAC_W-1:0] frac_reg;
    reg        [        FRAC_W-1:0] frac_next;
    reg        [        PATH_W-1:0] path_reg;
    reg        [        PATH_W-1:0] path_next;
    reg signed [   NMSE_PROD_W-1:0] nmse_product_reg;
    reg signed [   NMSE_PROD_W-1:0] nmse_product_next;
    reg                             late_reg;
    reg                             late_next;
    reg        [        STEP_W-1:0] written_reg;
    reg        [        STEP_W-1:0] written_next;
    reg        [     ELAPSED_W-1:0] elapsed_reg;
    reg        [     ELAPSED_W-1:0] elapsed_next;

    // job strobes
    assign job_start  = start & ~busy_reg;
    assign job_abort  = abort & busy_reg;
    assign unit_clear = clear | job_abort;
    assign error_pass = (state_reg == ST_ERROR) || (state_reg == ST_ERROR_DRAIN);

    // lag of the accumulator being unloaded
    wire [LAG_W-1:0] group_lag = {group_reg, {GROUP_SHIFT{1'b0}}};
    assign unload_lag = group_lag + {{GROUP_W{1'b0}}, step_reg[GROUP_SHIFT-1:0]};

    // ------------------------------------------------------------------------
    // Peak checks
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        corr_square_reg <= corr_min_reg * corr_min_reg;
    end

    // The low energy bits are shifted away
    // verilator lint_off UNUSEDSIGNAL
    wire [LAG_ENERGY_W-1:0] tx_energy_full = tx_energy_sum;
    wire [LAG_ENERGY_W-1:0] obs_energy_full = obs_energy_sum;
    // verilator lint_on UNUSEDSIGNAL
    wire [EU_W-1:0] eu = tx_energy_full[LAG_ENERGY_W-1:ENERGY_DROP];
    wire [EU_W-1:0] ey = obs_energy_full[LAG_ENERGY_W-1:ENERGY_DROP];

    wire peak_weak = ({peak_cm, {CM_SHIFT{1'b0}}} < mul_product);

    // ------------------------------------------------------------------------
    // NMSE from the logs of the energies
    // ------------------------------------------------------------------------

    wire signed [LOG_W:0] log_difference = {1'b0, log_e} - {1'b0, log_u};
    wire signed [NMSE_PROD_W-1:0] nmse_product = log_difference * $signed({1'b0, DB_PER_OCTAVE});
    // verilator lint_off UNUSEDSIGNAL
    wire signed [NMSE_PROD_W-1:0] nmse_shifted = nmse_product_reg >>> 8;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [NMSE_PROD_W-9:0] nmse_scaled = nmse_shifted[NMSE_PROD_W-9:0];
    wire [NMSE_W-1:0] nmse_saturated = (nmse_scaled > NMSE_MAX) ? NMSE_MAX[NMSE_W-1:0] :
        (nmse_scaled < NMSE_MIN) ? NMSE_MIN[NMSE_W-1:0] : nmse_scaled[NMSE_W-1:0];

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------

    always @* begin
        state_next        = state_reg;
        done_next         = 1'b0;
        result_next       = result_reg;
        gain_out_next     = gain_out_reg;
        nmse_next         = nmse_reg;
        step_next         = step_reg;
        group_next        = group_reg;
        wait_next         = wait_reg;
        log_e_ready_next  = log_e_ready_reg;
        log_u_ready_next  = log_u_ready_reg;
        corr_min_next     = corr_min_reg;
        gain_ref_next     = gain_ref_reg;
        gain_latch_next   = gain_latch_reg;
        half_den_next     = half_den_reg;
        slope_mag_next    = slope_mag_reg;
        slope_neg_next    = slope_neg_reg;
        whole_next        = whole_reg;
        frac_next         = frac_reg;
        path_next         = path_reg;
        hold_update       = 1'b0;
        nmse_product_next = nmse_product_reg;
        late_next         = late_reg;
        written_next      = written_reg;
        elapsed_next      = elapsed_reg + 1'b1;
        mul_start         = 1'b0;
        mul_a             = {MUL_A_W{1'b0}};
        mul_b             = {MUL_B_W{1'b0}};
        div_start         = 1'b0;
        gain_start        = 1'b0;
        log_start         = 1'b0;
        unload            = 1'b0;
        unload_valid      = 1'b0;
        lag_request       = 1'b0;
        pass_request      = 1'b0;

        case (state_reg)
            ST_IDLE: begin
                elapsed_next = elapsed_reg;
                if (job_start) begin
                    corr_min_next   = corr_min;
                    gain_ref_next   = gain_ref;
                    gain_latch_next = gain_latch;
                    path_next       = path;
                    elapsed_next    = {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
                    group_next      = {GROUP_W{1'b0}};
                    step_next       = {STEP_W{1'b0}};
                    state_next      = ST_LAG;
                end
            end

            // lag groups
            ST_LAG: begin
                lag_request = 1'b1;
                step_next   = step_reg + 1'b1;
                if (step_reg == LAG_LAST) begin
                    wait_next  = LAG_DRAIN;
                    state_next = ST_LAG_DRAIN;
                end
            end

            ST_LAG_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    step_next  = {STEP_W{1'b0}};
                    state_next = ST_UNLOAD;
                end
            end

            ST_UNLOAD: begin
                unload       = 1'b1;
                unload_valid = unload_lag <= MAX_LAG;
                step_next    = step_reg + 1'b1;
                if (step_reg[GROUP_SHIFT-1:0] == LAST_GROUP_LAG) begin
                    step_next = {STEP_W{1'b0}};
                    if (group_reg == LAST_GROUP) begin
                        wait_next  = PEAK_DRAIN;
                        state_next = ST_PEAK_DRAIN;
                    end else begin
                        group_next = group_reg + 1'b1;
                        state_next = ST_LAG;
                    end
                end
            end

            ST_PEAK_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    state_next = ST_BOUNDS;
                end
            end

            // edge and weak-peak checks
            ST_BOUNDS: begin
                if (peak_lag < MIN_PEAK || peak_lag > MAX_PEAK) begin
                    state_next = ST_FAULT;
                end else begin
                    mul_start  = 1'b1;
                    mul_a      = {{(MUL_A_W - EU_W) {1'b0}}, eu};
                    mul_b      = {{(MUL_B_W - EU_W) {1'b0}}, ey};
                    state_next = ST_ENERGY_MUL;
                end
            end

            ST_ENERGY_MUL: begin
                if (mul_done) begin
                    mul_start  = 1'b1;
                    mul_a      = corr_square_reg;
                    mul_b      = mul_product[MUL_B_W-1:0];
                    state_next = ST_CORR_MUL;
                end
            end

            ST_CORR_MUL: begin
                if (mul_done) begin
                    state_next = ST_WEAK;
                end
            end

            ST_WEAK: begin
                half_den_next = {peak_cm, 1'b0} - {1'b0, below_cm} - {1'b0, above_cm};
                if (above_cm >= below_cm) begin
                    slope_mag_next = {1'b0, above_cm - below_cm};
                    slope_neg_next = 1'b0;
                end else begin
                    slope_mag_next = {1'b0, below_cm - above_cm};
                    slope_neg_next = 1'b1;
                end
                if (peak_weak) begin
                    state_next = ST_FAULT;
                end else begin
                    state_next = ST_CURVE;
                end
            end

            ST_CURVE: begin
                if (half_den_reg != {CURVE_W{1'b0}}) begin
                    div_start = 1'b1;
                end
                state_next = ST_FRAC_DIV;
            end

            ST_FRAC_DIV: begin
                if (div_done || half_den_reg == {CURVE_W{1'b0}}) begin
                    state_next = ST_DECIDE;
                end
            end

            // the quotient holds until the decision clock
            ST_DECIDE: begin
                if (elapsed_reg >= DECIDE_CLOCK) begin
                    hold_update = ~job_abort;
                    whole_next  = delay_used[DELAY_W-1:FRAC_W];
                    frac_next   = delay_used[FRAC_W-1:0];
                    state_next  = ST_DELAY;
                end
            end

            // one clock for the filter taps to load
            ST_DELAY: begin
                step_next  = {STEP_W{1'b0}};
                state_next = ST_PASS;
            end

            // gain pass
            ST_PASS: begin
                pass_request = 1'b1;
                step_next    = step_reg + 1'b1;
                if (step_reg == PASS_LAST) begin
                    wait_next  = PASS_DRAIN;
                    state_next = ST_PASS_DRAIN;
                end
            end

            ST_PASS_DRAIN: begin
                wait_next = wait_reg - 1'b1;
                if (wait_reg == {WAIT_W{1'b0}}) begin
                    gain_start = 1'b1;
                    state_next = ST_GAIN;
                end
            end

            ST_GAIN: begin
                if (gain_done) begin
                    step_next    = {STEP_W{1'b0}};
                    late_next    = 1'b0;
                    written_next = {STEP_W{1'b0}};
                    state_next   = ST_ERROR;
                end
            end

            // error pass
            ST_ERROR: begin
                pass_request = 1'b1;
                step_next    = step_reg + 1'b1;
                if (step_reg == PASS_LAST) begin
                    state_next = ST_ERROR_DRAIN;
                end
            end

            ST_ERROR_DRAIN: begin
                if (written_reg == ALIGN_LEN) begin
                    wait_next = wait_reg - 1'b1;
                    if (wait_reg == {WAIT_W{1'b0}}) begin
                        log_start        = 1'b1;
                        log_e_ready_next = 1'b0;
                        log_u_ready_next = 1'b0;
                        state_next       = ST_LOG;
                    end
                end else begin
                    wait_next = ERROR_DRAIN;
                end
            end

            ST_LOG: begin
                if (log_e_done) begin
                    log_e_ready_next = 1'b1;
                end
                if (log_u_done) begin
                    log_u_ready_next = 1'b1;
                end
                if ((log_e_ready_reg || log_e_done) && (log_u_ready_reg || log_u_done)) begin
                    state_next = ST_NMSE;
                end
            end

            ST_NMSE: begin
                nmse_product_next = nmse_product;
                state_next        = ST_FINISH;
            end

            ST_FINISH: begin
                if (elapsed_reg >= FINISH_CLOCK) begin
                    nmse_next     = nmse_saturated;
                    gain_out_next = gain_used;
                    result_next   = `HLD_OUT_NONE;
                    done_next     = 1'b1;
                    state_next    = ST_IDLE;
                end
            end

            // a weak or misplaced peak ends in the clock of a good one
            ST_FAULT: begin
                if (elapsed_reg >= FINISH_CLOCK) begin
                    result_next = `HLD_OUT_ALIGNMENT;
                    done_next   = 1'b1;
                    state_next  = ST_IDLE;
                end
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        // write-back bookkeeping
        if (error_pass) begin
            if (first_clash) begin
                late_next = 1'b1;
            end
            if (write_valid) begin
                written_next = written_reg + 1'b1;
            end
        end

        if (job_abort) begin
            state_next = ST_IDLE;
            done_next  = 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            state_reg       <= ST_IDLE;
            busy_reg        <= 1'b0;
            done_reg        <= 1'b0;
            result_reg      <= `HLD_OUT_NONE;
            gain_out_reg    <= {GAIN_REF_W{1'b0}};
            nmse_reg        <= {NMSE_W{1'b0}};
            step_reg        <= {STEP_W{1'b0}};
            group_reg       <= {GROUP_W{1'b0}};
            wait_reg        <= {WAIT_W{1'b0}};
            log_e_ready_reg <= 1'b0;
            log_u_ready_reg <= 1'b0;
            late_reg        <= 1'b0;
            written_reg     <= {STEP_W{1'b0}};
            path_reg        <= {PATH_W{1'b0}};
            elapsed_reg     <= {ELAPSED_W{1'b0}};
        end else begin
            state_reg       <= state_next;
            busy_reg        <= (state_next != ST_IDLE);
            done_reg        <= done_next;
            result_reg      <= result_next;
            gain_out_reg    <= gain_out_next;
            nmse_reg        <= nmse_next;
            step_reg        <= step_next;
            group_reg       <= group_next;
            wait_reg        <= wait_next;
            log_e_ready_reg <= log_e_ready_next;
            log_u_ready_reg <= log_u_ready_next;
            late_reg        <= late_next;
            written_reg     <= written_next;
            path_reg        <= path_next;
            elapsed_reg     <= elapsed_next;
        end
    end

    always @(posedge clk) begin
        corr_min_reg     <= corr_min_next;
        gain_ref_reg     <= gain_ref_next;
        gain_latch_reg   <= gain_latch_next;
        half_den_reg     <= half_den_next;
        slope_mag_reg    <= slope_mag_next;
        slope_neg_reg    <= slope_neg_next;
        whole_reg        <= whole_next;
        frac_reg         <= frac_next;
        nmse_product_reg <= nmse_product_next;
    end

    assign busy           = busy_reg;
    assign done           = done_reg;
    assign result         = result_reg;
    assign gain_out       = gain_out_reg;
    assign nmse           = nmse_reg;
    assign job_gain_ref   = gain_ref_reg;
    assign job_gain_latch = gain_latch_reg;
    assign job_path       = path_reg;
    assign step           = step_reg;
    assign group          = group_reg;
    assign whole          = whole_reg;
    assign frac           = frac_reg;
    assign late           = late_reg;
    assign written        = written_reg;
    assign slope_neg      = slope_neg_reg;

    // The divider operands are formed here, next to their registers, because
    // the 58-bit sum does not fit in the port budget of the alignment buffer.
    assign frac_dividend  = {slope_mag_reg[CM_W-1:0], 6'd0} + {4'd0, half_den_reg, 1'b0};
    assign frac_divisor   = {half_den_reg, 2'b00};
    assign flat_peak      = (half_den_reg == {CURVE_W{1'b0}});

endmodule
