// ============================================================================
// hld_eng_sched_release.v : job release test for one path
// ============================================================================

`include "hld_defs.vh"

// due is 1 when slot target equals phase + k * period for some k >= 0. The
// remainder is formed one bit per clock, so a result is ready 34 clocks
// after start and holds until the next start, which clears it.
module hld_eng_sched_release (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                         start,
    input wire [`HLD_SLOT_INDEX_W-1:0] target,
    input wire [ `HLD_JOB_SLOTS_W-1:0] period,
    input wire [ `HLD_JOB_SLOTS_W-1:0] phase,

    output wire due
);

    localparam SLOT_W = `HLD_SLOT_INDEX_W;
    localparam FIELD_W = `HLD_JOB_SLOTS_W;
    localparam REM_W = FIELD_W + 1;
    localparam STEP_W = 6;
    localparam [STEP_W-1:0] LAST_STEP = SLOT_W - 1;

    reg                busy_reg;
    reg                busy_next;
    reg  [ STEP_W-1:0] step_reg;
    reg  [ STEP_W-1:0] step_next;
    reg  [ SLOT_W-1:0] shift_reg;
    reg  [ SLOT_W-1:0] shift_next;
    reg  [  REM_W-1:0] rem_reg;
    reg  [  REM_W-1:0] rem_next;
    reg  [FIELD_W-1:0] period_reg;
    reg  [FIELD_W-1:0] period_next;
    reg                below_reg;
    reg                below_next;
    reg                exact_reg;
    reg                exact_next;
    reg                finish_reg;
    reg                finish_next;
    reg                due_reg;
    reg                due_next;

    wire [   SLOT_W:0] difference;
    wire [  REM_W-1:0] trial;
    wire               fits;

    // target - phase with its borrow
    assign difference = {1'b0, target} - {{(SLOT_W - FIELD_W + 1) {1'b0}}, phase};

    // restoring remainder step
    assign trial      = {rem_reg[REM_W-2:0], shift_reg[SLOT_W-1]};
    assign fits       = (trial >= {1'b0, period_reg});

    always @* begin
        busy_next   = busy_reg;
        step_next   = step_reg;
        shift_next  = shift_reg;
        rem_next    = rem_reg;
        period_next = period_reg;
        below_next  = below_reg;
        exact_next  = exact_reg;
        finish_next = 1'b0;
        due_next    = due_reg;

        if (start) begin
            busy_next   = 1'b1;
            step_next   = {STEP_W{1'b0}};
            shift_next  = difference[SLOT_W-1:0];
            rem_next    = {REM_W{1'b0}};
            period_next = period;
            below_next  = difference[SLOT_W];
            exact_next  = (difference[SLOT_W-1:0] == {SLOT_W{1'b0}});
            due_next    = 1'b0;
        end else if (busy_reg) begin
            shift_next = {shift_reg[SLOT_W-2:0], 1'b0};
            rem_next   = fits ? trial - {1'b0, period_reg} : trial;
            step_next  = step_reg + 1'b1;
            if (step_reg == LAST_STEP) begin
                busy_next   = 1'b0;
                finish_next = 1'b1;
            end
        end else if (finish_reg) begin
            // A zero period releases at the phase slot only
            if (period_reg == {FIELD_W{1'b0}}) begin
                due_next = !below_reg && exact_reg;
            end else begin
                due_next = !below_reg && (rem_reg == {REM_W{1'b0}});
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            busy_reg   <= 1'b0;
            step_reg   <= {STEP_W{1'b0}};
            shift_reg  <= {SLOT_W{1'b0}};
            rem_reg    <= {REM_W{1'b0}};
            period_reg <= {FIELD_W{1'b0}};
            below_reg  <= 1'b0;
            exact_reg  <= 1'b0;
            finish_reg <= 1'b0;
            // Slot 0 is due exactly when the phase is 0
            due_reg    <= rst_n && (phase == {FIELD_W{1'b0}});
        end else begin
            busy_reg   <= busy_next;
            step_reg   <= step_next;
            shift_reg  <= shift_next;
            rem_reg    <= rem_next;
            period_reg <= period_next;
            below_reg  <= below_next;
            exact_reg  <= exact_next;
            finish_reg <= finish_next;
            due_reg    <= due_next;
        end
    end

    assign due = due_reg;

endmodule
