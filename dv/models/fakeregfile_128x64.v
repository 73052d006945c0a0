// ============================================================================
// fakeregfile_128x64.v : ASAP7 128x64 register file simulation model
// ============================================================================

// Pins follow the macro's LEF and Liberty views. Enables and the write mask
// are active high. A read of the word being written returns the old word, and
// the read port holds its output while ren_in is low.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

    localparam DEPTH = 128;

    reg [63:0] mem_reg[0:DEPTH-1];

    always @(posedge wclk) begin
        if (wen_in) begin
            mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
        end
    end

    always @(posedge rclk) begin
        if (ren_in) begin
            rdata_out <= mem_reg[raddr_in];
        end
    end

endmodule
