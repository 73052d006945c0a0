// ============================================================================
// hld_eng_solver_isqrt.v : sequential integer square root
// ============================================================================

module hld_eng_solver_isqrt #(
    parameter ROOT_W = 31
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                start,
    input  wire [2*ROOT_W-1:0] value,
    output wire                done,
    output wire [  ROOT_W-1:0] root
);

    localparam REM_W = ROOT_W + 2;
    localparam COUNT_W = $clog2(ROOT_W + 1);
    localparam [COUNT_W-1:0] LAST_STEP = ROOT_W - 1;

    reg                 busy_reg;
    reg                 busy_next;
    reg                 done_reg;
    reg                 done_next;
    reg  [ COUNT_W-1:0] step_reg;
    reg  [ COUNT_W-1:0] step_next;
    reg  [2*ROOT_W-1:0] shift_reg;
    reg  [2*ROOT_W-1:0] shift_next;
    reg  [   REM_W-1:0] rem_reg;
    reg  [   REM_W-1:0] rem_next;
    reg  [  ROOT_W-1:0] root_reg;
    reg  [  ROOT_W-1:0] root_next;

    // ------------------------------------------------------------------------
    // One result bit per clock
    // ------------------------------------------------------------------------
    wire [   REM_W-1:0] partial = {rem_reg[REM_W-3:0], shift_reg[2*ROOT_W-1:2*ROOT_W-2]};
    wire [   REM_W-1:0] trial = {root_reg, 2'b01};
    wire                fits = (partial >= trial);

    always @* begin
        busy_next  = busy_reg;
        done_next  = 1'b0;
        step_next  = step_reg;
        shift_next = shift_reg;
        rem_next   = rem_reg;
        root_next  = root_reg;

        if (start) begin
            busy_next  = 1'b1;
            step_next  = {COUNT_W{1'b0}};
            shift_next = value;
            rem_next   = {REM_W{1'b0}};
            root_next  = {ROOT_W{1'b0}};
        end else if (busy_reg) begin
            shift_next = {shift_reg[2*ROOT_W-3:0], 2'b00};
            rem_next   = fits ? partial - trial : partial;
            root_next  = {root_reg[ROOT_W-2:0], fits};
            step_next  = step_reg + 1'b1;
            if (step_reg == LAST_STEP) begin
                busy_next = 1'b0;
                done_next = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b0;
            step_reg <= {COUNT_W{1'b0}};
        end else begin
            busy_reg <= busy_next;
            done_reg <= done_next;
            step_reg <= step_next;
        end
    end

    always @(posedge clk) begin
        shift_reg <= shift_next;
        rem_reg   <= rem_next;
        root_reg  <= root_next;
    end

    assign done = done_reg;
    assign root = root_reg;

endmodule
