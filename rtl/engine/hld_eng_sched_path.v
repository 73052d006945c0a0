// ============================================================================
// hld_eng_sched_path.v : job state and health of one path
// ============================================================================

`include "hld_defs.vh"

module hld_eng_sched_path (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // boundary steps, one clock each in slot order
    input wire                         stage_end,
    input wire                         stage_mode,
    input wire                         stage_release,
    input wire                         stage_slack,
    input wire [`HLD_SLOT_INDEX_W-1:0] next_slot,

    // configuration
    input wire [       `HLD_MODE_W-1:0] mode_req,
    input wire [  `HLD_JOB_SLOTS_W-1:0] period,
    input wire [  `HLD_JOB_SLOTS_W-1:0] deadline,
    input wire [  `HLD_JOB_SLOTS_W-1:0] phase,
    input wire [`HLD_FAULT_LIMIT_W-1:0] fault_limit,
    input wire [ `HLD_NMSE_LIMIT_W-1:0] nmse_margin,
    input wire [ `HLD_NMSE_LIMIT_W-1:0] nmse_ceiling,
    input wire                          quarantine_clear,

    // path state
    input wire dpd_bank,
    input wire ev_swap_done,
    input wire swap_armed,
    input wire swap_held,

    // job events from the shared units, this path only
    input wire                       dispatch,
    input wire                       cap_end,
    input wire                       cap_late,
    input wire                       late_end,
    input wire [ `HLD_OUTCOME_W-1:0] late_code,
    input wire [   `HLD_INDEX_W-1:0] cap_index,
    input wire                       front_end,
    input wire [ `HLD_OUTCOME_W-1:0] front_code,
    input wire                       front_nmse_valid,
    input wire [    `HLD_NMSE_W-1:0] front_nmse,
    input wire                       front_acc_done,
    input wire                       back_done,
    input wire [ `HLD_OUTCOME_W-1:0] back_code,
    input wire [`HLD_LUT_ADDR_W-1:0] back_bin,

    // scheduling
    output wire                        pending,
    output wire                        released,
    output wire                        release_kept,
    output wire [`HLD_SLOT_LEFT_W-1:0] time_left,
    output wire [ `HLD_JOB_KIND_W-1:0] job_kind,
    output wire                        solve_decision,
    output wire                        in_front,
    output wire                        in_back,

    // sets
    output wire                       good_slot,
    output wire                       good_valid,
    output wire                       applied_slot,
    output wire [`HLD_LUT_ADDR_W-1:0] applied_bin,

    // swaps and ownership
    output wire                   arm_req,
    output wire [`HLD_MODE_W-1:0] mode,
    output wire                   engine_owns,
    output wire                   engine_owns_next,
    output wire                   quarantined,

    // status
    output wire [`HLD_JOB_STATUS_W-1:0] job_status,
    output wire [     `HLD_SLACK_W-1:0] min_slack,
    output wire [      `HLD_NMSE_W-1:0] last_nmse,
    output wire [     `HLD_INDEX_W-1:0] capture_index,

    // events
    output wire ev_fault,
    output wire ev_miss,
    output wire ev_complete,
    output wire ev_quarantine
);

    // ------------------------------------------------------------------------
    // Codes and states
    // ------------------------------------------------------------------------
    localparam OUT_W = `HLD_OUTCOME_W;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam LEFT_W = `HLD_SLOT_LEFT_W;
    localparam MODE_W = `HLD_MODE_W;
    localparam KIND_W = `HLD_JOB_KIND_W;
    localparam SLOTS_W = `HLD_JOB_SLOTS_W;
    localparam SLACK_W = `HLD_SLACK_W;
    localparam CONSEC_W = `HLD_CONSEC_W;
    localparam LIMIT_W = `HLD_FAULT_LIMIT_W;
    localparam STATUS_W = `HLD_JOB_STATUS_W;
    localparam STATUS_PAD_W = STATUS_W - CONSEC_W - 1 - OUT_W;
    localparam ARM_W = 2;

    localparam [MODE_W-1:0] MODE_OFF = 2'd0;
    localparam [MODE_W-1:0] MODE_ADAPT = 2'd2;
    localparam [MODE_W-1:0] MODE_RESERVED = 2'd3;

    localparam [KIND_W-1:0] KIND_MONITOR = 2'd0;
    localparam [KIND_W-1:0] KIND_ADAPT = 2'd1;
    localparam [KIND_W-1:0] KIND_CONVERT = 2'd2;

    localparam [ARM_W-1:0] ARM_SET = 2'd0;
    localparam [ARM_W-1:0] ARM_START = 2'd1;
    localparam [ARM_W-1:0] ARM_BACK = 2'd2;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_PENDING = 3'd1;
    localparam [STATE_W-1:0] ST_FRONT = 3'd2;
    localparam [STATE_W-1:0] ST_READY = 3'd3;
    localparam [STATE_W-1:0] ST_SOLVE = 3'd4;
    localparam [STATE_W-1:0] ST_SOLVED = 3'd5;
    localparam [STATE_W-1:0] ST_ENDED = 3'd6;
    localparam [STATE_W-1:0] ST_SWAP = 3'd7;

    localparam [OUT_W-1:0] OUT_COMMITTED = `HLD_OUT_COMMITTED;
    localparam [OUT_W-1:0] OUT_ROLLED_BACK = `HLD_OUT_ROLLED_BACK;
    localparam [OUT_W-1:0] OUT_NONE = `HLD_OUT_NONE;
    localparam [OUT_W-1:0] OUT_CAPTURE_GAP = `HLD_OUT_CAPTURE_GAP;
    localparam [OUT_W-1:0] OUT_SATURATION = `HLD_OUT_SATURATION;
    localparam [OUT_W-1:0] OUT_ALIGNMENT = `HLD_OUT_ALIGNMENT;
    localparam [OUT_W-1:0] OUT_SOLVER = `HLD_OUT_SOLVER;
    localparam [OUT_W-1:0] OUT_OVERRUN = `HLD_OUT_OVERRUN;
    localparam [OUT_W-1:0] OUT_NO_SIGNAL = `HLD_OUT_NO_SIGNAL;
    localparam [OUT_W-1:0] OUT_DROPPED = `HLD_OUT_DROPPED;

    localparam [BIN_W-1:0] BIN_TOP = {BIN_W{1'b1}};
    localparam [LEFT_W-1:0] LEFT_FLOOR = 10'h300;
    localparam signed [LEFT_W-1:0] SLACK_MARGIN = 10'sd2;
    localparam signed [LEFT_W-1:0] SLACK_TOP = 10'sd127;
    localparam signed [LEFT_W-1:0] SLACK_BOTTOM = -10'sd128;
    localparam [SLACK_W-1:0] SLACK_RESET = 8'h7F;
    localparam [CONSEC_W-1:0] COUNT_TOP = 8'hFF;
    localparam [CONSEC_W-1:0] COUNT_ZERO = {CONSEC_W{1'b0}};
    localparam [LIMIT_W-1:0] LIMIT_OFF = {LIMIT_W{1'b0}};

    // ------------------------------------------------------------------------
    // Release slots
    // ------------------------------------------------------------------------
    wire release_due;

    hld_eng_sched_release u_release (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear),
        .start (stage_slack),
        .target(next_slot),
        .period(period),
        .phase (phase),
        .due   (release_due)
    );

    // ------------------------------------------------------------------------
    // State
    // ------------------------------------------------------------------------
    reg         [ STATE_W-1:0] state_reg;
    reg         [ STATE_W-1:0] state_next;
    reg         [  KIND_W-1:0] kind_reg;
    reg         [  KIND_W-1:0] kind_next;
    reg         [  LEFT_W-1:0] left_reg;
    reg         [  LEFT_W-1:0] left_next;
    reg                        prev_done_reg;
    reg                        prev_done_next;
    reg                        released_reg;
    reg                        released_next;
    reg                        kept_reg;
    reg                        kept_next;
    reg                        end_armed_reg;
    reg                        end_armed_next;
    reg                        late_reg;
    reg                        late_next;
    reg         [  MODE_W-1:0] mode_reg;
    reg         [  MODE_W-1:0] mode_next;
    reg                        arm_pending_reg;
    reg                        arm_pending_next;
    reg                        armed_reg;
    reg                        armed_next;
    reg         [   ARM_W-1:0] arm_kind_reg;
    reg         [   ARM_W-1:0] arm_kind_next;

    reg                        has_good_reg;
    reg                        has_good_next;
    reg                        good_bank_reg;
    reg                        good_bank_next;
    reg         [   BIN_W-1:0] good_bin_reg;
    reg         [   BIN_W-1:0] good_bin_next;
    reg         [   BIN_W-1:0] cand_bin_reg;
    reg         [   BIN_W-1:0] cand_bin_next;
    reg         [  NMSE_W-1:0] ref_nmse_reg;
    reg         [  NMSE_W-1:0] ref_nmse_next;

    reg         [   OUT_W-1:0] outcome_reg;
    reg         [   OUT_W-1:0] outcome_next;
    reg         [CONSEC_W-1:0] consec_reg;
    reg         [CONSEC_W-1:0] consec_next;
    reg                        quarantined_reg;
    reg                        quarantined_next;
    reg         [ SLACK_W-1:0] min_slack_reg;
    reg         [ SLACK_W-1:0] min_slack_next;
    reg         [  NMSE_W-1:0] last_nmse_reg;
    reg         [  NMSE_W-1:0] last_nmse_next;
    reg         [ INDEX_W-1:0] capture_index_reg;
    reg         [ INDEX_W-1:0] capture_index_next;

    reg                        ev_fault_reg;
    reg                        ev_fault_next;
    reg                        ev_miss_reg;
    reg                        ev_miss_next;
    reg                        miss_owed_reg;
    reg                        miss_owed_next;
    reg                        ev_complete_reg;
    reg                        ev_complete_next;
    reg                        ev_quarantine_reg;
    reg                        ev_quarantine_next;

    // Coefficient store pointers survive the engine reset with the store
    reg                        good_slot_reg;
    reg                        good_slot_next;
    reg                        good_valid_reg;
    reg                        good_valid_next;

    // ------------------------------------------------------------------------
    // Health decisions
    // ------------------------------------------------------------------------
    wire                       cand_applied;
    wire                       swap_back_allowed;
    wire signed [    NMSE_W:0] nmse_rise;
    wire                       over_margin;
    wire                       over_ceiling;
    wire                       diverged;
    wire        [  MODE_W-1:0] mode_wanted;
    wire                       mode_free;
    wire                       mode_change;
    wire                       late;
    wire signed [  LEFT_W-1:0] slack_now;
    wire signed [ SLACK_W-1:0] slack_sat;
    wire                       start_kind;
    wire                       front_rollback;
    wire        [   OUT_W-1:0] back_fault;
    wire        [CONSEC_W-1:0] fault_count;
    wire                       fault_quarantine;
    wire                       late_fault;
    wire                       late_back;
    wire                       late_now;
    wire                       late_last;

    assign cand_applied = has_good_reg && (dpd_bank != good_bank_reg);

    // Software owns the bank outside ADAPT, so only ADAPT swaps back
    assign swap_back_allowed = cand_applied && (mode_reg == MODE_ADAPT);

    assign nmse_rise = $signed(
        {front_nmse[NMSE_W-1], front_nmse}
    ) - $signed(
        {ref_nmse_reg[NMSE_W-1], ref_nmse_reg}
    );
    assign over_margin = (nmse_rise > $signed({1'b0, nmse_margin}));
    assign over_ceiling = ($signed(front_nmse) > $signed(nmse_ceiling));
    assign diverged = over_margin || over_ceiling;

    assign solve_decision = (state_reg == ST_FRONT) && front_nmse_valid && !stage_end &&
        (kind_reg == KIND_ADAPT) && !(cand_applied && diverged);

    // Mode 3 is reserved and acts as OFF
    assign mode_wanted = (mode_req == MODE_RESERVED) ? MODE_OFF : mode_req;

    // A swap armed in clock 0 or 1 of the slot, or a software request still
    // held by a capture, belongs to the old owner, so the change waits.
    assign mode_free = ((state_reg == ST_IDLE) || (state_reg == ST_PENDING)) &&
        !armed_reg && !arm_pending_reg && !end_armed_reg && !swap_armed && !swap_held;
    assign mode_change = stage_mode && mode_free && (mode_wanted != mode_reg);

    assign late = left_reg[LEFT_W-1];
    assign slack_now = $signed(left_reg) - SLACK_MARGIN;
    assign slack_sat = (slack_now > SLACK_TOP) ? SLACK_TOP[SLACK_W-1:0] :
        (slack_now < SLACK_BOTTOM) ? SLACK_BOTTOM[SLACK_W-1:0] : slack_now[SLACK_W-1:0];
    assign start_kind = !has_good_reg;

    // fault outcomes
    assign front_rollback = (front_code >= OUT_CAPTURE_GAP) && (front_code <= OUT_ALIGNMENT);
    assign back_fault = (back_code == `HLD_OUT_CONVERSION) ? back_code : OUT_SOLVER;
    assign fault_count = (consec_reg == COUNT_TOP) ? COUNT_TOP : consec_reg + 1'b1;
    assign fault_quarantine = (fault_limit != LIMIT_OFF) && (fault_count >= fault_limit) &&
        !quarantined_reg;

    // Capture checks reported after the end of the dispatch slot. A job end
    // in clock 7 is abandoned in the first clock of an engine reset, so it
    // arms no swap back. The reset is applied here, next to arm_req, to keep
    // it off the longer path through the late result of the scheduler.
    assign late_fault = (late_code >= OUT_CAPTURE_GAP) && (late_code <= OUT_SATURATION);
    assign late_back = late_fault && swap_back_allowed;
    assign late_now = stage_end && (state_reg == ST_FRONT) && late_end && (late_code != OUT_NONE);
    assign late_last = !clear && !stage_end && (state_reg == ST_FRONT) && late_end && late_reg;

    // A fault raises the consecutive count and may quarantine the path. A
    // quarantine with an unjudged candidate applied swaps back to the last
    // good bank at the next boundary. The caller sets the outcome.
    task record_fault;
        begin
            ev_fault_next = 1'b1;
            consec_next   = fault_count;
            if (fault_quarantine) begin
                quarantined_next   = 1'b1;
                ev_quarantine_next = 1'b1;
                if (swap_back_allowed) begin
                    arm_pending_next = 1'b1;
                    arm_kind_next    = ARM_BACK;
                end
            end
        end
    endtask

    // A job that ends inside a slot completes at its end, or at its swap
    task complete_job;
        begin
            ev_complete_next = 1'b1;
            ev_miss_next     = ev_miss_next || late;
        end
    endtask

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        state_next         = state_reg;
        kind_next          = kind_reg;
        left_next          = left_reg;
        prev_done_next     = prev_done_reg;
        released_next      = released_reg;
        kept_next          = kept_reg;
        end_armed_next     = end_armed_reg;
        late_next          = late_reg;
        mode_next          = mode_reg;
        arm_pending_next   = arm_pending_reg;
        armed_next         = armed_reg;
        arm_kind_next      = arm_kind_reg;
        has_good_next      = has_good_reg;
        good_bank_next     = good_bank_reg;
        good_bin_next      = good_bin_reg;
        cand_bin_next      = cand_bin_reg;
        ref_nmse_next      = ref_nmse_reg;
        outcome_next       = outcome_reg;
        consec_next        = consec_reg;
        quarantined_next   = quarantined_reg;
        min_slack_next     = min_slack_reg;
        last_nmse_next     = last_nmse_reg;
        capture_index_next = capture_index_reg;
        good_slot_next     = good_slot_reg;
        good_valid_next    = good_valid_reg;
        ev_fault_next      = 1'b0;
        ev_miss_next       = miss_owed_reg;
        miss_owed_next     = 1'b0;
        ev_complete_next   = 1'b0;
        ev_quarantine_next = 1'b0;

        // swap of this path took effect
        if (ev_swap_done && armed_reg) begin
            armed_next = 1'b0;
            if (arm_kind_reg == ARM_START) begin
                has_good_next  = 1'b1;
                good_bank_next = dpd_bank;
                good_bin_next  = cand_bin_reg;
            end
            if (state_reg == ST_SWAP) begin
                state_next = ST_IDLE;
                complete_job;
            end
        end

        if (stage_end) begin
            // step 1, jobs end and swaps are armed
            released_next = 1'b0;
            kept_next     = 1'b0;
            if (state_reg != ST_IDLE) begin
                left_next = (left_reg == LEFT_FLOOR) ? LEFT_FLOOR : left_reg - 1'b1;
            end
            case (state_reg)
                ST_FRONT, ST_SOLVE: begin
                    if (late_now) begin
                        // result in clock 0, step 1 as for an earlier end
                        capture_index_next = cap_index;
                        outcome_next       = late_code;
                        if (late_fault) begin
                            record_fault;
                        end else begin
                            consec_next = COUNT_ZERO;
                        end
                        if (late_back || arm_pending_next) begin
                            state_next       = ST_SWAP;
                            armed_next       = 1'b1;
                            arm_pending_next = 1'b0;
                            arm_kind_next    = ARM_BACK;
                        end else begin
                            state_next = ST_IDLE;
                            complete_job;
                        end
                    end else if (cap_late) begin
                        // checks still in flight, the job ends in clock 7
                        late_next = 1'b1;
                    end else begin
                        outcome_next = OUT_OVERRUN;
                        late_next    = 1'b0;
                        record_fault;
                        if (arm_pending_next) begin
                            state_next = ST_ENDED;
                        end else begin
                            state_next = ST_IDLE;
                            complete_job;
                        end
                    end
                end
                ST_READY: state_next = ST_SOLVE;
                ST_SOLVED: begin
                    state_next    = ST_SWAP;
                    armed_next    = 1'b1;
                    arm_kind_next = (kind_reg == KIND_CONVERT) ? ARM_START : ARM_SET;
                end
                ST_ENDED: begin
                    if (arm_pending_reg) begin
                        state_next       = ST_SWAP;
                        armed_next       = 1'b1;
                        arm_pending_next = 1'b0;
                    end else begin
                        state_next = ST_IDLE;
                        complete_job;
                    end
                end
                default:  ;
            endcase

            // The release and the mode step see the path as step 1 leaves it.
            // A swap beat from clock 0 of this slot on counts after them.
            prev_done_next = (state_next == ST_IDLE);
            end_armed_next = swap_armed;
        end else begin
            // end of a job cut in capture, overrun when no check fired
            if (late_last) begin
                late_next = 1'b0;
                if (late_code != OUT_NONE) begin
                    capture_index_next = cap_index;
                end
                if (late_code == OUT_NO_SIGNAL) begin
                    outcome_next = OUT_NO_SIGNAL;
                    consec_next  = COUNT_ZERO;
                end else begin
                    outcome_next = (late_code == OUT_NONE) ? OUT_OVERRUN : late_code;
                    record_fault;
                end
                if (late_back) begin
                    state_next       = ST_SWAP;
                    armed_next       = 1'b1;
                    arm_pending_next = 1'b0;
                    arm_kind_next    = ARM_BACK;
                end else if (arm_pending_next) begin
                    state_next = ST_ENDED;
                end else begin
                    state_next = ST_IDLE;
                    complete_job;
                end
            end

            // results of the shared units
            if (cap_end && (state_reg == ST_FRONT)) begin
                capture_index_next = cap_index;
            end
            if (front_end && (state_reg == ST_FRONT)) begin
                state_next = ST_ENDED;
                if (front_code == OUT_NO_SIGNAL) begin
                    outcome_next = OUT_NO_SIGNAL;
                    consec_next  = COUNT_ZERO;
                end else begin
                    outcome_next = front_code;
                    record_fault;
                    if (front_rollback && swap_back_allowed) begin
                        arm_pending_next = 1'b1;
                        arm_kind_next    = ARM_BACK;
                    end
                end
            end
            if (front_nmse_valid && (state_reg == ST_FRONT)) begin
                last_nmse_next = front_nmse;
                if (kind_reg == KIND_MONITOR) begin
                    state_next   = ST_ENDED;
                    outcome_next = OUT_COMMITTED;
                    consec_next  = COUNT_ZERO;
                end else if (cand_applied && diverged) begin
                    state_next       = ST_ENDED;
                    outcome_next     = OUT_ROLLED_BACK;
                    arm_pending_next = 1'b1;
                    arm_kind_next    = ARM_BACK;
                    record_fault;
                end else begin
                    ref_nmse_next = front_nmse;
                    if (cand_applied) begin
                        good_slot_next = !good_slot_reg;
                        good_bank_next = dpd_bank;
                        good_bin_next  = cand_bin_reg;
                    end
                end
            end
            if (front_acc_done && (state_reg == ST_FRONT)) begin
                state_next = ST_READY;
            end
            if (back_done && (state_reg == ST_SOLVE)) begin
                cand_bin_next = back_bin;
                if ((back_code == `HLD_OUT_NONE) || (back_code == OUT_COMMITTED)) begin
                    state_next   = ST_SOLVED;
                    outcome_next = OUT_COMMITTED;
                    consec_next  = COUNT_ZERO;

                    // The loaded starting vector is the last good vector from
                    // here, while the health monitor waits for its swap.
                    if (kind_reg == KIND_CONVERT) begin
                        good_slot_next  = !good_slot_reg;
                        good_valid_next = 1'b1;
                    end
                end else begin
                    state_next   = ST_ENDED;
                    outcome_next = back_fault;
                    record_fault;
                end
            end
        end

        // the mode takes effect between jobs with no swap outstanding
        if (mode_change) begin
            mode_next = mode_wanted;
            if (mode_wanted == MODE_ADAPT) begin
                has_good_next = 1'b0;
            end
            if (mode_wanted == MODE_OFF) begin
                state_next = ST_IDLE;
            end
        end

        // step 2, releases
        if (stage_release && release_due && (mode_reg != MODE_OFF) && !quarantined_reg) begin
            released_next = 1'b1;
            if (prev_done_reg) begin
                kept_next  = 1'b1;
                state_next = ST_PENDING;
                left_next  = {{(LEFT_W - SLOTS_W) {1'b0}}, deadline};
            end else begin
                // A late swap of the previous job may count a miss in this
                // clock too, so the drop is then counted one clock later.
                outcome_next   = OUT_DROPPED;
                miss_owed_next = ev_miss_next;
                ev_miss_next   = 1'b1;
            end
        end

        // step 3, slack of the pending job
        if (stage_slack && (state_reg == ST_PENDING)) begin
            if ($signed(slack_sat) < $signed(min_slack_reg)) begin
                min_slack_next = slack_sat;
            end
            if (slack_now < $signed({LEFT_W{1'b0}})) begin
                state_next   = ST_IDLE;
                outcome_next = OUT_DROPPED;
                ev_miss_next = 1'b1;
            end
        end

        // step 4, dispatch
        if (dispatch) begin
            state_next = (mode_reg == MODE_ADAPT) && start_kind ? ST_READY : ST_FRONT;
            kind_next = (mode_reg != MODE_ADAPT) ? KIND_MONITOR :
                start_kind ? KIND_CONVERT : KIND_ADAPT;
        end

        if (quarantine_clear) begin
            quarantined_next = 1'b0;
            consec_next      = COUNT_ZERO;
        end
    end

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n || clear) begin
            state_reg         <= ST_IDLE;
            kind_reg          <= KIND_MONITOR;
            left_reg          <= {LEFT_W{1'b0}};
            prev_done_reg     <= 1'b1;
            released_reg      <= 1'b0;
            kept_reg          <= 1'b0;
            end_armed_reg     <= 1'b0;
            late_reg          <= 1'b0;
            mode_reg          <= MODE_OFF;
            arm_pending_reg   <= 1'b0;
            arm_kind_reg      <= ARM_SET;
            has_good_reg      <= 1'b0;
            good_bank_reg     <= 1'b0;
            good_bin_reg      <= BIN_TOP;
            cand_bin_reg      <= BIN_TOP;
            ref_nmse_reg      <= {NMSE_W{1'b0}};
            outcome_reg       <= `HLD_OUT_NONE;
            consec_reg        <= COUNT_ZERO;
            quarantined_reg   <= 1'b0;
            min_slack_reg     <= SLACK_RESET;
            last_nmse_reg     <= {NMSE_W{1'b0}};
            capture_index_reg <= {INDEX_W{1'b0}};
            ev_fault_reg      <= 1'b0;
            miss_owed_reg     <= 1'b0;
            ev_quarantine_reg <= 1'b0;
        end else begin
            state_reg         <= state_next;
            kind_reg          <= kind_next;
            left_reg          <= left_next;
            prev_done_reg     <= prev_done_next;
            released_reg      <= released_next;
            kept_reg          <= kept_next;
            end_armed_reg     <= end_armed_next;
            late_reg          <= late_next;
            mode_reg          <= mode_next;
            arm_pending_reg   <= arm_pending_next;
            arm_kind_reg      <= arm_kind_next;
            has_good_reg      <= has_good_next;
            good_bank_reg     <= good_bank_next;
            good_bin_reg      <= good_bin_next;
            cand_bin_reg      <= cand_bin_next;
            ref_nmse_reg      <= ref_nmse_next;
            outcome_reg       <= outcome_next;
            consec_reg        <= consec_next;
            quarantined_reg   <= quarantined_next;
            min_slack_reg     <= min_slack_next;
            last_nmse_reg     <= last_nmse_next;
            capture_index_reg <= capture_index_next;
            ev_fault_reg      <= ev_fault_next;
            miss_owed_reg     <= miss_owed_next;
            ev_quarantine_reg <= ev_quarantine_next;
        end
    end

    // A swap beat reaches the job one clock late, and a second miss of a
    // clock waits one clock. Both still count when an engine reset begins in
    // the clock after their event.
    wire swap_completed;

    assign swap_completed = ev_swap_done && armed_reg && (state_reg == ST_SWAP);

    always @(posedge clk) begin
        if (!rst_n) begin
            ev_miss_reg     <= 1'b0;
            ev_complete_reg <= 1'b0;
        end else if (clear) begin
            ev_miss_reg     <= miss_owed_reg || (swap_completed && late);
            ev_complete_reg <= swap_completed;
        end else begin
            ev_miss_reg     <= ev_miss_next;
            ev_complete_reg <= ev_complete_next;
        end
    end

    // Swaps already armed on the path outlive the engine reset
    always @(posedge clk) begin
        if (!rst_n) begin
            armed_reg <= 1'b0;
        end else begin
            armed_reg <= armed_next;
        end
    end

    // The last good slot outlives the engine reset and holds in each of its
    // clocks, since a job end or a judgment in its first clock is abandoned.
    always @(posedge clk) begin
        if (!rst_n) begin
            good_slot_reg  <= 1'b0;
            good_valid_reg <= 1'b0;
        end else if (!clear) begin
            good_slot_reg  <= good_slot_next;
            good_valid_reg <= good_valid_next;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign pending = (state_reg == ST_PENDING);
    assign released = released_reg;
    assign release_kept = kept_reg;
    assign time_left = left_reg;
    assign job_kind = kind_reg;
    assign in_front = (state_reg == ST_FRONT) || (state_reg == ST_READY);
    assign in_back = (state_reg == ST_SOLVE) || (state_reg == ST_SOLVED);

    assign good_slot = good_slot_reg;
    assign good_valid = good_valid_reg;
    assign applied_slot = cand_applied ? !good_slot_reg : good_slot_reg;
    assign applied_bin = cand_applied ? cand_bin_reg : good_bin_reg;

    assign arm_req        = (stage_end && ((state_reg == ST_SOLVED) ||
        ((state_reg == ST_ENDED) && arm_pending_reg) || (late_now && late_back))) ||
        (late_last && late_back);
    assign mode = mode_reg;
    assign engine_owns = (mode_reg == MODE_ADAPT);

    // Software writes of the mode step clock are judged by the new mode. An
    // engine reset is left out, because the mode holds in its first clock.
    assign engine_owns_next = mode_change ? (mode_wanted == MODE_ADAPT) : engine_owns;
    assign quarantined = quarantined_reg;

    assign job_status = {consec_reg, {STATUS_PAD_W{1'b0}}, quarantined_reg, outcome_reg};
    assign min_slack = min_slack_reg;
    assign last_nmse = last_nmse_reg;
    assign capture_index = capture_index_reg;

    assign ev_fault = ev_fault_reg;
    assign ev_miss = ev_miss_reg;
    assign ev_complete = ev_complete_reg;
    assign ev_quarantine = ev_quarantine_reg;

endmodule
