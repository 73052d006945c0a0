// ============================================================================
// hld_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

`include "hld_defs.vh"

// Read data appears two clocks after a read enable: one in the array, one in
// the output register. The output register holds when rd_en is low.
module hld_ram_1r1w #(
    parameter ADDR_W = `HLD_REGFILE_ADDR_W,
    parameter DATA_W = `HLD_LUT_ENTRY_W
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

    // Both read stages load on rd_en only, so a caller that ties rd_en to its
    // pipeline advance keeps the read data aligned through stalls. A read of
    // the word being written returns the old word.
    reg  [DATA_W-1:0] rd_data_reg;
    wire [DATA_W-1:0] array_data;

    always @(posedge clk) begin
        if (rd_en) begin
            rd_data_reg <= array_data;
        end
    end

    assign rd_data = rd_data_reg;

`ifdef HLD_ASAP7_MACROS

    // ------------------------------------------------------------------------
    // ASAP7 register file macro
    // ------------------------------------------------------------------------
    localparam MACRO_ADDR_W = `HLD_REGFILE_ADDR_W;
    localparam MACRO_DATA_W = `HLD_REGFILE_DATA_W;

    generate
        if (ADDR_W <= MACRO_ADDR_W && DATA_W <= MACRO_DATA_W) begin : g_macro
            wire [MACRO_ADDR_W-1:0] macro_wr_addr;
            wire [MACRO_ADDR_W-1:0] macro_rd_addr;
            wire [MACRO_DATA_W-1:0] macro_wr_data;
            // Padding bits of the macro word are never read back.
            // verilator lint_off UNUSEDSIGNAL
            wire [MACRO_DATA_W-1:0] macro_rd_data;
            // verilator lint_on UNUSEDSIGNAL

            // address and data padding
            if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
                assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
                assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
            end else begin : g_addr_full
                assign macro_wr_addr = wr_addr;
                assign macro_rd_addr = rd_addr;
            end

            if (DATA_W < MACRO_DATA_W) begin : g_data_pad
                assign macro_wr_data = {{(MACRO_DATA_W - DATA_W) {1'b0}}, wr_data};
            end else begin : g_data_full
                assign macro_wr_data = wr_data;
            end

            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data),
                .wclk     (clk),
                .wen_in   (wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data),
                .wmask_in ({MACRO_DATA_W{1'b1}})
            );

            assign array_data = macro_rd_data[DATA_W-1:0];
        end else begin : g_no_macro
            hld_ram_1r1w_shape_exceeds_fakeregfile_128x64 u_unsupported_shape ();
        end
    endgenerate

`else

    // ------------------------------------------------------------------------
    // Behavioural array
    // ------------------------------------------------------------------------
    localparam DEPTH = 1 << ADDR_W;

    reg [DATA_W-1:0] mem_reg        [0:DEPTH-1];
    reg [DATA_W-1:0] array_data_reg;

    always @(posedge clk) begin
        if (wr_en) begin
            mem_reg[wr_addr] <= wr_data;
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            array_data_reg <= mem_reg[rd_addr];
        end
    end

    assign array_data = array_data_reg;

`endif

endmodule
