// ============================================================================
// hld_sched_chk.sv : slot scheduler rule checker
// ============================================================================

`include "hld_defs.vh"

module hld_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                         stage_end,
    input logic                         stage_mode,
    input logic                         stage_release,
    input logic                         path0_release_due,
    input logic                         path1_release_due,
    input logic                         path2_release_due,
    input logic                         path3_release_due,
    input logic [                  2:0] path0_state,
    input logic [                  2:0] path1_state,
    input logic [                  2:0] path2_state,
    input logic [                  2:0] path3_state,
    input logic [   `HLD_NUM_PATHS-1:0] eligible,
    input logic [`HLD_NUM_PATHS*10-1:0] time_left,
    input logic                         dispatch_valid,
    input logic [  `HLD_PATH_SEL_W-1:0] chosen,
    input logic [   `HLD_NUM_PATHS-1:0] quarantined,
    input logic [ `HLD_NUM_PATHS*2-1:0] mode,
    input logic [   `HLD_NUM_PATHS-1:0] arm_req,
    input logic [   `HLD_NUM_PATHS-1:0] engine_owns,
    input logic [   `HLD_NUM_PATHS-1:0] gain_ref_wr,
    input logic [   `HLD_NUM_PATHS-1:0] ev_miss,
    input logic [   `HLD_NUM_PATHS-1:0] ev_complete,
    input logic [  `HLD_PATH_SEL_W-1:0] cap_path,
    input logic [  `HLD_PATH_SEL_W-1:0] sol_path,

    input logic cap_start,
    input logic cap_busy,
    input logic align_start,
    input logic align_busy,
    input logic acc_start,
    input logic acc_busy,
    input logic sol_start,
    input logic sol_busy
);

    logic [2:0] since_end;
    logic       slot_dispatched;
    logic       run;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            since_end       <= 3'd7;
            slot_dispatched <= 1'b0;
            run             <= 1'b0;
        end else begin
            run <= 1'b1;
            if (stage_end) begin
                since_end       <= 3'd0;
                slot_dispatched <= 1'b0;
            end else if (since_end != 3'd7) begin
                since_end <= since_end + 1'b1;
            end
            if (dispatch_valid) slot_dispatched <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Slots
    // ------------------------------------------------------------------------
    a_one_dispatch :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> !slot_dispatched);

    a_arm_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || clear) (|arm_req) |-> stage_end);

    a_dispatch_allowed :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> !quarantined[chosen] && (mode[2*chosen+:2] != 2'd0));

    a_owns_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || clear || !run) (engine_owns != $past(
        engine_owns
    )) |-> $past(
        stage_mode
    ) || $past(
        clear
    ));

    // ------------------------------------------------------------------------
    // Dispatch rule
    // ------------------------------------------------------------------------
    // Jobs released at this boundary compete, pending jobs only when no path
    // released. The time left orders the deadlines within one slot.
    localparam NUM_PATHS = `HLD_NUM_PATHS;

    logic [NUM_PATHS-1:0] released;
    logic [NUM_PATHS-1:0] fresh;
    logic                 release_seen;
    logic [NUM_PATHS-1:0] competing;
    logic                 chosen_earliest;

    logic [NUM_PATHS-1:0] release_due;

    assign release_due = {
        path3_release_due, path2_release_due, path1_release_due, path0_release_due
    };

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_released
        assign released[p] = stage_release && release_due[p] && !quarantined[p]
            && mode[2*p+:2] != 2'd0;
    end

    always_ff @(posedge clk) begin
        if (!rst_n || clear || stage_end) begin
            fresh        <= '0;
            release_seen <= 1'b0;
        end else begin
            fresh <= fresh | released;
            if (released != '0) release_seen <= 1'b1;
        end
    end

    assign competing = release_seen ? (eligible & fresh) : eligible;

    always_comb begin
        chosen_earliest = competing[chosen];
        for (int p = 0; p < NUM_PATHS; p++) begin
            if (competing[p]) begin
                if ($signed(time_left[10*p+:10]) < $signed(time_left[10*chosen+:10])) begin
                    chosen_earliest = 1'b0;
                end
                if (p < int'(chosen) && time_left[10*p+:10] == time_left[10*chosen+:10]) begin
                    chosen_earliest = 1'b0;
                end
            end
        end
    end

    a_dispatch_rule :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        dispatch_valid |-> chosen_earliest);

    // ------------------------------------------------------------------------
    // Jobs and their paths
    // ------------------------------------------------------------------------
    // A job is active from its dispatch to its completion event. A release
    // while the job before it is pending or active, as it stood after step 1,
    // is dropped with a miss.
    localparam [2:0] STATE_PENDING = 3'd1;

    logic [NUM_PATHS-1:0] active;
    logic [NUM_PATHS-1:0] pending;
    logic                 front_valid;
    logic [          1:0] front_path;
    logic                 back_valid;
    logic [          1:0] back_path;

    assign pending = {
        path3_state == STATE_PENDING,
        path2_state == STATE_PENDING,
        path1_state == STATE_PENDING,
        path0_state == STATE_PENDING
    };

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            active      <= '0;
            front_valid <= 1'b0;
            back_valid  <= 1'b0;
        end else begin
            active <= active & ~ev_complete;
            if (dispatch_valid) active[chosen] <= 1'b1;
            if (stage_end) begin
                front_valid <= 1'b0;
                back_valid  <= front_valid;
                back_path   <= front_path;
            end
            if (dispatch_valid) begin
                front_valid <= 1'b1;
                front_path  <= chosen;
            end
        end
    end

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_job
        a_release_drop :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            released[p] && (active[p] || pending[p]) |=> ev_miss[p]);

        a_arm_own :
        assert property (@(posedge clk) disable iff (!rst_n || clear) arm_req[p] |-> active[p]);

        a_gain_own :
        assert property (@(posedge clk) disable iff (!rst_n || clear)
            gain_ref_wr[p] |-> front_valid && front_path == p);
    end

    a_cap_own :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_start |-> front_valid && cap_path == front_path);

    a_sol_own :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        sol_start |-> back_valid && sol_path == back_path);

    // ------------------------------------------------------------------------
    // Unit starts
    // ------------------------------------------------------------------------
    a_front_one_start :
    assert property (@(posedge clk) disable iff (!rst_n || clear) $onehot0(
        {cap_start, align_start, acc_start}
    ));

    a_front_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        cap_start |-> !cap_busy && !align_busy && !acc_busy);

    a_align_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        align_start |-> !align_busy && !acc_busy);

    a_acc_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear) acc_start |-> !acc_busy);

    a_sol_free :
    assert property (@(posedge clk) disable iff (!rst_n || clear) sol_start |-> !sol_busy);

endmodule

bind hld_eng_sched hld_sched_chk u_hld_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (clear),
    .stage_end        (stage_end),
    .stage_mode       (stage_mode),
    .stage_release    (stage_release),
    .path0_release_due(g_path[0].u_path.release_due),
    .path1_release_due(g_path[1].u_path.release_due),
    .path2_release_due(g_path[2].u_path.release_due),
    .path3_release_due(g_path[3].u_path.release_due),
    .path0_state      (g_path[0].u_path.state_reg),
    .path1_state      (g_path[1].u_path.state_reg),
    .path2_state      (g_path[2].u_path.state_reg),
    .path3_state      (g_path[3].u_path.state_reg),
    .eligible         (eligible),
    .time_left        (time_left),
    .dispatch_valid   (dispatch_valid),
    .chosen           (chosen),
    .quarantined      (quarantined),
    .mode             (mode),
    .arm_req          (arm_req),
    .engine_owns      (engine_owns),
    .gain_ref_wr      (gain_ref_wr),
    .ev_miss          (ev_miss),
    .ev_complete      (ev_complete),
    .cap_path         (cap_path),
    .sol_path         (sol_path),
    .cap_start        (cap_start),
    .cap_busy         (cap_busy),
    .align_start      (align_start),
    .align_busy       (align_busy),
    .acc_start        (acc_start),
    .acc_busy         (acc_busy),
    .sol_start        (sol_start),
    .sol_busy         (sol_busy)
);
