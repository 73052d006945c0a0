// ============================================================================
// hld_sched_chk.sv : slot scheduler rule checker
// ============================================================================

`include "hld_defs.vh"

module hld_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                        stage_end,
    input logic                        stage_mode,
    input logic                        dispatch_valid,
    input logic [ `HLD_PATH_SEL_W-1:0] chosen,
    input logic [  `HLD_NUM_PATHS-1:0] quarantined,
    input logic [`HLD_NUM_PATHS*2-1:0] mode,
    input logic [  `HLD_NUM_PATHS-1:0] arm_req,
    input logic [  `HLD_NUM_PATHS-1:0] engine_owns,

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
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .stage_end     (stage_end),
    .stage_mode    (stage_mode),
    .dispatch_valid(dispatch_valid),
    .chosen        (chosen),
    .quarantined   (quarantined),
    .mode          (mode),
    .arm_req       (arm_req),
    .engine_owns   (engine_owns),
    .cap_start     (cap_start),
    .cap_busy      (cap_busy),
    .align_start   (align_start),
    .align_busy    (align_busy),
    .acc_start     (acc_start),
    .acc_busy      (acc_busy),
    .sol_start     (sol_start),
    .sol_busy      (sol_busy)
);
