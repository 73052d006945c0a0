// ============================================================================
// hld_sched_formal.sv : formal wrapper of the slot scheduler
// ============================================================================

`include "hld_defs.vh"

// Slots of 8 clocks, or 12 where a capturing job must finish, keep a boundary
// within the proof depth. sched.f therefore lowers HLD_SLOT_LEN_MIN from the
// 64 of the specification to 8. The release units, whose serial release test
// sets that minimum, are cut here, and the raising of a short ENG_SLOT_LEN to
// 64 is not proved. The scheduler unit bench and the slot checker check it.
`ifndef HLD_SCHED_SLOT_LEN
`define HLD_SCHED_SLOT_LEN 8
`endif

module hld_sched_formal #(
    parameter SLOT_LEN = `HLD_SCHED_SLOT_LEN
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // configuration, free
    input logic [                  7:0] fault_limit,
    input logic [                 15:0] nmse_margin,
    input logic [                 15:0] nmse_ceiling,
    input logic [ `HLD_NUM_PATHS*2-1:0] mode_req,
    input logic [ `HLD_NUM_PATHS*8-1:0] deadline,
    input logic [`HLD_NUM_PATHS*16-1:0] gain_ref,
    input logic [   `HLD_NUM_PATHS-1:0] quarantine_clear,

    // units, free within their handshake
    input logic                       cap_done,
    input logic [ `HLD_OUTCOME_W-1:0] cap_result,
    input logic                       align_done,
    input logic [ `HLD_OUTCOME_W-1:0] align_result,
    input logic [               15:0] align_gain_out,
    input logic [    `HLD_NMSE_W-1:0] align_nmse,
    input logic                       acc_done,
    input logic                       sol_done,
    input logic [ `HLD_OUTCOME_W-1:0] sol_result,
    input logic [`HLD_LUT_ADDR_W-1:0] sol_result_bin,
    input logic [                3:0] unit_idle,

    // paths, a swap takes the boundary beat when offered
    input logic [`HLD_NUM_PATHS-1:0] boundary_beat,

    // software requests held by a capture, free
    input logic [`HLD_NUM_PATHS-1:0] swap_held
);

    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam PATH_W = `HLD_PATH_SEL_W;
    localparam LEFT_W = 10;
    localparam COUNT_W = 20;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_PENDING = 3'd1;

    localparam [1:0] JOB_NONE = 2'd0;
    localparam [1:0] JOB_PENDING = 2'd1;
    localparam [1:0] JOB_ACTIVE = 2'd2;

    localparam SLOT_LEN_MIN = `HLD_SLOT_LEN_MIN;

    // the slot count below assumes slots of exactly SLOT_LEN clocks
    if (SLOT_LEN < SLOT_LEN_MIN) begin : g_slot_len_check
        $error(
            "hld_sched_formal: SLOT_LEN %0d is below HLD_SLOT_LEN_MIN %0d", SLOT_LEN, SLOT_LEN_MIN
        );
    end

    // ------------------------------------------------------------------------
    // Scheduler under proof
    // ------------------------------------------------------------------------
    logic                   cap_start;
    logic [     PATH_W-1:0] cap_path;
    logic                   cap_abort;
    logic                   align_start;
    logic                   align_abort;
    logic                   acc_start;
    logic                   acc_abort;
    logic                   sol_start;
    logic [     PATH_W-1:0] sol_path;
    logic                   sol_abort;
    logic [  NUM_PATHS-1:0] arm_req;
    logic [  NUM_PATHS-1:0] gain_ref_wr;
    logic [  NUM_PATHS-1:0] ev_miss;
    logic [  NUM_PATHS-1:0] ev_complete;
    logic [  NUM_PATHS-1:0] ev_swap_done;
    logic [  NUM_PATHS-1:0] dpd_bank;
    logic [2*NUM_PATHS-1:0] mode;
    logic                   cap_busy;
    logic                   align_busy;
    logic                   acc_busy;
    logic                   sol_busy;
    logic [  NUM_PATHS-1:0] path_armed;

    hld_eng_sched dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .slot_len        (COUNT_W'(SLOT_LEN)),
        .num_basis       (6'd8),
        .job_fault_limit ({NUM_PATHS{fault_limit}}),
        .nmse_margin     (nmse_margin),
        .nmse_ceiling    (nmse_ceiling),
        .mode_req        (mode_req),
        .period          ('0),
        .deadline        (deadline),
        .phase           ('0),
        .gain_ref        (gain_ref),
        .quarantine_clear(quarantine_clear),
        .store_req       (1'b0),
        .store_wr        (1'b0),
        .store_addr      ('0),
        .store_wdata     ('0),
        .store_ack       (),
        .store_rdata     (),
        .cap_start       (cap_start),
        .cap_path        (cap_path),
        .cap_abort       (cap_abort),
        .cap_busy        (cap_busy),
        .cap_done        (cap_done && cap_busy),
        .cap_result      (cap_result),
        .cap_index       ('0),
        .align_start     (align_start),
        .align_abort     (align_abort),
        .align_gain_ref  (),
        .align_gain_latch(),
        .align_busy      (align_busy),
        .align_done      (align_done && align_busy),
        .align_result    (align_result),
        .align_gain_out  (align_gain_out),
        .align_nmse      (align_nmse),
        .acc_start       (acc_start),
        .acc_abort       (acc_abort),
        .acc_vec         (),
        .acc_bin         (),
        .acc_busy        (acc_busy),
        .acc_done        (acc_done && acc_busy),
        .acc_highest_bin ('0),
        .sol_start       (sol_start),
        .sol_mode        (),
        .sol_path        (sol_path),
        .sol_bin         (),
        .sol_abort       (sol_abort),
        .sol_vec         (),
        .sol_busy        (sol_busy),
        .sol_done        (sol_done && sol_busy),
        .sol_result      (sol_result),
        .sol_result_bin  (sol_result_bin),
        .sol_vector_valid(1'b0),
        .sol_vector_index('0),
        .sol_vector_data ('0),
`ifdef HLD_SLOT_LEFT_W
        // The armed swaps reach the scheduler from the same change as this width
        .swap_armed      (path_armed),
`endif
        .swap_held       (swap_held),
        .ev_swap_done    (ev_swap_done),
        .dpd_bank        (dpd_bank),
        .arm_req         (arm_req),
        .engine_owns     (),
        .engine_owns_next(),
        .job_take        (),
        .job_hand        (),
        .mode            (mode),
        .job_status      (),
        .min_slack       (),
        .last_nmse       (),
        .capture_index   (),
        .gain_ref_wr     (gain_ref_wr),
        .gain_ref_wdata  (),
        .eng_status      (),
        .slot_index      (),
        .ev_fault        (),
        .ev_miss         (ev_miss),
        .ev_complete     (ev_complete),
        .ev_quarantine   ()
    );

    // ------------------------------------------------------------------------
    // Neighbours
    // ------------------------------------------------------------------------
    // A unit is busy from its start to its done. After an abort it goes idle
    // at a free later clock and reports nothing.
    logic [3:0] unit_busy;
    logic [3:0] unit_aborted;
    logic [3:0] unit_start;
    logic [3:0] unit_abort;
    logic [3:0] unit_done;

    assign unit_start = {sol_start, acc_start, align_start, cap_start};
    assign unit_abort = {sol_abort, acc_abort, align_abort, cap_abort};
    assign unit_done  = {sol_done, acc_done, align_done, cap_done} & unit_busy & ~unit_aborted;
    assign cap_busy   = unit_busy[0];
    assign align_busy = unit_busy[1];
    assign acc_busy   = unit_busy[2];
    assign sol_busy   = unit_busy[3];

    always @(posedge clk) begin
        for (int u = 0; u < 4; u++) begin
            if (!rst_n) begin
                unit_busy[u]    <= 1'b0;
                unit_aborted[u] <= 1'b0;
            end else if (unit_start[u]) begin
                unit_busy[u]    <= 1'b1;
                unit_aborted[u] <= 1'b0;
            end else if (unit_busy[u]) begin
                if (unit_abort[u]) unit_aborted[u] <= 1'b1;
                if (unit_done[u] || ((unit_aborted[u] || unit_abort[u]) && unit_idle[u])) begin
                    unit_busy[u]    <= 1'b0;
                    unit_aborted[u] <= 1'b0;
                end
            end
        end
    end

    // The actuator arms in the clock after the request and reports the swap
    // in the clock after its boundary beat, when the bank changes.
    logic [NUM_PATHS-1:0] swap_take;
    logic [NUM_PATHS-1:0] swap_done_reg;
    logic [NUM_PATHS-1:0] bank_reg;

    assign swap_take    = path_armed & boundary_beat;
    assign ev_swap_done = swap_done_reg;
    assign dpd_bank     = bank_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            path_armed    <= '0;
            swap_done_reg <= '0;
            bank_reg      <= '0;
        end else begin
            path_armed    <= (path_armed & ~swap_take) | arm_req;
            swap_done_reg <= swap_take;
            bank_reg      <= bank_reg ^ swap_take;
        end
    end

    // ------------------------------------------------------------------------
    // Slot steps
    // ------------------------------------------------------------------------
    logic               started = 1'b0;
    logic               run;
    logic [COUNT_W-1:0] count;
    logic               step_end;
    logic               step_release;
    logic               step_slack;
    logic               step_dispatch;

    assign run           = rst_n && !clear;
    assign step_end      = run && count == 20'd0;
    assign step_release  = run && count == 20'd2;
    assign step_slack    = run && count == 20'd3;
    assign step_dispatch = run && count == 20'd4;

    always @(posedge clk) begin
        started <= 1'b1;
        if (!run) count <= '0;
        else count <= (count == COUNT_W'(SLOT_LEN - 1)) ? '0 : count + 1'b1;
    end

    // swaps armed in clock 0 of the slot
    logic [NUM_PATHS-1:0] armed_at_end;

    always @(posedge clk) begin
        if (!rst_n) armed_at_end <= '0;
        else if (step_end) armed_at_end <= path_armed;
    end

    // ------------------------------------------------------------------------
    // Jobs after the specification
    // ------------------------------------------------------------------------
    logic        [NUM_PATHS-1:0][       1:0] job;
    logic        [NUM_PATHS-1:0][LEFT_W-1:0] left;
    logic        [NUM_PATHS-1:0]             fresh;
    logic        [NUM_PATHS-1:0]             idle_slot;
    logic        [NUM_PATHS-1:0]             after_step;
    logic        [NUM_PATHS-1:0]             released;
    logic        [NUM_PATHS-1:0]             release_ok;
    logic        [NUM_PATHS-1:0]             release_drop;
    logic        [NUM_PATHS-1:0]             slack_drop;
    logic        [NUM_PATHS-1:0]             mode_off;
    logic        [NUM_PATHS-1:0]             mode_off_seen;
    logic        [NUM_PATHS-1:0]             completing;
    logic        [NUM_PATHS-1:0]             mode_change;
    logic        [NUM_PATHS-1:0][       2:0] path_state;
    logic        [NUM_PATHS-1:0]             pending;
    logic        [NUM_PATHS-1:0]             active;
    logic        [NUM_PATHS-1:0]             late;
    logic        [NUM_PATHS-1:0]             drop_seen;
    logic        [NUM_PATHS-1:0]             late_seen;
    logic        [NUM_PATHS-1:0]             candidate;
    logic        [NUM_PATHS-1:0]             release_due;
    logic                                    any_release;
    logic                                    release_seen;
    logic                                    expect_dispatch;
    logic        [   PATH_W-1:0]             expect_path;
    logic signed [   LEFT_W-1:0]             best_left;
    logic                                    slot_dispatched;
    logic                                    front_valid;
    logic        [   PATH_W-1:0]             front_path;
    logic                                    back_valid;
    logic        [   PATH_W-1:0]             back_path;

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_job
        assign release_due[p] = dut.g_path[p].u_path.release_due;
        assign completing[p] = dut.g_path[p].u_path.ev_complete_next;
        assign mode_change[p] = dut.g_path[p].u_path.mode_change;
        assign path_state[p] = dut.g_path[p].u_path.state_reg;
        assign pending[p] = job[p] == JOB_PENDING;
        assign active[p] = job[p] == JOB_ACTIVE;
        assign late[p] = $signed(left[p]) < 0;

        // released in step 2, dropped when the job before it has not
        // completed by step 1
        assign released[p]     = step_release && release_due[p] && mode[2*p+:2] != 2'd0
            && !dut.g_path[p].u_path.quarantined_reg;
        assign release_drop[p] = released[p] && (job[p] != JOB_NONE || after_step[p]);
        assign release_ok[p] = released[p] && !release_drop[p];
        assign slack_drop[p] = step_slack && pending[p] && ($signed(left[p]) - 10'sd2 < 0);

        // a mode change to OFF takes a pending job with it
        assign mode_off[p] = run && pending[p] && mode[2*p+:2] != 2'd0
            && dut.g_path[p].u_path.mode_next == 2'd0;
    end

    assign any_release = release_seen || (|released);

    logic released_dropped;

    assign released_dropped = step_dispatch && any_release && candidate == '0;

    // Jobs released at this boundary compete, pending ones only when none was
    always @* begin
        candidate = '0;
        for (int p = 0; p < NUM_PATHS; p++) begin
            candidate[p] = pending[p] && !idle_slot[p] && (!any_release || fresh[p])
                && mode[2*p+:2] != 2'd0;
        end
        expect_dispatch = step_dispatch && candidate != '0;
        expect_path     = '0;
        best_left       = '0;
        for (int p = NUM_PATHS - 1; p >= 0; p--) begin
            if (candidate[p]) begin
                if (candidate >> (p + 1) == '0 || $signed(left[p]) <= best_left) begin
                    expect_path = PATH_W'(p);
                    best_left   = $signed(left[p]);
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!run) begin
            for (int p = 0; p < NUM_PATHS; p++) begin
                job[p]  <= JOB_NONE;
                left[p] <= '0;
            end
            fresh           <= '0;
            idle_slot       <= '0;
            after_step      <= '0;
            release_seen    <= 1'b0;
            drop_seen       <= '0;
            mode_off_seen   <= '0;
            late_seen       <= '0;
            slot_dispatched <= 1'b0;
            front_valid     <= 1'b0;
            back_valid      <= 1'b0;
        end else begin
            drop_seen     <= release_drop | slack_drop;
            mode_off_seen <= mode_off;
            late_seen     <= late;
            if (|released) release_seen <= 1'b1;
            if (step_end) begin
                release_seen    <= 1'b0;
                fresh           <= '0;
                idle_slot       <= '0;
                after_step      <= '0;
                slot_dispatched <= 1'b0;
                front_valid     <= 1'b0;
                back_valid      <= front_valid;
                back_path       <= front_path;
            end
            for (int p = 0; p < NUM_PATHS; p++) begin
                if (step_end && job[p] != JOB_NONE) begin
                    left[p] <= ($signed(left[p]) == -10'sd256) ? left[p] : left[p] - 1'b1;
                end
                if (completing[p]) begin
                    job[p] <= JOB_NONE;
                    if (!step_end) after_step[p] <= 1'b1;
                end
                if (release_ok[p]) begin
                    job[p]   <= JOB_PENDING;
                    left[p]  <= LEFT_W'(deadline[8*p+:8]);
                    fresh[p] <= 1'b1;
                end
                if (release_drop[p]) idle_slot[p] <= 1'b1;
                if (slack_drop[p] || mode_off[p]) job[p] <= JOB_NONE;
            end
            if (dut.dispatch_valid) begin
                for (int p = 0; p < NUM_PATHS; p++) begin
                    if (dut.chosen == PATH_W'(p)) job[p] <= JOB_ACTIVE;
                end
                slot_dispatched <= 1'b1;
                front_valid     <= 1'b1;
                front_path      <= dut.chosen;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @* begin
        if (!started) assume (!rst_n);
    end

    logic quiet;

    assign quiet = started && run;

    always @(posedge clk) begin
        if (quiet) assert (dut.count_reg == count);

`ifdef HLD_SCHED_DISPATCH
        // one dispatch per slot, the earliest deadline the rule allows
        if (quiet) begin
            if (dut.dispatch_valid) assert (!slot_dispatched && step_dispatch);
            if (!released_dropped) assert (dut.dispatch_valid == expect_dispatch);
            if (expect_dispatch) assert (dut.chosen == expect_path);
        end
`endif

`ifdef HLD_SCHED_DROPPED
        // every job released at this boundary was dropped, so none competes
        if (quiet && released_dropped) assert (!dut.dispatch_valid);
`endif

`ifdef HLD_SCHED_ACCOUNT
        // every released job is dispatched, dropped with a miss or completed
        if (quiet) begin
            for (int p = 0; p < NUM_PATHS; p++) begin
                assert ((path_state[p] == ST_PENDING) == pending[p]);
                assert ((path_state[p] != ST_IDLE && path_state[p] != ST_PENDING) == active[p]);
                if (completing[p]) assert (active[p]);
                if (!mode_off_seen[p]) begin
                    assert (ev_miss[p] == (drop_seen[p] || (ev_complete[p] && late_seen[p])));
                end
            end
        end
`endif

`ifdef HLD_SCHED_MODE_OFF
        // a pending job taken by a mode change to OFF is discarded uncounted
        if (quiet) begin
            for (int p = 0; p < NUM_PATHS; p++) begin
                if (mode_off_seen[p]) assert (!ev_miss[p] && !ev_complete[p]);
            end
        end
`endif

`ifdef HLD_SCHED_OWN
        // engine writes and unit work reach only the job's own path
        if (quiet) begin
            for (int p = 0; p < NUM_PATHS; p++) begin
                if (arm_req[p]) assert (active[p]);
                if (gain_ref_wr[p]) assert (front_valid && front_path == PATH_W'(p));
            end
            if (cap_start) assert (front_valid && cap_path == front_path && active[front_path]);
            if (sol_start) assert (back_valid && sol_path == back_path && active[back_path]);

            // the mode changes with no swap of the old owner armed or held
            for (int p = 0; p < NUM_PATHS; p++) begin
                if (mode_change[p]) begin
                    assert (!path_armed[p] && !armed_at_end[p] && !swap_held[p]);
                end
            end
        end
`endif
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (quiet) begin
`ifdef HLD_SCHED_GAIN_COVER
            cover (|gain_ref_wr);
`else
            cover (expect_dispatch && $countones(fresh) >= 2 && expect_path != '0);
            cover (expect_dispatch && !any_release && !fresh[expect_path]);
            cover (released_dropped && pending != '0);
            cover (|release_drop);
            cover (|slack_drop);
            cover (|(ev_complete & late_seen));
            cover (|(completing & ev_swap_done));
            cover (|arm_req);
            cover (sol_busy && cap_start && sol_path != cap_path);
`endif
        end
    end

endmodule
