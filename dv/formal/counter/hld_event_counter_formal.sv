// ============================================================================
// hld_event_counter_formal.sv : saturating event counter properties
// ============================================================================

module hld_event_counter_formal #(
    parameter COUNT_W = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire wr_clear,
    input wire incr
);

    localparam [COUNT_W-1:0] ZERO = {COUNT_W{1'b0}};
    localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
    localparam [COUNT_W-1:0] FULL = {COUNT_W{1'b1}};

    wire [COUNT_W-1:0] count;

    hld_event_counter #(
        .COUNT_W(COUNT_W)
    ) dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .wr_clear(wr_clear),
        .incr    (incr),
        .count   (count)
    );

    // ------------------------------------------------------------------------
    // Inputs and count of the clock before
    // ------------------------------------------------------------------------

    reg               past_valid = 1'b0;
    reg               past_rst_n;
    reg               past_clear;
    reg               past_wr_clear;
    reg               past_incr;
    reg [COUNT_W-1:0] past_count;

    always @(posedge clk) begin
        past_valid    <= 1'b1;
        past_rst_n    <= rst_n;
        past_clear    <= clear;
        past_wr_clear <= wr_clear;
        past_incr     <= incr;
        past_count    <= count;
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------

    wire counting = past_valid && past_rst_n && !past_clear && !past_wr_clear;

    always @* if (!past_valid) assume (!rst_n);

    always @* begin
        if (past_valid && !past_rst_n) assert (count == ZERO);
        if (past_valid && past_rst_n && past_clear) assert (count == ZERO);

        // a clear in the clock of an event reads 1
        if (past_valid && past_rst_n && !past_clear && past_wr_clear)
            assert (count == (past_incr ? ONE : ZERO));

        // saturation: a full counter never wraps
        if (counting && past_count == FULL) assert (count == FULL);
        if (counting && past_count != FULL && past_incr) assert (count == past_count + ONE);
        if (counting && !past_incr) assert (count == past_count);
    end

    // the count holds at full scale with events still arriving
    always @* if (counting) cover (past_count == FULL && past_incr && count == FULL);

endmodule
