// ============================================================================
// hld_stream_fifo2.v : two-entry AXI4-Stream register slice
// ============================================================================

module hld_stream_fifo2 #(
    parameter WIDTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // s_tready depends on registered occupancy only
    input  wire             s_tvalid,
    output wire             s_tready,
    input  wire [WIDTH-1:0] s_tdata,

    output wire             m_tvalid,
    input  wire             m_tready,
    output wire [WIDTH-1:0] m_tdata
);

    localparam DEPTH = 2;
    localparam COUNT_W = $clog2(DEPTH + 1);
    localparam [COUNT_W-1:0] COUNT_EMPTY = 2'd0;
    localparam [COUNT_W-1:0] COUNT_ONE = 2'd1;
    localparam [COUNT_W-1:0] COUNT_FULL = 2'd2;

    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] count_next;
    reg  [  WIDTH-1:0] head_reg;
    reg  [  WIDTH-1:0] head_next;
    reg  [  WIDTH-1:0] tail_reg;
    reg  [  WIDTH-1:0] tail_next;

    wire               push;
    wire               pop;

    assign s_tready = (count_reg != COUNT_FULL);
    assign m_tvalid = (count_reg != COUNT_EMPTY);
    assign m_tdata  = head_reg;

    assign push     = s_tvalid & s_tready;
    assign pop      = m_tvalid & m_tready;

    // ------------------------------------------------------------------------
    // Occupancy and entries
    // ------------------------------------------------------------------------
    // A push and a pop in one clock can only happen with one entry held, so
    // the new entry goes straight to the head.
    always @* begin
        count_next = count_reg;
        head_next  = head_reg;
        tail_next  = tail_reg;
        if (push && !pop) begin
            count_next = count_reg + COUNT_ONE;
            if (count_reg == COUNT_EMPTY) begin
                head_next = s_tdata;
            end else begin
                tail_next = s_tdata;
            end
        end else if (pop && !push) begin
            count_next = count_reg - COUNT_ONE;
            head_next  = tail_reg;
        end else if (push && pop) begin
            head_next = s_tdata;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            count_reg <= COUNT_EMPTY;
        end else begin
            count_reg <= count_next;
        end
    end

    // Entries hold data only and are not reset
    always @(posedge clk) begin
        head_reg <= head_next;
        tail_reg <= tail_next;
    end

endmodule
