// ============================================================================
// hld_sched_chk.sv : slot scheduler rule checker
// ============================================================================

`include "hld_defs.vh"

module hld_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                       stage_end,
    input logic                                       stage_mode,
    input logic                                       stage_release,
    input logic                                       stage_dispatch,
    input logic [                `HLD_SLOT_LEN_W-1:0] count,
    input logic [              `HLD_SLOT_INDEX_W-1:0] slot_index,
    input logic                                       dispatch_valid,
    input logic [                `HLD_PATH_SEL_W-1:0] chosen,
    input logic [                 `HLD_NUM_PATHS-1:0] pending,
    input logic [`HLD_NUM_PATHS*`HLD_SLOT_LEFT_W-1:0] time_left,
    input logic [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] period,
    input logic [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] phase,
    input logic [                 `HLD_NUM_PATHS-1:0] quarantined,
    input logic [     `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input logic [                 `HLD_NUM_PATHS-1:0] arm_req,
    input logic [                 `HLD_NUM_PATHS-1:0] engine_owns,
    input logic [                 `HLD_NUM_PATHS-1:0] engine_owns_next,
    input logic [                 `HLD_NUM_PATHS-1:0] swap_armed,
    input logic [                 `HLD_NUM_PATHS-1:0] swap_held,
    input logic [                 `HLD_NUM_PATHS-1:0] in_front,
    input logic [                 `HLD_NUM_PATHS-1:0] in_back,
    input logic                                       front_idle,
    input logic                                       front_dispatched,
    input logic                                       front_convert,
    input logic [                `HLD_PATH_SEL_W-1:0] front_path,
    input logic [                 `HLD_NUM_PATHS-1:0] gain_ref_wr,
    input logic [                 `HLD_NUM_PATHS-1:0] ev_swap_done,
    input logic [                 `HLD_NUM_PATHS-1:0] ev_fault,
    input logic [                 `HLD_NUM_PATHS-1:0] ev_miss,
    input logic [                 `HLD_NUM_PATHS-1:0] ev_complete,

    input logic                                        cap_start,
    input logic [                 `HLD_PATH_SEL_W-1:0] cap_path,
    input logic                                        cap_busy,
    input logic                                        cap_done,
    input logic [                  `HLD_OUTCOME_W-1:0] cap_result,
    input logic [                    `HLD_INDEX_W-1:0] cap_index,
    input logic [`HLD_NUM_PATHS*`HLD_JOB_STATUS_W-1:0] job_status,
    input logic [     `HLD_NUM_PATHS*`HLD_INDEX_W-1:0] capture_index,
    input logic [                  `HLD_NUM_PATHS-1:0] swap_back_ok,
    input logic                                        align_start,
    input logic                                        align_busy,
    input logic                                        acc_start,
    input logic                                        acc_busy,
    input logic                                        sol_start,
    input logic [                 `HLD_PATH_SEL_W-1:0] back_path,
    input logic [                 `HLD_PATH_SEL_W-1:0] sol_path,
    input logic                                        sol_busy
);

    localparam int NUM_PATHS = `HLD_NUM_PATHS;
    localparam int LEFT_W = `HLD_SLOT_LEFT_W;
    localparam int SLOTS_W = `HLD_JOB_SLOTS_W;
    localparam int MODE_W = `HLD_MODE_W;
    localparam int CAPTURE_CLOCK = 5;

    logic                 run;
    logic                 slot_dispatched;
    logic [NUM_PATHS-1:0] release_seen;
    logic [NUM_PATHS-1:0] release_new;
    logic [NUM_PATHS-1:0] candidate;
    logic                 any_release;
    logic                 edf_ok;
    logic [NUM_PATHS-1:0] release_due;
    logic [NUM_PATHS-1:0] job_live;
    logic [NUM_PATHS-1:0] job_started;
    logic [NUM_PATHS-1:0] job_armed;
    logic [NUM_PATHS-1:0] job_faulted;
    logic [NUM_PATHS-1:0] pending_past;
    logic [NUM_PATHS-1:0] dispatch_past;
    logic [          1:0] job_age         [NUM_PATHS];

    // capture owing its result, and a job cut by the boundary in capture
    localparam int LATE_CLOCK = 7;

    logic                       owed;
    logic [`HLD_PATH_SEL_W-1:0] owed_path;
    logic                       cut;
    logic                       cut_waiting;
    logic [`HLD_PATH_SEL_W-1:0] cut_path;
    logic [ `HLD_OUTCOME_W-1:0] cut_code;
    logic [   `HLD_INDEX_W-1:0] cut_index;
    logic                       cut_end;
    logic                       cut_after;

    assign cut_end   = cut && (int'(count) == LATE_CLOCK);
    assign cut_after = cut && (int'(count) == LATE_CLOCK + 1);

    // Release slots from the configuration alone, t = P + k*T
    function automatic logic due(input logic [31:0] slot, input logic [SLOTS_W-1:0] job_period,
                                 input logic [SLOTS_W-1:0] job_phase);
        logic [31:0] first = 32'(job_phase);
        logic [31:0] step = 32'(job_period);
        if (slot < first) return 1'b0;
        if (step == 0) return slot == first;
        return ((slot - first) % step) == 0;
    endfunction

    // Period and phase taken in clock 3 for the next boundary, and in the
    // last clock of a reset or clear for slot 0
    localparam int TAKE_CLOCK = 3;

    logic [NUM_PATHS*SLOTS_W-1:0] period_taken;
    logic [NUM_PATHS*SLOTS_W-1:0] phase_taken;

    always_ff @(posedge clk) begin
        if (!rst_n || clear || (int'(count) == TAKE_CLOCK)) begin
            period_taken <= period;
            phase_taken  <= phase;
        end
    end

    // Releases of step 2, dropped or kept
    always_comb begin
        for (int p = 0; p < NUM_PATHS; p++) begin
            release_due[p] = stage_release &&
                due(slot_index, period_taken[SLOTS_W*p+:SLOTS_W],
                    phase_taken[SLOTS_W*p+:SLOTS_W]) &&
                (mode[MODE_W*p+:MODE_W] != '0) && !quarantined[p];
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            run             <= 1'b0;
            slot_dispatched <= 1'b0;
            release_seen    <= '0;
            release_new     <= '0;
        end else begin
            run <= 1'b1;
            if (stage_end) begin
                slot_dispatched <= 1'b0;
                release_seen    <= '0;
                release_new     <= '0;
            end
            if (stage_release) begin
                release_seen <= release_due;
                release_new  <= release_due & ~job_live;
            end
            if (dispatch_valid) slot_dispatched <= 1'b1;
        end
    end

    // Job of each path from its release to its completion
    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            job_live      <= '0;
            job_started   <= '0;
            job_armed     <= '0;
            job_faulted   <= '0;
            pending_past  <= '0;
            dispatch_past <= '0;
            for (int p = 0; p < NUM_PATHS; p++) job_age[p] <= '0;
        end else begin
            pending_past <= pending;
            for (int p = 0; p < NUM_PATHS; p++) begin
                dispatch_past[p] <= dispatch_valid && (int'(chosen) == p);

                // A pending job that leaves without a dispatch was dropped for
                // its slack or discarded by a change to OFF.
                if (ev_complete[p] || (pending_past[p] && !pending[p] && !dispatch_past[p])) begin
                    job_live[p]    <= 1'b0;
                    job_started[p] <= 1'b0;
                    job_armed[p]   <= 1'b0;
                end
                if (release_due[p] && !job_live[p]) job_live[p] <= 1'b1;

                if (dispatch_valid && (int'(chosen) == p)) begin
                    job_started[p] <= 1'b1;
                    job_armed[p]   <= 1'b0;
                    job_faulted[p] <= 1'b0;
                    job_age[p]     <= '0;
                end else if (stage_end && job_started[p] && (job_age[p] != 2'd3)) begin
                    job_age[p] <= job_age[p] + 2'd1;
                end
                if (arm_req[p]) job_armed[p] <= 1'b1;
                if (ev_fault[p]) job_faulted[p] <= 1'b1;
            end
        end
    end

    // Jobs released at this boundary, or every pending job when none was
    always_comb begin
        any_release = |release_seen;
        candidate   = pending & (any_release ? release_new : '1);
        edf_ok      = 1'b1;
        for (int p = 0; p < NUM_PATHS; p++) begin
            if (candidate[p] && (p != int'(chosen))) begin
                if ($signed(
                        time_left[LEFT_W*p+:LEFT_W]
                    ) < $signed(
                        time_left[LEFT_W*chosen+:LEFT_W]
                    ))
                    edf_ok = 1'b0;
                if (($signed(
                        time_left[LEFT_W*p+:LEFT_W]
                    ) == $signed(
                        time_left[LEFT_W*chosen+:LEFT_W]
                    )) && (p < int'(chosen)))
                    edf_ok = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Slots and dispatch
    // ------------------------------------------------------------------------
    a_one_dispatch :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> !slot_dispatched)
    else $error("hld_sched_chk: second dispatch in one slot");

    a_dispatch_step :
    assert property (@(posedge clk) disable iff (!rst_n || clear) dispatch_valid |-> stage_dispatch)
    else $error("hld_sched_chk: dispatch outside step 4");

    a_dispatch_candidate :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> candidate[chosen])
    else $error("hld_sched_chk: path %0d dispatched, candidates %b", chosen, candidate);

    a_no_late_in_release_slot :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid && any_release |-> release_new[chosen])
    else
        $error(
            "hld_sched_chk: older job of path %0d took a slot with releases %b",
            chosen,
            release_seen
        );

    a_earliest_deadline :
    assert property (@(posedge clk) disable iff (!rst_n || clear) dispatch_valid |-> edf_ok)
    else $error("hld_sched_chk: path %0d dispatched ahead of an earlier deadline", chosen);

    a_no_idle_dispatch_slot :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        stage_dispatch && front_idle && (|candidate) |-> dispatch_valid)
    else $error("hld_sched_chk: candidates %b left without a dispatch", candidate);

    a_dispatch_allowed :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> !quarantined[chosen] && (mode[MODE_W*chosen+:MODE_W] != '0))
    else $error("hld_sched_chk: path %0d dispatched while off or quarantined", chosen);

    a_arm_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (|arm_req) |-> stage_end || (cut_end && (arm_req == (NUM_PATHS'(1) << cut_path))))
    else $error("hld_sched_chk: swap armed outside step 1 and the end of a cut capture");

    a_owns_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || clear || !run) (engine_owns != $past(
        engine_owns
    )) |-> $past(
        stage_mode
    ) || $past(
        clear
    ))
    else $error("hld_sched_chk: ownership changed outside the mode step");

    // Writes are judged by the owner announced for the next clock
    logic                 clear_seen;
    logic [NUM_PATHS-1:0] owns_announced;

    always_ff @(posedge clk) begin
        clear_seen     <= clear;
        owns_announced <= engine_owns_next;
    end

    a_owns_next :
    assert property (@(posedge clk) disable iff (!rst_n || clear || !run)
        !clear_seen |-> engine_owns == owns_announced)
    else $error("hld_sched_chk: ownership %b differs from the one announced", engine_owns);

    // ------------------------------------------------------------------------
    // Mode change against swaps of the old owner
    // ------------------------------------------------------------------------
    // The mode step is clock 1, so the new mode shows in clock 2. A swap armed
    // in clock 0 or 1, or a software request held in clock 1, stops it.
    logic                        step_seen;
    logic [NUM_PATHS*MODE_W-1:0] mode_seen;
    logic [       NUM_PATHS-1:0] armed_seen;
    logic [       NUM_PATHS-1:0] armed_before;
    logic [       NUM_PATHS-1:0] held_seen;

    // The swap flags look two clocks back, past the one clock that run
    // masks after a reset, so they take their reset value on rst_n.
    always_ff @(posedge clk) begin
        step_seen <= stage_mode;
        mode_seen <= mode;
        if (!rst_n) begin
            armed_seen   <= '0;
            armed_before <= '0;
            held_seen    <= '0;
        end else begin
            armed_seen   <= swap_armed;
            armed_before <= armed_seen;
            held_seen    <= swap_held;
        end
    end

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_mode
        logic changed;

        assign changed = step_seen && (mode[MODE_W*p+:MODE_W] != mode_seen[MODE_W*p+:MODE_W]);

        a_mode_waits_armed :
        assert property (@(posedge clk) disable iff (!rst_n || clear || !run)
            changed |-> !armed_seen[p] && !armed_before[p])
        else $error("hld_sched_chk: mode of path %0d changed with a swap armed in clock 0 or 1", p);

        a_mode_waits_held :
        assert property (@(posedge clk) disable iff (!rst_n || clear || !run)
            changed |-> !held_seen[p])
        else $error("hld_sched_chk: mode of path %0d changed with a software request held", p);
    end

    // ------------------------------------------------------------------------
    // Releases, completions and swap arming of each path
    // ------------------------------------------------------------------------
    // The release sees the job as step 1 left it. A completion in step 1
    // shows on ev_complete in clock 1, ahead of the release in clock 2, while
    // one from a swap beat of this slot shows from clock 2 on.
    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_job
        a_release_drop :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            release_due[p] && job_live[p] |=> ev_miss[p] && $stable(
            pending[p]
        ) && $stable(
            time_left[LEFT_W*p+:LEFT_W]
        ))
        else $error("hld_sched_chk: release of path %0d over an open job was not dropped", p);

        a_release_kept :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            release_due[p] && !job_live[p] |=> pending[p])
        else $error("hld_sched_chk: release of path %0d with no open job is not pending", p);

        a_complete_started :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            ev_complete[p] |-> job_live[p] && job_started[p])
        else $error("hld_sched_chk: completion of path %0d without a dispatched job", p);

        a_complete_clock :
        assert property (@(posedge clk) disable iff (!rst_n || clear || !run)
            ev_complete[p] |-> (job_armed[p] ? $past(
            ev_swap_done[p]
        ) : $past(
            stage_end || (cut_end && (int'(cut_path) == p))
        )))
        else $error("hld_sched_chk: path %0d completed apart from its swap or slot end", p);

        // The set swap comes at the end of the solve slot, a swap back at the
        // end of the dispatch slot, of the solve slot or of the slot after an
        // overrun of the solve.
        a_arm_own_job :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            arm_req[p] |-> job_started[p] && !job_armed[p] && engine_owns[p] &&
            (job_age[p] != 2'd3))
        else $error("hld_sched_chk: swap of path %0d armed outside its own job", p);

        a_arm_set_slot :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            arm_req[p] && in_back[p] |-> job_age[p] == 2'd1)
        else $error("hld_sched_chk: set swap of path %0d armed outside its solve slot end", p);

        // A fault in the last clock of the dispatch slot shows on ev_fault
        // in the arming clock. A capture result of clock 0, and one of a
        // capture cut by the boundary in clock 7, arms in its own clock.
        a_arm_back_fault :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            arm_req[p] && !in_back[p] |-> job_faulted[p] || ev_fault[p] ||
            (stage_end && cap_done && owed && (int'(owed_path) == p)) ||
            (cut_end && (int'(cut_path) == p)))
        else $error("hld_sched_chk: swap back of path %0d armed by a job with no fault", p);
    end

    // ------------------------------------------------------------------------
    // Capture start clock
    // ------------------------------------------------------------------------
    a_capture_clock :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_start |-> int'(count) == CAPTURE_CLOCK)
    else $error("hld_sched_chk: capture started in clock %0d of the slot", count);

    a_capture_not_delayed :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        front_dispatched && !front_convert |-> cap_start)
    else $error("hld_sched_chk: dispatched capture of path %0d did not start", front_path);

    // ------------------------------------------------------------------------
    // Work reaches the job's own path only
    // ------------------------------------------------------------------------
    a_capture_own_path :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_start |-> (cap_path == front_path) && in_front[cap_path])
    else $error("hld_sched_chk: capture of path %0d without its job", cap_path);

    a_gain_own_path :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (|gain_ref_wr) |-> gain_ref_wr == (NUM_PATHS'(1) << front_path))
    else
        $error(
            "hld_sched_chk: GAIN_REF write %b outside the job of path %0d", gain_ref_wr, front_path
        );

    a_solve_own_path :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        sol_start |-> in_back[back_path] && (sol_path == back_path))
    else $error("hld_sched_chk: solve of path %0d without its job", back_path);

    a_solve_path_stable :
    assert property (@(posedge clk) disable iff (!rst_n || clear) sol_busy && $past(
        sol_busy
    ) |-> $stable(
        sol_path
    ))
    else $error("hld_sched_chk: solve path changed while the solver is busy");

    // ------------------------------------------------------------------------
    // Unit starts
    // ------------------------------------------------------------------------
    a_front_one_start :
    assert property (@(posedge clk) disable iff (!rst_n || clear) $onehot0(
        {cap_start, align_start, acc_start}
    ))
    else $error("hld_sched_chk: two front units started together");

    a_front_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_start |-> !cap_busy && !align_busy && !acc_busy)
    else $error("hld_sched_chk: capture started over a busy unit");

    a_align_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        align_start |-> !align_busy && !acc_busy)
    else $error("hld_sched_chk: alignment started over a busy unit");

    a_acc_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear) acc_start |-> !acc_busy)
    else $error("hld_sched_chk: accumulation started while busy");

    a_sol_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear) sol_start |-> !sol_busy)
    else $error("hld_sched_chk: solve started while busy");

    // ------------------------------------------------------------------------
    // Capture results across the boundary
    // ------------------------------------------------------------------------
    // A capture still owing its result at step 1 reports it by clock 6, after
    // the next capture may have started, as results come in start order. Its
    // job ends in clock 7 with that result, or as an overrun when it is none.
    localparam int STATUS_W = `HLD_JOB_STATUS_W;
    localparam int OUTCOME_W = `HLD_OUTCOME_W;
    localparam int INDEX_W = `HLD_INDEX_W;

    logic                 result_ends;
    logic [OUTCOME_W-1:0] cut_class;
    logic                 cut_swap_back;
    logic [NUM_PATHS-1:0] arm_past;

    always_ff @(posedge clk) arm_past <= arm_req;

    assign result_ends = cap_result inside {
        `HLD_OUT_CAPTURE_GAP, `HLD_OUT_FEEDBACK, `HLD_OUT_SATURATION,
        `HLD_OUT_NO_SIGNAL
        };
    assign cut_class = (cut_code inside {
        `HLD_OUT_CAPTURE_GAP, `HLD_OUT_FEEDBACK, `HLD_OUT_SATURATION,
        `HLD_OUT_NO_SIGNAL
        }) ? cut_code : OUTCOME_W'(`HLD_OUT_OVERRUN);
    assign cut_swap_back = (cut_code inside {
        `HLD_OUT_CAPTURE_GAP, `HLD_OUT_FEEDBACK, `HLD_OUT_SATURATION
        }) && swap_back_ok[cut_path];

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            owed        <= 1'b0;
            owed_path   <= '0;
            cut         <= 1'b0;
            cut_waiting <= 1'b0;
            cut_path    <= '0;
            cut_code    <= `HLD_OUT_NONE;
            cut_index   <= '0;
        end else begin
            if (cap_done && cut_waiting) begin
                cut_waiting <= 1'b0;
                cut_code    <= cap_result;
                cut_index   <= cap_index;
            end else if (cap_done) begin
                owed <= 1'b0;
            end
            if (cut_after || stage_end) cut <= 1'b0;
            if (stage_end && owed && !cap_done) begin
                cut         <= 1'b1;
                cut_waiting <= 1'b1;
                cut_path    <= owed_path;
                cut_code    <= `HLD_OUT_NONE;
                owed        <= 1'b0;
            end
            if (cap_start) begin
                owed      <= 1'b1;
                owed_path <= cap_path;
            end
        end
    end

    // A result inside the slot, or in clock 0, sets the outcome at once
    a_capture_outcome_kept :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_done && owed && !cut_waiting && result_ends |=>
            job_status[STATUS_W*$past(
        owed_path
    )+:OUTCOME_W] == $past(
        cap_result
    ))
    else $error("hld_sched_chk: capture outcome of path %0d not taken", $past(owed_path));

    a_cut_reported :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut_waiting |-> int'(count) < LATE_CLOCK)
    else $error("hld_sched_chk: capture of path %0d cut at the boundary did not report", cut_path);

    a_cut_step1 :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        stage_end && owed && !cap_done |-> !arm_req[owed_path])
    else $error("hld_sched_chk: job of path %0d cut in capture armed a swap in step 1", owed_path);

    a_cut_open :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut && (int'(count) >= 1) && (int'(count) <= LATE_CLOCK) |->
            !ev_fault[cut_path] && !ev_complete[cut_path] &&
            ((int'(count) == LATE_CLOCK) || !arm_req[cut_path]))
    else $error("hld_sched_chk: job of path %0d cut in capture ended before clock 7", cut_path);

    // The job's class is the capture's first result, or the overrun
    a_cut_class :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut_after |-> (job_status[STATUS_W*cut_path+:OUTCOME_W] == cut_class) &&
            (ev_fault[cut_path] == (cut_class != OUTCOME_W'(`HLD_OUT_NO_SIGNAL))))
    else
        $error(
            "hld_sched_chk: job of path %0d cut in capture ended with %0d, capture gave %0d",
            cut_path,
            job_status[STATUS_W*cut_path+:OUTCOME_W],
            cut_code
        );

    a_cut_index :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut_after && (cut_code != `HLD_OUT_NONE) |->
            capture_index[INDEX_W*cut_path+:INDEX_W] == cut_index)
    else $error("hld_sched_chk: CAPTURE_INDEX of path %0d not set by its cut capture", cut_path);

    a_cut_swap_back :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut_end |-> arm_req[cut_path] == cut_swap_back)
    else $error("hld_sched_chk: swap back of path %0d after a cut capture in clock 7", cut_path);

    a_cut_complete :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cut_after && (cut_class != OUTCOME_W'(`HLD_OUT_OVERRUN)) |->
            ev_complete[cut_path] == !arm_past[cut_path])
    else $error("hld_sched_chk: job of path %0d cut in capture did not complete in clock 7", cut_path);

endmodule

// The load strobe checker shares the file of the scheduler checker
/* verilator lint_off DECLFILENAME */
module hld_sched_load_chk (
    input logic clk,
    input logic rst_n,
    input logic engine_reset,

    input logic [`HLD_PATH_SEL_W-1:0] sol_path,
    input logic [ `HLD_NUM_PATHS-1:0] in_back,
    input logic [ `HLD_NUM_PATHS-1:0] eng_term_wr,
    input logic [ `HLD_NUM_PATHS-1:0] eng_lut_wr
);
    /* verilator lint_on DECLFILENAME */

    localparam int NUM_PATHS = `HLD_NUM_PATHS;

    logic [NUM_PATHS-1:0] strobes;
    logic [NUM_PATHS-1:0] in_back_past;

    assign strobes = eng_term_wr | eng_lut_wr;

    always_ff @(posedge clk) in_back_past <= in_back;

    a_load_own_path :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        (|strobes) |-> (strobes == (NUM_PATHS'(1) << sol_path)) &&
        (in_back[sol_path] || in_back_past[sol_path]))
    else
        $error(
            "hld_sched_load_chk: load strobes %b outside the solve of path %0d", strobes, sol_path
        );

endmodule

// The store checker shares the file of the scheduler checker
/* verilator lint_off DECLFILENAME */
module hld_sched_store_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic copy_converted,
    input logic copy_writing,

    input logic save_queued,
    input logic save_running,
    input logic save_issued,
    input logic solved_clear,
    input logic vector_valid,

    input logic                         task_write,
    input logic [`HLD_STORE_ADDR_W-1:0] write_addr,
    input logic [`HLD_STORE_ADDR_W-1:0] save_word0,
    input logic                         last_valid,
    input logic [  `HLD_PATH_SEL_W-1:0] last_path,
    input logic                         last_slot,
    input logic                         last_kept,
    input logic [  `HLD_PATH_SEL_W-1:0] save_path,
    input logic                         save_slot
);
    /* verilator lint_on DECLFILENAME */

    localparam int VECTOR_WORD_W = 6;
    localparam int NUM_WORDS = 1 << VECTOR_WORD_W;
    localparam logic [7:0] SAVE_CLOCKS_MAX = 8'(2 * NUM_WORDS);

    logic [NUM_WORDS-1:0] save_written;
    logic [          7:0] save_clocks;

    // words written and clocks spent by the running save
    always_ff @(posedge clk) begin
        if (!rst_n || !save_running) begin
            save_written <= '0;
            save_clocks  <= '0;
        end else begin
            if (task_write) begin
                save_written[write_addr[VECTOR_WORD_W-1:0]] <= 1'b1;
            end
            if (!save_issued && (save_clocks != 8'hFF)) begin
                save_clocks <= save_clocks + 1'b1;
            end
        end
    end

    // The set slot of a starting vector must be whole when its conversion
    // makes it the last good one.
    a_copy_before_conversion :
    assert property (@(posedge clk) disable iff (!rst_n || clear) copy_converted |-> !copy_writing)
    else $error("hld_sched_store_chk: starting vector converted before its copy ended");

    // Every property of the save holds through the engine reset, because a
    // save requested before it runs on.

    // solved vector held for its save
    a_save_source_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (save_queued || (save_running && !save_issued)) |-> !solved_clear && !vector_valid)
    else $error("hld_sched_store_chk: solved vector changed while its save still reads it");

    a_save_request_kept :
    assert property (@(posedge clk) disable iff (!rst_n) save_queued |=> save_queued || save_running)
    else $error("hld_sched_store_chk: save request dropped before its save started");

    a_save_runs_on :
    assert property (@(posedge clk) disable iff (!rst_n) save_running && !save_issued |=> save_running)
    else $error("hld_sched_store_chk: save stopped before its last word");

    // Software takes at most every other clock of the port
    a_save_pace :
    assert property (@(posedge clk) disable iff (!rst_n) save_running |-> save_clocks <= SAVE_CLOCKS_MAX)
    else $error("hld_sched_store_chk: save still writing after %0d clocks", save_clocks);

    a_save_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        save_running && task_write |-> (write_addr >> VECTOR_WORD_W) == (save_word0 >> VECTOR_WORD_W))
    else $error("hld_sched_store_chk: save word 0x%0h outside its set slot", write_addr);

    a_save_whole :
    assert property (@(posedge clk) disable iff (!rst_n) save_running && save_issued |-> &save_written)
    else $error("hld_sched_store_chk: save ended with words %h written", save_written);

    // The solve window shows the saved vector from the clock after the save
    a_save_moves_window :
    assert property (@(posedge clk) disable iff (!rst_n) save_running && save_issued |=>
        last_valid && !last_kept && (last_path == $past(save_path)) && (last_slot == $past(save_slot)))
    else $error("hld_sched_store_chk: solve window not moved to the saved vector of path %0d", $past(save_path));

endmodule

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind hld_eng_sched hld_sched_chk u_hld_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .stage_end       (stage_end),
    .stage_mode      (stage_mode),
    .stage_release   (stage_release),
    .stage_dispatch  (stage_dispatch),
    .count           (count_reg),
    .slot_index      (slot_index_reg),
    .dispatch_valid  (dispatch_valid),
    .chosen          (chosen),
    .pending         (pending),
    .time_left       (time_left),
    .period          (period),
    .phase           (phase),
    .quarantined     (quarantined),
    .mode            (mode),
    .arm_req         (arm_req),
    .engine_owns     (engine_owns),
    .engine_owns_next(engine_owns_next),
    .swap_armed      (swap_armed),
    .swap_held       (swap_held),
    .in_front        (in_front),
    .in_back         (in_back),
    .front_idle      (front_reg == FRONT_IDLE),
    .front_dispatched(front_reg == FRONT_DISPATCHED),
    .front_convert   (front_kind == KIND_CONVERT),
    .front_path      (front_path_reg),
    .gain_ref_wr     (gain_ref_wr),
    .ev_swap_done    (ev_swap_done),
    .ev_fault        (ev_fault),
    .ev_miss         (ev_miss),
    .ev_complete     (ev_complete),
    .cap_start       (cap_start),
    .cap_path        (cap_path),
    .cap_busy        (cap_busy),
    .cap_done        (cap_done),
    .cap_result      (cap_result),
    .cap_index       (cap_index),
    .job_status      (job_status),
    .capture_index   (capture_index),
    .swap_back_ok    ({
        g_path[3].u_path.swap_back_allowed,
        g_path[2].u_path.swap_back_allowed,
        g_path[1].u_path.swap_back_allowed,
        g_path[0].u_path.swap_back_allowed
    }),
    .align_start     (align_start),
    .align_busy      (align_busy),
    .acc_start       (acc_start),
    .acc_busy        (acc_busy),
    .sol_start       (sol_start),
    .back_path       (back_path_reg),
    .sol_path        (sol_path),
    .sol_busy        (sol_busy)
);

bind hld_engine hld_sched_load_chk u_hld_sched_load_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .engine_reset(engine_reset),
    .sol_path    (sol_path),
    .in_back     (u_sched.in_back),
    .eng_term_wr (eng_term_wr),
    .eng_lut_wr  (eng_lut_wr)
);

bind hld_eng_sched_store hld_sched_store_chk u_hld_sched_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .copy_converted(copy_converted),
    .copy_writing  ((task_reg == TASK_KEEP_READ) || (task_reg == TASK_KEEP_WRITE) ||
                    (task_reg == TASK_COPY_WRITE)),
    .save_queued   (save_req_reg),
    .save_running  (task_reg == TASK_SAVE),
    .save_issued   (issue_last_reg),
    .solved_clear  (solved_clear),
    .vector_valid  (vector_valid),
    .task_write    (ram_en && ram_wr && !sw_go),
    .write_addr    (ram_addr),
    .save_word0    ({slot_region(task_slot_reg), task_path_reg, {K_W{1'b0}}}),
    .last_valid    (last_valid_reg),
    .last_path     (last_path_reg),
    .last_slot     (last_slot_reg),
    .last_kept     (last_kept_reg),
    .save_path     (task_path_reg),
    .save_slot     (task_slot_reg)
);
