// ============================================================================
// hld_solver_chk.sv : solver job and load port checker
// ============================================================================

`include "hld_defs.vh"

module hld_solver_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                      start,
    input logic                      abort,
    input logic                      busy,
    input logic                      done,
    input logic [`HLD_OUTCOME_W-1:0] result,

    input logic write_blocked,
    input logic term_wr,
    input logic lut_wr
);

    localparam LUT_WRITES = `HLD_DPD_NUM_TERMS * `HLD_LUT_DEPTH;
    localparam TERM_WRITES = `HLD_DPD_NUM_TERMS;
    localparam COUNT_W = 10;

    // ------------------------------------------------------------------------
    // Job shadow
    // ------------------------------------------------------------------------
    logic               accepted;
    logic               ended;
    logic               active_reg;
    logic [COUNT_W-1:0] lut_count_reg;
    logic [COUNT_W-1:0] term_count_reg;

    assign accepted = start & ~busy & ~clear & ~abort;
    assign ended    = done | clear | abort;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            active_reg     <= 1'b0;
            lut_count_reg  <= '0;
            term_count_reg <= '0;
        end else begin
            if (accepted) begin
                active_reg <= 1'b1;
            end else if (ended) begin
                active_reg <= 1'b0;
            end

            if (accepted) begin
                lut_count_reg  <= '0;
                term_count_reg <= '0;
            end else begin
                if (lut_wr) begin
                    lut_count_reg <= lut_count_reg + 1'b1;
                end
                if (term_wr) begin
                    term_count_reg <= term_count_reg + 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Load port
    // ------------------------------------------------------------------------
    write_not_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) (term_wr || lut_wr) |-> !write_blocked)
    else $error("hld_solver_chk: load write while write_blocked");

    write_in_job :
    assert property (@(posedge clk) disable iff (!rst_n) (term_wr || lut_wr) |-> active_reg)
    else $error("hld_solver_chk: load write outside a job");

    lut_writes_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        lut_wr |-> (lut_count_reg < COUNT_W'(LUT_WRITES)))
    else $error("hld_solver_chk: more than 512 LUT writes in one job");

    term_writes_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_wr |-> (term_count_reg < COUNT_W'(TERM_WRITES)))
    else $error("hld_solver_chk: more than 8 term writes in one job");

    // ------------------------------------------------------------------------
    // Completion
    // ------------------------------------------------------------------------
    done_once_per_start :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> active_reg)
    else $error("hld_solver_chk: done without a job");

    good_set_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        (done && result == `HLD_OUT_NONE) |->
        (lut_count_reg == COUNT_W'(LUT_WRITES) && term_count_reg == COUNT_W'(TERM_WRITES)))
    else $error("hld_solver_chk: loaded set without 512 LUT and 8 term writes");

    fault_loads_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        (done && result != `HLD_OUT_NONE) |-> (lut_count_reg == '0 && term_count_reg == '0))
    else $error("hld_solver_chk: writes in a job that ended with a fault");

    no_write_at_done :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !(term_wr || lut_wr))
    else $error("hld_solver_chk: load write in the clock of done");

endmodule

bind hld_eng_solver hld_solver_chk u_hld_solver_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .start        (start),
    .abort        (abort),
    .busy         (busy),
    .done         (done),
    .result       (result),
    .write_blocked(write_blocked),
    .term_wr      (term_wr),
    .lut_wr       (lut_wr)
);
