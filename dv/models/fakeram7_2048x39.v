// ============================================================================
// fakeram7_2048x39.v : ASAP7 2048x39 single-port SRAM simulation model
// ============================================================================

// Pins follow the macro's LEF and Liberty views. Enables are active high. The
// output changes only on a read access and holds otherwise.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

    localparam DEPTH = 2048;

    reg [38:0] mem_reg[0:DEPTH-1];

    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in) begin
                mem_reg[addr_in] <= wd_in;
            end else begin
                rd_out <= mem_reg[addr_in];
            end
        end
    end

endmodule
