// ============================================================================
// hld_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

// Read data appears two clocks after a read enable: one in the array, one in
// the output register. The output register holds when rd_en is low.
module hld_ram_1r1w #(
    parameter ADDR_W = 7,
    parameter DATA_W = 36
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

endmodule
