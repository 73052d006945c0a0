// ============================================================================
// align_log_proof.sv : sequencer state after a clear, mutant m38
// ============================================================================

// The LOG helpers answer done in the clock after their clear in the mutant.
// The sequencer reads those flags in ST_LOG only, which it cannot be in then.
module align_log_proof (
    input logic       clk,
    input logic       rst_n,
    input logic       unit_clear,
    input logic [4:0] state
);

    localparam logic [4:0] ST_LOG = 5'd17;

    logic started = 1'b0;
    logic cleared = 1'b0;
    always_ff @(posedge clk) begin
        started <= 1'b1;
        cleared <= !rst_n || unit_clear;
    end
    always_comb if (!started) assume (!rst_n);

    always_comb if (started && cleared) assert (state != ST_LOG);

endmodule

bind hld_eng_align_seq align_log_proof u_align_log_proof (
    .clk       (clk),
    .rst_n     (rst_n),
    .unit_clear(unit_clear),
    .state     (state_reg)
);
