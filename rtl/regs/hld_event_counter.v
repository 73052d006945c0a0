// ============================================================================
// hld_event_counter.v : saturating read-clear event counter
// ============================================================================

module hld_event_counter #(
    parameter COUNT_W = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire wr_clear,
    input wire incr,

    output wire [COUNT_W-1:0] count
);

    localparam [COUNT_W-1:0] ZERO = {COUNT_W{1'b0}};
    localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] count_next;
    wire               full;

    assign full = &count_reg;

    // An event in the clearing clock is kept, so the counter restarts at one
    always @* begin
        if (clear) begin
            count_next = ZERO;
        end else if (wr_clear) begin
            count_next = incr ? ONE : ZERO;
        end else if (incr && !full) begin
            count_next = count_reg + ONE;
        end else begin
            count_next = count_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= ZERO;
        end else begin
            count_reg <= count_next;
        end
    end

    assign count = count_reg;

endmodule
