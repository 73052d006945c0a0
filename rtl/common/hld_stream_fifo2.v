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

endmodule
