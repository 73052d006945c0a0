// ============================================================================
// hld_ram_sp.v : single-port RAM wrapper
// ============================================================================

// Read data appears two clocks after an access: one in the array, one in the
// output register. Write and read share the port.
module hld_ram_sp #(
    parameter ADDR_W = 11,
    parameter DATA_W = 39
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output wire [DATA_W-1:0] rd_data
);

endmodule
